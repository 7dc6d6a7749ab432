[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -G Z=64 --blackboxed-module tvn_ram_sp --blackboxed-module tvn_ram_1r1w --top tvn_sched_formal tvn_pkg.sv tvn_code_pkg.sv tvn_macro_pkg.sv tvn_hard_buf_if.sv tvn_job_if.sv tvn_decode_result_if.sv tvn_map_if.sv tvn_ms_ctrl_if.sv tvn_source_if.sv tvn_soft_read_if.sv tvn_stats_if.sv tvn_config_if.sv tvn_kill_if.sv tvn_ram_sp.sv tvn_ram_1r1w.sv tvn_regfile_macro.sv tvn_sram_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv tvn_keep_copy.sv tvn_fifo.sv tvn_sched_reader.sv tvn_sched_soft_queue.sv tvn_sched_load.sv tvn_sched_bypass.sv tvn_sched_store.sv tvn_sched_flip.sv tvn_sched.sv tvn_sched_props.sv tvn_sched_formal.sv
hierarchy -top tvn_sched_formal
# buffer contents are left free, since ownership never depends on them
cutpoint -blackbox
prep -top tvn_sched_formal

[files]
../../rtl/common/tvn_pkg.sv
../../rtl/common/tvn_code_pkg.sv
../../rtl/common/tvn_macro_pkg.sv
../../rtl/common/tvn_hard_buf_if.sv
../../rtl/common/tvn_job_if.sv
../../rtl/common/tvn_decode_result_if.sv
../../rtl/common/tvn_map_if.sv
../../rtl/common/tvn_ms_ctrl_if.sv
../../rtl/common/tvn_source_if.sv
../../rtl/common/tvn_soft_read_if.sv
../../rtl/common/tvn_stats_if.sv
../../rtl/common/tvn_config_if.sv
../../rtl/common/tvn_kill_if.sv
../../rtl/common/tvn_ram_sp.sv
../../rtl/common/tvn_ram_1r1w.sv
../../rtl/common/tvn_regfile_macro.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/common/tvn_sram_macro.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_256x34.sv
../../rtl/macros/fakeram7_64x21.sv
../../rtl/macros/fakeram7_64x25.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeram7_64x28.sv
../../rtl/common/tvn_keep_copy.sv
../../rtl/common/tvn_fifo.sv
../../rtl/sched/tvn_sched_reader.sv
../../rtl/sched/tvn_sched_soft_queue.sv
../../rtl/sched/tvn_sched_load.sv
../../rtl/sched/tvn_sched_bypass.sv
../../rtl/sched/tvn_sched_store.sv
../../rtl/sched/tvn_sched_flip.sv
../../rtl/sched/tvn_sched.sv
tvn_sched_props.sv
tvn_sched_formal.sv
