rtl/asm/tvn_asm_checker.sv
rtl/bf/tvn_bf_checker.sv
rtl/common/tvn_fifo_checker.sv
rtl/ctx/tvn_ctx_checker.sv
rtl/ctx/tvn_ctx_tracker_checker.sv
rtl/enc/tvn_enc_checker.sv
rtl/llr/tvn_llr_checker.sv
rtl/ms/tvn_ms_checker.sv
rtl/out/tvn_out_checker.sv
rtl/rbd/tvn_rbd_checker.sv
rtl/regs/tvn_regs_checker.sv
rtl/sched/tvn_sched_checker.sv
rtl/seq/tvn_seq_checker.sv
rtl/stats/tvn_stats_checker.sv
rtl/stats/tvn_stats_group_checker.sv
rtl/syn/tvn_syn_checker.sv
rtl/trk/tvn_trk_checker.sv
rtl/top/tvn_top_checker.sv
rtl/asm/tvn_asm_bind.sv
rtl/bf/tvn_bf_bind.sv
rtl/ctx/tvn_ctx_bind.sv
rtl/enc/tvn_enc_bind.sv
rtl/llr/tvn_llr_bind.sv
rtl/ms/tvn_ms_bind.sv
rtl/out/tvn_out_bind.sv
rtl/rbd/tvn_rbd_bind.sv
rtl/regs/tvn_regs_bind.sv
rtl/sched/tvn_sched_bind.sv
rtl/seq/tvn_seq_bind.sv
rtl/stats/tvn_stats_bind.sv
rtl/syn/tvn_syn_bind.sv
rtl/trk/tvn_trk_bind.sv
rtl/top/tvn_top_bind.sv
