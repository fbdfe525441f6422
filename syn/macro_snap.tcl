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

# Block the layer above the pin layer over the two tracks that reach the edge pins
# by a via, so that the router enters every pin on its own M4 track from outside the
# macro. The pins lie on the M4 tracks at a pitch of three tracks, but on M5 they all
# share the one outer track, where the via landings of neighbouring pins end within
# end-of-line spacing of each other.
proc block_pin_vias { } {
  set block [ord::get_db_block]

  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }

    # Find the column of signal pins and their layer
    set pin_layer ""
    foreach iterm [$inst getITerms] {
      if { [[$iterm getMTerm] getSigType] ne "SIGNAL" } {
        continue
      }
      set box [$iterm getBBox]
      if { $pin_layer eq "" } {
        set mpin [lindex [[$iterm getMTerm] getMPins] 0]
        set pin_layer [[lindex [$mpin getGeometry] 0] getTechLayer]
        set pins_left [$box xMin]
        set pins_right [$box xMax]
        set pin_y [expr { ([$box yMin] + [$box yMax]) / 2 }]
      } else {
        set pins_left [expr { min($pins_left, [$box xMin]) }]
        set pins_right [expr { max($pins_right, [$box xMax]) }]
      }
    }
    if { $pin_layer eq "" } {
      continue
    }

    # Leave the vias open where the pins are off their own layer's tracks, because
    # a wire from outside could then not reach them on a track
    set rows [[$block findTrackGrid $pin_layer] getGridY]
    set row_pitch [expr { [lindex $rows 1] - [lindex $rows 0] }]
    if { ($pin_y - [lindex $rows 0]) % $row_pitch != 0 } {
      puts "macro_snap: warning: [$inst getName] has its pins off the [$pin_layer getName] tracks, vias left open"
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
    set tracks [[$block findTrackGrid $upper_layer] getGridX]
    set pitch [expr { [lindex $tracks 1] - [lindex $tracks 0] }]
    set half_width [expr { [$upper_layer getWidth] / 2 }]

    # Cover the outer track and the next one inward
    set centre [expr { ($pins_left + $pins_right) / 2 }]
    set macro_box [$inst getBBox]
    if { 2 * $centre < [$macro_box xMin] + [$macro_box xMax] } {
      set outer [expr { $centre - $pitch / 3 }]
      set left [expr { $outer - $half_width }]
      set right [expr { $outer + $pitch + $half_width }]
    } else {
      set outer [expr { $centre + $pitch / 3 }]
      set left [expr { $outer - $pitch - $half_width }]
      set right [expr { $outer + $half_width }]
    }
    odb::dbObstruction_create $block $upper_layer $left [$macro_box yMin] $right [$macro_box yMax]
    puts "macro_snap: [$inst getName] [$upper_layer getName] blocked from [expr { $left / 1000.0 }] to [expr { $right / 1000.0 }]"
  }
}

snap_macro_pins
block_pin_vias
