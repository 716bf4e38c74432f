# Port delays of the current design from the budget table. Each port takes
# the last row of the table that matches the design and the port. The budgets
# are given after the clock edge at the ungated unit clock pins, and a unit
# behind a top-level clock gate sees its edge up to gate_max later, so its
# port delays are shifted to its own clock pin. The constraint file and the
# sign-off after routing both source this file, so a layout is signed off
# against the table as it is now.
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
set clk_period [get_property [get_clocks clk] period]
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

# The hold repairs may be asked for more hold on the paths from registers to
# outputs than the table asks, because their estimated parasitics put the
# clock of the registers later than routing does. Paths from inputs to
# outputs have no clock and keep the table's hold. The corner report takes
# the exception out again.
if {[info exists ::env(STN_OUTPUT_HOLD_MARGIN)] && [llength [all_outputs]] > 0} {
  set_min_delay -from [all_registers] -to [all_outputs] $::env(STN_OUTPUT_HOLD_MARGIN)
}
