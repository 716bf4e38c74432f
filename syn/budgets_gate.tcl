# Insertion delay of the top-level clock gate against the budget table
set out $::env(BUDGET_OUT)
set period 15.625
set lib_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib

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

set probe [open $out/gate_probe.v w]
puts $probe "module stn_gate_probe (input i_clk, input i_en, output o_clk);"
puts $probe "  sg13g2_lgcp_1 u_gate (.CLK(i_clk), .GATE(i_en), .GCLK(o_clk));"
puts $probe "endmodule"
close $probe

define_corners slow fast
read_liberty -corner slow $lib_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $lib_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
read_verilog $out/gate_probe.v
link_design stn_gate_probe

# The clock enters as data, so the gate's clock arc is timed as a path
create_clock -name probe -period $period
set_input_delay 0 -clock probe [get_ports {i_clk i_en}]
set_input_transition $clock_slew [get_ports i_clk]
set_output_delay 0 -clock probe [get_ports o_clk]
set_load $load [get_ports o_clk]

proc gate_delay {corner min_max} {
  set paths [find_timing_paths -from [get_ports i_clk] -to [get_ports o_clk] -path_delay $min_max -corner $corner]
  if {[llength $paths] == 0} {
    error "no path through the clock gate at the $corner corner"
  }
  return [sta::time_sta_ui [[lindex $paths 0] data_arrival_time]]
}

set slow [gate_delay slow max]
set fast [gate_delay fast min]
set limit_max [expr {[dict get $constants gate_max] * $period}]
set limit_min [expr {[dict get $constants gate_min] * $period}]
puts [format "gate: insertion %.3f ns slow, %.3f ns fast, %.3f pF load; budget %.3f to %.3f ns" \
  $slow $fast $load $limit_min $limit_max]
if {$slow > $limit_max || $fast < $limit_min} {
  error "clock gate insertion delay outside its budget"
}
