module tvn_stats_checker
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic done_valid,
    input status_e done_status,
    input tier_e done_tier,
    input logic bf_valid,
    input logic [BfPassWidth-1:0] bf_passes,
    input logic ms_valid,
    input logic [IterWidth-1:0] ms_iterations,
    input logic access_read,
    input logic access_write,
    input logic [ApbDataWidth-1:0] access_rdata,
    input logic [4:0] word_in_group
);

  // event values stay inside their groups
  done_tier_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_tier <= TierFail);

  done_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_status <= StatusCancelled);

  bf_passes_known :
  assert property (@(posedge clk) disable iff (!rst_n) bf_valid |-> 32'(bf_passes) <= BfPassCapMax);

  ms_iterations_known :
  assert property (@(posedge clk) disable iff (!rst_n) ms_valid |-> 32'(ms_iterations) <= IterCap);

  // table access
  one_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) !(access_read && access_write));

  word_in_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_in_group));

  unlisted_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_read && word_in_group == '0 |=> access_rdata == '0);

  rdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) !access_read |=> $stable(access_rdata));

endmodule
