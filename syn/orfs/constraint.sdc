set clk_period 15.625
set clk_port [get_ports i_clk]
create_clock -name clk -period $clk_period $clk_port

# PORT DELAYS
source [file join [file dirname $::env(STN_BUDGETS)] port_budgets.tcl]

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# MACRO HOLD MARGIN
# Routed hold slack at the SRAM macro inputs of stn_siso and stn_csr came out
# up to 0.46 ns below the estimate that the hold repair after clock-tree
# synthesis had met, and the macros need up to 0.85 ns of hold at the slow
# corner. A hold uncertainty at the macro clock pins makes the repair aim past
# that gap on the macro inputs alone, where a margin on the whole unit buried
# stn_csr in delay cells. corners.tcl takes it out again before sign-off.
if {[info exists ::env(STN_MACRO_HOLD_UNCERTAINTY)]} {
  set macro_clock_pins {}
  foreach macro [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"] {
    foreach pin [get_pins -of_objects $macro] {
      if {[regexp {^[AB]_CLK$} [get_property $pin lib_pin_name]]} {
        lappend macro_clock_pins $pin
      }
    }
  }
  if {[llength $macro_clock_pins] == 0} {
    error "STN_MACRO_HOLD_UNCERTAINTY is set, but the design has no SRAM macro clock pin"
  }
  set_clock_uncertainty -hold $::env(STN_MACRO_HOLD_UNCERTAINTY) $macro_clock_pins
}
