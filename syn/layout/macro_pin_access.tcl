# Macro pin access from outside the pin edge

# Snap the pin edges onto the access tracks first
source [file join [file dirname [info script]] macro_snap.tcl]

# The register files have their supply straps 24 nm behind the 24 nm pins.
# Where the channel is busy the router lands the via up from a pin at the
# pin's centre, off the tracks, and its lower metal then comes 13 nm from the
# strap. A strip of the layer above, from the pin edge into the macro, keeps
# these vias out, so every pin is led out on its own layer to a track beside
# the macro.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set strip [expr {round(0.072 * $dbu)}]
set blocked 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]

  # Find the edges that hold signal pins, and the layer of the pins
  set edges {}
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    set pin_box [$iterm getBBox]
    if {[$pin_box xMin] == $left && "left" ni $edges} {
      lappend edges left
    } elseif {[$pin_box xMax] == $right && "right" ni $edges} {
      lappend edges right
    }
    if {$pin_layer eq ""} {
      set mpin [lindex [[$iterm getMTerm] getMPins] 0]
      set pin_layer [[lindex [$mpin getGeometry] 0] getTechLayer]
    }
  }
  if {$pin_layer eq "" || [$pin_layer getDirection] ne "HORIZONTAL"} {
    continue
  }
  set access_layer [[$pin_layer getUpperLayer] getUpperLayer]

  # Block the access layer over the pins of each such edge
  foreach edge $edges {
    if {$edge eq "left"} {
      set x0 $left
      set x1 [expr {$left + $strip}]
    } else {
      set x0 [expr {$right - $strip}]
      set x1 $right
    }
    odb::dbObstruction_create $block $access_layer $x0 [$box yMin] $x1 [$box yMax]
    incr blocked
  }
}
puts "macro pin access: $blocked pin edges blocked on the layer above the pins"
