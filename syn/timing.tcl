set top $::env(STA_TOP)
set out $::env(STA_OUT)
set report $out/timing_$top.txt

set lib_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
read_liberty $lib_dir/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $lib_dir/sg13g2_sram/lib/*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}

read_verilog $out/$top.v
link_design $top

# A cell without a Liberty model becomes a black box whose pins are never timed, so it fails
set black_boxes {}
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical] && [get_property $cell liberty_cell] in {"" NULL}} {
    lappend black_boxes "[get_full_name $cell] ([get_property $cell ref_name])"
  }
}
if {[llength $black_boxes] > 0} {
  error "[llength $black_boxes] cells without a Liberty model: [join [lrange $black_boxes 0 4] {, }]"
}
read_sdc syn/orfs/constraint.sdc

# The ACS recursions are the loops that no pipeline stage can break
set loops {
  "forward ACS loop" "*u_fwd.metric_r*_reg"
  "backward ACS loop" "*u_bwd.beta_r*_reg"
}

proc loop_registers {pattern} {
  return [get_cells -quiet -hierarchical $pattern]
}

proc loop_slack {pattern} {
  set registers [loop_registers $pattern]
  set ends [find_timing_paths -path_delay max -from $registers -to $registers]
  return [sta::format_time [[lindex $ends 0] slack] 3]
}

# SLEW VIOLATIONS
# The violators are read back from the report to name the net and driver of each pin, and a
# line that does not parse fails the run rather than being left out
proc net_driver {name} {
  set net [get_nets $name]
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
  if {[llength $drivers] != 1} {
    error "net $name has [llength $drivers] drivers"
  }
  set driver [lindex $drivers 0]
  return [list [get_full_name $driver] [get_property [get_cells -of_objects $driver] ref_name] $loads]
}

sta::redirect_string_begin
report_check_types -max_slew -violators
set slew_report [string trimright [sta::redirect_string_end]]
set slew_nets [dict create]
set slew_pins 0
foreach line [split $slew_report "\n"] {
  if {[regexp {^(\S+)\s+[0-9.]+\s+[0-9.]+\s+-[0-9.]+ \(VIOLATED\)$} $line -> name]} {
    dict incr slew_nets [get_full_name [get_nets -of_objects [get_pins $name]]]
    incr slew_pins
  } elseif {[string match "*VIOLATED*" $line]} {
    error "unparsed slew report line: $line"
  }
}
if {$slew_pins != [sta::max_slew_violation_count]} {
  error "$slew_pins slew violators read from the report, [sta::max_slew_violation_count] counted"
}

sta::redirect_file_begin $report
sta::report_line "Pre-layout timing of $top: slow corner 1.08 V 125 C, ideal clock, no wire parasitics"
sta::report_line "clock i_clk period 15.625 ns, port delays from syn/orfs/constraint.sdc"
sta::report_line ""
sta::report_line "worst setup slack [sta::format_time [sta::worst_slack_cmd max] 3] ns"
sta::report_line "total negative setup slack [sta::format_time [sta::total_negative_slack_cmd max] 3] ns"
sta::report_line "setup violations [sta::endpoint_violation_count max]"
foreach {title pattern} $loops {
  if {[llength [loop_registers $pattern]] > 0} {
    sta::report_line "worst slack of the $title [loop_slack $pattern] ns"
  }
}
sta::report_line "max slew violations [sta::max_slew_violation_count]"
sta::report_line "max capacitance violations [sta::max_capacitance_violation_count]"
sta::report_line ""
sta::report_line "Worst setup path per endpoint, 20 endpoints"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
sta::report_line ""
sta::report_line "Top 5 setup paths"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3
foreach {title pattern} $loops {
  set registers [loop_registers $pattern]
  if {[llength $registers] > 0} {
    sta::report_line ""
    sta::report_line "Worst path of the $title"
    report_checks -path_delay max -from $registers -to $registers \
      -fields {fanout cap slew} -digits 3
  }
}
sta::report_line ""
sta::report_line "Max slew violations"
sta::report_line $slew_report
sta::report_line ""
sta::report_line "Drivers of the max slew violations, one line a net"
sta::report_line [format "%-6s %-6s %-18s %s" pins loads cell "net (driver)"]
foreach net [lsort [dict keys $slew_nets]] {
  lassign [net_driver $net] driver cell loads
  sta::report_line [format "%-6d %-6d %-18s %s" [dict get $slew_nets $net] $loads $cell "$net ($driver)"]
}
sta::redirect_file_end

puts "worst setup slack of $top: [sta::format_time [sta::worst_slack_cmd max] 3] ns, see $report"
