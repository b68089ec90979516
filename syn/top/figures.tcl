# Figures of the finished top by corner, then the worst path into each block

source [file join [file dirname [info script]] .. pnr_figures.tcl]

set block [ord::get_db_block]
set die [$block getDieArea]
set figures [open $::env(REPORTS_DIR)/6_figures.rpt a]
set dbu [$block getDbUnitsPerMicron]
puts $figures "die_um2 [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]"

# Blocks with no power or ground strap of the top inside their outline
set straps {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} { continue }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      lappend straps [list [$net getName] [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }
}
set unpowered 0
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} { continue }
  set outline [$instance getBBox]
  set reached {}
  foreach strap $straps {
    lassign $strap name x0 y0 x1 y1
    if {$x0 < [$outline xMax] && $x1 > [$outline xMin] && $y0 < [$outline yMax] && $y1 > [$outline yMin]} {
      dict set reached $name 1
    }
  }
  if {[dict size $reached] < 2} { incr unpowered }
}
puts $figures "unpowered_blocks $unpowered"
close $figures

# Worst setup path at WC and hold path at BC ending at each block's inputs,
# with the instance that launches it
proc worst_into {pins delay corner} {
  set ends [find_timing_paths -to $pins -path_delay $delay -corner $corner \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} { return [list none - -] }
  set path_end [lindex $ends 0]
  set start [get_property $path_end startpoint]
  set from [get_full_name $start]
  if {[get_property $start is_port]} {
    set from port
  } else {
    set from [get_full_name [get_property $start instance]]
  }
  return [list [format %.1f [get_property $path_end slack]] $from \
    [get_full_name [get_property $path_end endpoint]]]
}

set report [open $::env(REPORTS_DIR)/6_units.rpt w]
puts $report [format "%-18s %9s %-18s %9s %-18s" Block Setup_WC From Hold_BC From]
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} { continue }
  set name [string map {\\ {}} [$instance getName]]
  set inputs {}
  foreach pin [get_pins -of_objects [get_cells $name]] {
    if {[get_property $pin direction] eq "input" && [get_name $pin] ne "clk"} {
      lappend inputs $pin
    }
  }
  lassign [worst_into $inputs max WC] setup setup_from
  lassign [worst_into $inputs min BC] hold hold_from
  puts $report [format "%-18s %9s %-18s %9s %-18s" $name $setup $setup_from $hold $hold_from]
}
close $report

check_setup -verbose -unconstrained_endpoints > $::env(REPORTS_DIR)/6_unconstrained.rpt

# Every signal pin of every block with what its net reaches at the top: other
# blocks, top cells or top ports, for the timing-model pins without arcs
set pins [open $::env(REPORTS_DIR)/6_block_pins.rpt w]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {![$master isBlock]} { continue }
  foreach iterm [$instance getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} { continue }
    set net [$iterm getNet]
    set blocks 0
    set cells 0
    set ports 0
    if {$net ne "NULL"} {
      foreach other [$net getITerms] {
        if {$other eq $iterm} { continue }
        if {[[[$other getInst] getMaster] isBlock]} { incr blocks } else { incr cells }
      }
      set ports [llength [$net getBTerms]]
    }
    puts $pins "[string map {\\ {}} [$instance getName]] [$master getName] [$mterm getName] [$mterm getIoType] $blocks $cells $ports"
  }
}
close $pins
