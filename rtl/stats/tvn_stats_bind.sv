bind tvn_stats tvn_stats_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .done_valid(events.done_valid),
    .done_status(events.done_status),
    .done_tier(events.done_tier),
    .bf_valid(events.bf_valid),
    .bf_passes(events.bf_passes),
    .ms_valid(events.ms_valid),
    .ms_iterations(events.ms_iterations),
    .access_read(access.read),
    .access_write(access.write),
    .access_rdata(access.rdata),
    .word_in_group(word_in_group)
);

bind tvn_stats_group tvn_stats_group_checker #(
    .Count(Count),
    .LowWidth(LowWidth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hit_valid(hit_valid),
    .hit_index(hit_index),
    .clear_valid(clear_valid),
    .clear_index(clear_index),
    .read_index(read_index),
    .read_low(read_low),
    .read_carry(read_carry),
    .low(low),
    .carry(carry),
    .known(known),
    .full(full),
    .carry_done(carry_done),
    .carry_index(carry_index)
);
