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
  localparam int unsigned LowLevels = (LowBits + 1) / 2;
  localparam int unsigned Levels = LowLevels + (ShiftWidth - LowBits + 1) / 2;
  localparam int unsigned Copies = Z / LanesPerShiftCopy;

  typedef logic [LaneWidth-1:0] lane_t;

  lane_t stage[Levels+1][Z]  /* verilator split_var */;
  lane_t middle[Z];

  // Each level takes two shift bits, or the last bit of a half, and picks one of four
  // lanes by a one-hot select, which maps to two AND-OR gates a bit.
  function automatic int unsigned level_bit(input int unsigned level);
    return level < LowLevels ? 2 * level : LowBits + 2 * (level - LowLevels);
  endfunction

  function automatic logic [3:0] level_select(input logic [ShiftWidth-1:0] shift,
                                              input int unsigned level);
    logic [1:0] pair;
    pair = 2'(shift >> level_bit(level));
    if (level_bit(level) + 1 == (level < LowLevels ? LowBits : ShiftWidth)) begin
      pair[1] = 1'b0;
    end
    return 4'b0001 << pair;
  endfunction

  // shift copies, kept apart so that synthesis does not merge them
  for (genvar g = 0; g < Copies; g++) begin : g_shift
    logic [ShiftWidth-1:LowBits] high_shift;
    logic [Levels-1:0][3:0] select;
    logic [LowLevels-1:0][3:0] low_select_next;
    logic [Levels-LowLevels-1:0][3:0] high_select_next;

    always_comb begin
      for (int level = 0; level < LowLevels; level++) begin
        low_select_next[level] = level_select(shift_next, level);
      end
      for (int level = LowLevels; level < Levels; level++) begin
        high_select_next[level-LowLevels] = level_select({high_shift, LowBits'(0)}, level);
      end
    end

    tvn_keep_copy #(
        .Width(4 * LowLevels)
    ) u_low_select (
        .clk(clk),
        .rst_n(1'b1),
        .en(1'b1),
        .d(low_select_next),
        .q(select[LowLevels-1:0])
    );

    tvn_keep_copy #(
        .Width(ShiftWidth - LowBits)
    ) u_high_shift (
        .clk(clk),
        .rst_n(1'b1),
        .en(1'b1),
        .d(shift_next[ShiftWidth-1:LowBits]),
        .q(high_shift)
    );

    tvn_keep_copy #(
        .Width(4 * (Levels - LowLevels))
    ) u_high_select (
        .clk(clk),
        .rst_n(1'b1),
        .en(1'b1),
        .d(high_select_next),
        .q(select[Levels-1:LowLevels])
    );
  end

  for (genvar i = 0; i < Z; i++) begin : g_unpack
    assign stage[0][i] = data_in[i*LaneWidth+:LaneWidth];
    assign data_out[i*LaneWidth+:LaneWidth] = stage[Levels][i];
  end

  always_ff @(posedge clk) begin
    middle <= stage[LowLevels];
  end

  // output lane i takes input lane (i + shift) mod Z, low bits first
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Step = 1 << level_bit(level);

    for (genvar i = 0; i < Z; i++) begin : g_lane
      logic [3:0] select;
      lane_t from[4];

      assign select = g_shift[i/LanesPerShiftCopy].select[level];

      for (genvar k = 0; k < 4; k++) begin : g_from
        if (level == LowLevels) begin : g_middle
          assign from[k] = middle[(i+k*Step)%Z];
        end else begin : g_stage
          assign from[k] = stage[level][(i+k*Step)%Z];
        end
      end

      assign stage[level+1][i] = ({LaneWidth{select[0]}} & from[0]) |
          ({LaneWidth{select[1]}} & from[1]) | ({LaneWidth{select[2]}} & from[2]) |
          ({LaneWidth{select[3]}} & from[3]);
    end
  end

endmodule
