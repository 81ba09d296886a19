# The SRAM macros bring every signal pin out along one short edge. Placed in columns, two macros
# face each other pin edge to pin edge, and the channel between them cannot carry both sets of
# nets out. Here they stand in two rows instead, the lower row mirrored so that every pin edge
# faces the middle of the core, where the logic sits.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set gap [expr {20 * $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
set lower [expr {([llength $macros] + 1) / 2}]

set x [$core xMin]
set index 0
foreach pair $macros {
  set inst [lindex $pair 1]
  set width [[$inst getMaster] getWidth]
  set height [[$inst getMaster] getHeight]
  if {$index == $lower} {
    set x [$core xMin]
  }
  if {$index < $lower} {
    set y [$core yMin]
    set orient MX
  } else {
    set y [expr {[$core yMax] - $height}]
    set orient R0
  }
  $inst setPlacementStatus PLACED
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  set x [expr {$x + $width + $gap}]
  incr index
}
