bind tvn_top tvn_top_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .idle(config_bus.idle),
    .seq_busy(kill_seq.busy),
    .syn_busy(kill_syn.busy),
    .sched_busy(kill_sched.busy),
    .ms_busy(kill_ms.busy),
    .out_busy(kill_out.busy),
    .asm_busy(kill_asm.busy),
    .trk_busy(kill_trk.busy),
    .rbd_busy(kill_rbd.busy)
);
