# The pins of the RAM macros are short M4 stubs on one edge, and the macro's
# M4 supply straps begin as little as 24 nm behind them. The router reaches
# most of these pins with a via from M5 and a metal patch on M4, and where
# that via lies on the macro or its patch points into it, the patch comes
# within the spacing of a strap or shorts to it. It left such faults at most
# macros whose pins face right, and at those whose pins a vertical track
# crosses. So a macro whose pins face right is mirrored where the halo's
# room is free on its left, and each macro is then moved by at most half a
# track, so that the last track outside its pin edge runs a set distance off
# that edge: 18 nm for pins that face left, and 10 nm for pins that still
# face right, where the via on the next track in must not overlap the pins.
# Placement already sets the pins on the horizontal tracks.
set offset_left 0.018
set offset_right 0.010

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$tech getDbUnitsPerMicron]
set offsets [dict create -1 [expr {round($offset_left * $dbu)}] 1 [expr {round($offset_right * $dbu)}]]
set halo [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $dbu)}]
set tracks [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set core [$block getCoreArea]
set mirrored {R0 MY MY R0 MX R180 R180 MX}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

# pin edge of a macro: -1 left, 1 right, 0 neither
proc pin_side {inst} {
  set box [$inst getBBox]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      return -1
    } elseif {[$pin xMax] == [$box xMax]} {
      return 1
    }
    return 0
  }
  return 0
}

# room left of a macro, up to the core edge or the next macro beside it
proc room_left {inst macros core} {
  set box [$inst getBBox]
  set room [expr {[$box xMin] - [$core xMin]}]
  foreach other $macros {
    set other_box [$other getBBox]
    if {$other eq $inst || [$other_box xMax] > [$box xMin]
        || [$other_box yMax] <= [$box yMin] || [$other_box yMin] >= [$box yMax]} {
      continue
    }
    set room [expr {min($room, [$box xMin] - [$other_box xMax])}]
  }
  return $room
}

foreach inst $macros {
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y

  # pins to the left
  if {[pin_side $inst] == 1 && [room_left $inst $macros $core] >= $halo} {
    $inst setOrient [dict get $mirrored [$inst getOrient]]
    $inst setLocation $x $y
    puts "macro [$inst getName] mirrored to [$inst getOrient]"
  }

  # track outside the pin edge, the macro inside the core
  set side [pin_side $inst]
  if {$side == 0} {
    $inst setPlacementStatus $status
    continue
  }
  set box [$inst getBBox]
  set edge [expr {$side < 0 ? [$box xMin] : [$box xMax]}]
  set shift ""
  foreach track $tracks {
    set move [expr {$track - $side * [dict get $offsets $side] - $edge}]
    if {[$box xMin] + $move < [$core xMin] || [$box xMax] + $move > [$core xMax]} {
      continue
    }
    if {$shift eq "" || abs($move) < abs($shift)} {
      set shift $move
    }
  }
  if {$shift ne "" && $shift != 0} {
    lassign [$inst getLocation] x y
    $inst setLocation [expr {$x + $shift}] $y
    puts [format "macro %s moved by %.3f um" [$inst getName] [expr {double($shift) / $dbu}]]
  }
  $inst setPlacementStatus $status
}
