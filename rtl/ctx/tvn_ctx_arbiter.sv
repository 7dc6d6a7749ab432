module tvn_ctx_arbiter #(
    parameter int unsigned Count = 32,
    localparam int unsigned IndexWidth = $clog2(Count)
) (
    input logic clk,
    input logic rst_n,
    input logic [Count-1:0] request,
    input logic advance,
    output logic found,
    output logic [Count-1:0] grant,
    output logic [IndexWidth-1:0] index
);

  logic [Count-1:0] after_last;
  logic [Count-1:0] masked;
  logic [Count-1:0] candidates;

  if (Count > tvn_pkg::BitSearchWidth) begin : g_count_check
    $error("tvn_ctx_arbiter takes at most %0d requests", tvn_pkg::BitSearchWidth);
  end

  // round robin from the position after the last grant
  assign masked = request & after_last;
  assign candidates = |masked ? masked : request;
  assign grant = candidates & (~candidates + 1'b1);
  assign index = IndexWidth'(tvn_pkg::lowest_set_bit(tvn_pkg::BitSearchWidth'(candidates)));
  assign found = |request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last <= '0;
    end else if (advance) begin
      for (int i = 0; i < Count; i++) begin
        after_last[i] <= IndexWidth'(i) > index;
      end
    end
  end

endmodule
