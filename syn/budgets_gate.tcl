# The top-level clock gate against the budget table. The top-level clock
# tree balances the unit clock pins. A gated branch ends in the gate and one
# clock buffer, which gives the unit the same clock slew as an ungated branch,
# and an ungated branch carries a chain of those buffers, as many as match the
# gated branch at the slow corner. The two then differ by how their delays
# track from corner to corner, and that must lie within gate_min and gate_max
# at both corners.
set out $::env(BUDGET_OUT)
set period 15.625
set lib_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
set buffer sg13g2_buf_16
set stages_max 12

set constants {}
set table [open $::env(STN_BUDGETS) r]
foreach line [split [read $table] "\n"] {
  set words [regexp -all -inline {\S+} [lindex [split $line "#"] 0]]
  if {[lindex $words 0] eq "const"} {
    dict set constants [lindex $words 1] [lindex $words 2]
  }
}
close $table
set load [dict get $constants gate_load_pf]
set clock_slew [dict get $constants clock_slew_ns]

# The gated branch, and beside it chains of one to stages_max buffers, each
# driving the same load
set probe [open $out/gate_probe.v w]
puts $probe "module stn_gate_probe (input i_clk, input i_en, output o_clk,"
puts $probe "    output \[$stages_max:1\] o_chain);"
puts $probe "  wire gated;"
puts $probe "  sg13g2_lgcp_1 u_gate (.CLK(i_clk), .GATE(i_en), .GCLK(gated));"
puts $probe "  $buffer u_root (.A(gated), .X(o_clk));"
for {set stages 1} {$stages <= $stages_max} {incr stages} {
  set from i_clk
  for {set stage 1} {$stage < $stages} {incr stage} {
    puts $probe "  wire w${stages}_$stage;"
    puts $probe "  $buffer u_buf${stages}_$stage (.A($from), .X(w${stages}_$stage));"
    set from w${stages}_$stage
  }
  puts $probe "  $buffer u_buf${stages}_$stages (.A($from), .X(o_chain\[$stages\]));"
}
puts $probe "endmodule"
close $probe

define_corners slow fast
read_liberty -corner slow $lib_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $lib_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
read_verilog $out/gate_probe.v
link_design stn_gate_probe

# The clock enters as data, so the clock arcs are timed as paths
create_clock -name probe -period $period
set_input_delay 0 -clock probe [get_ports {i_clk i_en}]
set_input_transition $clock_slew [get_ports i_clk]
set_output_delay 0 -clock probe [all_outputs]
set_load $load [all_outputs]

proc clock_delay {output corner min_max} {
  set paths [find_timing_paths -from [get_ports i_clk] -to [get_ports $output] -path_delay $min_max -corner $corner]
  if {[llength $paths] == 0} {
    error "no clock path to $output at the $corner corner"
  }
  return [sta::time_sta_ui [[lindex $paths 0] data_arrival_time]]
}

set gate_slow [clock_delay o_clk slow max]
set best 0
set best_error inf
for {set stages 1} {$stages <= $stages_max} {incr stages} {
  set error [expr {abs([clock_delay "o_chain\[$stages\]" slow max] - $gate_slow)}]
  if {$error < $best_error} {
    set best $stages
    set best_error $error
  }
}
if {$best == $stages_max} {
  error "no chain of up to $stages_max $buffer matches the gated branch's [format %.3f $gate_slow] ns"
}

set limit_max [expr {[dict get $constants gate_max] * $period}]
set limit_min [expr {[dict get $constants gate_min] * $period}]
set failed 0
foreach corner {slow fast} {
  # The gate at its latest against the chain at its earliest, and the other way round
  set late [expr {[clock_delay o_clk $corner max] - [clock_delay "o_chain\[$best\]" $corner min]}]
  set early [expr {[clock_delay o_clk $corner min] - [clock_delay "o_chain\[$best\]" $corner max]}]
  puts [format "gate: %s corner, gate and buffer %.3f ns, %d x %s %.3f ns, gated pin %.3f to %.3f ns from the ungated ones" \
    $corner [clock_delay o_clk $corner max] $best $buffer [clock_delay "o_chain\[$best\]" $corner max] $early $late]
  if {$late > $limit_max || $early < $limit_min} {
    set failed 1
  }
}
puts [format "gate: budget %.3f to %.3f ns at %.3f pF" $limit_min $limit_max $load]
if {$failed} {
  error "gated clock branch against its balancing chain outside its budget"
}
