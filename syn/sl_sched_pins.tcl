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
set row_command_ports {m_row_cmd[0] m_row_cmd[1] m_row_cmd[2] m_row_cmd[3] m_row_valid}
set window_um 30.0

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

# Edge and position of each row command pin
array set edge_positions {left {} right {} bottom {} top {}}
foreach name $row_command_ports {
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
  if {$nearest in {left right}} {
    lappend edge_positions($nearest) $y
  } else {
    lappend edge_positions($nearest) $x
  }
}

# The payload goes to the edge that holds most of the command
set edge left
foreach side {left right bottom top} {
  if {[llength $edge_positions($side)] > [llength $edge_positions($edge)]} {
    set edge $side
  }
}
set positions $edge_positions($edge)
if {[llength $positions] != [llength $row_command_ports]} {
  puts "row command pins split over edges ([array get edge_positions]),\
    the payload follows the [llength $positions] on the $edge edge"
}

# Window over the command's span, at least window_um wide around its
# centroid. Region bounds are die coordinates, so they are clamped to the
# die's own extent along the edge, not to zero.
if {$edge in {left right}} {
  set edge_low [expr {[$die yMin] / double($micron)}]
  set edge_high [expr {[$die yMax] / double($micron)}]
} else {
  set edge_low [expr {[$die xMin] / double($micron)}]
  set edge_high [expr {[$die xMax] / double($micron)}]
}
set sorted [lsort -integer $positions]
set span_low [expr {[lindex $sorted 0] / double($micron)}]
set span_high [expr {[lindex $sorted end] / double($micron)}]
set centroid [expr {[tcl::mathop::+ {*}$positions] / double([llength $positions]) / $micron}]
set low [expr {min($span_low, $centroid - $window_um / 2)}]
set high [expr {max($span_high, $centroid + $window_um / 2)}]

# Slide a window cut by a corner back along the edge
if {$low < $edge_low} {
  set high [expr {min($edge_high, $high + ($edge_low - $low))}]
  set low $edge_low
}
if {$high > $edge_high} {
  set low [expr {max($edge_low, $low - ($high - $edge_high))}]
  set high $edge_high
}
set low [format %.3f [expr {ceil($low * 1000) / 1000}]]
set high [format %.3f [expr {floor($high * 1000) / 1000}]]
puts "row command on the $edge edge at $span_low-$span_high um,\
  payload held to $low-$high um"
set_io_pin_constraint -pin_names $payload_ports -region $edge:$low-$high
