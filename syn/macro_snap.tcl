# Macro pin alignment

# Move every macro left by under one track pitch, so that the nearest track of
# the layer above its pin layer runs a third of a pitch outside the centre of
# the edge pins (16 nm on M5). A track inside a 24 nm pin, or just inside its
# inner edge, lets the router drop a via whose landing reaches the ends of the
# macro's own M4 power straps. The next track inward then lies within 4 nm of
# those ends, where no via fits.
#
# Then mirror every macro whose pins face left, and step it by whole upper
# pitches until a track of the layer below the pins runs as close as possible
# outside their outer edge (1 nm on M3). In the layout of fxn_cvs, 14 of the 15
# macros with that gap had 5 or fewer router faults at their pins, and 43 of the
# other 45 had 74 to 130. Pins on the left edge can't get the gap while the M5
# rule holds, since the M3 and M5 tracks repeat together only every 144 nm.
# A macro whose pins now face a neighbour nearer than the one behind it is moved
# to the middle of the gap, because pins 0.28 um from the back of another macro
# kept 188 router faults.

# Give the room beside a macro on one side, to the next macro level with it or
# the core edge
proc side_room { block inst side } {
  set box [$inst getBBox]
  set core [$block getCoreArea]
  if { $side eq "right" } {
    set room [expr { [$core xMax] - [$box xMax] }]
  } else {
    set room [expr { [$box xMin] - [$core xMin] }]
  }
  foreach other [$block getInsts] {
    if { $other eq $inst || ![[$other getMaster] isBlock] } {
      continue
    }
    set other_box [$other getBBox]
    if { [$other_box yMax] <= [$box yMin] || [$other_box yMin] >= [$box yMax] } {
      continue
    }
    if { $side eq "right" && [$other_box xMin] >= [$box xMax] } {
      set room [expr { min($room, [$other_box xMin] - [$box xMax]) }]
    } elseif { $side eq "left" && [$other_box xMax] <= [$box xMin] } {
      set room [expr { min($room, [$box xMin] - [$other_box xMax]) }]
    }
  }
  return $room
}

proc snap_macro_pins { } {
  set block [ord::get_db_block]
  set core [$block getCoreArea]

  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { ![$master isBlock] } {
      continue
    }

    # Find the first signal pin and its layers
    set iterm_pin ""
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
      set iterm_pin $iterm
      break
    }
    if { $iterm_pin eq "" || $pin_layer eq "" } {
      continue
    }
    set upper_via [$pin_layer getUpperLayer]
    set lower_via [$pin_layer getLowerLayer]
    if { $upper_via eq "NULL" || $lower_via eq "NULL" } {
      continue
    }
    set upper_layer [$upper_via getUpperLayer]
    set lower_layer [$lower_via getLowerLayer]
    if { $upper_layer eq "NULL" || [$upper_layer getDirection] ne "VERTICAL" } {
      continue
    }
    if { $lower_layer eq "NULL" || [$lower_layer getDirection] ne "VERTICAL" } {
      continue
    }
    set upper_grid [$block findTrackGrid $upper_layer]
    set lower_grid [$block findTrackGrid $lower_layer]
    if { $upper_grid eq "NULL" || $lower_grid eq "NULL" } {
      continue
    }

    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED

    # Mirror a macro with its pins on the left edge about its vertical axis
    set pin_box [$iterm_pin getBBox]
    set macro_box [$inst getBBox]
    set turned ""
    if { [$pin_box xMin] + [$pin_box xMax] < [$macro_box xMin] + [$macro_box xMax] } {
      set mirror [dict create R0 MY MY R0 MX R180 R180 MX]
      set orient [$inst getOrient]
      if { [dict exists $mirror $orient] } {
        set left [$macro_box xMin]
        set bottom [$macro_box yMin]
        $inst setOrient [dict get $mirror $orient]
        set moved_box [$inst getBBox]
        lassign [$inst getLocation] x y
        $inst setLocation [expr { $x + $left - [$moved_box xMin] }] [expr { $y + $bottom - [$moved_box yMin] }]
        set turned " from $orient"
        set pin_box [$iterm_pin getBBox]
        set macro_box [$inst getBBox]
      }
    }

    # Place an upper track a third of a pitch outside the pin centre
    set tracks [$upper_grid getGridX]
    set origin [lindex $tracks 0]
    set pitch [expr { [lindex $tracks 1] - $origin }]
    set centre [expr { ([$pin_box xMin] + [$pin_box xMax]) / 2 }]
    set right_side [expr { 2 * $centre >= [$macro_box xMin] + [$macro_box xMax] }]
    if { $right_side } {
      set target [expr { $centre + $pitch / 3 }]
      set outer [$pin_box xMax]
    } else {
      set target [expr { $centre - $pitch / 3 }]
      set outer [$pin_box xMin]
    }
    set shift [expr { ($target - $origin) % $pitch }]

    # Step by upper pitches to the smallest gap to a lower track outside the pins
    set lower_tracks [$lower_grid getGridX]
    set lower_origin [lindex $lower_tracks 0]
    set lower_pitch [expr { [lindex $lower_tracks 1] - $lower_origin }]
    set best_shift $shift
    set best_gap $lower_pitch
    set steps [expr { $lower_pitch / [gcd $pitch $lower_pitch] }]
    for { set step 0 } { $step < $steps } { incr step } {
      set candidate [expr { $shift + $step * $pitch }]
      set edge [expr { $outer - $candidate }]
      if { $right_side } {
        set gap [expr { ($lower_origin - $edge) % $lower_pitch }]
      } else {
        set gap [expr { ($edge - $lower_origin) % $lower_pitch }]
      }
      if { $gap < $best_gap } {
        set best_gap $gap
        set best_shift $candidate
      }
    }

    # Centre a macro whose right-facing pins are nearer a neighbour than its back
    set period [expr { $pitch * $lower_pitch / [gcd $pitch $lower_pitch] }]
    set shift [expr { $best_shift % $period }]
    if { $right_side } {
      set room_right [side_room $block $inst right]
      set room_left [side_room $block $inst left]
      if { $room_right < $room_left } {
        set centring [expr { ($room_left - $room_right) / 2 / $period * $period }]
        set shift [expr { $shift + $centring }]
      }
    }

    # Step the macro left, or right by the common period at the core edge
    lassign [$inst getLocation] x y
    if { [$macro_box xMin] - $shift < [$core xMin] } {
      set shift [expr { $shift - $period }]
    }
    $inst setLocation [expr { $x - $shift }] $y
    $inst setPlacementStatus $status
    puts "macro_snap: [$inst getName] [$inst getOrient]$turned x [expr { $x / 1000.0 }] moved [expr { -$shift }] dbu on [$upper_layer getName] pitch $pitch, [$lower_layer getName] gap $best_gap"
  }
}

proc gcd { a b } {
  while { $b != 0 } {
    set t [expr { $a % $b }]
    set a $b
    set b $t
  }
  return $a
}

snap_macro_pins
