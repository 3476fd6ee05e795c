# Macros in rows along the bottom of the core, all R0, each with a routing
# channel on its left. The register-file macros have every signal pin on the
# left edge, one every three M4 tracks, and the macro placer packed pin edges
# face to face with a few microns between them, which the router could not
# close. Here every pin edge faces its own channel and the back of the next
# macro.

set channel 8.0
set margin 10.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

if {[llength $macros] > 0} {
  set master [[lindex $macros 0] getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set per_row [expr {int(($core_width - 2 * $margin) / ($width + $channel))}]

  set names {}
  foreach inst $macros {
    lappend names [$inst getName]
  }

  set index 0
  foreach name [lsort -dictionary $names] {
    set column [expr {$index % $per_row}]
    set row [expr {$index / $per_row}]
    set x [expr {$core_x + $margin + $channel + $column * ($width + $channel)}]
    set y [expr {$core_y + $margin + $row * ($height + $channel)}]
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    [$block findInst $name] setPlacementStatus FIRM
    incr index
  }
}
