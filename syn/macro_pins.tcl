# Block metal 5 over a narrow strip inside the pin edge of every RAM macro.
# The router otherwise drops its via to a pin on the first vertical track
# inside the macro where a supply stripe keeps it off the track outside, and
# the metal 4 pad of that via comes within the end-of-line rule of the
# macro's own straps. The strip starts one spacing past the wire on the
# outside track, so that track stays free, and it is cut around the stripes.
set depth 0.2

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$tech getDbUnitsPerMicron]
set layer [$tech findLayer M5]
set keep [expr {[$layer getWidth] / 2 + [$layer getSpacing]}]
set depth [expr {round($depth * $dbu)}]
set tracks [[$block findTrackGrid $layer] getGridX]

# supply stripes on metal 5
set stripes {}
foreach net [$block getNets] {
  if {![$net isSpecial]} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box isVia] || [[$box getTechLayer] getName] ne [$layer getName]} {
        continue
      }
      lappend stripes [list [$box xMin] [$box xMax] [$box yMin] [$box yMax]]
    }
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

set strips 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set side [pin_side $inst]
  if {$side == 0} {
    continue
  }
  set box [$inst getBBox]
  set bottom [$box yMin]
  set top [$box yMax]

  # nearest track outside the pin edge
  if {$side < 0} {
    set edge [$box xMin]
    set outside ""
    foreach track $tracks {
      if {$track <= $edge && ($outside eq "" || $track > $outside)} {
        set outside $track
      }
    }
    set pieces [list [list [expr {$outside + $keep}] [expr {$edge + $depth}]]]
  } else {
    set edge [$box xMax]
    set outside ""
    foreach track $tracks {
      if {$track >= $edge && ($outside eq "" || $track < $outside)} {
        set outside $track
      }
    }
    set pieces [list [list [expr {$edge - $depth}] [expr {$outside - $keep}]]]
  }

  # cut around stripes
  foreach stripe $stripes {
    lassign $stripe left right low high
    if {$high <= $bottom || $low >= $top} {
      continue
    }
    set cut {}
    foreach piece $pieces {
      lassign $piece from to
      if {$right <= $from || $left >= $to} {
        lappend cut $piece
        continue
      }
      if {$left > $from} {
        lappend cut [list $from $left]
      }
      if {$right < $to} {
        lappend cut [list $right $to]
      }
    }
    set pieces $cut
  }

  foreach piece $pieces {
    lassign $piece from to
    odb::dbObstruction_create $block $layer $from $bottom $to $top
    incr strips
  }
}
puts "metal 5 blocked at $strips macro pin edges"
