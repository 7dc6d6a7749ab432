module tvn_ms_tb;
  import tvn_pkg::*;
  import tvn_model_dpi_pkg::*;

  parameter int unsigned Z = 64;
  parameter int unsigned ScheduleLength = tvn_ms_schedule_pkg::ScheduleLength;

  localparam int unsigned N = 72 * Z;
  localparam int unsigned InfoColumns = 64;

  typedef enum int {
    KindClean,
    KindHard,
    KindSoft,
    KindSaturated,
    KindStrongWrong,
    KindGarbage
  } kind_e;

  class ms_job;
    int id;
    kind_e kind;
    bit slot;
    tag_t tag;
    gen_t gen;
    logic [31:0] seed;
    peer_mark_t peer;
    int limit;
    int beta;
    byte llr[];
    byte decision[];
    bit success;
    int iterations;
    int corrected;
    longint kill_after;
    int kill_after_last;
    int kill_after_header;
    bit kill_at_start;
    bit start_with_column;
    bit killed;
    longint kill_cycle;
    bit result_presented;
    longint result_presented_cycle;
    bit result_taken;
    bit header_taken;
    int beats;
    bit data_done;
    bit finished;
    longint start_cycle;
    longint result_cycle;
    bit solo;
  endclass

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int results_checked;
  int decisions_checked;
  int beats_checked;
  int kills_sent;
  int kills_dropped;
  int kills_after_result;
  int kills_at_start;
  int kills_in_load;
  int kills_after_last;
  int strong_successes;
  int strong_failures;
  int saturated_writes;
  bit watch_saturation;
  int streams_after_kill;
  int preemptions;
  int failures_checked;
  int successes_checked;
  int peer_results;
  int max_iterations_seen;
  int success_iterations;
  ms_job active[2];
  ms_job all_jobs[$];
  int job_count;
  logic [31:0] rng_state;
  semaphore load_lock;
  semaphore kill_lock;

  tvn_llr_load_if #(.Z(Z)) load ();
  tvn_ms_ctrl_if ctrl ();
  tvn_source_if #(.Z(Z)) hard_out ();
  tvn_source_if #(.Z(Z)) soft_out ();
  tvn_kill_if kill ();
  tvn_config_if config_bus ();

  tvn_ms #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .ctrl(ctrl),
      .hard_out(hard_out),
      .soft_out(soft_out),
      .kill(kill),
      .config_bus(config_bus)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // the count runs on through the one-cycle resets of the reset phases
  bit first_reset_done = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && !first_reset_done) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // random numbers from a fixed seed, independent of the simulator
  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % (high - low + 1));
  endfunction

  function automatic real random_gauss();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) begin
      sum += real'(random_word() % 65536) / 65536.0;
    end
    return sum - 6.0;
  endfunction

  function automatic void error(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    $display("ms_z%0d: FAIL (stopped at the first error)", Z);
    $finish;
  endfunction

  // cycle watchdog: ten times the longest regular run
  always @(posedge clk) begin
    if (cycle > 64'd40_000_000) begin
      $display("ms_z%0d: FAIL (cycle watchdog at cycle %0d)", Z, cycle);
      $finish;
    end
  end

  // the model takes fixed-size arrays, dynamic ones are not passed over DPI by Verilator
  byte model_info[64*Z];
  byte model_codeword[N];
  byte model_llr[N];
  byte model_decision[N];

  // codeword and channel values
  function automatic void make_llr(ms_job job, int level);
    tvn_model_make_codeword(job.id % 32, job.id * 7 + 3, job.id % 4, 32'h1234_0000 + job.id,
                            model_info, model_codeword);
    job.llr = new[N];
    for (int n = 0; n < N; n++) begin
      int sign = model_codeword[n] != 0 ? -1 : 1;
      int value;
      case (job.kind)
        KindClean: value = 4 * sign;
        KindHard:  value = (random_word() % 100000) < level ? -4 * sign : 4 * sign;
        KindSoft: begin
          real x = real'(sign) * 3.0 + real'(level) / 100.0 * random_gauss();
          value = int'(x);
          if (value > 7) value = 7;
          if (value < -8) value = -8;
        end
        KindSaturated: begin
          if ((random_word() % 100000) < level) begin
            value = sign > 0 ? -8 + int'(random_word() % 2) : 7;
          end else begin
            value = 2 * sign;
          end
        end
        KindStrongWrong: begin
          if ((random_word() % 100000) < level) begin
            value = sign > 0 ? -8 + int'(random_word() % 2) : 7;
          end else begin
            value = 7 * sign;
          end
        end
        default:   value = random_range(-8, 7);
      endcase
      job.llr[n] = byte'(value);
    end
  endfunction

  function automatic ms_job new_job(kind_e kind, int level, bit slot, int limit, int beta);
    ms_job job = new();
    int ok;
    job.id = job_count++;
    job.kind = kind;
    job.slot = slot;
    job.tag = tag_t'(random_word());
    job.gen = gen_t'(random_word());
    job.seed = random_word();
    job.limit = limit;
    job.beta = beta;
    job.kill_after = -1;
    job.kill_after_last = -1;
    job.kill_after_header = -1;
    job.start_with_column = random_word() % 2;
    // A separate generator marks peers, so the job stream stays as it was.
    job.peer = '0;
    if (!slot && $urandom_range(0, 2) == 0) begin
      job.peer.valid  = 1'b1;
      job.peer.slot   = rebuild_slot_t'($urandom);
      job.peer.member = member_t'($urandom);
    end
    make_llr(job, level);
    foreach (model_llr[n]) model_llr[n] = job.llr[n];
    ok = tvn_model_ms_decode(model_llr, beta, limit, model_decision, job.iterations, job.corrected);
    job.decision = new[N];
    foreach (model_decision[n]) job.decision[n] = model_decision[n];
    job.success = ok != 0;
    all_jobs.push_back(job);
    return job;
  endfunction

  // drivers
  task automatic drive_column(ms_job job, int c);
    logic [Z*LlrWidth-1:0] beat;
    for (int i = 0; i < Z; i++) begin
      beat[i*LlrWidth+:LlrWidth] = LlrWidth'(job.llr[c*Z+i]);
    end
    load.valid <= 1'b1;
    load.slot  <= job.slot;
    load.col   <= 7'(c);
    load.last  <= c == 71;
    load.llr   <= beat;
  endtask

  // Every driver changes its signals at the falling edge and samples ready a
  // step later, because writes and reads next to the rising edge race the DUT
  // and the other driver threads.
  task automatic kill_job(ms_job job);
    kill_lock.get(1);
    @(negedge clk);
    if (job.finished || job.killed) begin
      kill_lock.put(1);
      return;
    end
    kill.valid <= 1'b1;
    kill.tag   <= job.tag;
    kill.gen   <= job.gen;
    @(posedge clk);
    job.killed = 1'b1;
    job.kill_cycle = cycle;
    kills_sent++;
    @(negedge clk);
    kill.valid <= 1'b0;
    kill_lock.put(1);
  endtask

  // the start goes first or with column 0, and the columns follow
  task automatic run_job(ms_job job);
    longint last_cycle;
    longint elapsed;
    int column;
    bit take;
    bit fire_kill;

    load_lock.get(1);
    if (job.kill_at_start) kill_lock.get(1);
    @(negedge clk);
    while (!ctrl.slot_free[job.slot]) @(negedge clk);
    ctrl.start_valid <= 1'b1;
    ctrl.start_slot  <= job.slot;
    ctrl.start_tag   <= job.tag;
    ctrl.start_gen   <= job.gen;
    ctrl.start_seed  <= job.seed;
    ctrl.start_limit <= IterWidth'(job.limit);
    ctrl.start_peer  <= job.peer;
    if (job.start_with_column) drive_column(job, 0);
    if (job.kill_at_start) begin
      kill.valid <= 1'b1;
      kill.tag   <= job.tag;
      kill.gen   <= job.gen;
    end
    @(posedge clk);
    job.start_cycle = cycle;
    job.solo = active[!job.slot] == null;
    active[job.slot] = job;
    if (active[!job.slot] != null) begin
      active[!job.slot].solo = 1'b0;
    end
    if (job.kill_at_start) begin
      job.killed = 1'b1;
      job.kill_cycle = cycle;
      kills_sent++;
      kills_at_start++;
    end
    @(negedge clk);
    ctrl.start_valid <= 1'b0;
    if (job.kill_at_start) begin
      kill.valid <= 1'b0;
      kill_lock.put(1);
    end

    // columns, with a kill at its cycle when it falls inside the load
    column  = 0;
    elapsed = 0;
    while (column < 72) begin
      drive_column(job, column);
      fire_kill = job.kill_after >= 0 && !job.killed && elapsed >= job.kill_after &&
          kill_lock.try_get(1) != 0;
      if (fire_kill) begin
        kill.valid <= 1'b1;
        kill.tag   <= job.tag;
        kill.gen   <= job.gen;
      end
      #1;
      take = load.ready;
      @(posedge clk);
      elapsed++;
      if (fire_kill) begin
        job.killed = 1'b1;
        job.kill_cycle = cycle;
        kills_sent++;
      end
      if (take) column++;
      @(negedge clk);
      if (fire_kill) begin
        kill.valid <= 1'b0;
        kill_lock.put(1);
      end
    end
    load.valid <= 1'b0;
    last_cycle = cycle;
    load_lock.put(1);

    if (job.kill_after >= 0 && !job.killed) begin
      repeat (job.kill_after - elapsed) @(posedge clk);
      kill_job(job);
    end

    if (job.kill_after_last >= 0) begin
      repeat (job.kill_after_last) @(posedge clk);
      if (!job.killed) kills_after_last++;
      kill_job(job);
    end
    if (job.kill_after_header >= 0) begin
      while (!job.header_taken && !job.finished) @(posedge clk);
      repeat (job.kill_after_header) @(posedge clk);
      kill_job(job);
    end
    if (job.killed && job.kill_cycle <= last_cycle && !job.kill_at_start) kills_in_load++;
  endtask

  task automatic wait_slot(bit slot);
    while (active[slot] != null) @(posedge clk);
  endtask

  task automatic wait_idle();
    wait_slot(0);
    wait_slot(1);
    while (!(ctrl.slot_free == 2'b11)) @(posedge clk);
  endtask

  // result side
  always @(posedge clk) begin
    if (rst_n) begin
      ctrl.result_ready <= (random_word() % 100) < 70;
      if (ctrl.result_valid && active[ctrl.result_slot] != null &&
          !active[ctrl.result_slot].result_presented) begin
        active[ctrl.result_slot].result_presented = 1'b1;
        active[ctrl.result_slot].result_presented_cycle = cycle;
      end
      if (ctrl.result_valid && ctrl.result_ready) begin
        check_result();
      end
    end
  end

  function automatic void check_result();
    ms_job job = active[ctrl.result_slot];
    if (job == null) begin
      error($sformatf("result for slot %0d with no job", ctrl.result_slot));
      return;
    end
    if (job.result_taken) error($sformatf("job %0d: second result", job.id));
    if (job.killed && job.result_presented_cycle > job.kill_cycle) begin
      error($sformatf("job %0d: result presented after its kill", job.id));
    end
    if (ctrl.result_tag != job.tag || ctrl.result_gen != job.gen) begin
      error($sformatf(
            "job %0d: result tag %0d gen %0d, expected %0d %0d",
            job.id,
            ctrl.result_tag,
            ctrl.result_gen,
            job.tag,
            job.gen
            ));
    end
    if (ctrl.result_peer != job.peer) begin
      error($sformatf("job %0d: result peer %p, expected %p", job.id, ctrl.result_peer, job.peer));
    end
    if (job.peer.valid) peer_results++;
    if (ctrl.result_success != job.success || int'(ctrl.result_iterations) != job.iterations) begin
      error($sformatf(
            "job %0d (kind %0d, slot %0d, beta %0d, limit %0d): success %0d after %0d iterations, model %0d after %0d",
            job.id,
            job.kind,
            job.slot,
            job.beta,
            job.limit,
            ctrl.result_success,
            ctrl.result_iterations,
            job.success,
            job.iterations
            ));
    end
    job.result_taken = 1'b1;
    job.result_cycle = cycle;
    results_checked++;
    if (job.success) begin
      successes_checked++;
      success_iterations += job.iterations;
    end else failures_checked++;
    if (job.iterations > max_iterations_seen) max_iterations_seen = job.iterations;
  endfunction

  // source side, slot H on hard_out and slot S on soft_out
  logic hard_header_ready;
  logic soft_header_ready;

  // as in the output unit, no header is taken in a kill cycle
  assign hard_out.header_ready = hard_header_ready && !kill.valid;
  assign soft_out.header_ready = soft_header_ready && !kill.valid;

  always @(posedge clk) begin
    if (rst_n) begin
      hard_header_ready   <= (random_word() % 100) < 60;
      hard_out.data_ready <= (random_word() % 100) < 75;
      if (hard_out.header_valid && hard_out.header_ready) check_header(0, hard_out.header);
      if (hard_out.data_valid && hard_out.data_ready) begin
        check_beat(0, hard_out.data, hard_out.data_last, hard_out.corrected);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      soft_header_ready   <= (random_word() % 100) < 60;
      soft_out.data_ready <= (random_word() % 100) < 75;
      if (soft_out.header_valid && soft_out.header_ready) check_header(1, soft_out.header);
      if (soft_out.data_valid && soft_out.data_ready) begin
        check_beat(1, soft_out.data, soft_out.data_last, soft_out.corrected);
      end
    end
  end

  function automatic void check_header(bit slot, source_header_t header);
    ms_job job = active[slot];
    if (job == null || !job.success || job.header_taken || (job.killed && cycle > job.kill_cycle)) begin
      error($sformatf("slot %0d: header with no successful job waiting for one", slot));
      return;
    end
    if (header.tag != job.tag || header.gen != job.gen || header.soft_job != slot ||
        header.seed != job.seed || int'(header.iterations) != job.iterations ||
        header.plain || header.peer != job.peer) begin
      error($sformatf("job %0d: header %p differs", job.id, header));
    end
    job.header_taken = 1'b1;
  endfunction

  function automatic void check_beat(bit slot, logic [Z-1:0] data, logic last,
                                     logic [CorrCountWidth-1:0] corrected);
    ms_job job = active[slot];
    logic [Z-1:0] expected;
    // a stream whose header was taken runs to its end even after a kill
    if (job == null || !job.header_taken || job.data_done) begin
      error($sformatf("slot %0d: data beat outside a job", slot));
      return;
    end
    for (int i = 0; i < Z; i++) begin
      expected[i] = job.decision[job.beats*Z+i] != 0;
    end
    if (data !== expected) begin
      error($sformatf("job %0d: column %0d of the decision differs", job.id, job.beats));
    end
    if (last != (job.beats == InfoColumns - 1)) begin
      error($sformatf("job %0d: data_last on column %0d", job.id, job.beats));
    end
    if (last && int'(corrected) != job.corrected) begin
      error($sformatf("job %0d: corrected %0d, model %0d", job.id, corrected, job.corrected));
    end
    beats_checked++;
    job.beats++;
    if (last) begin
      job.data_done = 1'b1;
      decisions_checked++;
    end
  endfunction

  // a presented result keeps its tag busy
  always @(posedge clk) begin
    if (rst_n && ctrl.result_valid && !kill.busy[ctrl.result_tag]) begin
      error($sformatf("tag %0d not busy while its result is presented", ctrl.result_tag));
    end
  end

  // job completion
  always @(posedge clk) begin
    ms_job job;
    bit done;
    for (int s = 0; s < 2; s++) begin
      job = active[s];
      if (job != null) begin
        if (job.killed) begin
          done = ctrl.slot_free[s] && !(ctrl.result_valid && ctrl.result_slot == s[0]) &&
              cycle > job.kill_cycle + 2 && (!job.header_taken || job.data_done);
          if (done && !job.result_taken) kills_dropped++;
          if (done && job.result_taken) kills_after_result++;
          if (done && job.header_taken && !job.data_done) begin
            error($sformatf("job %0d: stream cut by a kill after its header was taken", job.id));
          end
          if (done && job.header_taken && job.data_done) streams_after_kill++;
        end else begin
          done = job.result_taken && (!job.success || job.data_done);
        end
        if (done) begin
          job.finished = 1'b1;
          active[s] = null;
        end
      end
    end
  end

  // APP values written at the limit during the directed run
  always @(posedge clk) begin
    if (rst_n && watch_saturation && dut.write_stage[4].valid) begin
      for (int i = 0; i < Z; i++) begin
        logic signed [AppWidth-1:0] value;
        value = dut.write_stage[4].slot ? dut.g_slot[1].u_memory.app_wdata_q[i*AppWidth+:AppWidth] :
            dut.g_slot[0].u_memory.app_wdata_q[i*AppWidth+:AppWidth];
        if (value == AppWidth'(tvn_ms_pkg::AppMaxValue) ||
            value == -AppWidth'(tvn_ms_pkg::AppMaxValue)) begin
          saturated_writes++;
        end
      end
    end
  end

  // slot and handshake trace on +trace
  bit trace;
  initial trace = $test$plusargs("trace");

  int traced_state[2];
  logic [tvn_pkg::TagCount-1:0] traced_busy;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      for (int s = 0; s < 2; s++) begin
        if (int'(dut.u_control.state[s]) != traced_state[s]) begin
          $display("trace %0d: slot %0d state %0d", cycle, s, dut.u_control.state[s]);
          traced_state[s] = int'(dut.u_control.state[s]);
        end
      end
      if (ctrl.start_valid && ctrl.start_ready)
        $display("trace %0d: start slot %0d", cycle, ctrl.start_slot);
      if (ctrl.result_valid && ctrl.result_ready)
        $display("trace %0d: result slot %0d", cycle, ctrl.result_slot);
      if (kill.valid) $display("trace %0d: kill %0d %0d", cycle, kill.tag, kill.gen);
      if (kill.busy != traced_busy) begin
        $display("trace %0d: busy %h", cycle, kill.busy);
        traced_busy = kill.busy;
      end
      if (load.valid && load.ready)
        $display("trace %0d: load slot %0d column %0d", cycle, load.slot, load.col);
      if (hard_out.header_valid && hard_out.header_ready) $display("trace %0d: hard header", cycle);
      if (soft_out.header_valid && soft_out.header_ready) $display("trace %0d: soft header", cycle);
      if (hard_out.data_valid && hard_out.data_ready)
        $display("trace %0d: hard beat %h %0d %0d", cycle, hard_out.data, hard_out.data_last,
                 hard_out.corrected);
      if (soft_out.data_valid && soft_out.data_ready)
        $display("trace %0d: soft beat %h %0d %0d", cycle, soft_out.data, soft_out.data_last,
                 soft_out.corrected);
      if (dut.u_control.issuing && dut.u_control.index == '0)
        $display(
            "trace %0d: slot %0d iteration %0d",
            cycle,
            dut.u_control.current,
            dut.u_control.entry_iteration
        );
    end
  end

  // scenarios
  task automatic run_preemption(int level, int beta, int delay);
    ms_job soft_job = new_job(KindSoft, level, 1'b1, 20, beta);
    ms_job hard_job = new_job(KindHard, 600, 1'b0, 20, beta);
    wait_idle();
    run_job(soft_job);
    repeat (delay) @(posedge clk);
    if (active[1] == soft_job && dut.u_control.state[1] == tvn_ms_pkg::SlotDecoding) begin
      preemptions++;
    end
    run_job(hard_job);
  endtask

  task automatic run_mixed(kind_e kind, int level, int count, int beta, int kill_percent);
    for (int j = 0; j < count; j++) begin
      bit slot = random_word() % 2;
      int limit = (random_word() % 4) == 0 ? random_range(1, 20) : 20;
      ms_job job = new_job(kind, level, slot, limit, beta);
      if (int'(random_word() % 100) < kill_percent) begin
        job.kill_after = random_range(0, 72 + 12 * ScheduleLength);
      end
      wait_slot(slot);
      fork
        run_job(job);
      join_none
      @(posedge clk);
      while (active[slot] != job && !job.finished) @(posedge clk);
    end
  endtask

  task automatic set_beta(int beta);
    wait_idle();
    config_bus.cfg.ms_offset <= OffsetBetaWidth'(beta);
    @(posedge clk);
  endtask

  // cycles per iteration from decodes that ran alone
  task automatic report_rate(ms_job jobs[$]);
    real sx = 0, sy = 0, sxx = 0, sxy = 0;
    int count = 0;
    foreach (jobs[j]) begin
      if (jobs[j].solo && jobs[j].result_taken && !jobs[j].killed) begin
        real x = jobs[j].iterations;
        real y = jobs[j].result_cycle - jobs[j].start_cycle;
        sx += x;
        sy += y;
        sxx += x * x;
        sxy += x * y;
        count++;
      end
    end
    if (count > 2 && (count * sxx - sx * sx) > 0.0) begin
      real slope = (count * sxy - sx * sy) / (count * sxx - sx * sx);
      $display(
          "ms_z%0d: measured %.1f cycles per iteration over %0d decodes that ran alone (ROM %0d)",
          Z, slope, count, ScheduleLength);
    end
  endtask

  longint iteration_start[2];
  longint period_sum;
  int period_count;
  int period_min;
  int period_max;

  // iteration period seen at the ROM index
  always @(posedge clk) begin
    int s;
    int period;
    if (rst_n && dut.u_control.issuing && dut.u_control.index == '0) begin
      s = int'(dut.u_control.current);
      if (iteration_start[s] > 0 && cycle - iteration_start[s] < 2 * ScheduleLength &&
          dut.u_control.iter_issued[s] != '0) begin
        period = int'(cycle - iteration_start[s]);
        period_sum += period;
        period_count++;
        if (period < period_min) period_min = period;
        if (period > period_max) period_max = period;
      end
      iteration_start[s] <= cycle;
    end
  end

  // one-cycle resets
  typedef enum int {
    ResetInLoad,
    ResetInIssue,
    ResetAtBoundary,
    ResetInWriteBack,
    ResetInReadout
  } reset_point_e;

  localparam int unsigned ResetPoints = 5;

  int resets_applied[ResetPoints];
  int resets_with_issue;
  int resets_with_write_back;

  // Called at a falling edge. The scheduler is reset with the core, so every input is
  // idle from the reset edge on.
  task automatic pulse_reset();
    rst_n <= 1'b0;
    load.valid <= 1'b0;
    ctrl.start_valid <= 1'b0;
    kill.valid <= 1'b0;
    @(negedge clk);
    rst_n <= 1'b1;
    #1;
    if (ctrl.slot_free != 2'b11 || !ctrl.start_ready || ctrl.result_valid || kill.busy != '0 ||
        load.ready || hard_out.header_valid || soft_out.header_valid || hard_out.data_valid ||
        soft_out.data_valid) begin
      error("core not idle in the first cycle after a one-cycle reset");
    end
  endtask

  // Waits at falling edges for the point of the job's decode. Returns a step after the
  // edge, once the drivers have settled.
  task automatic wait_reset_point(reset_point_e point, ms_job job, int column, int iteration,
                                  int index, int offset, int delay, int beats);
    int waited = 0;
    bit reached = 1'b0;
    while (!reached) begin
      @(negedge clk);
      #1;
      if (job.finished) begin
        error($sformatf("job %0d: finished before reset point %0d", job.id, point));
      end
      case (point)
        ResetInLoad: begin
          if (column < 0) begin
            reached = ctrl.start_valid && ctrl.start_slot == job.slot && ctrl.start_ready;
          end else begin
            reached = load.valid && load.ready && load.slot == job.slot && int'(load.col) == column;
          end
        end
        ResetInIssue: begin
          reached = dut.u_control.issuing && dut.u_control.current == job.slot &&
              int'(dut.u_control.entry_iteration) == iteration &&
              int'(dut.u_control.index) >= index && dut.issue_next.valid;
        end
        // the first 39 entries of every iteration are idle, so an offset from 0 to 38
        // falls between the blocks of two iterations
        ResetAtBoundary: begin
          reached = dut.u_control.issuing && dut.u_control.current == job.slot &&
              (offset >= 0 ? int'(dut.u_control.entry_iteration) == iteration + 1 &&
               int'(dut.u_control.index) == offset :
               int'(dut.u_control.entry_iteration) == iteration &&
               int'(dut.u_control.index) == ScheduleLength + offset);
        end
        ResetInWriteBack: begin
          if (dut.u_control.reads_done[job.slot] &&
              int'(dut.u_control.iter_issued[job.slot]) == job.limit &&
              dut.u_control.state[job.slot] != tvn_ms_pkg::SlotFree) begin
            waited++;
          end
          reached = waited == delay;
        end
        default: begin
          if (beats < 0) begin
            reached = job.slot ? soft_out.header_valid : hard_out.header_valid;
          end else begin
            reached = job.header_taken && job.beats >= beats;
          end
        end
      endcase
    end
  endtask

  // A decode is cut by a one-cycle reset at its point, and ordinary decodes follow.
  // Nothing of the cut jobs may come out after the reset, so they leave the slots.
  task automatic run_reset_phase(reset_point_e point, int level);
    bit slot = random_word() % 2;
    kind_e kind = point == ResetInReadout ? KindClean : KindGarbage;
    int limit = point == ResetInWriteBack ? random_range(2, 4) : 20;
    int column = random_range(-1, 71);
    int iteration = random_range(1, 3);
    int index = random_range(39, ScheduleLength - 1);
    int offset = random_range(-2, 38);
    int delay = random_range(1, 40);
    int beats = random_range(-1, InfoColumns - 1);
    ms_job job;
    ms_job other = null;

    set_beta(3);
    job = new_job(kind, 0, slot, limit, 3);
    if (point != ResetInReadout && random_word() % 2 == 0) begin
      other = slot ? new_job(KindHard, level, 1'b0, 20, 3) : new_job(KindSoft, 150, 1'b1, 20, 3);
    end

    fork
      begin
        fork
          run_job(job);
          if (other != null) run_job(other);
        join_none
        wait_reset_point(point, job, column, iteration, index, offset, delay, beats);
        disable fork;
      end
    join

    resets_applied[point]++;
    if (dut.issue_next.valid) resets_with_issue++;
    if (dut.delay_valid != '0 || dut.q_read_block.valid || dut.write_stage[1].valid ||
        dut.write_stage[2].valid || dut.write_stage[3].valid) begin
      resets_with_write_back++;
    end
    job.finished = 1'b1;
    if (other != null) other.finished = 1'b1;
    active[0] = null;
    active[1] = null;
    load_lock = new(1);
    kill_lock = new(1);
    pulse_reset();

    run_mixed(KindHard, level, 3, 3, 0);
    wait_idle();
  endtask

  task automatic run_scenarios();
    ms_job job;
    ms_job soft_job;
    ms_job hard_job;
    // a longer codeword needs a lower error rate for the same share of successes
    int hard_base = Z > 64 ? 100 : 200;
    int hard_step = Z > 64 ? 100 : 200;
    int soft_base = Z > 64 ? 90 : 100;
    int strong_levels[4] = '{500, 2000, 4000, 7000};
    int soft_step = Z > 64 ? 12 : 20;
    set_beta(3);

    // clean codewords stop in the first iteration
    for (int j = 0; j < 6; j++) begin
      job = new_job(KindClean, 0, j % 2, 20, 3);
      wait_slot(job.slot);
      run_job(job);
      wait_slot(job.slot);
    end

    // hard reads at several raw error rates
    for (int step = 0; step < 4; step++) begin
      run_mixed(KindHard, hard_base + step * hard_step, 10, 3, 0);
    end

    // soft reads at several noise levels
    for (int step = 0; step < 4; step++) begin
      run_mixed(KindSoft, soft_base + step * soft_step, 8, 3, 0);
    end

    // strong wrong values, then values that never converge
    run_mixed(KindSaturated, 300, 6, 3, 0);
    run_mixed(KindSaturated, 800, 4, 3, 0);
    run_mixed(KindGarbage, 0, 3, 3, 0);

    // every cell at full confidence, some on the wrong side
    wait_idle();
    watch_saturation = 1'b1;
    for (int step = 0; step < 4; step++) begin
      for (int j = 0; j < 3; j++) begin
        job = new_job(KindStrongWrong, strong_levels[step], j % 2, 20, 3);
        if (job.success) strong_successes++;
        else strong_failures++;
        wait_slot(job.slot);
        run_job(job);
      end
    end
    wait_idle();
    watch_saturation = 1'b0;

    // preemption of a soft decode by a hard one
    for (int j = 0; j < 8; j++) begin
      run_preemption(140 + 5 * j, 3, random_range(50, 6 * ScheduleLength));
    end

    // kills at random points, some during preemption
    run_mixed(KindSoft, 150, 16, 3, 70);
    for (int j = 0; j < 4; j++) begin
      soft_job = new_job(KindSoft, 170, 1'b1, 20, 3);
      hard_job = new_job(KindSoft, 150, 1'b0, 20, 3);
      soft_job.kill_after = random_range(72 + ScheduleLength, 72 + 5 * ScheduleLength);
      hard_job.kill_after = random_range(0, 72 + 3 * ScheduleLength);
      wait_idle();
      fork
        run_job(soft_job);
      join_none
      repeat (random_range(100, 2 * ScheduleLength)) @(posedge clk);
      fork
        run_job(hard_job);
      join_none
      @(posedge clk);
    end

    // kills in the start cycle, during the load and just after its last column
    for (int j = 0; j < 12; j++) begin
      job = new_job(KindSoft, 150, j % 2, 20, 3);
      case (j % 3)
        0: job.kill_at_start = 1'b1;
        1: job.kill_after = random_range(0, 70);
        default: job.kill_after_last = random_range(0, 3);
      endcase
      wait_slot(job.slot);
      fork
        run_job(job);
      join_none
      @(posedge clk);
      while (active[job.slot] != job && !job.finished) @(posedge clk);
    end

    // kills in the middle of a stream whose header was taken
    for (int j = 0; j < 4; j++) begin
      job = new_job(KindClean, 0, j % 2, 20, 3);
      job.kill_after_header = random_range(0, 30);
      wait_slot(job.slot);
      fork
        run_job(job);
      join_none
      @(posedge clk);
      while (active[job.slot] != job && !job.finished) @(posedge clk);
    end

    // kills near the end of short decodes reach presented results and offers
    for (int j = 0; j < 16; j++) begin
      job = new_job(j % 4 == 0 ? KindHard : KindClean, 200, j % 2, 20, 3);
      job.kill_after = random_range(72 + ScheduleLength - 20, 72 + ScheduleLength + 140);
      wait_slot(job.slot);
      fork
        run_job(job);
      join_none
      @(posedge clk);
      while (active[job.slot] != job && !job.finished) @(posedge clk);
    end

    // other offsets
    for (int beta = 0; beta < 3; beta++) begin
      set_beta(beta);
      run_mixed(KindSoft, 130, 5, beta, 0);
      run_mixed(KindHard, 500, 4, beta, 0);
    end

    // one-cycle resets at every point twice
    for (int pass = 0; pass < 2; pass++) begin
      for (int point = 0; point < ResetPoints; point++) begin
        run_reset_phase(reset_point_e'(point), hard_base + hard_step);
      end
    end
    wait_idle();
  endtask

  initial begin
    int seed;
    int rounds;
    longint deadline;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    rng_state = 32'h9E37_79B9 ^ seed;
    load_lock = new(1);
    kill_lock = new(1);
    tvn_model_init(Z);
    period_min = 1 << 30;
    period_max = 0;

    rst_n = 1'b0;
    load.valid = 1'b0;
    ctrl.start_valid = 1'b0;
    ctrl.start_peer = '0;
    kill.valid = 1'b0;
    config_bus.cfg = '0;
    config_bus.cfg.ms_offset = 2'd3;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    first_reset_done = 1'b1;

    fork
      for (int round = 0; round < rounds; round++) begin
        run_scenarios();
      end
      begin
        deadline = 8_000_000 * rounds;
        while (cycle < deadline) @(posedge clk);
        error("run did not finish");
      end
    join_any
    disable fork;

    repeat (20) @(posedge clk);
    if (ctrl.slot_free != 2'b11) error("slots not free at the end");
    if (ctrl.result_valid) error("result left over at the end");
    if (kill.busy != '0) error("busy tags left at the end");
    if (peer_results == 0) error("no result of a peer job was checked");

    $display(
        "ms_z%0d: %0d results checked (%0d success, %0d failure), %0d decisions and %0d columns checked against the C model",
        Z, results_checked, successes_checked, failures_checked, decisions_checked, beats_checked);
    $display("ms_z%0d: %0d results of peer jobs checked", Z, peer_results);
    if (successes_checked > 0) begin
      $display("ms_z%0d: successful decodes took %.2f iterations on average, at most %0d seen", Z,
               real'(success_iterations) / successes_checked, max_iterations_seen);
    end
    $display(
        "ms_z%0d: %0d kills sent, %0d jobs dropped with no result, %0d after their result, %0d streams finished after a kill",
        Z, kills_sent, kills_dropped, kills_after_result, streams_after_kill);
    $display(
        "ms_z%0d: %0d kills in the start cycle, %0d during the load, %0d just after the last column",
        Z, kills_at_start, kills_in_load, kills_after_last);
    $display(
        "ms_z%0d: full-confidence wrong cells, %0d decodes corrected and %0d failed, %0d saturated APP writes",
        Z, strong_successes, strong_failures, saturated_writes);
    $display("ms_z%0d: %0d preemptions in mid-decode", Z, preemptions);
    $display(
        "ms_z%0d: one-cycle resets, %0d in the load, %0d in issue, %0d between iterations, %0d in write-back, %0d in the readout, %0d with a block issued and %0d with blocks in phase two",
        Z, resets_applied[ResetInLoad], resets_applied[ResetInIssue],
        resets_applied[ResetAtBoundary], resets_applied[ResetInWriteBack],
        resets_applied[ResetInReadout], resets_with_issue, resets_with_write_back);
    if (period_count > 0) begin
      $display(
          "ms_z%0d: iteration period %0d to %0d cycles, mean %.1f over %0d back-to-back iterations",
          Z, period_min, period_max, real'(period_sum) / period_count, period_count);
    end
    report_rate(all_jobs);
    $display("ms_z%0d: schedule ROM iteration length %0d cycles, %0d cycles simulated", Z,
             ScheduleLength, cycle);
    if (results_checked == 0 || decisions_checked == 0 || kills_dropped == 0 ||
        kills_after_result == 0 || streams_after_kill == 0 || preemptions == 0 ||
        kills_at_start == 0 || kills_in_load == 0 || kills_after_last == 0 ||
        strong_successes == 0 || strong_failures == 0 || saturated_writes == 0 ||
        resets_applied[ResetInLoad] == 0 || resets_applied[ResetInIssue] == 0 ||
        resets_applied[ResetAtBoundary] == 0 || resets_applied[ResetInWriteBack] == 0 ||
        resets_applied[ResetInReadout] == 0 || resets_with_issue == 0 ||
        resets_with_write_back == 0) begin
      error("a scenario did not run");
    end
    if (errors == 0) $display("ms_z%0d: PASS", Z);
    else $display("ms_z%0d: FAIL (%0d errors)", Z, errors);
    $finish;
  end

endmodule
