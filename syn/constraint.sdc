# ASAP7 time unit is the picosecond
set clock_period 3125
set io_max [expr {$clock_period * 0.3}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# A unit laid out alone faces its neighbouring units, which hang on the same clock
# tree, so its port delays count from the clock at one of its own flops. Counted
# from the port, every input would carry the whole insertion delay as hold.
set port_reference {}
if {[info exists ::env(UNIT)] && $::env(UNIT) ne ""} {
  set port_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk {*}$port_reference $data_inputs
set_input_delay -min $io_min -clock clk {*}$port_reference $data_inputs
set_output_delay -max $io_max -clock clk {*}$port_reference [all_outputs]
set_output_delay -min $io_min -clock clk {*}$port_reference [all_outputs]
