module tvn_stats_group_checker #(
    parameter int unsigned Count = 8,
    parameter int unsigned CounterWidth = 32,
    localparam int unsigned IndexWidth = $clog2(Count)
) (
    input logic clk,
    input logic rst_n,
    input logic hit_valid,
    input logic [IndexWidth-1:0] hit_index,
    input logic clear_valid,
    input logic [IndexWidth-1:0] clear_index,
    input logic [CounterWidth-1:0] counts[Count]
);

  logic [Count-1:0] hit_here;
  logic [Count-1:0] clear_here;
  logic [Count-1:0] saturated;
  logic [Count-1:0][CounterWidth-1:0] count_flat;

  // per-counter terms at module level, because Verilator 5.052 misreads
  // generate-block signals inside |=> properties
  for (genvar k = 0; k < Count; k++) begin : g_flat
    assign hit_here[k]   = hit_valid && hit_index == IndexWidth'(k);
    assign clear_here[k] = clear_valid && clear_index == IndexWidth'(k);
    assign saturated[k]  = &counts[k];
    assign count_flat[k] = counts[k];
  end

  hit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid |-> 32'(hit_index) < Count);

  clear_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> 32'(clear_index) < Count);

  for (genvar k = 0; k < Count; k++) begin : g_counter
    clear_to_zero :
    assert property (@(posedge clk) disable iff (!rst_n) clear_here[k] |=> count_flat[k] == '0);

    step_of_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_here[k] && hit_here[k] && !saturated[k] |=> count_flat[k] == $past(
        count_flat[k]
    ) + CounterWidth'(1));

    saturated_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_here[k] && saturated[k] |=> saturated[k]);

    idle_holds :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_here[k] && !hit_here[k] |=> $stable(
        count_flat[k]
    ));
  end

endmodule
