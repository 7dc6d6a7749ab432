# Hook before global routing: the buffer limit of syn/hold_repair.tcl, and hold
# passes after the stock repair on global-route parasitics.
#
# The stock flow repairs setup and hold on global-route parasitics, then
# legalizes the new buffers and routes the moved nets again, and nothing times
# hold after that. Where hold buffers crowd the pins of a macro, legalization
# moves cells by up to 16 um and takes most of the margin. Here the repair of
# the stock flow is followed at once by that legalization and routing, and hold
# is timed on the new routes. Below half the margin at either corner, hold is
# repaired to the margin and legalized and routed again, pass by pass, until the
# slack is back at the margin or HOLD_REPAIR_PASSES repairs have run. The
# legalization and routing that the stock flow runs next then find nothing to
# move. Each repair runs outside an incremental route, as in the stock flow: in
# this OpenROAD version an incremental route that follows an empty one fails
# with GRT-0183.
source [file join [file dirname [info script]] hold_repair.tcl]

proc tvn_legalize_and_route { } {
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
  return [sta::worst_slack -min]
}

if { [info commands tvn_grt_repair_timing_helper] eq "" } {
  rename repair_timing_helper tvn_grt_repair_timing_helper
  proc repair_timing_helper { args } {
    tvn_grt_repair_timing_helper {*}$args
    set margin $::env(HOLD_SLACK_MARGIN)
    set slack [tvn_legalize_and_route]
    puts [format "hold slack after the repair, legalization and routing: %.1f ps" $slack]
    if { $slack >= $margin / 2.0 } {
      return
    }
    for { set pass 1 } { $pass <= $::env(HOLD_REPAIR_PASSES) && $slack < $margin } { incr pass } {
      tvn_grt_repair_timing_helper -hold
      set slack [tvn_legalize_and_route]
      puts [format "hold slack after hold pass %d, legalization and routing: %.1f ps" $pass $slack]
    }
  }
}
