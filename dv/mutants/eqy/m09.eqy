[gold]
read_slang gold/rtl/common/tvn_pkg.sv gold/rtl/ctx/tvn_ctx_arbiter.sv --top tvn_ctx_arbiter
prep -top tvn_ctx_arbiter
memory
opt_clean

[gate]
read_slang gate/rtl/common/tvn_pkg.sv gate/rtl/ctx/tvn_ctx_arbiter.sv --top tvn_ctx_arbiter
prep -top tvn_ctx_arbiter
memory
opt_clean

[strategy sat]
use sat
depth 5
timeout 60

[strategy sby]
use sby
engine abc pdr
