# one line of layout figures for make pnr, after the final extraction

proc tvn_unrouted_nets {} {
  set count 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] eq "NULL" } {
      incr count
    }
  }
  return $count
}

# cells and macros
set cells 0
set macros 0
set nets 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if { $type eq "BLOCK" } {
    incr macros
  } elseif { $type eq "CORE" } {
    incr cells
  }
}
foreach net [[ord::get_db_block] getNets] {
  if { ![$net isSpecial] && [$net getSigType] ni {POWER GROUND} } {
    incr nets
  }
}

set area [expr {[rsz::design_area] * 1e12}]

# worst slack by corner
set line [format "cells=%d macros=%d area=%.1f" $cells $macros $area]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  append line [format " setup_%s=%.1f hold_%s=%.1f" $corner $setup $corner $hold]
}
append line " nets=$nets unrouted=[tvn_unrouted_nets]"

set handle [open $::env(REPORTS_DIR)/pnr_summary.txt w]
puts $handle $line
close $handle

# worst paths of both checks
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
  -fields {slew cap input_pins} -digits 1 > $::env(REPORTS_DIR)/pnr_worst_setup.rpt
report_checks -path_delay min -group_path_count 1 -format full_clock_expanded \
  -fields {slew cap input_pins} -digits 1 > $::env(REPORTS_DIR)/pnr_worst_hold.rpt

# the endpoints of syn/grt_report.tcl after extraction
report_checks -path_delay min -corner BC -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1 > $::env(REPORTS_DIR)/pnr_hold_endpoints.rpt
report_checks -path_delay min -corner BC -group_path_count 3 -format full_clock_expanded \
  -fields {slew cap input_pins} -digits 1 >> $::env(REPORTS_DIR)/pnr_hold_endpoints.rpt
