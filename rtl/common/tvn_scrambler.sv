module tvn_scrambler
  import tvn_pkg::*;
#(
    parameter int unsigned Width = 128
) (
    input logic clk,

    input logic load,
    input logic [LfsrWidth-1:0] seed,
    input logic advance,

    output logic [Width-1:0] keystream
);

  typedef logic [Width-1:0][LfsrWidth-1:0] key_masks_t;
  typedef logic [LfsrWidth-1:0][LfsrWidth-1:0] square_matrix_t;

  // output of each step as a mask over the starting state
  function automatic key_masks_t key_masks();
    square_matrix_t state;
    key_masks_t masks;
    logic [LfsrWidth-1:0] feedback;
    for (int k = 0; k < LfsrWidth; k++) begin
      state[k] = LfsrWidth'(1) << k;
    end
    for (int j = 0; j < Width; j++) begin
      masks[j] = state[31];
      feedback = state[31] ^ state[21] ^ state[1] ^ state[0];
      for (int k = LfsrWidth - 1; k > 0; k--) begin
        state[k] = state[k-1];
      end
      state[0] = feedback;
    end
    return masks;
  endfunction

  // state after Width steps
  function automatic square_matrix_t advance_matrix();
    square_matrix_t state;
    logic [LfsrWidth-1:0] feedback;
    for (int k = 0; k < LfsrWidth; k++) begin
      state[k] = LfsrWidth'(1) << k;
    end
    for (int j = 0; j < Width; j++) begin
      feedback = state[31] ^ state[21] ^ state[1] ^ state[0];
      for (int k = LfsrWidth - 1; k > 0; k--) begin
        state[k] = state[k-1];
      end
      state[0] = feedback;
    end
    return state;
  endfunction

  localparam key_masks_t KeyMasks = key_masks();
  localparam square_matrix_t Advance = advance_matrix();

  logic [LfsrWidth-1:0] lfsr;
  logic [LfsrWidth-1:0] lfsr_next;

  for (genvar j = 0; j < Width; j++) begin : g_keystream
    assign keystream[j] = ^(lfsr & KeyMasks[j]);
  end

  for (genvar k = 0; k < LfsrWidth; k++) begin : g_lfsr_next
    assign lfsr_next[k] = ^(lfsr & Advance[k]);
  end

  // data-path state, loaded with the seed before the first step
  always_ff @(posedge clk) begin
    if (load) begin
      lfsr <= seed;
    end else if (advance) begin
      lfsr <= lfsr_next;
    end
  end

endmodule
