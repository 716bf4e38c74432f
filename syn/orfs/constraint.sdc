set clk_period 15.625
set clk_port [get_ports i_clk]
create_clock -name clk -period $clk_period $clk_port

# PORT DELAYS
# Each port takes the last row of the budget table that matches the design
# and the port. The budgets are given after the clock edge at the ungated
# unit clock pins, and a unit behind a top-level clock gate sees its edge up
# to gate_max later, so its port delays are shifted to its own clock pin.
proc stn_read_budgets {path} {
  set channel [open $path r]
  set rows {}
  set constants {}
  set gated {}
  foreach line [split [read $channel] "\n"] {
    set words [regexp -all -inline {\S+} [lindex [split $line "#"] 0]]
    switch -- [lindex $words 0] {
      const { dict set constants [lindex $words 1] [lindex $words 2] }
      max - min { lappend rows $words }
      gated { lappend gated [lindex $words 1] }
    }
  }
  close $channel
  return [list $constants $rows $gated]
}

# A row may name a bit range, port[low:high]
proc stn_budget {rows kind design port index} {
  set value ""
  foreach row $rows {
    lassign $row row_kind design_glob port_glob fraction
    if {[regexp {^(.+)\[([0-9]+):([0-9]+)\]$} $port_glob -> port_glob low high]} {
      if {$index < $low || $index > $high} {
        continue
      }
    }
    if {$row_kind eq $kind && [string match $design_glob $design] && [string match $port_glob $port]} {
      set value $fraction
    }
  }
  if {$value eq ""} {
    error "no $kind budget for $design $port\[$index\]"
  }
  return $value
}

proc stn_port_bit {port} {
  set name [get_name $port]
  if {[regexp {^(.+)\[([0-9]+)\]$} $name -> bus index]} {
    return [list $bus $index]
  }
  return [list $name 0]
}

lassign [stn_read_budgets $::env(STN_BUDGETS)] budget_constants budget_rows gated_units
set design [current_design]
set hold [dict get $budget_constants hold]
set gate_max 0.0
set gate_min 0.0
if {$design in $gated_units} {
  set gate_max [dict get $budget_constants gate_max]
  set gate_min [dict get $budget_constants gate_min]
}

set inputs [all_inputs -no_clocks]
foreach port $inputs {
  lassign [stn_port_bit $port] name index
  set late [stn_budget $budget_rows max $design $name $index]
  set early [stn_budget $budget_rows min $design $name $index]
  set_input_delay -max [expr {($late - $gate_min) * $clk_period}] -clock clk $port
  set_input_delay -min [expr {($early - $gate_max) * $clk_period}] -clock clk $port
}
foreach port [all_outputs] {
  lassign [stn_port_bit $port] name index
  set late [stn_budget $budget_rows max $design $name $index]
  if {$design eq "stn_top"} {
    set early [stn_budget $budget_rows min $design $name $index]
  } else {
    set early $hold
  }
  set_output_delay -max [expr {(1.0 - $late + $gate_max) * $clk_period}] -clock clk $port
  set_output_delay -min [expr {-($early - $gate_min) * $clk_period}] -clock clk $port
}

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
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
