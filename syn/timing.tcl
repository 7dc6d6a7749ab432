source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(TIMING_STAGE)] ? $::env(TIMING_STAGE) : "1_synth"}]
load_design $stage.odb $stage.sdc

# rst_n drives every flop through one net that is buffered only at placement, so its paths are
# reported apart from the data paths
group_path -name reset -from [get_ports rst_n]

puts "== reset paths, setup"
report_checks -path_delay max -path_group reset -format summary
puts "== data paths, setup, worst endpoints"
report_checks -path_delay max -path_group clk -group_path_count 30 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end
report_checks -path_delay max -path_group clk -group_path_count 3000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end > $::env(REPORTS_DIR)/timing_endpoints.txt
puts "worst 3000 setup endpoints in $::env(REPORTS_DIR)/timing_endpoints.txt"
puts "== data paths, setup, worst path"
report_checks -path_delay max -path_group clk -fields {fanout capacitance slew} -digits 0
puts "== data paths, hold, worst endpoints"
report_checks -path_delay min -path_group clk -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end
