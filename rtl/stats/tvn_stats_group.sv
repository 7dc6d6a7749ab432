module tvn_stats_group #(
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
    input logic [IndexWidth-1:0] read_index,
    output logic [CounterWidth-1:0] read_value
);

  logic [CounterWidth-1:0] counts[Count];
  logic [CounterWidth-1:0] hit_count;
  logic [CounterWidth-1:0] bumped;

  // one shared incrementer for the group
  assign hit_count = counts[hit_index];
  assign bumped = &hit_count ? hit_count : hit_count + CounterWidth'(1);

  // a clear of one counter drops the increment of the event before it, which
  // reaches this stage in the cycle of the write strobe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < Count; k++) begin
        counts[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < Count; k++) begin
        if (clear_valid && clear_index == IndexWidth'(k)) begin
          counts[k] <= '0;
        end else if (hit_valid && hit_index == IndexWidth'(k)) begin
          counts[k] <= bumped;
        end
      end
    end
  end

  assign read_value = counts[read_index];

endmodule
