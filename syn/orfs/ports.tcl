source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set margin $::env(STN_PORT_MARGIN)
set scene slow
set path_limit 10000

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set kinds [list \
  "input to register" [list -from $inputs -to [all_registers -data_pins]] \
  "register to output" [list -from [all_registers -clock_pins] -to $outputs] \
  "input to output" [list -from $inputs -to $outputs]]

proc path_line {path} {
  set slack [sta::format_time [$path slack] 3]
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  return "$slack ns from $from to $to"
}

set report [open $::env(REPORTS_DIR)/ports.txt w]
puts $report "$::env(DESIGN_NAME) port paths after synthesis, $scene corner, ideal clock, margin $margin ns"
set short_total 0

# WORST PATH OF EACH KIND
foreach {kind range} $kinds {
  set worst [find_timing_paths -path_delay max -scenes $scene {*}$range]
  if {[llength $worst] == 0} {
    puts $report "worst $kind: none"
  } else {
    puts $report "worst $kind: [path_line [lindex $worst 0]]"
  }
}

# PATHS UNDER THE MARGIN
# One path per endpoint, so a register fed by many short input paths is listed once
foreach {kind range} $kinds {
  set short [find_timing_paths -path_delay max -scenes $scene {*}$range \
    -slack_max $margin -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
  puts $report "$kind under $margin ns: [llength $short]"
  foreach path $short {
    puts $report "  [path_line $path]"
  }
  incr short_total [llength $short]
}
close $report

# Full paths with their cells
if {$short_total > 0} {
  sta::redirect_file_begin $::env(REPORTS_DIR)/ports_paths.txt
  foreach {kind range} $kinds {
    report_checks -path_delay max -scenes $scene {*}$range -slack_max $margin \
      -group_path_count $path_limit -endpoint_path_count 1 -fields {fanout cap slew} -digits 3
  }
  sta::redirect_file_end
}
