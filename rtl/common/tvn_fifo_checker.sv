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
    input logic [$clog2(Depth+1)-1:0] count,
    input logic [(Depth > 1 ? $clog2(Depth) : 1)-1:0] head,
    input logic [(Depth > 1 ? $clog2(Depth) : 1)-1:0] tail,
    input logic [Width-1:0] entries[Depth]
);

  localparam int unsigned IndexWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SumWidth = CountWidth + 1;

  logic push;
  logic pop;
  logic [SumWidth-1:0] head_plus_count;
  logic [IndexWidth-1:0] expected_tail;
  logic [Width-1:0] shadow[$];
  logic [Depth-1:0][IndexWidth-1:0] slot;
  logic [Depth-1:0][SumWidth-1:0] head_plus_slot;

  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  assign head_plus_count = SumWidth'(head) + SumWidth'(count);
  assign expected_tail = IndexWidth'(head_plus_count >= SumWidth'(Depth) ?
      head_plus_count - SumWidth'(Depth) : head_plus_count);

  // ring position of the k-th oldest entry
  for (genvar k = 0; k < Depth; k++) begin : g_ring
    assign head_plus_slot[k] = SumWidth'(head) + SumWidth'(k);
    assign slot[k] = IndexWidth'(head_plus_slot[k] >= SumWidth'(Depth) ?
        head_plus_slot[k] - SumWidth'(Depth) : head_plus_slot[k]);
  end

  // reference contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (pop) void'(shadow.pop_front());
      if (push) shadow.push_back(push_data);
    end
  end

  // both sides closed in reset
  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !push_ready && !pop_valid);

  // occupancy
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));

  full_refuses_push :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(Depth) |-> !push_ready);

  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != CountWidth'(Depth)));

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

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

  // ring pointers
  head_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) CountWidth'(head) < CountWidth'(Depth));

  pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n) tail == expected_tail);

  // contents and order
  pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == shadow[0]);

  for (genvar k = 0; k < Depth; k++) begin : g_slot
    entry_in_place :
    assert property (@(posedge clk) disable iff (!rst_n)
        CountWidth'(k) < count |-> entries[slot[k]] == shadow[k]);
  end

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
