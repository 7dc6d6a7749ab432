bind tvn_asm tvn_asm_checker #(
    .Z(Z)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .reserve_valid(reserve.valid),
    .reserve_ready(reserve.ready),
    .reserve_grant(reserve.grant),
    .write_valid(write.valid),
    .write_buffer(write.buffer),
    .write_beat(write.beat),
    .write_last(write.last),
    .req_valid(read.req_valid),
    .req_ready(read.req_ready),
    .req_col(read.req_col),
    .rsp_valid(read.rsp_valid),
    .busy(kill.busy),
    .owned(owned),
    .owner_tag(owner_tag),
    .burst_open(burst_open),
    .release_pending(release_pending),
    .release_hit(release_hit),
    .burst_start(burst_start),
    .merge_valid(merge_valid),
    .merge_data(merge_data),
    .merge_old(merge_old),
    .merge_new(merge_new)
);
