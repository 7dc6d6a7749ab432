# repair_timing with the buffer limit of the flow config

if { [info commands tvn_stock_repair_timing_helper] eq "" } {
  rename repair_timing_helper tvn_stock_repair_timing_helper
  proc repair_timing_helper { args } {
    tvn_stock_repair_timing_helper -max_buffer_percent $::env(REPAIR_BUFFER_PERCENT) {*}$args
  }
}
