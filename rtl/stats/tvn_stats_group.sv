module tvn_stats_group #(
    parameter int unsigned Count = 8,
    parameter int unsigned LowWidth = 10,
    localparam int unsigned IndexWidth = $clog2(Count)
) (
    input logic clk,
    input logic rst_n,

    // events and clears
    input logic hit_valid,
    input logic [IndexWidth-1:0] hit_index,
    input logic clear_valid,
    input logic [IndexWidth-1:0] clear_index,

    // register read
    input logic [IndexWidth-1:0] read_index,
    output logic [LowWidth-1:0] read_low,
    output logic read_carry,
    output logic read_known,

    // carries toward the high parts in the macro
    output logic [Count-1:0] carry,
    output logic [Count-1:0] known,
    input logic carry_done,
    input logic [IndexWidth-1:0] carry_index,
    input logic carry_full
);

  // low parts of the counters in flops, the high parts in the macro
  logic [LowWidth-1:0] low[Count];
  logic [Count-1:0] full;
  logic [LowWidth-1:0] hit_low;
  logic hit_wraps;
  logic hit_blocked;
  logic read_hit;

  assign hit_low = low[hit_index];
  assign hit_wraps = &hit_low;
  assign hit_blocked = full[hit_index] && hit_wraps;

  // A clear of one counter drops the increment of the event before it, which
  // reaches this stage in the cycle of the write strobe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < Count; k++) begin
        low[k] <= '0;
      end
      carry <= '0;
      known <= '0;
      full  <= '0;
    end else begin
      for (int unsigned k = 0; k < Count; k++) begin
        if (clear_valid && clear_index == IndexWidth'(k)) begin
          low[k]   <= '0;
          carry[k] <= 1'b0;
          known[k] <= 1'b0;
          full[k]  <= 1'b0;
        end else begin
          if (hit_valid && hit_index == IndexWidth'(k) && !hit_blocked) begin
            low[k] <= hit_low + LowWidth'(1);
          end

          if (hit_valid && hit_index == IndexWidth'(k) && hit_wraps && !hit_blocked) begin
            carry[k] <= 1'b1;
          end else if (carry_done && carry_index == IndexWidth'(k)) begin
            carry[k] <= 1'b0;
          end

          if (carry_done && carry_index == IndexWidth'(k)) begin
            known[k] <= 1'b1;
            full[k]  <= carry_full;
          end
        end
      end
    end
  end

  // The register read also takes the event that lands in its own cycle, so
  // that it holds every event registered before its strobe. A wrap of that
  // event shows as a carry, since a counter never wraps with a carry waiting.
  assign read_hit   = hit_valid && hit_index == read_index && !hit_blocked;
  assign read_low   = read_hit ? hit_low + LowWidth'(1) : low[read_index];
  assign read_carry = carry[read_index] || (read_hit && hit_wraps);
  assign read_known = known[read_index];

endmodule
