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

# Every input to every output it reaches, and to its slowest register
set channel [open $::env(STN_DELAYS) w]
write_paths $channel ro -from [all_registers -clock_pins] -to $outputs
foreach port $inputs {
  write_paths $channel io -from $port -to $outputs
  write_paths $channel ir -from $port -to [all_registers -data_pins] -group_path_count 1
}
close $channel
