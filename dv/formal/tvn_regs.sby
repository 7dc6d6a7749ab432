[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc yices

[script]
read_slang --top tvn_regs_formal tvn_pkg.sv tvn_config_if.sv tvn_table_if.sv tvn_event_if.sv tvn_write_report_if.sv tvn_rbd_regs_if.sv tvn_regs.sv tvn_regs_formal.sv
prep -top tvn_regs_formal

[files]
../../rtl/common/tvn_pkg.sv
../../rtl/common/tvn_config_if.sv
../../rtl/common/tvn_table_if.sv
../../rtl/common/tvn_event_if.sv
../../rtl/common/tvn_write_report_if.sv
../../rtl/common/tvn_rbd_regs_if.sv
../../rtl/regs/tvn_regs.sv
tvn_regs_formal.sv
