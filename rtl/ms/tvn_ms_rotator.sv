module tvn_ms_rotator
  import tvn_ms_pkg::LanesPerShiftCopy;
#(
    parameter int unsigned Z = 512,
    parameter int unsigned LaneWidth = 7
) (
    input logic clk,
    input logic [Z*LaneWidth-1:0] data_in,
    // shift of the data that arrives in the next cycle
    input logic [$clog2(Z)-1:0] shift_next,
    output logic [Z*LaneWidth-1:0] data_out
);

  localparam int unsigned ShiftWidth = $clog2(Z);
  localparam int unsigned LowBits = ShiftWidth / 2;
  localparam int unsigned Copies = Z / LanesPerShiftCopy;

  typedef logic [LaneWidth-1:0] lane_t;

  lane_t stage[ShiftWidth+1][Z]  /* verilator split_var */;
  lane_t middle[Z];

  // shift copies, kept apart so that synthesis does not merge them
  for (genvar g = 0; g < Copies; g++) begin : g_shift
    logic [ShiftWidth-1:0] shift;
    logic [ShiftWidth-1:LowBits] high_shift;

    (* keep *)
    always_ff @(posedge clk) begin
      shift <= shift_next;
      high_shift <= shift[ShiftWidth-1:LowBits];
    end
  end

  for (genvar i = 0; i < Z; i++) begin : g_unpack
    assign stage[0][i] = data_in[i*LaneWidth+:LaneWidth];
    assign data_out[i*LaneWidth+:LaneWidth] = stage[ShiftWidth][i];
  end

  always_ff @(posedge clk) begin
    middle <= stage[LowBits];
  end

  // output lane i takes input lane (i + shift) mod Z, one shift bit a level, low bits first
  for (genvar k = 0; k < ShiftWidth; k++) begin : g_level
    for (genvar i = 0; i < Z; i++) begin : g_lane
      localparam int unsigned Copy = i / LanesPerShiftCopy;
      localparam int unsigned From = (i + (1 << k)) % Z;

      if (k < LowBits) begin : g_low
        assign stage[k+1][i] = g_shift[Copy].shift[k] ? stage[k][From] : stage[k][i];
      end else if (k == LowBits) begin : g_middle
        assign stage[k+1][i] = g_shift[Copy].high_shift[k] ? middle[From] : middle[i];
      end else begin : g_high
        assign stage[k+1][i] = g_shift[Copy].high_shift[k] ? stage[k][From] : stage[k][i];
      end
    end
  end

endmodule
