# Shift each placed macro sideways so that its edge pins fall halfway between two tracks of the
# layer above them. The RAM macros' pins end next to their own power straps, and a via landing on
# a pin under a track of that layer runs into the strap, which the router cannot repair.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin $iterm
      break
    }
  }
  if {$pin eq ""} {
    continue
  }
  set pin_layer [[lindex [[lindex [[$pin getMTerm] getMPins] 0] getGeometry] 0] getTechLayer]

  # Track grid of the vertical layer above the pins
  set above [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set grid [$block findTrackGrid $above]
  set origin [lindex [$grid getGridPatternX 0] 0]
  set pitch [lindex [$grid getGridPatternX 0] 2]

  # Pin centre in the die
  set rect [$pin getBBox]
  set centre [expr {([$rect xMin] + [$rect xMax]) / 2}]

  set offset [expr {($centre - $origin) % $pitch}]
  set shift [expr {($pitch / 2 - $offset) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  set location [$inst getLocation]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[lindex $location 0] + $shift}] [lindex $location 1]
  $inst setPlacementStatus $status
  puts "macro [$inst getName]: pins [expr {double($offset) / [$tech getDbUnitsPerMicron]}] um past a track of [$above getName], moved [expr {double($shift) / [$tech getDbUnitsPerMicron]}] um"
}
