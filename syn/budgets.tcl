yosys -import

set stubs [lsort [glob syn/stubs/*.v]]

if {[info exists ::env(BUDGET_UNIT)]} {

  # ONE UNIT
  # Flattened and mapped to generic gates, for its paths from inputs to outputs
  read_slang -D SYNTHESIS --ignore-assertions {*}$stubs -f rtl/top/stn_top.f --top $::env(BUDGET_UNIT)
  hierarchy -check -top $::env(BUDGET_UNIT)

} else {

  # TOP LEVEL
  # Every layout unit is a black box, and the rest is mapped to generic gates
  set units {stn_csr stn_dma stn_ratedm stn_enc stn_qpp stn_llrmem stn_siso stn_stop stn_sched}
  read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions {*}$stubs -f rtl/top/stn_top.f --top stn_top
  hierarchy -check -top stn_top

  set boxed 0
  foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
    foreach unit $units {
      if {$module eq $unit || [string match "${unit}\$*" $module]} {
        blackbox $module
        incr boxed
      }
    }
  }
  if {$boxed == 0} {
    error "no layout unit found below stn_top"
  }
}

yosys proc
flatten
opt_clean
memory -nomap
techmap
opt -fast

write_json $::env(BUDGET_JSON)
