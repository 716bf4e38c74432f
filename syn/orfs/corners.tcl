source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname $::env(SDC_FILE)] macro_hold.tcl]
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
stn_drop_macro_hold_uncertainty

# Signed off against the budget table as it is now, without the output hold
# margin of the repairs
unset -nocomplain ::env(STN_OUTPUT_HOLD_MARGIN)
unset_path_exceptions -hold -from [all_registers] -to [all_outputs]
source [file join [file dirname $::env(SDC_FILE)] port_budgets.tcl]
set constraints [file join $::env(REPORTS_DIR) corners.sdc]
write_sdc -no_timestamp $constraints
set channel [open $constraints r]
set exceptions [regexp -all -line {^set_(min|max)_delay} [read $channel]]
close $channel
if {$exceptions > 0} {
  error "$exceptions path delay exceptions left in the sign-off constraints"
}

proc worst_slack {scene min_max} {
  set ends [find_timing_paths -path_delay $min_max -scenes $scene -sort_by_slack]
  if {[llength $ends] == 0} {
    return "none"
  }
  return [format %.3f [sta::time_sta_ui [[lindex $ends 0] slack]]]
}

proc loop_slack {scene pattern} {
  set registers [get_cells -quiet $pattern]
  if {[llength $registers] == 0} {
    return "none"
  }
  set ends [find_timing_paths -path_delay max -scenes $scene -from $registers -to $registers]
  return [format %.3f [sta::time_sta_ui [[lindex $ends 0] slack]]]
}

# The flow names the beta register after the output port it drives
set loops {
  "forward ACS loop" "*u_fwd.metric_r*DFF*"
  "backward ACS loop" "*u_bwd.o_ext_beta*DFF*"
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set drc [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
set violations [regexp -all -line {^violation type} [read $drc]]
close $drc

stn_report_macro_hold $::env(REPORTS_DIR)/macro_hold_6_final.txt

set report [open $::env(REPORTS_DIR)/corners.txt w]
puts $report "$::env(DESIGN_NAME) after routing, parasitics from 6_final.spef"
foreach scene [sta::scenes] {
  puts $report "$scene corner: setup slack [worst_slack $scene max] ns, hold slack [worst_slack $scene min] ns"
}
foreach {title pattern} $loops {
  puts $report "$title: setup slack [loop_slack slow $pattern] ns at the slow corner"
}
puts $report "unrouted signal nets $unrouted"
puts $report "router DRC violations $violations"
puts $report "max slew violations [sta::max_slew_violation_count]"
puts $report "max capacitance violations [sta::max_capacitance_violation_count]"
close $report
