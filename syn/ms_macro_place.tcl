# The macro placer of this flow version left a register file of the parent inside a
# slot memory block. The blocks of the min-sum core are therefore placed here, side
# by side across the middle of the core with the datapath between the slot memories,
# and the macro placer places the RAM macros around them.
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
set slots [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $slots]
set row [list [lindex $slots 0] [lindex $datapath 0] [lindex $slots 1]]

set width 0
foreach inst $row {
  incr width [[$inst getMaster] getWidth]
}
set gap [expr { ([$core dx] - $width) / 4 }]
if { $gap <= 0 } {
  error "the blocks are wider than the core"
}

# edges on the placement sites and rows
set site [lindex [[lindex [$block getRows] 0] getSite] 0]
set site_width [$site getWidth]
set row_height [$site getHeight]

set x [expr { [$core xMin] + $gap }]
foreach inst $row {
  set master [$inst getMaster]
  set left [expr { [$core xMin] + (($x - [$core xMin]) / $site_width) * $site_width }]
  set bottom [expr { [$core yMin] + $row_height * ((([$core dy] - [$master getHeight]) / 2) / $row_height) }]
  log_cmd place_macro -macro_name [$inst getName] \
    -location [list [expr { double($left) / $dbu }] [expr { double($bottom) / $dbu }]] -orientation R0
  set x [expr { $x + [$master getWidth] + $gap }]
}
