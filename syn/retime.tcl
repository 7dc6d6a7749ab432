# timing of a finished unit layout under the SDC of the tree, at both corners,
# on the extracted wires of its final report
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set line ""
set verdict PASS
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  if { $setup < 0 || $hold < 0 } {
    set verdict FAIL
  }
  append line [format " setup_%s=%.1f hold_%s=%.1f" $corner $setup $corner $hold]
}
set handle [open $::env(REPORTS_DIR)/retime_summary.txt w]
puts $handle "$verdict$line"
close $handle

report_checks -path_delay max -group_path_count 5 -format end > $::env(REPORTS_DIR)/retime_setup.rpt
report_checks -path_delay max -corner WC > $::env(REPORTS_DIR)/retime_worst_setup.rpt
