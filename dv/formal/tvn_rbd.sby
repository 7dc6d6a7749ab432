[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -G Z=8 --top tvn_rbd_formal tvn_pkg.sv tvn_code_pkg.sv tvn_macro_pkg.sv tvn_rbd_reserve_if.sv tvn_peer_if.sv tvn_accumulate_if.sv tvn_source_if.sv tvn_rbd_regs_if.sv tvn_accept_if.sv tvn_kill_if.sv tvn_config_if.sv tvn_event_if.sv tvn_keep_copy.sv tvn_ram_row_select.sv tvn_ram_sp.sv tvn_ram_1r1w.sv tvn_sram_macro.sv tvn_regfile_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tvn_rbd_free_ram.sv tvn_rbd_table.sv tvn_rbd_slot.sv tvn_rbd_accum.sv tvn_rbd.sv tvn_rbd_formal.sv
prep -top tvn_rbd_formal
# the cover search needs no assertion, and its traces are written far sooner
# with the small arrays as flops
cover: chformal -assert -remove
cover: memory_map
opt_clean

[files]
../../rtl/common/tvn_pkg.sv
../../rtl/common/tvn_code_pkg.sv
../../rtl/common/tvn_macro_pkg.sv
../../rtl/common/tvn_rbd_reserve_if.sv
../../rtl/common/tvn_peer_if.sv
../../rtl/common/tvn_accumulate_if.sv
../../rtl/common/tvn_source_if.sv
../../rtl/common/tvn_rbd_regs_if.sv
../../rtl/common/tvn_accept_if.sv
../../rtl/common/tvn_kill_if.sv
../../rtl/common/tvn_config_if.sv
../../rtl/common/tvn_event_if.sv
../../rtl/common/tvn_keep_copy.sv
../../rtl/common/tvn_ram_row_select.sv
../../rtl/common/tvn_ram_sp.sv
../../rtl/common/tvn_ram_1r1w.sv
../../rtl/common/tvn_sram_macro.sv
../../rtl/common/tvn_regfile_macro.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
tvn_rbd_free_ram.sv
../../rtl/rbd/tvn_rbd_table.sv
../../rtl/rbd/tvn_rbd_slot.sv
../../rtl/rbd/tvn_rbd_accum.sv
../../rtl/rbd/tvn_rbd.sv
tvn_rbd_formal.sv
