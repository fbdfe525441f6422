# Macro pin alignment

# Move every macro left by under one track pitch, so that the nearest track of
# the layer above its pin layer runs a third of a pitch outside the centre of
# the edge pins (16 nm on M5). A track inside a 24 nm pin, or just inside its
# inner edge, lets the router drop a via whose landing reaches the ends of the
# macro's own M4 power straps. The next track inward then lies within 4 nm of
# those ends, where no via fits.
proc snap_macro_pins { } {
  set block [ord::get_db_block]

  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { ![$master isBlock] } {
      continue
    }

    # Find the first signal pin and the routing layer above it
    set pin_box ""
    set pin_layer ""
    foreach iterm [$inst getITerms] {
      if { [[$iterm getMTerm] getSigType] ne "SIGNAL" } {
        continue
      }
      foreach mpin [[$iterm getMTerm] getMPins] {
        foreach shape [$mpin getGeometry] {
          set pin_layer [$shape getTechLayer]
          break
        }
        break
      }
      set pin_box [$iterm getBBox]
      break
    }
    if { $pin_box eq "" || $pin_layer eq "" } {
      continue
    }
    set via_layer [$pin_layer getUpperLayer]
    if { $via_layer eq "NULL" } {
      continue
    }
    set upper_layer [$via_layer getUpperLayer]
    if { $upper_layer eq "NULL" || [$upper_layer getDirection] ne "VERTICAL" } {
      continue
    }
    set grid [$block findTrackGrid $upper_layer]
    if { $grid eq "NULL" } {
      continue
    }

    # Place a track a third of a pitch outside the pin centre
    set tracks [$grid getGridX]
    set origin [lindex $tracks 0]
    set pitch [expr { [lindex $tracks 1] - $origin }]
    set centre [expr { ([$pin_box xMin] + [$pin_box xMax]) / 2 }]
    set macro_box [$inst getBBox]
    if { 2 * $centre < [$macro_box xMin] + [$macro_box xMax] } {
      set target [expr { $centre - $pitch / 3 }]
    } else {
      set target [expr { $centre + $pitch / 3 }]
    }
    set shift [expr { ($target - $origin) % $pitch }]

    # Step the macro left by the shift, keeping its status
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr { $x - $shift }] $y
    $inst setPlacementStatus $status
    puts "macro_snap: [$inst getName] [$inst getOrient] x [expr { $x / 1000.0 }] moved [expr { -$shift }] dbu on [$upper_layer getName] pitch $pitch"
  }
}

snap_macro_pins
