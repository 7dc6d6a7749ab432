[tasks]
w64
w128
w576

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
w64: read_slang -G Width=64 --top tvn_bf_popcount_formal tvn_bf_popcount.sv tvn_bf_popcount_formal.sv
w128: read_slang -G Width=128 --top tvn_bf_popcount_formal tvn_bf_popcount.sv tvn_bf_popcount_formal.sv
w576: read_slang -G Width=576 --top tvn_bf_popcount_formal tvn_bf_popcount.sv tvn_bf_popcount_formal.sv
prep -top tvn_bf_popcount_formal
# arrays are mapped to flops as in synthesis, where an out-of-range write lands on a real word
memory

[files]
../../rtl/bf/tvn_bf_popcount.sv
tvn_bf_popcount_formal.sv
