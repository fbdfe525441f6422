# Macro pin alignment

# Move every macro left by under one track pitch, so that the tracks of the
# layer above its pin layer fall midway between the pin columns. The router
# otherwise drops a via on a track just inside a 24 nm edge pin, and its landing
# reaches the ends of the macro's own M4 power straps.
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

    # Measure the pin centre against the vertical tracks
    set tracks [$grid getGridX]
    set origin [lindex $tracks 0]
    set pitch [expr { [lindex $tracks 1] - $origin }]
    set centre [expr { ([$pin_box xMin] + [$pin_box xMax]) / 2 }]
    set phase [expr { ($centre - $origin) % $pitch }]
    set shift [expr { ($phase - $pitch / 2 + $pitch) % $pitch }]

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
