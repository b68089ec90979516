# Scheduler hook before pin placement (PRE_IO_PLACEMENT_TCL)

# The row payload is gated by the row command, whose select comes
# combinationally from rh_agg_row. Left to itself the placer put the payload
# beside its register on the far side of the die from the command, and the
# wire across failed setup. So we place the pins once to see where the row
# command lands, and hold the payload to that stretch of the same edge for the
# flow's own placement that follows.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]

set payload_ports {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[string match {m_row_payload*} $name]} {
    lappend payload_ports $name
  }
}
if {[llength $payload_ports] == 0} {
  error "no m_row_payload ports"
}

place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V) \
  {*}$::env(PLACE_PINS_ARGS)

# Edge and position of the row command
set edges {}
set positions {}
foreach name {m_row_cmd[0] m_row_cmd[1] m_row_cmd[2] m_row_cmd[3] m_row_valid} {
  set bterm [$block findBTerm $name]
  if {$bterm eq "NULL"} {
    error "no port $name"
  }
  set box [$bterm getBBox]
  set x [expr {([$box xMin] + [$box xMax]) / 2}]
  set y [expr {([$box yMin] + [$box yMax]) / 2}]
  set distances [list \
    left [expr {$x - [$die xMin]}] right [expr {[$die xMax] - $x}] \
    bottom [expr {$y - [$die yMin]}] top [expr {[$die yMax] - $y}]]
  set nearest [lindex [lsort -stride 2 -index 1 -integer $distances] 0]
  lappend edges $nearest
  if {$nearest in {left right}} {
    lappend positions $y
  } else {
    lappend positions $x
  }
}
set edge [lindex $edges 0]
if {[llength [lsort -unique $edges]] != 1} {
  puts "row command pins on edges $edges, the payload follows m_row_cmd\[0\]"
}

set center [expr {[lindex $positions 0] / double($micron)}]
if {$edge in {left right}} {
  set length [expr {([$die yMax] - [$die yMin]) / double($micron)}]
} else {
  set length [expr {([$die xMax] - [$die xMin]) / double($micron)}]
}
set low [expr {max(0, round($center - 15))}]
set high [expr {min(floor($length), round($center + 15))}]
set_io_pin_constraint -pin_names $payload_ports -region $edge:$low-$high
