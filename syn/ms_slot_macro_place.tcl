# The slot memory routes on M2 to M5 only, and its RAM macros block M1 to M4, so no
# wire crosses a macro horizontally. The macro placer set the macros in pairs with
# their pin edges 4 um apart, and global routing could not reach their pins. They
# are therefore set in one row along the bottom of the core, all in R0 with the pin
# edge to the left, with equal gaps for pin wires and hold buffers between them and
# at both ends, so that no macro walls in the ports on a side edge.
source [file join [file dirname [info script]] macro_place_lib.tcl]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}
set macros [sort_by_name $macros]

set width 0
foreach inst $macros {
  incr width [[$inst getMaster] getWidth]
}
set site [row_site $block]
set site_width [$site getWidth]
set gap [expr { (([$core dx] - $width) / ([llength $macros] + 1) / $site_width) * $site_width }]
if { $gap <= 0 } {
  error "the RAM macros are wider than the core"
}

set x [expr { [$core xMin] + $gap }]
foreach inst $macros {
  place_block $inst $x [$core yMin] $dbu
  set x [expr { $x + [[$inst getMaster] getWidth] + $gap }]
}
