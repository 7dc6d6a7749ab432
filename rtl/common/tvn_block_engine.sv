module tvn_block_engine
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
    parameter int unsigned LabelWidth = 1,
    localparam int unsigned Rows = tvn_code_pkg::BaseRows,
    localparam int unsigned Cols = tvn_code_pkg::BaseCols,
    localparam int unsigned GroupWidth = Z > StreamWidth ? Z : StreamWidth,
    localparam int unsigned GroupCount = Cols / (GroupWidth / Z),
    localparam int unsigned GroupIndexWidth = $clog2(GroupCount),
    localparam int unsigned ColWidth = $clog2(Cols)
) (
    input logic clk,
    input logic rst_n,

    input logic group_valid,
    input logic group_blocks,
    input logic group_end,
    input logic group_write,
    input logic [GroupWidth-1:0] group_data,
    input logic [GroupIndexWidth-1:0] group_index,
    input logic [LabelWidth-1:0] group_label,
    input logic end_hold,
    output logic engine_free,

    output logic column_valid,
    output logic [LabelWidth-1:0] column_label,
    output logic [ColWidth-1:0] column_col,
    output logic [Z-1:0] column_data,

    output logic end_valid,
    output logic [Rows-1:0][Z-1:0] end_syndrome,
    output logic [Rows-1:0][Z-1:0] row_sums
);

  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned ShiftWidth = $clog2(Z);
  localparam int unsigned ShiftLowWidth = ShiftWidth / 2;
  localparam int unsigned GroupCols = GroupWidth / Z;
  localparam int unsigned ColWeightMax = 4;
  localparam int unsigned GroupSlots = ColWeightMax * GroupCols;
  localparam int unsigned SlotWidth = $clog2(GroupSlots);
  localparam int unsigned SelectWidth = GroupCols > 1 ? $clog2(GroupCols) : 1;

  typedef struct packed {
    logic first;
    logic last;
    logic [SelectWidth-1:0] select;
    logic [RowWidth-1:0] row;
    logic [ShiftWidth-1:0] shift;
  } block_t;

  typedef block_t [GroupSlots-1:0] group_blocks_t;
  typedef group_blocks_t [GroupCount-1:0] block_table_t;

  // blocks of each group in column then row order, shifts reduced to Z
  function automatic block_table_t build_block_table();
    block_table_t blocks;
    int slot;
    logic [ColWidth-1:0] col;
    int shift;
    bit first;
    blocks = '0;
    for (int group = 0; group < GroupCount; group++) begin
      slot = 0;
      for (int select = 0; select < GroupCols; select++) begin
        col   = ColWidth'(group * GroupCols + select);
        first = 1'b1;
        for (int row = 0; row < Rows; row++) begin
          shift = tvn_code_pkg::BaseShift[row][col];
          if (shift >= 0 && slot < GroupSlots) begin
            blocks[group][slot].first = first;
            blocks[group][slot].select = SelectWidth'(select);
            blocks[group][slot].row = RowWidth'(row);
            blocks[group][slot].shift = ShiftWidth'(shift % Z);
            first = 1'b0;
            slot++;
          end
        end
      end
      if (slot > 0) blocks[group][slot-1].last = 1'b1;
    end
    return blocks;
  endfunction

  function automatic int unsigned column_weight_max();
    int unsigned weight;
    int unsigned heaviest = 0;
    for (int col = 0; col < Cols; col++) begin
      weight = 0;
      for (int row = 0; row < Rows; row++) begin
        if (tvn_code_pkg::BaseShift[row][col] >= 0) weight++;
      end
      if (weight > heaviest) heaviest = weight;
    end
    return heaviest;
  endfunction

  // check i of a block with shift s takes lane (i + s) mod Z
  function automatic logic [Z-1:0] rotate(input logic [Z-1:0] data,
                                          input logic [ShiftWidth-1:0] amount);
    logic [2*Z-1:0] doubled;
    doubled = {data, data};
    return doubled[{1'b0, amount}+:Z];
  endfunction

  localparam block_table_t BlockTable = build_block_table();

  if (column_weight_max() > ColWeightMax) begin : g_bad_weight
    $error("a base matrix column has more than %0d blocks", ColWeightMax);
  end

  logic engine_valid;
  logic engine_blocks;
  logic engine_end;
  logic engine_write;
  logic [GroupWidth-1:0] engine_data;
  logic [GroupIndexWidth-1:0] engine_group;
  logic [SlotWidth-1:0] engine_slot;
  logic [LabelWidth-1:0] engine_label;
  // the column select is only read when a beat carries two columns
  // verilator lint_off UNUSEDSIGNAL
  block_t block;
  // verilator lint_on UNUSEDSIGNAL
  logic engine_final;
  logic engine_hold;
  logic engine_step;
  logic [Z-1:0] engine_column;
  logic [ColWidth-1:0] engine_col;

  logic stage1_valid;
  logic stage1_end;
  logic stage1_write;
  logic [Z-1:0] stage1_data;
  logic [RowWidth-1:0] stage1_row;
  logic [ShiftWidth-1:0] stage1_shift;
  logic [ColWidth-1:0] stage1_col;
  logic [LabelWidth-1:0] stage1_label;
  logic stage2_valid;
  logic stage2_end;
  logic [Z-1:0] stage2_data;
  logic [RowWidth-1:0] stage2_row;
  logic [ShiftWidth-ShiftLowWidth-1:0] stage2_shift;
  logic stage3_valid;
  logic stage3_end;
  logic [Z-1:0] stage3_data;
  logic [RowWidth-1:0] stage3_row;

  logic [Rows-1:0][Z-1:0] syndrome;
  logic [Rows-1:0][Z-1:0] syndrome_next;
  logic [Rows-1:0] row_live;

  // block sequencing, the end token waits while the user still holds the last sums
  assign block = BlockTable[engine_group][engine_slot];
  assign engine_final = !engine_blocks || block.last;
  assign engine_hold = engine_end && engine_final && end_hold;
  assign engine_step = engine_valid && !engine_hold;
  assign engine_free = !engine_valid || (engine_step && engine_final);

  if (GroupCols > 1) begin : g_select
    assign engine_column = engine_data[block.select*Z+:Z];
    assign engine_col = ColWidth'(engine_group * GroupCols) + ColWidth'(block.select);
  end else begin : g_whole
    assign engine_column = engine_data;
    assign engine_col = ColWidth'(engine_group);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_valid <= 1'b0;
      engine_blocks <= 1'b0;
      engine_end <= 1'b0;
      engine_write <= 1'b0;
      engine_slot <= '0;
    end else if (group_valid) begin
      engine_valid <= 1'b1;
      engine_blocks <= group_blocks;
      engine_end <= group_end;
      engine_write <= group_write;
      engine_slot <= '0;
    end else if (engine_step) begin
      engine_valid <= !engine_final;
      engine_slot  <= engine_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      engine_data  <= group_data;
      engine_group <= group_index;
      engine_label <= group_label;
    end
  end

  // rotator, low shift bits then high
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_end   <= 1'b0;
      stage1_write <= 1'b0;
      stage2_valid <= 1'b0;
      stage2_end   <= 1'b0;
      stage3_valid <= 1'b0;
      stage3_end   <= 1'b0;
    end else begin
      stage1_valid <= engine_step && engine_blocks;
      stage1_end   <= engine_step && engine_end && engine_final;
      stage1_write <= engine_step && engine_blocks && engine_write && block.first;
      stage2_valid <= stage1_valid;
      stage2_end   <= stage1_end;
      stage3_valid <= stage2_valid;
      stage3_end   <= stage2_end;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_step && engine_blocks) begin
      stage1_data  <= engine_column;
      stage1_row   <= block.row;
      stage1_shift <= block.shift;
      stage1_col   <= engine_col;
      stage1_label <= engine_label;
    end
    if (stage1_valid) begin
      stage2_data  <= rotate(stage1_data, ShiftWidth'(stage1_shift[ShiftLowWidth-1:0]));
      stage2_row   <= stage1_row;
      stage2_shift <= stage1_shift[ShiftWidth-1:ShiftLowWidth];
    end
    if (stage2_valid) begin
      stage3_data <= rotate(stage2_data, {stage2_shift, ShiftLowWidth'(0)});
      stage3_row  <= stage2_row;
    end
  end

  assign column_valid = stage1_write;
  assign column_label = stage1_label;
  assign column_col   = stage1_col;
  assign column_data  = stage1_data;

  // accumulate, rows not yet touched by this burst read as zero
  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      syndrome_next[row] = row_live[row] ? syndrome[row] : '0;
      if (stage3_valid && stage3_row == RowWidth'(row)) begin
        syndrome_next[row] = syndrome_next[row] ^ stage3_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_live <= '0;
    end else if (stage3_end) begin
      row_live <= '0;
    end else if (stage3_valid) begin
      row_live[stage3_row] <= 1'b1;
    end
  end

  // the sums stay in the register after the end token until the next block
  always_ff @(posedge clk) begin
    if (stage3_valid || stage3_end) begin
      syndrome <= syndrome_next;
    end
  end

  assign end_valid = stage3_end;
  assign end_syndrome = syndrome_next;
  assign row_sums = syndrome;

endmodule
