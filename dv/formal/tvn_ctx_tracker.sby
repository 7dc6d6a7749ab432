[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 34

[engines]
# yices does not finish the induction step once discard requests compare owners across entries
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top tvn_ctx_tracker_formal tvn_pkg.sv tvn_read_alloc_if.sv tvn_read_lookup_if.sv tvn_ctx_tracker.sv tvn_ctx_tracker_formal.sv
prep -top tvn_ctx_tracker_formal
memory_map
opt -fast

[files]
../../rtl/common/tvn_pkg.sv
../../rtl/common/tvn_read_alloc_if.sv
../../rtl/common/tvn_read_lookup_if.sv
../../rtl/ctx/tvn_ctx_tracker.sv
tvn_ctx_tracker_formal.sv
