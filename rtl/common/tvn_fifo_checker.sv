module tvn_fifo_checker #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit CheckPushHold = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic [Width-1:0] push_data,
    input logic pop_valid,
    input logic pop_ready,
    input logic [Width-1:0] pop_data,
    input logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // occupancy
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));

  full_refuses_push :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(Depth) |-> !push_ready);

  empty_offers_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop_valid);

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )));

  // pop side holds until taken
  pop_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ));

  // a push refused while full must be held, or it is lost
  if (CheckPushHold) begin : g_push_hold
    push_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid && !push_ready |=> push_valid && $stable(
        push_data
    ));
  end

endmodule
