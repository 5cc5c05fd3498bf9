# Macro pin edges on the access tracks

# The RAM macros have their signal pins on the horizontal layer along one
# vertical edge, 24 nm wide, and wide supply straps start 24 nm behind them.
# The placer aligns the pins with their own tracks but leaves the edge at any
# offset from the tracks of the layer above. Where such a track falls inside
# the pins, the router lands vias there whose lower metal reaches the straps,
# so each macro is moved by at most half a pitch until the pin edge lies on a
# track. The via landings then stay within the pins.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set moved 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]

  # Count the signal pins on each vertical edge and find their layer
  set left_pins 0
  set right_pins 0
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    set pin_box [$iterm getBBox]
    if {[$pin_box xMin] == $left} {
      incr left_pins
    } elseif {[$pin_box xMax] == $right} {
      incr right_pins
    } else {
      continue
    }
    if {$pin_layer eq ""} {
      set mpin [lindex [[$iterm getMTerm] getMPins] 0]
      set pin_layer [[lindex [$mpin getGeometry] 0] getTechLayer]
    }
  }
  if {$left_pins + $right_pins == 0} {
    puts "macro snap: [$inst getName] has no pins on a vertical edge, left in place"
    continue
  }
  if {[$pin_layer getDirection] ne "HORIZONTAL"} {
    puts "macro snap: [$inst getName] has its edge pins on [$pin_layer getName], left in place"
    continue
  }

  # Find the tracks of the routing layer above the pins
  set access_layer [[$pin_layer getUpperLayer] getUpperLayer]
  set grid [$block findTrackGrid $access_layer]
  if {$grid eq "NULL"} {
    error "macro snap: no tracks on [$access_layer getName]"
  }
  set tracks [$grid getGridX]
  set first [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $first}]

  # Move the pin edge to the nearest track
  set edge [expr {$left_pins >= $right_pins ? $left : $right}]
  set offset [expr {($edge - $first) % $pitch}]
  set shift [expr {$offset <= $pitch / 2 ? -$offset : $pitch - $offset}]
  if {$shift != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    incr moved
  }
  puts [format "macro snap: %s %s edge moved by %.3f um onto a %s track" \
    [$inst getName] [expr {$edge == $left ? "left" : "right"}] \
    [expr {double($shift) / $dbu}] [$access_layer getName]]
}
puts "macro snap: $moved macros moved"
