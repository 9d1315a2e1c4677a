# The router reaches a macro's side pins through vias on the tracks of the
# layer above. Off that grid the via lands inside the 24 nm pin column and its
# pad reaches the macro's own power straps, which the router can't move, so
# each macro is moved by less than one pitch: the outer edge of its side pins
# onto a track of the layer above, and their centres onto tracks of their own
# layer.
proc track_offset { grid_list coordinate } {
  set best ""
  foreach track $grid_list {
    set offset [expr { $track - $coordinate }]
    if { $best eq "" || abs($offset) < abs($best) } {
      set best $offset
    }
  }
  return $best
}

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set edge ""
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
        if { $layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL" } {
          continue
        }
        set pin [$iterm getBBox]
        if { [$pin xMin] == [$box xMin] } {
          set edge [$pin xMin]
        } elseif { [$pin xMax] == [$box xMax] } {
          set edge [$pin xMax]
        } else {
          continue
        }
        set centre [expr { ([$pin yMin] + [$pin yMax]) / 2 }]
        set above [$tech findRoutingLayer [expr { [$layer getRoutingLevel] + 1 }]]
        set pin_layer $layer
        break
      }
      if { $edge ne "" } { break }
    }
    if { $edge ne "" } { break }
  }
  if { $edge eq "" } {
    continue
  }

  set dx [track_offset [[$block findTrackGrid $above] getGridX] $edge]
  set dy [track_offset [[$block findTrackGrid $pin_layer] getGridY] $centre]
  if { $dx == 0 && $dy == 0 } {
    continue
  }
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr { $x + $dx }] [expr { $y + $dy }]
  $inst setPlacementStatus $status
  puts "macro [$inst getName] moved by $dx $dy dbu onto the tracks of [$pin_layer getName] and [$above getName]"
}
