[gold]
read_slang --allow-toplevel-iface-ports --top tvn_seq \
  gold/rtl/common/tvn_pkg.sv \
  gold/rtl/seq/tvn_seq_pkg.sv \
  gold/rtl/common/tvn_start_if.sv \
  gold/rtl/common/tvn_outcome_if.sv \
  gold/rtl/common/tvn_read_alloc_if.sv \
  gold/rtl/common/tvn_read_done_if.sv \
  gold/rtl/common/tvn_job_if.sv \
  gold/rtl/common/tvn_decode_result_if.sv \
  gold/rtl/common/tvn_crc_result_if.sv \
  gold/rtl/common/tvn_kill_if.sv \
  gold/rtl/common/tvn_config_if.sv \
  gold/rtl/common/tvn_table_if.sv \
  gold/rtl/common/tvn_fifo.sv \
  gold/rtl/seq/tvn_seq_retry_table.sv \
  gold/rtl/seq/tvn_seq_job_queue.sv \
  gold/rtl/seq/tvn_seq.sv
prep -top tvn_seq
memory
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports --top tvn_seq \
  gate/rtl/common/tvn_pkg.sv \
  gate/rtl/seq/tvn_seq_pkg.sv \
  gate/rtl/common/tvn_start_if.sv \
  gate/rtl/common/tvn_outcome_if.sv \
  gate/rtl/common/tvn_read_alloc_if.sv \
  gate/rtl/common/tvn_read_done_if.sv \
  gate/rtl/common/tvn_job_if.sv \
  gate/rtl/common/tvn_decode_result_if.sv \
  gate/rtl/common/tvn_crc_result_if.sv \
  gate/rtl/common/tvn_kill_if.sv \
  gate/rtl/common/tvn_config_if.sv \
  gate/rtl/common/tvn_table_if.sv \
  gate/rtl/common/tvn_fifo.sv \
  gate/rtl/seq/tvn_seq_retry_table.sv \
  gate/rtl/seq/tvn_seq_job_queue.sv \
  gate/rtl/seq/tvn_seq.sv
prep -top tvn_seq
memory
opt_clean

[strategy sat]
use sat
depth 5
timeout 60

[strategy sby]
use sby
engine abc pdr
