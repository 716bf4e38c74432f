yosys -import

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set period_ps 15625
set memory_max_bits 4096

set stdcell_lib $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set sram_libs [lsort [glob $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/*_slow_1p08V_125C.lib]]

# Same exclusions as the platform, the clock gate is only instantiated by hand
set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

# Unit tops are synthesized as separate modules, in parallel processes
set units {stn_csr stn_dma stn_ratedm stn_enc stn_llrmem stn_qpp stn_esd stn_siso stn_stop stn_sched}

proc unit_modules {} {
  return [lsort [split [string trim [tee -q -s result.string select -list-mod A:keep_hierarchy]] "\n"]]
}

# The layout flow refuses any inferred memory over 4,096 bits, so the same
# limit fails here instead of hours later.
proc check_memories {name} {
  global out memory_max_bits
  memory -nomap
  set report [open $out/memories_$name.txt w]
  set too_large 0
  foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
    if {$path eq ""} {
      continue
    }
    set slash [string first "/" $path]
    set module [string range $path 0 [expr {$slash - 1}]]
    set instance [string range $path [expr {$slash + 1}] end]
    set bits [expr {[rtlil::get_param -uint $module $instance WIDTH] *
                    [rtlil::get_param -uint $module $instance SIZE]}]
    puts $report "$path $bits"
    if {$bits > $memory_max_bits} {
      puts $report "  over $memory_max_bits bits"
      incr too_large
    }
  }
  close $report
  if {$too_large > 0} {
    error "$too_large inferred memories over $memory_max_bits bits, see $out/memories_$name.txt"
  }
}

proc map_to_cells {name} {
  global out stdcell_lib dont_use period_ps
  synth -top $name -noabc
  dfflibmap -liberty $stdcell_lib {*}$dont_use
  opt
  yosys rename -wire -suffix _reg t:sg13g2_df*

  set constraints [open $out/abc_$name.constr w]
  puts $constraints "set_driving_cell sg13g2_buf_4"
  puts $constraints "set_load 6.0"
  close $constraints
  abc -liberty $stdcell_lib {*}$dont_use -constr $out/abc_$name.constr -D $period_ps

  setundef -zero
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
  insbuf -buf sg13g2_buf_1 A X
}

proc write_summary {stat_file summary_file} {
  package require json
  set channel [open $stat_file r]
  set stat [json::json2dict [read $channel]]
  close $channel

  # Module areas include their submodules, which have rows of their own
  set modules [dict get $stat modules]
  set rows {}
  dict for {module values} $modules {
    set area [dict get $values area]
    dict for {type count} [dict get $values num_cells_by_type] {
      if {[dict exists $modules "\\$type"]} {
        set area [expr {$area - $count * [dict get $modules "\\$type" area]}]
      }
    }
    lappend rows [list [string trimleft $module "\\"] [module_counts $values $area]]
  }
  set design [dict get $stat design]
  set total [list total [module_counts $design [dict get $design area]]]

  set summary [open $summary_file w]
  puts $summary [format "%-44s %9s %9s %7s %12s %12s" module cells flops macros "cell um2" "macro um2"]
  foreach row [concat [lsort -index 0 $rows] [list $total]] {
    puts $summary [format "%-44s %9d %9d %7d %12.0f %12.0f" [lindex $row 0] {*}[lindex $row 1]]
  }
  close $summary
}

# Macro areas are taken from the Liberty files
proc module_counts {values area} {
  set cells 0
  set flops 0
  set macros 0
  dict for {type count} [dict get $values num_cells_by_type] {
    if {[string match RM_IHPSG13_* $type]} {
      incr macros $count
    } elseif {[string match sg13g2_* $type]} {
      incr cells $count
      if {[string match sg13g2_df* $type] || [string match sg13g2_sdf* $type]} {
        incr flops $count
      }
    }
  }
  set macro_area [macro_area [dict get $values num_cells_by_type]]
  return [list $cells $flops $macros [expr {$area - $macro_area}] $macro_area]
}

proc macro_area {types} {
  global sram_libs
  set area 0.0
  dict for {type count} $types {
    if {![string match RM_IHPSG13_* $type]} {
      continue
    }
    foreach lib $sram_libs {
      if {[string first "/$type\_" $lib] >= 0} {
        set channel [open $lib r]
        regexp {area\s*:\s*([0-9.eE+-]+)} [read $channel] -> cell_area
        close $channel
        set area [expr {$area + $count * $cell_area}]
      }
    }
  }
  return $area
}

proc wait_job {job} {
  read $job
  if {[catch {close $job} message]} {
    puts "unit synthesis failed: $message"
    return 1
  }
  return 0
}

# BLACK BOXES
# The cells and the SRAM macros come from their Liberty files, so the
# wrappers elaborate against the real macro ports.
read_liberty -lib -overwrite $stdcell_lib
foreach lib $sram_libs {
  read_liberty -lib -overwrite $lib
}

if {[info exists ::env(SYN_UNIT)]} {

  # ONE UNIT
  read_rtlil $out/elab_$top.rtlil
  set unit [lindex [unit_modules] $::env(SYN_UNIT)]
  hierarchy -top $unit

  # A unit inside this one (the encoder's interleaver, an engine's early
  # state decision) has its own run, so it stays a black box here
  set nested [lsearch -all -inline -not -exact [unit_modules] $unit]
  if {[llength $nested] > 0} {
    blackbox {*}$nested
  }
  yosys proc
  flatten
  opt_clean
  check_memories ${top}_unit$::env(SYN_UNIT)
  map_to_cells $unit
  select $unit
  write_rtlil -selected $out/unit$::env(SYN_UNIT)_$top.rtlil

} else {

  # ELABORATION
  read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions {*}$::env(SYN_SOURCES) --top $top
  hierarchy -check -top $top
  foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
    foreach unit $units {
      if {[string match "${unit}\$*" $module]} {
        setattr -mod -set keep_hierarchy 1 $module
      }
    }
  }
  write_rtlil $out/elab_$top.rtlil

  # UNITS
  # SYN_JOBS caps the unit runs at once, so a loaded machine is not overrun
  set jobs {}
  set failed 0
  set count [llength [unit_modules]]
  set jobs_max [expr {[info exists ::env(SYN_JOBS)] ? $::env(SYN_JOBS) : $count}]
  for {set index 0} {$index < $count} {incr index} {
    if {[llength $jobs] >= $jobs_max} {
      incr failed [wait_job [lindex $jobs 0]]
      set jobs [lrange $jobs 1 end]
    }
    set ::env(SYN_UNIT) $index
    lappend jobs [open "|$::env(SYN_YOSYS) -q -l $out/synth_${top}_unit$index.log -c [info script] 2>@1" r]
  }
  unset -nocomplain ::env(SYN_UNIT)

  # TOP LEVEL
  blackbox A:keep_hierarchy
  yosys proc
  flatten
  opt_clean
  check_memories $top
  map_to_cells $top

  foreach job $jobs {
    incr failed [wait_job $job]
  }
  if {$failed > 0} {
    error "$failed unit runs failed, see $out/synth_${top}_unit*.log"
  }
  for {set index 0} {$index < $count} {incr index} {
    read_rtlil $out/unit${index}_$top.rtlil
  }
  hierarchy -check -top $top

  # REPORTS
  tee -o $out/check_$top.txt check -mapped -assert
  set area_libs [list -liberty $stdcell_lib]
  foreach lib $sram_libs {
    lappend area_libs -liberty $lib
  }
  tee -q -o $out/stat_$top.txt stat -top $top {*}$area_libs
  tee -q -o $out/stat_$top.json stat -json -top $top {*}$area_libs
  write_summary $out/stat_$top.json $out/area_$top.txt

  write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
}
