module tvn_stats_lint
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic done_valid,
    input logic [DieWidth-1:0] done_die,
    input status_e done_status,
    input tier_e done_tier,
    input logic bf_valid,
    input logic [BfPassWidth-1:0] bf_passes,
    input logic ms_valid,
    input logic [IterWidth-1:0] ms_iterations,
    input logic table_read,
    input logic table_write,
    input logic [6:0] table_addr,
    input logic [ApbDataWidth-1:0] table_wdata,
    output logic [ApbDataWidth-1:0] table_rdata
);

  tvn_stats_if stats_bus ();
  tvn_table_if #(.AddrWidth(7)) table_bus ();

  assign stats_bus.done_valid = done_valid;
  assign stats_bus.done_die = done_die;
  assign stats_bus.done_status = done_status;
  assign stats_bus.done_tier = done_tier;
  assign stats_bus.bf_valid = bf_valid;
  assign stats_bus.bf_passes = bf_passes;
  assign stats_bus.ms_valid = ms_valid;
  assign stats_bus.ms_iterations = ms_iterations;
  assign table_bus.read = table_read;
  assign table_bus.write = table_write;
  assign table_bus.addr = table_addr;
  assign table_bus.wdata = table_wdata;
  assign table_rdata = table_bus.rdata;

  tvn_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .events(stats_bus),
      .access(table_bus)
  );

endmodule
