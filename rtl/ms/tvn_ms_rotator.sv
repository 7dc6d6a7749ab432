module tvn_ms_rotator #(
    parameter int unsigned Z = 512,
    parameter int unsigned LaneWidth = 7
) (
    input logic clk,
    input logic [Z*LaneWidth-1:0] data_in,
    input logic [$clog2(Z)-1:0] shift,
    output logic [Z*LaneWidth-1:0] data_out
);

  localparam int unsigned ShiftWidth = $clog2(Z);
  localparam int unsigned LowBits = ShiftWidth / 2;
  localparam int unsigned HighBits = ShiftWidth - LowBits;

  typedef logic [LaneWidth-1:0] lane_t;

  lane_t lanes_in[Z];
  lane_t low_rotated[Z];
  lane_t middle[Z];
  lane_t lanes_out[Z];
  logic [HighBits-1:0] high_shift;

  for (genvar i = 0; i < Z; i++) begin : g_unpack
    assign lanes_in[i] = data_in[i*LaneWidth+:LaneWidth];
    assign data_out[i*LaneWidth+:LaneWidth] = lanes_out[i];
  end

  // output lane i takes input lane (i + shift) mod Z, low shift bits first
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      low_rotated[i] = lanes_in[(i+int'(shift[LowBits-1:0]))%Z];
    end
  end

  always_ff @(posedge clk) begin
    middle <= low_rotated;
    high_shift <= shift[ShiftWidth-1:LowBits];
  end

  // high shift bits after it
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      lanes_out[i] = middle[(i+(int'(high_shift)<<LowBits))%Z];
    end
  end

endmodule
