# Every pair of placed macros is checked after macro placement, because neither the
# macro placer nor the flow reports an overlap.
set overlaps 0
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getType] eq "BLOCK" } {
    lappend macros $inst
  }
}
for { set i 0 } { $i < [llength $macros] } { incr i } {
  set first [[lindex $macros $i] getBBox]
  for { set j [expr { $i + 1 }] } { $j < [llength $macros] } { incr j } {
    set second [[lindex $macros $j] getBBox]
    if { [$first xMax] > [$second xMin] && [$second xMax] > [$first xMin] &&
         [$first yMax] > [$second yMin] && [$second yMax] > [$first yMin] } {
      puts "macro overlap: [[lindex $macros $i] getName] and [[lindex $macros $j] getName]"
      incr overlaps
    }
  }
}
if { $overlaps > 0 } {
  error "$overlaps macro overlaps"
}
puts "no macro overlap among [llength $macros] macros"
