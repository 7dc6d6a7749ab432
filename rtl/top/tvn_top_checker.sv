module tvn_top_checker
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic [TagCount-1:0] seq_busy,
    input logic [TagCount-1:0] syn_busy,
    input logic [TagCount-1:0] sched_busy,
    input logic [TagCount-1:0] ms_busy,
    input logic [TagCount-1:0] out_busy,
    input logic [TagCount-1:0] asm_busy,
    input logic [TagCount-1:0] trk_busy,
    input logic [TagCount-1:0] rbd_busy
);

  logic [TagCount-1:0] unit_busy;

  assign unit_busy = seq_busy | syn_busy | sched_busy | ms_busy | out_busy | asm_busy | trk_busy
      | rbd_busy;

  // The context manager takes the unit busy flags into the idle flag a cycle late, which
  // holds only while no unit becomes busy without a busy tag or busy unit the cycle before.
  idle_without_unit_busy :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> unit_busy == '0);

endmodule
