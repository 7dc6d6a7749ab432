[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 10
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# Z = 120 makes the guard 124 cycles, so budget code 1 fires 4 cycles after
# acceptance and a timeout completes inside the bounded depth
read_slang -G Z=120 --top tvn_ctx_formal tvn_pkg.sv tvn_macro_pkg.sv tvn_start_if.sv tvn_outcome_if.sv tvn_read_alloc_if.sv tvn_read_lookup_if.sv tvn_commit_if.sv tvn_committed_if.sv tvn_kill_if.sv tvn_accept_if.sv tvn_config_if.sv tvn_event_if.sv tvn_stats_if.sv tvn_keep_copy.sv tvn_fifo.sv tvn_ram_1r1w.sv tvn_ram_row_select.sv tvn_regfile_macro.sv fakeregfile_32x46.sv tvn_ctx_arbiter.sv tvn_ctx_tracker.sv tvn_ctx.sv tvn_ctx_formal.sv
prep -top tvn_ctx_formal
memory_map
opt -fast

[files]
../../rtl/common/tvn_pkg.sv
../../rtl/common/tvn_macro_pkg.sv
../../rtl/common/tvn_start_if.sv
../../rtl/common/tvn_outcome_if.sv
../../rtl/common/tvn_read_alloc_if.sv
../../rtl/common/tvn_read_lookup_if.sv
../../rtl/common/tvn_commit_if.sv
../../rtl/common/tvn_committed_if.sv
../../rtl/common/tvn_kill_if.sv
../../rtl/common/tvn_accept_if.sv
../../rtl/common/tvn_config_if.sv
../../rtl/common/tvn_event_if.sv
../../rtl/common/tvn_stats_if.sv
../../rtl/common/tvn_keep_copy.sv
../../rtl/common/tvn_fifo.sv
../../rtl/common/tvn_ram_1r1w.sv
../../rtl/common/tvn_ram_row_select.sv
../../rtl/common/tvn_regfile_macro.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/ctx/tvn_ctx_arbiter.sv
../../rtl/ctx/tvn_ctx_tracker.sv
../../rtl/ctx/tvn_ctx.sv
tvn_ctx_formal.sv
