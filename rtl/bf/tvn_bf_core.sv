module tvn_bf_core #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic advance,

    input logic load_valid,
    input logic [$clog2(tvn_code_pkg::BaseRows)-1:0] load_row,
    input logic [Z-1:0] load_data,

    input logic issue_valid,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] issue_col,
    input logic [3:0] issue_pass,
    input logic signed [2:0] issue_threshold,
    input logic [Z-1:0] mask_data,

    output logic [tvn_code_pkg::BaseRows*Z-1:0] syndrome,

    output logic flip_valid,
    output logic [3:0] flip_pass,
    output logic flip_any,
    output logic mask_write_en,
    output logic [$clog2(tvn_code_pkg::BaseCols)-1:0] mask_write_col,
    output logic [Z-1:0] mask_write_data,

    output logic count_valid,
    output logic [Z-1:0] count_flips,
    output logic [Z-1:0] count_old,

    output logic success,
    output logic [3:0] success_passes
);

  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned ColWidth = $clog2(Cols);
  localparam int unsigned Slots = 4;
  localparam int unsigned AmountWidth = $clog2(Z);
  localparam int unsigned ZeroGroupWidth = 64;
  localparam int unsigned ZeroGroups = (Rows * Z + ZeroGroupWidth - 1) / ZeroGroupWidth;

  typedef logic [Cols-1:0][Slots-1:0][RowWidth-1:0] row_table_t;
  typedef logic [Cols-1:0][Slots-1:0][AmountWidth-1:0] amount_table_t;
  typedef logic [Cols-1:0][2:0] weight_table_t;
  typedef logic [Slots-1:0][Rows-1:0] slot_rows_t;

  // blocks of each column in increasing row order
  function automatic row_table_t block_rows();
    row_table_t table_out = '0;
    for (int c = 0; c < Cols; c++) begin
      int k = 0;
      for (int r = 0; r < Rows; r++) begin
        if (tvn_code_pkg::BaseShift[r][c] >= 0) begin
          table_out[c][k] = RowWidth'(r);
          k++;
        end
      end
    end
    return table_out;
  endfunction

  function automatic amount_table_t block_shifts();
    amount_table_t table_out = '0;
    for (int c = 0; c < Cols; c++) begin
      int k = 0;
      for (int r = 0; r < Rows; r++) begin
        if (tvn_code_pkg::BaseShift[r][c] >= 0) begin
          table_out[c][k] = AmountWidth'(tvn_code_pkg::BaseShift[r][c] % Z);
          k++;
        end
      end
    end
    return table_out;
  endfunction

  function automatic weight_table_t block_weights();
    weight_table_t table_out = '0;
    for (int c = 0; c < Cols; c++) begin
      for (int r = 0; r < Rows; r++) begin
        if (tvn_code_pkg::BaseShift[r][c] >= 0) table_out[c] = table_out[c] + 3'd1;
      end
    end
    return table_out;
  endfunction

  localparam row_table_t BlockRow = block_rows();
  localparam amount_table_t BlockShift = block_shifts();
  localparam weight_table_t BlockWeight = block_weights();

  // rows that each slot can hold over the whole base matrix
  function automatic slot_rows_t slot_rows();
    slot_rows_t rows_out = '0;
    for (int c = 0; c < Cols; c++) begin
      for (int k = 0; k < Slots; k++) begin
        if (3'(k) < BlockWeight[c]) rows_out[k][BlockRow[c][k]] = 1'b1;
      end
    end
    return rows_out;
  endfunction

  localparam slot_rows_t SlotRows = slot_rows();

  // fewest unsatisfied checks that flip a bit, from 2 u - w + (mask ? 1 : -1) >= threshold
  function automatic logic [2:0] flip_need(input logic signed [2:0] threshold,
                                           input logic [2:0] weight, input logic mask);
    logic signed [4:0] bound;
    bound = $signed({{2{threshold[2]}}, threshold}) + $signed({2'b00, weight}) +
        (mask ? -5'sd1 : 5'sd1);
    return bound <= 5'sd0 ? 3'd0 : 3'((bound + 5'sd1) >>> 1);
  endfunction

  typedef struct packed {
    logic valid;
    logic [ColWidth-1:0] col;
    logic [3:0] pass;
    logic [2:0] need_set;
    logic [2:0] need_clear;
    logic [2:0] weight;
    logic [Slots-1:0][RowWidth-1:0] rows;
    logic [Slots-1:0][AmountWidth-1:0] shifts;
  } stage_t;

  logic [Z-1:0] rows_q[Rows];

  stage_t stage0;
  stage_t stage1;
  stage_t stage2;
  // the last stage uses only rows, shifts and weight
  // verilator lint_off UNUSEDSIGNAL
  stage_t stage3;
  // verilator lint_on UNUSEDSIGNAL

  logic [Z-1:0] stage1_mask;
  logic [Z-1:0] stage2_flips;
  logic [Z-1:0] stage2_old;
  logic [Z-1:0] flips;

  logic [Z-1:0] forward_in[Slots];
  logic [Z-1:0] forward_out[Slots];
  logic [AmountWidth-1:0] forward_amount[Slots];
  logic [Z-1:0] back_out[Slots];

  logic [ZeroGroups-1:0] zero_groups;
  logic armed;
  logic history1;
  logic history2;
  logic stage2_any;
  logic [3:0] last_pass;

  for (genvar r = 0; r < Rows; r++) begin : g_flat
    assign syndrome[r*Z+:Z] = rows_q[r];
  end

  // column lookup at issue
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage0.valid <= 1'b0;
    end else begin
      stage0.valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      stage0.col <= issue_col;
      stage0.pass <= issue_pass;
      stage0.need_set <= flip_need(issue_threshold, BlockWeight[issue_col], 1'b1);
      stage0.need_clear <= flip_need(issue_threshold, BlockWeight[issue_col], 1'b0);
      stage0.weight <= BlockWeight[issue_col];
      stage0.rows <= BlockRow[issue_col];
      stage0.shifts <= BlockShift[issue_col];
    end
  end

  // pipeline stages move together
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage1.valid <= 1'b0;
      stage2.valid <= 1'b0;
      stage3.valid <= 1'b0;
    end else if (advance) begin
      stage1 <= stage0;
      stage2 <= stage1;
      stage3 <= stage2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage1_mask  <= mask_data;
      stage2_flips <= stage1.valid ? flips : '0;
      stage2_old   <= stage1_mask;
    end
  end

  // syndrome rows into lane order
  for (genvar k = 0; k < Slots; k++) begin : g_forward
    always_comb begin
      forward_in[k] = '0;
      for (int r = 0; r < Rows; r++) begin
        if (SlotRows[k][r] && stage0.rows[k] == RowWidth'(r)) forward_in[k] = rows_q[r];
      end
    end

    assign forward_amount[k] = stage0.shifts[k] == '0 ? '0 :
        AmountWidth'(Z - int'(stage0.shifts[k]));

    tvn_bf_rotator #(
        .Z(Z)
    ) u_forward (
        .clk(clk),
        .enable(advance),
        .data_in(forward_in[k]),
        .amount(forward_amount[k]),
        .data_out(forward_out[k])
    );
  end

  // flip scores
  // A score needs only x xor y, which is the flip mask itself, so the hard buffer is never read here.
  always_comb begin
    for (int lane = 0; lane < Z; lane++) begin
      logic [2:0] unsatisfied;
      unsatisfied = '0;
      for (int k = 0; k < Slots; k++) begin
        if (3'(k) < stage1.weight) unsatisfied = unsatisfied + 3'(forward_out[k][lane]);
      end
      flips[lane] = unsatisfied >= (stage1_mask[lane] ? stage1.need_set : stage1.need_clear);
    end
  end

  assign flip_valid = stage1.valid;
  assign flip_pass = stage1.pass;
  assign flip_any = stage1.valid && |flips;

  assign mask_write_en = advance && stage1.valid;
  assign mask_write_col = stage1.col;
  assign mask_write_data = stage1_mask ^ flips;

  // flips back into check order
  for (genvar k = 0; k < Slots; k++) begin : g_back
    tvn_bf_rotator #(
        .Z(Z)
    ) u_back (
        .clk(clk),
        .enable(advance),
        .data_in(stage2_flips),
        .amount(stage2.shifts[k]),
        .data_out(back_out[k])
    );
  end

  // syndrome register, loaded by rows, updated by landing flips
  always_ff @(posedge clk) begin
    if (load_valid) begin
      rows_q[load_row] <= load_data;
    end else if (advance && stage3.valid) begin
      for (int r = 0; r < Rows; r++) begin
        logic [Z-1:0] toggle;
        toggle = '0;
        for (int k = 0; k < Slots; k++) begin
          if (SlotRows[k][r] && 3'(k) < stage3.weight && stage3.rows[k] == RowWidth'(r))
            toggle = toggle ^ back_out[k];
        end
        rows_q[r] <= rows_q[r] ^ toggle;
      end
    end
  end

  assign count_valid = advance && stage2.valid;
  assign count_flips = stage2_flips;
  assign count_old   = stage2_old;

  // zero syndrome with nothing in flight, one advance late
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int g = 0; g < ZeroGroups; g++) begin
        zero_groups[g] <= |syndrome[g*ZeroGroupWidth+:ZeroGroupWidth];
      end
    end
  end

  assign stage2_any = stage2.valid && |stage2_flips;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      armed <= 1'b0;
      history1 <= 1'b0;
      history2 <= 1'b0;
      last_pass <= '0;
    end else if (advance) begin
      armed <= 1'b1;
      history1 <= stage2_any;
      history2 <= history1;
      if (stage2.valid) last_pass <= stage2.pass;
    end
  end

  assign success = advance && armed && !(|zero_groups) && !stage2_any && !history1 && !history2;
  assign success_passes = stage2.valid ? stage2.pass : last_pass;

endmodule
