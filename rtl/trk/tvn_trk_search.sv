module tvn_trk_search
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start_valid,
    output logic start_ready,
    input sweep_slot_t start_slot,
    input logic [PageLevelWidth:0] start_levels,
    input page_offsets_t start_centre,
    input logic abort,

    input logic [SweepStepWidth-1:0] steps,
    input logic [StepSizeWidth-1:0] step_size,
    input logic [CountWidth-1:0] margin,

    output logic read_en,
    output sweep_slot_t read_slot,
    output logic [PageLevelWidth-1:0] read_level,
    output logic [SweepStepWidth-1:0] read_step,
    input logic [CountWidth-1:0] read_ones,
    input logic [CountWidth-1:0] read_weight,

    output logic level_valid,
    output sweep_slot_t level_slot,
    output logic [PageLevelWidth-1:0] level_index,
    output offset_t level_offset,
    output logic done_valid
);

  localparam int unsigned BinSumWidth = CountWidth + 1;
  localparam int unsigned PositionWidth = SweepStepWidth + 1;
  localparam int unsigned ProductWidth = PositionWidth + StepSizeWidth + 1;
  localparam int unsigned TotalWidth = ProductWidth + 2;

  typedef logic [PageLevelWidth-1:0] level_t;
  typedef logic [SweepStepWidth-1:0] step_t;
  typedef logic [CountWidth-1:0] count_t;

  // issue
  logic issuing;
  sweep_slot_t issue_slot;
  level_t issue_level;
  step_t issue_step;
  level_t last_level;
  page_offsets_t centre;
  step_t last_step;
  step_t half_steps;

  // stage 1, figure from the memory
  logic s1_valid;
  sweep_slot_t s1_slot;
  level_t s1_level;
  step_t s1_step;
  logic s1_first;
  logic s1_last;
  count_t previous_ones;
  count_t bin;
  count_t lowest_weight;
  step_t lowest_step;
  logic lowest_shared;
  count_t next_lowest_weight;
  step_t next_lowest_step;
  logic next_lowest_shared;

  // stage 2, one bin
  logic s2_valid;
  sweep_slot_t s2_slot;
  level_t s2_level;
  logic s2_has_bin;
  step_t s2_bin_index;
  count_t s2_bin;
  logic s2_last;
  step_t s2_lowest_step;
  logic s2_lowest_shared;
  count_t bin_older;
  count_t bin_middle;
  logic found;
  count_t best_bin;
  step_t best_index;
  logic [BinSumWidth-1:0] middle_plus_margin;
  logic qualifies;
  logic better;

  // stage 3, offset of one level
  logic s3_valid;
  sweep_slot_t s3_slot;
  level_t s3_level;
  logic s3_found;
  logic s3_use_centre;
  step_t s3_index;
  offset_t level_centre;
  logic signed [PositionWidth-1:0] position;
  logic signed [ProductWidth-1:0] product;
  logic signed [TotalWidth-1:0] half_step;
  logic signed [TotalWidth-1:0] total;

  assign last_step   = steps - step_t'(1);
  assign half_steps  = steps >> 1;
  assign start_ready = !(issuing || s1_valid || s2_valid || s3_valid);

  // issue one figure a cycle, level by level, step by step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
    end else if (abort) begin
      issuing <= 1'b0;
    end else if (start_valid && start_ready) begin
      issuing <= start_levels != '0;
    end else if (issuing && issue_step == last_step && issue_level == last_level) begin
      issuing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      issue_slot <= start_slot;
      issue_level <= '0;
      issue_step <= '0;
      last_level <= level_t'(start_levels - 1'b1);
      centre <= start_centre;
    end else if (issuing) begin
      if (issue_step == last_step) begin
        issue_step  <= '0;
        issue_level <= issue_level + level_t'(1);
      end else begin
        issue_step <= issue_step + step_t'(1);
      end
    end
  end

  assign read_en = issuing;
  assign read_slot = issue_slot;
  assign read_level = issue_level;
  assign read_step = issue_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issuing && !abort;
    end
  end

  always_ff @(posedge clk) begin
    s1_slot  <= issue_slot;
    s1_level <= issue_level;
    s1_step  <= issue_step;
    s1_first <= issue_step == '0;
    s1_last  <= issue_step == last_step;
  end

  // stage 1, bin and lowest syndrome weight
  assign bin = read_ones >= previous_ones ? read_ones - previous_ones : previous_ones - read_ones;

  always_comb begin
    next_lowest_weight = lowest_weight;
    next_lowest_step   = lowest_step;
    next_lowest_shared = lowest_shared;
    if (s1_first || read_weight < lowest_weight) begin
      next_lowest_weight = read_weight;
      next_lowest_step   = s1_step;
      next_lowest_shared = 1'b0;
    end else if (read_weight == lowest_weight) begin
      next_lowest_shared = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      previous_ones <= read_ones;
      lowest_weight <= next_lowest_weight;
      lowest_step   <= next_lowest_step;
      lowest_shared <= next_lowest_shared;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    s2_slot <= s1_slot;
    s2_level <= s1_level;
    s2_has_bin <= !s1_first;
    s2_bin_index <= s1_step - step_t'(1);
    s2_bin <= bin;
    s2_last <= s1_last;
    s2_lowest_step <= next_lowest_step;
    s2_lowest_shared <= next_lowest_shared;
  end

  // stage 2, middle bin against its neighbours
  assign middle_plus_margin = {1'b0, bin_middle} + {1'b0, margin};
  assign qualifies = s2_has_bin && s2_bin_index >= step_t'(2) &&
      middle_plus_margin < {1'b0, bin_older} && middle_plus_margin < {1'b0, s2_bin};
  assign better = qualifies && (!found || bin_middle < best_bin);

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      if (!s2_has_bin) begin
        found <= 1'b0;
      end else begin
        bin_older  <= bin_middle;
        bin_middle <= s2_bin;
        if (better) begin
          found <= 1'b1;
          best_bin <= bin_middle;
          best_index <= s2_bin_index - step_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid && s2_last && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_last) begin
      s3_slot <= s2_slot;
      s3_level <= s2_level;
      s3_found <= found || better;
      s3_use_centre <= !(found || better) && s2_lowest_shared;
      if (better) begin
        s3_index <= s2_bin_index - step_t'(1);
      end else if (found) begin
        s3_index <= best_index;
      end else begin
        s3_index <= s2_lowest_step;
      end
    end
  end

  // stage 3, level offset from the exact sum, saturated once
  assign level_centre = centre[s3_level];
  assign position = signed'({1'b0, s3_index}) - signed'({1'b0, half_steps});
  assign product = ProductWidth'(position) * signed'({1'b0, step_size});
  assign half_step = s3_found ? TotalWidth'(signed'({1'b0, step_size >> 1})) : TotalWidth'(0);
  assign total = TotalWidth'(level_centre) + TotalWidth'(product) + half_step;

  always_comb begin
    if (s3_use_centre) begin
      level_offset = level_centre;
    end else if (total > TotalWidth'(127)) begin
      level_offset = 8'sd127;
    end else if (total < -TotalWidth'(128)) begin
      level_offset = -8'sd128;
    end else begin
      level_offset = offset_t'(total);
    end
  end

  assign level_valid = s3_valid;
  assign level_slot  = s3_slot;
  assign level_index = s3_level;
  assign done_valid  = s3_valid && s3_level == last_level;

endmodule
