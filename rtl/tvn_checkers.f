rtl/bf/tvn_bf_checker.sv
rtl/common/tvn_fifo_checker.sv
rtl/ctx/tvn_ctx_checker.sv
rtl/ctx/tvn_ctx_tracker_checker.sv
rtl/llr/tvn_llr_checker.sv
rtl/ms/tvn_ms_checker.sv
rtl/out/tvn_out_checker.sv
rtl/out/tvn_out_bind.sv
rtl/regs/tvn_regs_checker.sv
rtl/regs/tvn_regs_bind.sv
rtl/sched/tvn_sched_checker.sv
rtl/seq/tvn_seq_checker.sv
rtl/syn/tvn_syn_checker.sv
rtl/top/tvn_top_bind.sv
