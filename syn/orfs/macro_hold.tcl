# SRAM MACRO PINS

proc stn_macro_pins {clock} {
  set pins {}
  foreach macro [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"] {
    foreach pin [get_pins -of_objects $macro] {
      set name [get_property $pin lib_pin_name]
      set is_clock [regexp {^[AB]_CLK$} $name]
      if {$clock ? $is_clock : (!$is_clock && [get_property $pin direction] eq "input")} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

# The uncertainty of constraint.sdc is a target for the hold repair on
# estimated wires, so sign-off on routed parasitics runs without it
proc stn_drop_macro_hold_uncertainty {} {
  set clocks [stn_macro_pins 1]
  if {[info exists ::env(STN_MACRO_HOLD_UNCERTAINTY)] && [llength $clocks] > 0} {
    unset_clock_uncertainty -hold $clocks
  }
}

proc stn_report_macro_hold {file_name} {
  set inputs [stn_macro_pins 0]
  set report [open $file_name w]
  close $report
  if {[llength $inputs] == 0} {
    return
  }
  foreach scene [sta::scenes] {
    report_checks -path_delay min -scenes $scene -to $inputs -group_path_count 5 \
      -format full_clock_expanded -fields {slew cap fanout} >> $file_name
  }
}

# Run on its own, this reads the design after clock-tree synthesis with
# estimated wires, for the same paths as the routed report
if {[info exists ::env(STN_HOLD_STAGE)]} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design $::env(STN_HOLD_STAGE).odb $::env(STN_HOLD_STAGE).sdc
  estimate_parasitics -placement
  stn_drop_macro_hold_uncertainty
  stn_report_macro_hold $::env(REPORTS_DIR)/macro_hold_$::env(STN_HOLD_STAGE).txt
}
