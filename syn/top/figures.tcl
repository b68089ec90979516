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

# Signal nets with two or more pins, and those of them with wires
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr signal_nets
  if {[$net getWire] ne "NULL"} { incr routed_nets }
}
puts $figures "signal_nets $signal_nets"
puts $figures "routed_nets $routed_nets"
close $figures

# Worst setup and hold paths at both corners ending at each block's inputs,
# with the instance that launches them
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

set checks {Setup_WC max WC Setup_BC max BC Hold_WC min WC Hold_BC min BC}
set report [open $::env(REPORTS_DIR)/6_units.rpt w]
set line [format %-18s Block]
foreach {check delay corner} $checks {
  append line [format " %9s %-18s" $check From]
}
puts $report $line
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} { continue }
  set name [string map {\\ {}} [$instance getName]]
  set inputs {}
  foreach pin [get_pins -of_objects [get_cells $name]] {
    if {[get_property $pin direction] eq "input" && [get_name $pin] ne "clk"} {
      lappend inputs $pin
    }
  }
  set line [format %-18s $name]
  foreach {check delay corner} $checks {
    lassign [worst_into $inputs $delay $corner] slack from
    append line [format " %9s %-18s" $slack $from]
  }
  puts $report $line
}
close $report

# Worst paths between units: launched at one block's clock pin and captured at
# another block's input, named by the pin where the path leaves the first block
proc block_pins {} {
  set clocks {}
  set inputs {}
  foreach instance [[ord::get_db_block] getInsts] {
    if {![[$instance getMaster] isBlock]} { continue }
    set name [string map {\\ {}} [$instance getName]]
    foreach pin [get_pins -of_objects [get_cells $name]] {
      if {[get_property $pin direction] ne "input"} { continue }
      if {[get_name $pin] eq "clk"} {
        lappend clocks $pin
      } else {
        lappend inputs $pin
      }
    }
  }
  return [list $clocks $inputs]
}

proc worst_between {clocks inputs delay corner} {
  set ends [find_timing_paths -from $clocks -to $inputs -path_delay $delay -corner $corner \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} { return {} }
  set path_end [lindex $ends 0]
  set start [get_full_name [get_property $path_end startpoint]]
  set leaves $start
  set cells 0
  set launch [get_full_name [get_property [get_property $path_end startpoint] instance]]
  foreach pin [[$path_end path] pins] {
    set instance [get_full_name [get_property $pin instance]]
    if {$instance eq $launch && [get_property $pin direction] eq "output"} {
      set leaves [get_full_name $pin]
    }
  }
  set end [get_full_name [get_property $path_end endpoint]]
  report_checks -from $clocks -to $end -path_delay $delay -corner $corner \
    -fields {capacitance slew fanout} -digits 1 >> $::env(REPORTS_DIR)/6_between_paths.rpt
  return [list [format %.1f [get_property $path_end slack]] \
    [string map {\\ {}} $leaves] [string map {\\ {}} $end]]
}

file delete $::env(REPORTS_DIR)/6_between_paths.rpt
lassign [block_pins] clocks inputs
set between [open $::env(REPORTS_DIR)/6_between.rpt w]
foreach {check delay corner} {setup_WC max WC setup_BC max BC hold_WC min WC hold_BC min BC} {
  set worst [worst_between $clocks $inputs $delay $corner]
  if {[llength $worst] == 3} {
    puts $between "$check [join $worst { }]"
  }
}
close $between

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
