# ASAP7 time unit is the picosecond, capacitance the femtofarad
set clock_period 3125
set io_max [expr {$clock_period * 0.3}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# every input is driven as by a flop's output buffer, every output drives a few gate
# inputs and a short wire
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# A unit laid out alone faces its neighbouring units, which hang on the same clock
# tree, so its port delays count from the clock at one of its own flops. Counted
# from the port, every input would carry the whole insertion delay as hold.
set port_reference {}
if {[info exists ::env(UNIT)] && $::env(UNIT) ne ""} {
  set port_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

# Every net between two units has one arrival time at the unit edge. The sender must
# drive it by then and the receiver takes it from then, so the two sides of a
# boundary add up to one cycle. The block's own ports keep 30 % of the period on the
# far side. The first pattern that matches a net gives its arrival, and a net that
# matches none arrives at 40 % of the period, because most unit outputs leave a flop
# through little logic while inputs often feed deep logic. A net that a unit forms
# through logic from its own inputs arrives later by that logic's delay after
# synthesis plus 30 % for wires and the clock uncertainty (*Microarchitecture*,
# Port budgets).
set default_arrival 1250
set net_arrivals {}
proc arrive {arrival args} {
  foreach pattern $args {
    lappend ::net_arrivals $pattern $arrival
  }
}

# sequencer event readies and their sources
arrive 2470 start.ready read_done.ready decode_result.ready crc_result.ready sweep.result_ready \
  peer.req_ready
arrive 930 start.* read_done.* decode_result.* crc_result.* sweep.result_* peer.req_*

# kill and unit busy, which the idle flag takes from a register
arrive 1520 kill_*.busy
arrive 930 kill_* accumulate.*
arrive 1190 read_alloc.ready

# read ID lookup of a flash burst, its ID wired from the block port
arrive 940 read_lookup.id
arrive 1555 read_lookup.entry
arrive 2250 hard_buf.alloc_valid

# output arbitration
arrive 1380 bypass.header_valid ms_ctrl.start_valid hard_buf.syndrome_valid
arrive 1980 bypass.header_ready ms_hard.header_ready ms_soft.header_ready \
  rebuilt.header_ready

# reservations
arrive 1630 rbd_reserve.ready rbd_reserve.grant
arrive 1460 rbd_regs.slot_busy rbd_regs.stripe_busy
arrive 930 soft_reserve.tag soft_reserve.gen
arrive 1530 soft_reserve.ready
arrive 930 soft_read.req_buf
arrive 1550 soft_read.req_ready
arrive 1640 sweep.reserve_ready

# min-sum core outputs closed by the reset
arrive 2100 ms_hard.data_valid ms_soft.data_valid load.ready ms_ctrl.start_ready
arrive 2430 map.ready

# other handshakes closed by the reset
arrive 1700 hard_buf.alloc_ready bypass.data_valid job.ready job.valid map.valid ms_ctrl.result_ready \
  commit.req_ready outcome.ready outcome.valid history.write_valid peer.outcome_valid rbd_reserve.valid \
  read_alloc.valid read_alloc.discard_* soft_reserve.valid soft_reserve.release_* sweep.release_* \
  sweep.reserve_valid

proc net_arrival {net} {
  foreach {pattern arrival} $::net_arrivals {
    if {[string match $pattern $net]} {
      return $arrival
    }
  }
  return $::default_arrival
}

# The unit's ports and their nets in tvn_top are written beside the unit top. The
# blocks of the min-sum core have none and keep 30 % on every port, because their
# parent times the block pins on the blocks' own timing models.
set unit_port_nets {}
if {[info exists ::env(UNIT_PORT_NETS)] && $::env(UNIT_PORT_NETS) ne ""} {
  source $::env(UNIT_PORT_NETS)
}
array set port_net $unit_port_nets

foreach port $data_inputs {
  set base [regsub {\[\d+\]$} [get_full_name $port] {}]
  set delay [expr {[info exists port_net($base)] ? [net_arrival $port_net($base)] : $io_max}]
  set_input_delay -max $delay -clock clk {*}$port_reference $port
}
foreach port [all_outputs] {
  set base [regsub {\[\d+\]$} [get_full_name $port] {}]
  set delay [expr {[info exists port_net($base)] ? $clock_period - [net_arrival $port_net($base)] : $io_max}]
  set_output_delay -max $delay -clock clk {*}$port_reference $port
}

# A receiver assumes that an input changes no earlier than io_min after the clock.
# The hold check of an output asks the sender for the clock uncertainty less
# io_min (30 ps), which covers it, so the two sides also add up for hold.
set_input_delay -min $io_min -clock clk {*}$port_reference $data_inputs
set_output_delay -min $io_min -clock clk {*}$port_reference [all_outputs]
