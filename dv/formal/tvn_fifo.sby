[tasks]
depth1
depth3
depth4
depth32

[options]
mode prove
depth1: depth 4
depth3: depth 6
depth4: depth 8
depth32: depth 6

[engines]
smtbmc yices

[script]
depth1: read_slang -G Depth=1 --top tvn_fifo_formal tvn_keep_copy.sv tvn_fifo.sv tvn_fifo_formal.sv
depth3: read_slang -G Depth=3 --top tvn_fifo_formal tvn_keep_copy.sv tvn_fifo.sv tvn_fifo_formal.sv
depth4: read_slang -G Depth=4 --top tvn_fifo_formal tvn_keep_copy.sv tvn_fifo.sv tvn_fifo_formal.sv
depth32: read_slang -G Depth=32 --top tvn_fifo_formal tvn_keep_copy.sv tvn_fifo.sv tvn_fifo_formal.sv
prep -top tvn_fifo_formal

[files]
../../rtl/common/tvn_keep_copy.sv
../../rtl/common/tvn_fifo.sv
tvn_fifo_formal.sv
