# The macro placer of this flow version left a register file of the parent inside a
# slot memory block, so the blocks of the min-sum core are placed here and the macro
# placer places the RAM macros around them. The two slot memories sit side by side in
# the lower half of the core and the datapath above them, centred. Set in one row
# across the core, the three blocks left channels of under 10 um, in which global
# routing could not clear its overflow.
source [file join [file dirname [info script]] macro_place_lib.tcl]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set slots {}
set datapath {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if { $master eq "tvn_ms_slot_memory" } {
    lappend slots $inst
  } elseif { $master eq "tvn_ms_datapath" } {
    lappend datapath $inst
  }
}
if { [llength $slots] != 2 || [llength $datapath] != 1 } {
  error "expected two slot memory blocks and one datapath block"
}
set slots [sort_by_name $slots]
set datapath [lindex $datapath 0]

set slot_width [[[lindex $slots 0] getMaster] getWidth]
set slot_height [[[lindex $slots 0] getMaster] getHeight]
set datapath_width [[$datapath getMaster] getWidth]
set datapath_height [[$datapath getMaster] getHeight]

# equal gaps between the blocks and the core edges
set gap_x [expr { ([$core dx] - 2 * $slot_width) / 3 }]
set gap_y [expr { ([$core dy] - $slot_height - $datapath_height) / 3 }]
if { $gap_x <= 0 || $gap_y <= 0 || $datapath_width > [$core dx] } {
  error "the blocks do not fit the core"
}

# edges on the placement sites and rows
set site [row_site $block]
set site_width [$site getWidth]
set row_height [$site getHeight]
proc snap { value origin step } {
  return [expr { $origin + (($value - $origin) / $step) * $step }]
}

set slot_y [snap [expr { [$core yMin] + $gap_y }] [$core yMin] $row_height]
set x [expr { [$core xMin] + $gap_x }]
foreach inst $slots {
  place_block $inst [snap $x [$core xMin] $site_width] $slot_y $dbu
  set x [expr { $x + $slot_width + $gap_x }]
}

set datapath_x [expr { [$core xMin] + ([$core dx] - $datapath_width) / 2 }]
set datapath_y [expr { [$core yMin] + 2 * $gap_y + $slot_height }]
place_block $datapath [snap $datapath_x [$core xMin] $site_width] \
  [snap $datapath_y [$core yMin] $row_height] $dbu
