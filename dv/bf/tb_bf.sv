module tb_bf #(
    parameter int unsigned Z = 64
);
  import tvn_pkg::*;
  import tvn_model_dpi_pkg::*;

  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned N = Cols * Z;
  localparam int unsigned K = tvn_code_pkg::InfoCols * Z;
  localparam int unsigned PassCap = 8;

  logic clk = 1'b0;
  logic rst_n;

  logic start_valid;
  logic start_ready;
  tag_t start_tag;
  gen_t start_gen;
  hard_buf_t start_buf;
  logic syndrome_read_en;
  logic [2:0] syndrome_read_row;
  logic [Z-1:0] syndrome_read_data;
  logic kill_valid;
  tag_t kill_tag;
  gen_t kill_gen;
  logic result_valid;
  logic result_ready;
  tag_t result_tag;
  gen_t result_gen;
  hard_buf_t result_buf;
  logic result_set;
  logic result_success;
  logic result_killed;
  logic result_solved;
  logic [3:0] result_passes;
  logic [CorrCountWidth-1:0] result_corrected;
  logic release_valid;
  logic release_set;
  logic mask_read_en;
  logic mask_read_set;
  logic [6:0] mask_read_col;
  logic [Z-1:0] mask_read_data;
  logic busy;
  tag_t busy_tag;

  always #1 clk = ~clk;

  // cycle watchdog: a run this long has hung
  longint watchdog_cycles = 0;
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > 64'd20_000_000) begin
      $display("bf_z%0d: FAIL (cycle watchdog)", Z);
      $finish;
    end
  end

  tvn_bf #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_tag(start_tag),
      .start_gen(start_gen),
      .start_buf(start_buf),
      .pass_cap(tvn_pkg::BfPassWidth'(PassCap)),
      .syndrome_read_en(syndrome_read_en),
      .syndrome_read_row(syndrome_read_row),
      .syndrome_read_data(syndrome_read_data),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_gen(kill_gen),
      .result_valid(result_valid),
      .result_ready(result_ready),
      .result_tag(result_tag),
      .result_gen(result_gen),
      .result_buf(result_buf),
      .result_set(result_set),
      .result_success(result_success),
      .result_killed(result_killed),
      .result_solved(result_solved),
      .result_passes(result_passes),
      .result_corrected(result_corrected),
      .release_valid(release_valid),
      .release_set(release_set),
      .mask_read_en(mask_read_en),
      .mask_read_set(mask_read_set),
      .mask_read_col(mask_read_col),
      .mask_read_data(mask_read_data),
      .busy(busy),
      .busy_tag(busy_tag)
  );

  // syndrome store of the scheduler, one read a cycle
  logic [Z-1:0] syndrome_rows[Rows];

  always_ff @(posedge clk) begin
    if (syndrome_read_en) syndrome_read_data <= syndrome_rows[syndrome_read_row];
  end

  // stimulus and expected values
  byte info[K];
  byte clean[N];
  byte hard[N];
  byte expect_decision[N];
  byte held_word[2][N];
  byte held_expect[2][N];

  int errors;
  int jobs;
  int successes;
  int solves;
  int failures;
  int kills;
  int pass_histogram[PassCap+1];

  function automatic void mismatch();
    errors++;
    $display("bf_z%0d: FAIL (stopped at the first mismatch)", Z);
    $finish;
  endfunction
  longint latency_sum;
  int latency_count;
  int latency_max;
  int unsigned rng_seed;
  bit overlap;
  int readout_queue[$];

  // readout of a held set overlaps the next decode
  initial begin
    forever begin
      @(posedge clk);
      if (readout_queue.size() > 0) read_out(readout_queue.pop_front());
    end
  end

  function automatic int syndrome_of(input byte word[N]);
    int weight = 0;
    for (int r = 0; r < Rows; r++) syndrome_rows[r] = '0;
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Cols; c++) begin
        int s;
        if (tvn_code_pkg::BaseShift[r][c] < 0) continue;
        s = tvn_code_pkg::BaseShift[r][c] % Z;
        for (int i = 0; i < Z; i++) syndrome_rows[r][i] ^= word[c*Z+(i+s)%Z][0];
      end
    end
    for (int r = 0; r < Rows; r++) weight += $countones(syndrome_rows[r]);
    return weight;
  endfunction

  task automatic make_word(input int kind, input real ber);
    int unsigned threshold;
    tvn_model_make_codeword($urandom % 32, $urandom % (1 << 24), $urandom % 4, $urandom, info,
                            clean);
    threshold = int'(ber * 4294967295.0);
    for (int n = 0; n < N; n++) hard[n] = clean[n];
    case (kind)
      0: begin
        for (int n = 0; n < N; n++) if ($urandom < threshold) hard[n] ^= 1;
      end
      1: begin
        int column = 65 + $urandom % 6;
        int lane = $urandom % Z;
        hard[column*Z+lane] ^= 1;
        hard[(column+1)*Z+lane] ^= 1;
        for (int n = 0; n < N; n++) if ($urandom < threshold) hard[n] ^= 1;
      end
      2: ;
      3: begin
        for (int n = 0; n < N; n++) hard[n] = ($urandom % 1000) < 997 ? 1 : 0;
      end
      default: begin
        for (int n = 0; n < N; n++) hard[n] = 1;
      end
    endcase
  endtask

  task automatic check_result(input int expect_success, input int expect_passes,
                              input int expect_solved, input int expect_corrected,
                              input string name);
    if (result_success !== 1'(expect_success) || result_passes !== 4'(expect_passes) ||
        result_solved !== 1'(expect_solved) ||
        (expect_success != 0 && result_corrected !== CorrCountWidth'(expect_corrected))) begin
      $display(
          "MISMATCH %s job %0d: success %0d/%0d passes %0d/%0d solved %0d/%0d corrected %0d/%0d",
          name, jobs, result_success, expect_success, result_passes, expect_passes, result_solved,
          expect_solved, result_corrected, expect_corrected);
      mismatch();
    end
  endtask

  // decisions of a held set, buffer xor mask as the scheduler reads them
  task automatic read_out(input int set);
    int wrong = 0;
    for (int c = 0; c < Cols; c++) begin
      mask_read_en  <= 1'b1;
      mask_read_set <= 1'(set);
      mask_read_col <= 7'(c);
      @(posedge clk);
      mask_read_en <= 1'b0;
      @(posedge clk);
      #0;
      for (int i = 0; i < Z; i++) begin
        if ((held_word[set][c*Z+i][0] ^ mask_read_data[i]) != held_expect[set][c*Z+i][0]) begin
          if (wrong < 4) $display("  column %0d lane %0d mask %0d", c, i, mask_read_data[i]);
          wrong++;
        end
      end
    end
    if (wrong != 0) begin
      $display("MISMATCH readout of set %0d: %0d decisions differ", set, wrong);
      mismatch();
    end
    release_valid <= 1'b1;
    release_set   <= 1'(set);
    @(posedge clk);
    release_valid <= 1'b0;
  endtask

  task automatic run_job(input int kind, input real ber, input bit kill_it, input string name);
    int expect_success;
    int expect_passes;
    int expect_solved;
    int expect_corrected;
    int started;
    int set;
    int weight;

    make_word(kind, ber);
    weight = syndrome_of(hard);
    if (weight != tvn_model_syndrome_weight(hard)) begin
      $display("MISMATCH syndrome weight of the stimulus");
      mismatch();
    end
    expect_success = tvn_model_bf_decode(hard, PassCap, expect_decision, expect_passes);
    expect_solved = tvn_model_bf_solved();
    expect_corrected = 0;
    for (int n = 0; n < N; n++) expect_corrected += int'(expect_decision[n] != hard[n]);

    start_valid <= 1'b1;
    start_tag   <= tag_t'(jobs);
    start_gen   <= gen_t'(jobs >> 5);
    start_buf   <= hard_buf_t'(jobs);
    do @(posedge clk); while (!start_ready);
    start_valid <= 1'b0;
    started = jobs;

    if (kill_it) begin
      repeat (20 + $urandom % 150) @(posedge clk);
      kill_valid <= 1'b1;
      kill_tag   <= tag_t'(started);
      kill_gen   <= gen_t'(started >> 5);
      @(posedge clk);
      kill_valid <= 1'b0;
    end

    begin
      int cycles = 0;
      while (!result_valid) begin
        @(posedge clk);
        cycles++;
      end
      #0;
      if (result_killed) begin
        kills++;
        if (result_success) begin
          $display("MISMATCH killed job reported success");
          mismatch();
        end
      end else begin
        check_result(expect_success, expect_passes, expect_solved, expect_corrected, name);
        if (kind == 0 && ber == 1e-3) begin
          latency_sum += cycles;
          latency_count++;
          if (cycles > latency_max) latency_max = cycles;
        end
      end
      set = result_set;
      if (result_success && !result_killed) begin
        held_word[set]   = hard;
        held_expect[set] = expect_decision;
      end
    end

    if (!result_killed) begin
      if (expect_success != 0) successes++;
      else failures++;
      if (expect_solved != 0) solves++;
      pass_histogram[expect_passes]++;
    end
    jobs++;
    result_ready <= 1'b1;
    @(posedge clk);
    result_ready <= 1'b0;
    if (result_success && !result_killed) begin
      if (overlap) readout_queue.push_back(set);
      else read_out(set);
    end
  endtask

  initial begin
    int  rounds;
    real rates  [5] = '{1e-4, 3e-4, 1e-3, 2e-3, 3e-3};

    if (!$value$plusargs("seed=%d", rng_seed)) rng_seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    overlap = !$test$plusargs("serial");
    void'($urandom(rng_seed));
    tvn_model_init(Z);

    errors = 0;
    jobs = 0;
    rst_n = 1'b0;
    start_valid = 1'b0;
    kill_valid = 1'b0;
    result_ready = 1'b0;
    release_valid = 1'b0;
    mask_read_en = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int round = 0; round < rounds; round++) begin
      foreach (rates[i]) run_job(0, rates[i], 1'b0, "random errors");
      run_job(1, 0.0, 1'b0, "parity pair");
      run_job(1, 2e-4, 1'b0, "parity pair with errors");
      if (round % 4 == 0) begin
        run_job(2, 0.0, 1'b0, "clean");
        run_job(3, 0.0, 1'b0, "erased with zeros");
        run_job(4, 0.0, 1'b0, "all ones");
        run_job(0, 1e-3, 1'b1, "killed");
      end
    end
    repeat (200) @(posedge clk);

    $display("bf_z%0d: %0d jobs, %0d successes, %0d parity solves, %0d failures, %0d killed", Z,
             jobs, successes, solves, failures, kills);
    for (int p = 0; p <= PassCap; p++)
    $display("bf_z%0d: passes %0d: %0d", Z, p, pass_histogram[p]);
    if (latency_count > 0) begin
      $display("bf_z%0d: start to result at BER 1e-3, mean %0d cycles, max %0d over %0d codewords",
               Z, int'(latency_sum / latency_count), latency_max, latency_count);
    end
    $display(
        "bf_z%0d: checked success, pass count, solve use, corrected-bit count and all decisions against tvn_model_bf_decode",
        Z);
    if (errors == 0 && successes > 0 && solves > 0) $display("bf_z%0d: PASS", Z);
    else $display("bf_z%0d: FAIL (%0d mismatches)", Z, errors);
    $finish;
  end

endmodule
