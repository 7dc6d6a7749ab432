module tvn_bf_rotator #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic enable,
    input logic [Z-1:0] data_in,
    input logic [$clog2(Z)-1:0] amount,
    output logic [Z-1:0] data_out
);

  localparam int unsigned AmountWidth = $clog2(Z);
  localparam int unsigned LowBits = AmountWidth / 2;
  localparam int unsigned HighBits = AmountWidth - LowBits;

  logic [Z-1:0] low_rotated;
  logic [Z-1:0] middle;
  logic [HighBits-1:0] high_amount;

  // output lane i takes input lane (i + amount) mod Z, low amount bits first
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      low_rotated[i] = data_in[(i+int'(amount[LowBits-1:0]))%Z];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      middle <= low_rotated;
      high_amount <= amount[AmountWidth-1:LowBits];
    end
  end

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      data_out[i] = middle[(i+(int'(high_amount)<<LowBits))%Z];
    end
  end

endmodule
