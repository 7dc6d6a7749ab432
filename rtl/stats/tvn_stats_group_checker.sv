module tvn_stats_group_checker #(
    parameter int unsigned Count = 8,
    parameter int unsigned LowWidth = 10,
    localparam int unsigned IndexWidth = $clog2(Count)
) (
    input logic clk,
    input logic rst_n,
    input logic hit_valid,
    input logic [IndexWidth-1:0] hit_index,
    input logic clear_valid,
    input logic [IndexWidth-1:0] clear_index,
    input logic [IndexWidth-1:0] read_index,
    input logic [LowWidth-1:0] read_low,
    input logic read_carry,
    input logic [LowWidth-1:0] low[Count],
    input logic [Count-1:0] carry,
    input logic [Count-1:0] known,
    input logic [Count-1:0] full,
    input logic carry_done,
    input logic [IndexWidth-1:0] carry_index
);

  logic [Count-1:0] hit_here;
  logic [Count-1:0] clear_here;
  logic [Count-1:0] done_here;
  logic [Count-1:0] wraps;
  logic [Count-1:0] saturated;
  logic [Count-1:0][LowWidth-1:0] low_flat;

  logic read_low_checked;
  logic read_carry_checked;
  logic [IndexWidth-1:0] read_index_last;
  logic [LowWidth-1:0] read_low_last;
  logic read_carry_last;

  // read port of the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_low_checked   <= 1'b0;
      read_carry_checked <= 1'b0;
    end else begin
      read_low_checked <= 32'(read_index) < Count && !clear_valid;
      read_carry_checked <= 32'(read_index) < Count && !clear_valid &&
          !(carry_done && carry_index == read_index);
    end
  end

  always_ff @(posedge clk) begin
    read_index_last <= read_index;
    read_low_last   <= read_low;
    read_carry_last <= read_carry;
  end

  // per-counter terms at module level, because Verilator 5.052 misreads
  // generate-block signals inside |=> properties
  for (genvar k = 0; k < Count; k++) begin : g_flat
    assign hit_here[k]   = hit_valid && hit_index == IndexWidth'(k);
    assign clear_here[k] = clear_valid && clear_index == IndexWidth'(k);
    assign done_here[k]  = carry_done && carry_index == IndexWidth'(k);
    assign wraps[k]      = &low[k];
    assign saturated[k]  = full[k] && wraps[k];
    assign low_flat[k]   = low[k];
  end

  // the read port shows the counter as it stands after this cycle
  read_low_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_low_checked |-> low_flat[read_index_last] == read_low_last);

  read_carry_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_carry_checked |-> carry[read_index_last] == read_carry_last);

  hit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid |-> 32'(hit_index) < Count);

  clear_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> 32'(clear_index) < Count);

  done_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) carry_done |-> 32'(carry_index) < Count);

  for (genvar k = 0; k < Count; k++) begin : g_counter
    clear_to_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_here[k] |=> low_flat[k] == '0 && !carry[k] && !known[k] && !full[k]);

    step_of_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_here[k] && hit_here[k] && !saturated[k] |=> low_flat[k] == $past(
        low_flat[k]
    ) + LowWidth'(1));

    // a carry still on its way to the macro would be lost
    carry_never_doubled :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_here[k] && hit_here[k] && wraps[k] && !full[k] |-> !carry[k]);

    wrap_raises_carry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_here[k] && hit_here[k] && wraps[k] && !full[k] |=> carry[k]);

    done_only_when_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) done_here[k] |-> carry[k]);

    saturated_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_here[k] && saturated[k] |=> saturated[k]);

    idle_holds :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_here[k] && !hit_here[k] |=> $stable(
        low_flat[k]
    ));
  end

endmodule
