[gold]
read_slang --top tvn_seq_ladder \
  gold/rtl/common/tvn_pkg.sv \
  gold/rtl/seq/tvn_seq_pkg.sv \
  gold/rtl/seq/tvn_seq_ladder.sv
prep -top tvn_seq_ladder
opt_clean

[gate]
read_slang --top tvn_seq_ladder \
  gate/rtl/common/tvn_pkg.sv \
  gate/rtl/seq/tvn_seq_pkg.sv \
  gate/rtl/seq/tvn_seq_ladder.sv
prep -top tvn_seq_ladder
opt_clean

[strategy sat]
use sat
depth 1
timeout 60
