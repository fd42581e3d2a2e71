# Macro pins onto the routing grid
# The macro placer puts a macro's pins on their own layer's tracks but leaves them anywhere
# across the tracks of the layer above. The router lands its vias on those tracks, and a
# via whose metal reaches past the inner end of a pin is too near the macro's supply rails
# and obstruction, which start a pin's width further in. We move each macro by less than
# one pitch, so that one track of the layer above lies just outside each pin, where a via's
# metal covers the pin's outer half and ends at its centre.

proc snap_track_grid { block layer } {
  foreach grid [$block getTrackGrids] {
    if { [[$grid getTechLayer] getName] == [$layer getName] } {
      return $grid
    }
  }
  return ""
}

proc snap_via_reach { pin_layer above } {
  foreach via [[[ord::get_db] getTech] getVias] {
    if { ![$via isDefault] || [[$via getBottomLayer] getName] != [$pin_layer getName] } {
      continue
    }
    foreach box [$via getBoxes] {
      set layer [$box getTechLayer]
      if { $layer != "NULL" && [$layer getName] == [$pin_layer getName] } {
        if { [$above getDirection] == "VERTICAL" } {
          return [expr { ([$box xMax] - [$box xMin]) / 2 }]
        }
        return [expr { ([$box yMax] - [$box yMin]) / 2 }]
      }
    }
  }
  return 0
}

proc snap_offset { grid axis center } {
  if { $axis == "x" } {
    lassign [$grid getGridPatternX 0] origin count step
  } else {
    lassign [$grid getGridPatternY 0] origin count step
  }
  set index [expr { round(double($center - $origin) / $step) }]
  return [expr { $origin + $index * $step - $center }]
}

set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # first signal pin
  set pin_box ""
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    if { [lsearch {POWER GROUND} [$iterm getSigType]] >= 0 } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [$box getTechLayer]
        break
      }
      break
    }
    if { $pin_layer != "" } {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if { $pin_box == "" } {
    continue
  }

  # the pin's own tracks, and those of the layer above just outside the pin
  set inst_box [$inst getBBox]
  set center_x [expr { ([$pin_box xMin] + [$pin_box xMax]) / 2 }]
  set center_y [expr { ([$pin_box yMin] + [$pin_box yMax]) / 2 }]
  set above [$pin_layer getUpperLayer]
  if { $above != "" } {
    set above [$above getUpperLayer]
  }
  if { $above != "" } {
    set reach [snap_via_reach $pin_layer $above]
    if { [$above getDirection] == "VERTICAL" } {
      if { 2 * $center_x < [$inst_box xMin] + [$inst_box xMax] } {
        set center_x [expr { $center_x - $reach }]
      } else {
        set center_x [expr { $center_x + $reach }]
      }
    } else {
      if { 2 * $center_y < [$inst_box yMin] + [$inst_box yMax] } {
        set center_y [expr { $center_y - $reach }]
      } else {
        set center_y [expr { $center_y + $reach }]
      }
    }
  }
  set shift_x 0
  set shift_y 0
  foreach layer [list $pin_layer $above] {
    if { $layer == "" } {
      continue
    }
    set grid [snap_track_grid $block $layer]
    if { $grid == "" } {
      continue
    }
    if { [$layer getDirection] == "HORIZONTAL" } {
      set shift_y [snap_offset $grid y $center_y]
    } else {
      set shift_x [snap_offset $grid x $center_x]
    }
  }
  if { $shift_x != 0 || $shift_y != 0 } {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    lassign [$inst getOrigin] x y
    $inst setOrigin [expr { $x + $shift_x }] [expr { $y + $shift_y }]
    $inst setPlacementStatus $status
    puts "snap_macros: [$inst getName] moved by [ord::dbu_to_microns $shift_x] [ord::dbu_to_microns $shift_y] um"
  }

  # no vias on the inner half of a pin
  # Where the outer track is taken, the router would still land a via on an inner one, and
  # its metal then reaches the rails (one short at a tied write mask pin of the DMA).
  if { $above == "" } {
    continue
  }
  set cut [$pin_layer getUpperLayer]
  set inst_box [$inst getBBox]
  foreach iterm [$inst getITerms] {
    if { [lsearch {POWER GROUND} [$iterm getSigType]] >= 0 } {
      continue
    }
    set box [$iterm getBBox]
    set x1 [$box xMin]
    set y1 [$box yMin]
    set x2 [$box xMax]
    set y2 [$box yMax]
    if { [$above getDirection] == "VERTICAL" } {
      set middle [expr { ($x1 + $x2) / 2 }]
      if { 2 * $middle < [$inst_box xMin] + [$inst_box xMax] } {
        set x1 $middle
      } else {
        set x2 $middle
      }
    } else {
      set middle [expr { ($y1 + $y2) / 2 }]
      if { 2 * $middle < [$inst_box yMin] + [$inst_box yMax] } {
        set y1 $middle
      } else {
        set y2 $middle
      }
    }
    odb::dbObstruction_create $block $cut $x1 $y1 $x2 $y2
  }
}
