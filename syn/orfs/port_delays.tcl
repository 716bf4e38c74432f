# Worst delay of each port path of a unit after the flow's synthesis, at the
# slow corner with an ideal clock and zero port delays, for make budget-table
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk $outputs

# The time a path takes of the period, with the setup of its register
proc write_paths {channel kind args} {
  set period [get_property [get_clocks clk] period]
  foreach path [find_timing_paths -path_delay max -scenes slow {*}$args \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack] {
    puts $channel [format "%s %.3f %s %s" $kind [expr {$period - [sta::time_sta_ui [$path slack]]}] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# SRAM macro inputs, whose hold time the layout meets with delay cells
set macro_pins {}
foreach macro [get_cells -quiet -filter "ref_name =~ RM_IHPSG13_*"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![regexp {_CLK$} [get_property $pin lib_pin_name]]} {
      lappend macro_pins $pin
    }
  }
}

# Every input to every output it reaches, to its slowest register and to its
# slowest macro input
set channel [open $::env(STN_DELAYS) w]
write_paths $channel ro -from [all_registers -clock_pins] -to $outputs
foreach port $inputs {
  write_paths $channel io -from $port -to $outputs
  write_paths $channel ir -from $port -to [all_registers -data_pins] -group_path_count 1
  if {[llength $macro_pins] > 0} {
    write_paths $channel im -from $port -to $macro_pins -group_path_count 1
  }
}
close $channel
