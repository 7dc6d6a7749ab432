# worst hold endpoints at the fast corner on global-route parasitics, to be set
# against pnr_hold_endpoints.rpt of the final report
report_checks -path_delay min -corner BC -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1 > $::env(REPORTS_DIR)/grt_hold_endpoints.rpt
report_checks -path_delay min -corner BC -group_path_count 3 -format full_clock_expanded \
  -fields {slew cap input_pins} -digits 1 >> $::env(REPORTS_DIR)/grt_hold_endpoints.rpt
