module tvn_bf_popcount_formal #(
    parameter int unsigned Width = 128
) (
    input logic clk,
    input logic [Width-1:0] data_in
);

  localparam int unsigned CountWidth = $clog2(Width + 1);
  localparam int unsigned Latency = 3;

  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] expected[Latency];
  logic [1:0] filled = '0;

  tvn_bf_popcount #(
      .Width(Width)
  ) dut (
      .clk(clk),
      .data_in(data_in),
      .count(count)
  );

  // reference count, delayed by the pipeline
  always_ff @(posedge clk) begin
    expected[0] <= CountWidth'($countones(data_in));
    for (int i = 1; i < Latency; i++) begin
      expected[i] <= expected[i-1];
    end
    if (filled != 2'(Latency)) begin
      filled <= filled + 1'b1;
    end
  end

  always_comb begin
    if (filled == 2'(Latency)) begin
      assert (count == expected[Latency-1]);
    end
  end

endmodule
