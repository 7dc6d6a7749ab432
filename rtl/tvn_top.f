rtl/common/tvn_pkg.sv
rtl/common/tvn_code_pkg.sv
rtl/common/tvn_macro_pkg.sv
rtl/seq/tvn_seq_pkg.sv
rtl/ms/tvn_ms_pkg.sv
rtl/ms/tvn_ms_schedule_pkg.sv
rtl/common/tvn_kill_if.sv
rtl/common/tvn_start_if.sv
rtl/common/tvn_outcome_if.sv
rtl/common/tvn_read_alloc_if.sv
rtl/common/tvn_read_lookup_if.sv
rtl/common/tvn_read_done_if.sv
rtl/common/tvn_hard_buf_if.sv
rtl/common/tvn_job_if.sv
rtl/common/tvn_decode_result_if.sv
rtl/common/tvn_map_if.sv
rtl/common/tvn_llr_load_if.sv
rtl/common/tvn_ms_ctrl_if.sv
rtl/common/tvn_source_if.sv
rtl/common/tvn_commit_if.sv
rtl/common/tvn_committed_if.sv
rtl/common/tvn_crc_result_if.sv
rtl/common/tvn_config_if.sv
rtl/common/tvn_table_if.sv
rtl/common/tvn_event_if.sv
rtl/common/tvn_soft_reserve_if.sv
rtl/common/tvn_soft_write_if.sv
rtl/common/tvn_soft_read_if.sv
rtl/common/tvn_sweep_if.sv
rtl/common/tvn_sweep_figures_if.sv
rtl/common/tvn_history_if.sv
rtl/common/tvn_stats_if.sv
rtl/common/tvn_write_report_if.sv
rtl/common/tvn_rbd_reserve_if.sv
rtl/common/tvn_peer_if.sv
rtl/common/tvn_accumulate_if.sv
rtl/common/tvn_rbd_regs_if.sv
rtl/common/tvn_accept_if.sv
rtl/common/tvn_keep_copy.sv
rtl/common/tvn_fifo.sv
rtl/common/tvn_sram_macro.sv
rtl/common/tvn_regfile_macro.sv
rtl/common/tvn_ram_sp.sv
rtl/common/tvn_ram_1r1w.sv
rtl/common/tvn_ram_row_select.sv
rtl/common/tvn_block_engine.sv
rtl/common/tvn_scrambler.sv
rtl/common/tvn_crc_step.sv
rtl/ctx/tvn_ctx_arbiter.sv
rtl/ctx/tvn_ctx_tracker.sv
rtl/ctx/tvn_ctx.sv
rtl/seq/tvn_seq_job_queue.sv
rtl/seq/tvn_seq_retry_table.sv
rtl/seq/tvn_seq_reserve.sv
rtl/seq/tvn_seq_issue.sv
rtl/seq/tvn_seq_ladder.sv
rtl/seq/tvn_seq_history.sv
rtl/seq/tvn_seq_arbiter.sv
rtl/seq/tvn_seq_records.sv
rtl/seq/tvn_seq.sv
rtl/syn/tvn_syn_scan.sv
rtl/syn/tvn_syn.sv
rtl/asm/tvn_asm.sv
rtl/bf/tvn_bf_rotator.sv
rtl/bf/tvn_bf_popcount.sv
rtl/bf/tvn_bf_core.sv
rtl/bf/tvn_bf.sv
rtl/sched/tvn_sched_reader.sv
rtl/sched/tvn_sched_soft_queue.sv
rtl/sched/tvn_sched_load.sv
rtl/sched/tvn_sched_bypass.sv
rtl/sched/tvn_sched_store.sv
rtl/sched/tvn_sched_flip.sv
rtl/sched/tvn_sched.sv
rtl/llr/tvn_llr.sv
rtl/ms/tvn_ms_rotator.sv
rtl/ms/tvn_ms_slot_memory.sv
rtl/ms/tvn_ms_datapath.sv
rtl/ms/tvn_ms_readout.sv
rtl/ms/tvn_ms_control.sv
rtl/ms/tvn_ms.sv
rtl/out/tvn_out_stream.sv
rtl/out/tvn_out.sv
rtl/enc/tvn_enc.sv
rtl/regs/tvn_regs.sv
rtl/trk/tvn_trk_history.sv
rtl/trk/tvn_trk_search.sv
rtl/trk/tvn_trk.sv
rtl/stats/tvn_stats_group.sv
rtl/stats/tvn_stats.sv
rtl/rbd/tvn_rbd_table.sv
rtl/rbd/tvn_rbd_slot.sv
rtl/rbd/tvn_rbd_accum.sv
rtl/rbd/tvn_rbd.sv
rtl/top/tvn_top.sv
