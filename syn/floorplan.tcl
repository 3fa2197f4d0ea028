# Lower the utilization of a unit whose pins need more die edge than the
# configured utilization gives. Pin placement keeps two tracks between pins
# on the pin layers, and the pins may fill at most three quarters of the edge.
set pin_edge_share 0.75
set pin_spacing_tracks 2

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [expr {double([$tech getDbUnitsPerMicron])}]

# pin pitch on the widest of the platform's pin layers (IO_PLACER_H and
# IO_PLACER_V), which are not set in this step
set pitch 0.0
foreach name {M4 M5} {
  set pitch [expr {max($pitch, [[$tech findLayer $name] getPitch] / $dbu)}]
}
set pins [llength [$block getBTerms]]
set perimeter [expr {$pins * $pin_spacing_tracks * $pitch / $pin_edge_share}]

# cell and macro area, as the utilization counts it
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [$master getWidth] * [$master getHeight] / ($dbu * $dbu)}]
}

# square core inside the margin
set core_side [expr {$perimeter / 4.0 - 2.0 * $::env(CORE_MARGIN)}]
if {$core_side > 0 && $area > 0} {
  set utilization [expr {100.0 * $area / ($core_side * $core_side)}]
  if {$utilization < $::env(CORE_UTILIZATION)} {
    puts [format "pins %d need a die edge of %.1f um, utilization %.2f%% instead of %s%%" \
      $pins $perimeter $utilization $::env(CORE_UTILIZATION)]
    set ::env(CORE_UTILIZATION) [format %.2f $utilization]
  }
}
