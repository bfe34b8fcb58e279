# ----------------------------------------------------------------------------
# report.tcl : area, macro, routing and timing checks of a build
# ----------------------------------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

set max_cell_area_mm2 0.05
set max_macro_bits    72000
if { [info exists ::env(HFS_PIECE)] && $::env(HFS_PIECE) eq "demod" } {
  set max_cell_area_mm2 0.01
  set max_macro_bits    49152
}
set max_layout_cells  40000
set min_slack_ps      0.0
set synth_margin_ps   300.0
set path_count        10

set stage synth
if { [info exists ::env(HFS_STAGE)] } {
  set stage $::env(HFS_STAGE)
}

set failures 0

set build "$::env(DESIGN_NAME)"
if { [info exists ::env(VERILOG_TOP_PARAMS)] && $::env(VERILOG_TOP_PARAMS) ne "" } {
  append build " [join $::env(VERILOG_TOP_PARAMS) =]"
}

proc give_up { message } {
  puts "ERROR: $message"
  exit 1
}

proc judge { name passed value limit } {
  global failures
  if { $passed } {
    puts [format "PASS  %-34s %s (target %s)" $name $value $limit]
  } else {
    puts [format "FAIL  %-34s %s (target %s)" $name $value $limit]
    incr failures
  }
}

proc read_report { name } {
  set path $::env(REPORTS_DIR)/$name
  if { ![file exists $path] } {
    give_up "report $path is missing"
  }
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

# ----------------------------------------------------------------------------
# Synthesis statistics
# ----------------------------------------------------------------------------
# Every line of the top module's section must be recognised, so a change of
# the report format stops the run instead of dropping cells from the sums.
# Yosys prints large areas with three digits (4.93E+03), so the standard-cell
# area is the exact chip area less the macro lines.

proc parse_synth_stat { } {
  set number {[-+]?[0-9.]+(?:[eE][-+]?[0-9]+)?}
  set lines [split [read_report synth_stat.txt] "\n"]
  set top $::env(DESIGN_NAME)
  set in_top 0
  set seen_top 0
  set chip_area ""
  set total_cells ""
  set listed_area 0.0
  set cell_count 0
  set macro_count 0
  set macro_bits 0
  set macro_area 0.0

  foreach line $lines {
    set text [string trim $line]
    if { [regexp {^=== (\S+) ===$} $text -> module] } {
      set in_top [expr { $module eq $top }]
      set seen_top [expr { $seen_top || $in_top }]
      continue
    }
    if { !$in_top || $text eq "" } {
      continue
    }

    if { [regexp {^\+-+} $text] || [regexp {^\|} $text] } {
      continue
    } elseif { [regexp "^\\d+\\s+($number|-)\\s+(public )?(wires|wire bits|ports|port bits|memories|memory bits|processes)\$" $text] } {
      continue
    } elseif { [regexp "^(\\d+)\\s+($number)\\s+cells\$" $text -> count area] } {
      set total_cells $count
    } elseif { [regexp "^(\\d+)\\s+($number)\\s+(fake(?:ram|regfile)\\w*_(\\d+)x(\\d+))\$" $text -> count area name rows width] } {
      incr macro_count $count
      incr macro_bits [expr { $count * $rows * $width }]
      set macro_area [expr { $macro_area + $area }]
      set listed_area [expr { $listed_area + $area }]
    } elseif { [regexp "^(\\d+)\\s+($number)\\s+(\\w+_ASAP7_75t_\[RLS\]L?)\$" $text -> count area name] } {
      incr cell_count $count
      set listed_area [expr { $listed_area + $area }]
    } elseif { [regexp "^Chip area for module '\\\\?(\\S+)': ($number)\$" $text -> module area] } {
      set chip_area $area
    } elseif { [regexp {^of which used for sequential elements: } $text] } {
      continue
    } else {
      give_up "synth_stat.txt: unparsed line '$text'"
    }
  }

  if { !$seen_top } {
    give_up "synth_stat.txt has no section for $top"
  }
  if { $total_cells eq "" || $chip_area eq "" } {
    give_up "synth_stat.txt lacks the cell total or the chip area of $top"
  }
  if { $cell_count + $macro_count != $total_cells } {
    give_up "synth_stat.txt: cell lines add up to [expr { $cell_count + $macro_count }], not $total_cells"
  }
  if { abs($listed_area - $chip_area) > 0.01 * $chip_area } {
    give_up "synth_stat.txt: cell areas add up to $listed_area, not $chip_area"
  }

  set cell_area [expr { $chip_area - $macro_area }]
  return [list $cell_count $cell_area $macro_count $macro_bits]
}

# ----------------------------------------------------------------------------
# Path listing
# ----------------------------------------------------------------------------
# Logic depth counts the cells between launch and capture, buffers included.
# Path ends are turned into text at once, because the next path search frees
# them.

proc pin_cell { pin } {
  if { [$pin is_top_level_port] } {
    return ""
  }
  return [get_full_name [$pin instance]]
}

proc describe_path { path_end } {
  set path [$path_end path]
  set start_pin [[$path start_path] pin]
  set launch [pin_cell $start_pin]

  set cells {}
  foreach pin [$path pins] {
    if { [sta::is_clock $pin] } {
      continue
    }
    set cell [pin_cell $pin]
    if { $cell ne "" && $cell ne $launch && [$pin is_driver] } {
      lappend cells $cell
    }
  }

  set start [expr { $launch eq "" ? [get_full_name $start_pin] : $launch }]
  set slack [sta::time_sta_ui [$path_end slack]]
  return [list $slack [llength [lsort -unique $cells]] $start [get_full_name [$path_end pin]]]
}

proc find_paths { args } {
  set rows {}
  foreach path_end [find_timing_paths {*}$args -sort_by_slack] {
    lappend rows [describe_path $path_end]
  }
  return $rows
}

proc list_paths { rows } {
  puts [format "  %9s %5s  %s" "slack ps" "depth" "start -> end"]
  foreach row $rows {
    lassign $row slack depth start end
    puts [format "  %9.1f %5d  %s" $slack $depth $start]
    puts [format "  %9s %5s  -> %s" "" "" $end]
  }
}

proc worst_slack { corner min_max } {
  set rows [find_paths -path_delay $min_max -corner $corner \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $rows] == 0 } {
    give_up "no constrained $min_max path at corner $corner"
  }
  return [lindex $rows 0 0]
}

# ----------------------------------------------------------------------------
# Synthesis and floorplan
# ----------------------------------------------------------------------------

proc report_synth { } {
  global build max_cell_area_mm2 max_macro_bits min_slack_ps synth_margin_ps path_count

  lassign [parse_synth_stat] cell_count cell_area macro_count macro_bits
  set cell_area_mm2 [expr { $cell_area * 1e-6 }]

  load_design 2_1_floorplan.odb 2_1_floorplan.sdc

  # Every reset is synchronous, so every endpoint is a data pin and rst_n is
  # timed like any other input. Its worst path is listed on its own.
  set reset [get_ports -quiet rst_n]
  if { [llength $reset] != 1 } {
    give_up "port rst_n not found"
  }
  set reset_rows [find_paths -path_delay max -corner WC -from $reset \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $reset_rows] == 0 } {
    give_up "no constrained path from rst_n at corner WC"
  }

  set path_rows [find_paths -path_delay max -corner WC \
    -group_path_count $path_count -endpoint_path_count 1]
  if { [llength $path_rows] == 0 } {
    give_up "no constrained data path at corner WC"
  }
  set setup_slack [lindex $path_rows 0 0]

  puts ""
  puts "$build, synthesis and floorplan"
  puts [format "  standard cells       %8d" $cell_count]
  puts [format "  standard-cell area   %8.4f mm2" $cell_area_mm2]
  puts [format "  macros               %8d" $macro_count]
  puts [format "  macro bits           %8d" $macro_bits]
  puts [format "  setup slack WC       %8.1f ps" $setup_slack]
  puts ""
  puts "Worst setup paths at corner WC"
  list_paths $path_rows
  puts ""
  puts "Worst setup path from rst_n at corner WC"
  list_paths $reset_rows
  puts ""

  judge "standard-cell area" [expr { $cell_area_mm2 <= $max_cell_area_mm2 }] \
    [format "%.4f mm2" $cell_area_mm2] "<= $max_cell_area_mm2 mm2"
  judge "macro storage" [expr { $macro_bits <= $max_macro_bits }] \
    "$macro_bits bits" "<= $max_macro_bits bits"
  judge "setup slack at 333 MHz, WC" [expr { $setup_slack >= $min_slack_ps }] \
    [format "%.1f ps" $setup_slack] ">= $min_slack_ps ps"

  # A tenth of the period is left for placement and routing
  judge "setup margin before placement, WC" [expr { $setup_slack >= $synth_margin_ps }] \
    [format "%.1f ps" $setup_slack] ">= $synth_margin_ps ps"
}

# ----------------------------------------------------------------------------
# Layout size
# ----------------------------------------------------------------------------
# A netlist past 40,000 cells is not laid out whole, so the layout run stops
# after synthesis when the reduced build is still past that count.

proc report_size { } {
  global build max_layout_cells

  lassign [parse_synth_stat] cell_count cell_area macro_count macro_bits

  puts ""
  puts "$build, netlist for layout"
  puts [format "  standard cells       %8d" $cell_count]
  puts [format "  macros               %8d" $macro_count]
  puts ""

  judge "layout size" [expr { $cell_count <= $max_layout_cells }] \
    "$cell_count cells" "<= $max_layout_cells cells"
}

# ----------------------------------------------------------------------------
# Routed layout
# ----------------------------------------------------------------------------
# Fill, tap and other physical-only cells are left out of the cell count and
# the area, which are those of the logic, clock tree and buffers.

proc count_cells { } {
  set block [ord::get_db_block]
  set units [expr { double([$block getDbUnitsPerMicron]) }]
  set cells 0
  set macros 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    switch -glob -- [$master getType] {
      CORE_SPACER - CORE_WELLTAP - CORE_ANTENNACELL - ENDCAP* {
        continue
      }
      BLOCK* {
        incr macros
      }
      CORE* {
        incr cells
        set area [expr { $area + [$master getWidth] * [$master getHeight] / ($units * $units) }]
      }
      default {
        give_up "instance [$inst getName] has master type [$master getType]"
      }
    }
  }
  return [list $cells $macros $area]
}

proc count_nets { } {
  set routed 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set terminals [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $terminals < 2 } {
      continue
    }
    if { [$net getWire] eq "NULL" } {
      if { $unrouted < 10 } {
        puts "  unrouted net [$net getName]"
      }
      incr unrouted
    } else {
      incr routed
    }
  }
  return [list $routed $unrouted]
}

# The router writes one group of lines per violation, or nothing when the
# layout is clean. Any other line stops the run.
proc count_drc_violations { } {
  set count 0
  foreach line [split [read_report 5_route_drc.rpt] "\n"] {
    set text [string trim $line]
    if { [regexp {^violation type:} $text] } {
      incr count
    } elseif { $text eq "" || [regexp {^(srcs|comment):} $text] \
        || [regexp {^bbox = \(.*\) on Layer \S+$} $text] } {
      continue
    } else {
      give_up "5_route_drc.rpt: unparsed line '$text'"
    }
  }
  return $count
}

proc report_pnr { } {
  global build min_slack_ps path_count

  # The routed piece is timed against the SDC of the tree, not the copy that
  # the flow carried through its steps, so a changed port budget is judged
  # on a stored layout too.
  source_env_var_if_exists PLATFORM_TCL
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  read_db $::env(RESULTS_DIR)/6_final.odb
  read_sdc $::env(SDC_FILE)
  if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
    source $::env(PLATFORM_DIR)/derate.tcl
  }
  source $::env(PLATFORM_DIR)/setRC.tcl

  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    give_up "extracted parasitics $spef are missing"
  }
  foreach corner $::env(CORNERS) {
    read_spef -corner $corner $spef
  }
  set_propagated_clock [all_clocks]

  lassign [count_cells] cells macros area
  lassign [count_nets] routed unrouted
  set violations [count_drc_violations]

  puts ""
  puts "$build, routed layout"
  puts [format "  standard cells       %8d" $cells]
  puts [format "  macros               %8d" $macros]
  puts [format "  standard-cell area   %8.1f um2" $area]
  puts [format "  routed nets          %8d" $routed]
  puts [format "  unrouted nets        %8d" $unrouted]
  puts [format "  router DRC           %8d" $violations]

  set results {}
  foreach corner $::env(CORNERS) {
    foreach min_max {max min} {
      set slack [worst_slack $corner $min_max]
      puts [format "  %-5s slack %-3s       %8.1f ps" [expr { $min_max eq "max" ? "setup" : "hold" }] \
        $corner $slack]
      lappend results $corner $min_max $slack
    }
  }
  puts ""
  puts "Worst setup paths at corner WC"
  list_paths [find_paths -path_delay max -corner WC \
    -group_path_count $path_count -endpoint_path_count 1]
  puts ""
  puts "Worst hold paths at corner BC"
  list_paths [find_paths -path_delay min -corner BC \
    -group_path_count $path_count -endpoint_path_count 1]
  puts ""

  judge "every net routed" [expr { $unrouted == 0 }] "$unrouted unrouted" "0"
  judge "router DRC" [expr { $violations == 0 }] "$violations violations" "0"
  foreach {corner min_max slack} $results {
    set check [expr { $min_max eq "max" ? "setup" : "hold" }]
    judge "$check slack, $corner" [expr { $slack >= $min_slack_ps }] \
      [format "%.1f ps" $slack] ">= $min_slack_ps ps"
  }
}

# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

switch -- $stage {
  synth { report_synth }
  size { report_size }
  pnr { report_pnr }
  default { give_up "unknown HFS_STAGE '$stage'" }
}

if { $failures > 0 } {
  puts "$failures target(s) missed"
  exit 1
}
puts "all targets met"
