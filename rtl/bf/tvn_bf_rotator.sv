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

  logic [Z-1:0] low_stage[LowBits+1];
  logic [Z-1:0] middle;
  logic [Z-1:0] high_stage[HighBits+1];
  logic [HighBits-1:0] high_amount;

  // output lane i takes input lane (i + amount) mod Z, one mux stage per amount bit
  assign low_stage[0] = data_in;

  for (genvar step = 0; step < LowBits; step++) begin : g_low
    localparam int unsigned Distance = 1 << step;

    assign low_stage[step+1] = amount[step] ?
        {low_stage[step][Distance-1:0], low_stage[step][Z-1:Distance]} : low_stage[step];
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      middle <= low_stage[LowBits];
      high_amount <= amount[AmountWidth-1:LowBits];
    end
  end

  assign high_stage[0] = middle;

  for (genvar step = 0; step < HighBits; step++) begin : g_high
    localparam int unsigned Distance = 1 << (LowBits + step);

    assign high_stage[step+1] = high_amount[step] ?
        {high_stage[step][Distance-1:0], high_stage[step][Z-1:Distance]} : high_stage[step];
  end

  assign data_out = high_stage[HighBits];

endmodule
