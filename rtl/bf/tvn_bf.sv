module tvn_bf #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic start_valid,
    output logic start_ready,
    input tvn_pkg::tag_t start_tag,
    input tvn_pkg::gen_t start_gen,
    input tvn_pkg::hard_buf_t start_buf,
    input logic [tvn_pkg::BfPassWidth-1:0] pass_cap,

    output logic syndrome_read_en,
    output logic [$clog2(tvn_code_pkg::BaseRows)-1:0] syndrome_read_row,
    input logic [Z-1:0] syndrome_read_data,

    input logic kill_valid,
    input tvn_pkg::tag_t kill_tag,
    input tvn_pkg::gen_t kill_gen,

    output logic result_valid,
    input logic result_ready,
    output tvn_pkg::tag_t result_tag,
    output tvn_pkg::gen_t result_gen,
    output tvn_pkg::hard_buf_t result_buf,
    output logic result_set,
    output logic result_success,
    output logic result_killed,
    output logic result_solved,
    output logic [3:0] result_passes,
    output logic [tvn_pkg::CorrCountWidth-1:0] result_corrected,

    input logic release_valid,
    input logic release_set,

    input logic mask_read_en,
    input logic mask_read_set,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] mask_read_col,
    output logic [Z-1:0] mask_read_data,

    output logic busy,
    output tvn_pkg::tag_t busy_tag
);
  import tvn_pkg::*;

  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned InfoCols = tvn_code_pkg::InfoCols;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned ColWidth = $clog2(Cols);
  localparam int unsigned ColCountWidth = $clog2(Cols + 1);
  localparam int unsigned Sets = 2;
  localparam int unsigned SolveWeight = 8;
  localparam int unsigned WeightWidth = $clog2(Rows * Z + 1);
  localparam int unsigned FlipCountWidth = $clog2(Z + 1);
  localparam int unsigned PopcountLatency = 3;
  localparam logic signed [2:0] FirstThreshold = 3'sd3;
  localparam logic signed [2:0] Threshold = 3'sd1;
  localparam logic signed [2:0] EscapeThreshold = -3'sd1;

  function automatic int unsigned parity_shift();
    return tvn_code_pkg::BaseShift[0][InfoCols] % Z;
  endfunction

  localparam int unsigned ParityShift = parity_shift();

  typedef enum logic [3:0] {
    StIdle   = 4'd0,
    StLoad   = 4'd1,
    StRun    = 4'd2,
    StGap    = 4'd3,
    StDrain  = 4'd4,
    StSettle = 4'd5,
    StSolve  = 4'd6,
    StFlush  = 4'd7,
    StDone   = 4'd8
  } state_e;

  state_e state;
  logic [3:0] phase;
  logic [ColWidth-1:0] issue_col;
  logic [3:0] pass;
  logic escape;
  logic escape_used;
  logic pass_flipped;
  logic [WeightWidth-1:0] weight_prev;

  tag_t job_tag;
  gen_t job_gen;
  hard_buf_t job_buf;
  logic [BfPassWidth-1:0] job_pass_cap;
  logic job_set;
  logic [Sets-1:0] held;

  logic done_success;
  logic done_killed;
  logic done_solved;
  logic [3:0] done_passes;
  logic [CorrCountWidth-1:0] corrected;

  logic start_fire;
  logic result_fire;
  logic kill_hit;
  logic running;
  logic issued;
  logic advance;
  logic clear;
  logic issue_valid;
  logic signed [2:0] issue_threshold;

  logic stalled;
  logic finish;
  logic [WeightWidth-1:0] weight;

  logic load_valid;
  logic [RowWidth-1:0] load_row;

  logic [Rows*Z-1:0] syndrome;
  logic flip_valid;
  logic [3:0] flip_pass;
  logic flip_any;
  logic core_write_en;
  logic [ColWidth-1:0] core_write_col;
  logic [Z-1:0] core_write_data;
  logic core_count_valid;
  logic [Z-1:0] core_count_flips;
  logic [Z-1:0] core_count_old;
  logic success;
  logic [3:0] success_passes;

  logic [Z-1:0] parity_error;
  logic [Z-1:0] parity_first;
  logic [Z-1:0] parity_previous;
  logic [Z-1:0] parity_pending;
  logic solve_read;
  logic solve_write;

  logic decode_read_en;
  logic [ColWidth-1:0] decode_read_col;
  logic [Z-1:0] decode_read_data;
  logic decode_write_en;
  logic [ColWidth-1:0] decode_write_col;
  logic [Z-1:0] decode_write_data;

  logic [Z-1:0] set_read_data[Sets];
  logic [ColCountWidth-1:0] written_count[Sets];
  logic [ColCountWidth-1:0] decode_written_count;
  logic decode_written;
  logic readout_written;
  logic readout_set;

  logic count_valid;
  logic [Z-1:0] count_added;
  logic [Z-1:0] count_removed;
  logic [FlipCountWidth-1:0] added;
  logic [FlipCountWidth-1:0] removed;

  assign start_ready = rst_n && state == StIdle && !(&held);
  assign start_fire = start_valid && start_ready;
  assign result_valid = state == StDone;
  assign result_fire = result_valid && result_ready;
  assign kill_hit = kill_valid && state != StIdle && kill_tag == job_tag && kill_gen == job_gen;
  assign running = state == StRun || state == StGap || state == StDrain;
  // The loop holds for three cycles after column 71 while the syndrome weight is counted. Flips in
  // flight keep their stage, so each still lands exactly four decided columns after its own.
  assign advance = running && (issued || state == StDrain);
  assign clear = start_fire;

  // next column and its threshold
  assign issue_valid = !kill_hit && !success &&
      (state == StRun || (state == StGap && phase == 4'(PopcountLatency) && !finish));

  always_comb begin
    if (state == StGap) issue_threshold = stalled && !escape ? EscapeThreshold : Threshold;
    else if (pass == 4'd1) issue_threshold = FirstThreshold;
    else if (escape && issue_col < ColWidth'(InfoCols)) issue_threshold = EscapeThreshold;
    else issue_threshold = Threshold;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) issued <= 1'b0;
    else issued <= issue_valid;
  end

  // end of pass
  assign stalled = pass > 4'd1 && (!pass_flipped ||
      (weight <= WeightWidth'(SolveWeight) && weight >= weight_prev));
  assign finish = (stalled && escape_used && !escape) || pass == job_pass_cap;

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      phase <= '0;
      issue_col <= '0;
      pass <= '0;
      escape <= 1'b0;
      escape_used <= 1'b0;
      pass_flipped <= 1'b0;
      weight_prev <= '0;
      done_success <= 1'b0;
      done_killed <= 1'b0;
      done_solved <= 1'b0;
      done_passes <= '0;
    end else begin
      if (flip_valid && flip_pass == pass && flip_any) pass_flipped <= 1'b1;

      case (state)
        StIdle: begin
          if (start_fire) begin
            state <= StLoad;
            phase <= '0;
            pass <= 4'd1;
            escape <= 1'b0;
            escape_used <= 1'b0;
            pass_flipped <= 1'b0;
            done_success <= 1'b0;
            done_killed <= 1'b0;
            done_solved <= 1'b0;
            done_passes <= '0;
          end
        end
        StLoad: begin
          phase <= phase + 4'd1;
          if (phase == 4'(Rows - 1)) begin
            state <= StRun;
            issue_col <= '0;
          end
        end
        StRun: begin
          issue_col <= issue_col + ColWidth'(1);
          if (issue_col == ColWidth'(Cols - 1)) begin
            state <= StGap;
            phase <= '0;
          end
        end
        StGap: begin
          phase <= phase + 4'd1;
          if (phase == 4'(PopcountLatency)) begin
            weight_prev <= weight;
            pass_flipped <= 1'b0;
            phase <= '0;
            if (finish) begin
              state <= StDrain;
            end else begin
              state <= StRun;
              pass <= pass + 4'd1;
              issue_col <= ColWidth'(1);
              escape <= stalled && !escape;
              if (stalled && !escape) escape_used <= 1'b1;
            end
          end
        end
        StDrain: begin
          phase <= phase + 4'd1;
          if (phase == 4'd2) begin
            state <= StSettle;
            phase <= '0;
          end
        end
        StSettle: begin
          phase <= phase + 4'd1;
          if (phase == 4'(PopcountLatency)) begin
            phase <= '0;
            done_passes <= pass;
            if (weight == '0) begin
              state <= StFlush;
              done_success <= 1'b1;
            end else if (weight <= WeightWidth'(SolveWeight)) begin
              state <= StSolve;
            end else begin
              state <= StDone;
            end
          end
        end
        StSolve: begin
          phase <= phase + 4'd1;
          if (phase == 4'(Rows)) begin
            state <= StFlush;
            phase <= '0;
            done_success <= 1'b1;
            done_solved <= 1'b1;
          end
        end
        StFlush: begin
          phase <= phase + 4'd1;
          if (phase == 4'(PopcountLatency + 1)) state <= StDone;
        end
        StDone: begin
          if (result_fire) state <= StIdle;
        end
        default: state <= StIdle;
      endcase

      // an early stop overrides the pass schedule
      if (success && running) begin
        state <= StFlush;
        phase <= '0;
        done_success <= 1'b1;
        done_passes <= success_passes;
      end

      if (kill_hit) begin
        state <= StDone;
        done_killed <= 1'b1;
        done_success <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      job_tag <= start_tag;
      job_gen <= start_gen;
      job_buf <= start_buf;
      job_set <= held[0];
      job_pass_cap <= pass_cap;
    end
  end

  // flip-mask sets held for readout
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (release_valid) held[release_set] <= 1'b0;
      if (result_fire && done_success && !done_killed) held[job_set] <= 1'b1;
    end
  end

  assign busy = state != StIdle;
  assign busy_tag = job_tag;

  // syndrome rows of the read
  assign syndrome_read_en = state == StLoad && !kill_hit;
  assign syndrome_read_row = RowWidth'(phase);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= syndrome_read_en;
    end
  end

  always_ff @(posedge clk) begin
    load_row <= syndrome_read_row;
  end

  tvn_bf_core #(
      .Z(Z)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .advance(advance),
      .load_valid(load_valid),
      .load_row(load_row),
      .load_data(syndrome_read_data),
      .issue_valid(issue_valid),
      .issue_col(state == StGap ? '0 : issue_col),
      .issue_pass(state == StGap ? pass + 4'd1 : pass),
      .issue_threshold(issue_threshold),
      .mask_data(decode_read_data),
      .syndrome(syndrome),
      .flip_valid(flip_valid),
      .flip_pass(flip_pass),
      .flip_any(flip_any),
      .mask_write_en(core_write_en),
      .mask_write_col(core_write_col),
      .mask_write_data(core_write_data),
      .count_valid(core_count_valid),
      .count_flips(core_count_flips),
      .count_old(core_count_old),
      .success(success),
      .success_passes(success_passes)
  );

  tvn_bf_popcount #(
      .Width(Rows * Z),
      .CountWidth(WeightWidth)
  ) u_weight (
      .clk(clk),
      .data_in(syndrome),
      .count(weight)
  );

  // parity solve, columns 64 to 71 by substitution
  assign solve_read  = state == StSolve && phase < 4'(Rows) && !kill_hit;
  assign solve_write = state == StSolve && phase != '0;

  always_comb begin
    if (phase == '0) begin
      parity_error = '0;
      for (int r = 0; r < Rows; r++) parity_error = parity_error ^ syndrome[r*Z+:Z];
    end else if (phase == 4'd1) begin
      for (int i = 0; i < Z; i++) parity_error[i] = syndrome[i] ^ parity_first[(i+ParityShift)%Z];
    end else begin
      parity_error = syndrome[int'(RowWidth'(phase-4'd1))*Z+:Z] ^ parity_previous;
      if (phase == 4'd4) parity_error = parity_error ^ parity_first;
    end
  end

  always_ff @(posedge clk) begin
    if (solve_read) begin
      if (phase == '0) parity_first <= parity_error;
      parity_previous <= parity_error;
      parity_pending  <= parity_error;
    end
  end

  // decoder port of the mask sets
  assign decode_read_en = (issue_valid || solve_read);
  assign decode_read_col = state == StSolve ? ColWidth'(InfoCols + int'(phase)) :
      state == StGap ? '0 : issue_col;
  assign decode_write_en = solve_write || core_write_en;
  assign decode_write_col = solve_write ? ColWidth'(InfoCols + int'(phase) - 1) : core_write_col;
  assign decode_write_data = solve_write ? decode_read_data ^ parity_pending : core_write_data;

  for (genvar s = 0; s < Sets; s++) begin : g_set
    logic decode_hit;
    logic readout_hit;

    assign decode_hit  = decode_read_en && job_set == 1'(s);
    assign readout_hit = mask_read_en && mask_read_set == 1'(s);

    tvn_ram_1r1w #(
        .Width(Z),
        .Depth(Cols)
    ) u_mask (
        .clk(clk),
        .read_en(decode_hit || readout_hit),
        .read_addr(decode_hit ? decode_read_col : mask_read_col),
        .read_data(set_read_data[s]),
        .write_en(decode_write_en && job_set == 1'(s)),
        .write_addr(decode_write_col),
        .write_data(decode_write_data)
    );

    // The first pass writes the columns in order and every later write lands on a written
    // column, so a count of written columns stands in for a flag per column. A column at or
    // above the count reads as zero.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written_count[s] <= '0;
      end else if (start_fire && held[0] == 1'(s)) begin
        written_count[s] <= '0;
      end else if (decode_write_en && job_set == 1'(s) &&
                   ColCountWidth'(decode_write_col) == written_count[s]) begin
        written_count[s] <= written_count[s] + 1'b1;
      end
    end
  end

  assign decode_written_count = written_count[job_set];

  always_ff @(posedge clk) begin
    if (decode_read_en) decode_written <= ColCountWidth'(decode_read_col) < decode_written_count;
    if (mask_read_en) begin
      readout_written <= ColCountWidth'(mask_read_col) < written_count[mask_read_set];
      readout_set <= mask_read_set;
    end
  end

  assign decode_read_data = decode_written ? set_read_data[job_set] : '0;
  assign mask_read_data   = readout_written ? set_read_data[readout_set] : '0;

  // corrected-bit count
  always_comb begin
    count_valid   = 1'b0;
    count_added   = '0;
    count_removed = '0;
    if (solve_write) begin
      count_valid   = 1'b1;
      count_added   = parity_pending & ~decode_read_data;
      count_removed = parity_pending & decode_read_data;
    end else if (core_count_valid) begin
      count_valid   = 1'b1;
      count_added   = core_count_flips & ~core_count_old;
      count_removed = core_count_flips & core_count_old;
    end
  end

  tvn_bf_popcount #(
      .Width(Z),
      .CountWidth(FlipCountWidth)
  ) u_added (
      .clk(clk),
      .data_in(count_valid ? count_added : '0),
      .count(added)
  );

  tvn_bf_popcount #(
      .Width(Z),
      .CountWidth(FlipCountWidth)
  ) u_removed (
      .clk(clk),
      .data_in(count_valid ? count_removed : '0),
      .count(removed)
  );

  always_ff @(posedge clk) begin
    if (state == StLoad) begin
      corrected <= '0;
    end else if (state != StDone) begin
      corrected <= corrected + CorrCountWidth'(added) - CorrCountWidth'(removed);
    end
  end

  // result
  assign result_tag = job_tag;
  assign result_gen = job_gen;
  assign result_buf = job_buf;
  assign result_set = job_set;
  assign result_success = done_success;
  assign result_killed = done_killed;
  assign result_solved = done_solved;
  assign result_passes = done_passes;
  assign result_corrected = corrected;

endmodule
