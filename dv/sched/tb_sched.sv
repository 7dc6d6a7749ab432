module tb_sched;
  import tvn_pkg::*;
  import tvn_model_dpi_pkg::*;

  parameter int unsigned Z = 64;
  parameter int unsigned Jobs = 1500;
  parameter bit EnableBitFlip = 1'b0;

  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned InfoCols = tvn_code_pkg::InfoCols;
  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Buffers = HardBufCount;
  localparam int unsigned Words = (Z + 31) / 32;
  localparam int unsigned N = Cols * Z;
  localparam int unsigned K = InfoCols * Z;
  localparam int unsigned PassCap = 8;

  // a kill up to this many cycles before the first column may meet a load already begun
  localparam int unsigned PickWindow = 2;

  typedef enum {
    RefFree,
    RefHeld,
    RefJob,
    RefKilled
  } ref_buf_e;

  typedef enum {
    PhaseQueued,
    PhaseHeader,
    PhaseStream,
    PhaseStart,
    PhaseCore,
    PhaseDone,
    PhaseFlip
  } phase_e;

  typedef struct {
    job_t job;
    phase_e phase;
    bit killed;
    longint kill_cycle;
    longint accept_cycle;
    bit hard_queued;
    bit flip_success;
    int flip_passes;
    int flip_corrected;
  } job_rec_t;

  typedef struct {
    tag_t tag;
    gen_t gen;
    logic success;
    logic [IterWidth-1:0] iterations;
  } result_t;

  logic clk = 0;
  logic rst_n;
  logic idle;

  tvn_hard_buf_if #(.Z(Z)) hard_buf ();
  tvn_job_if job ();
  tvn_decode_result_if decode_result ();
  tvn_map_if #(.Z(Z)) map ();
  tvn_ms_ctrl_if ms_ctrl ();
  tvn_source_if #(.Z(Z)) bypass ();
  tvn_kill_if kill ();

  always #5 clk = ~clk;

  // cycle watchdog: a run this long has hung
  longint watchdog_cycles = 0;
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > 64'd50_000_000) begin
      $display("sched_unit: FAIL (cycle watchdog)");
      $finish;
    end
  end

  tvn_sched #(
      .Z(Z),
      .EnableBitFlip(EnableBitFlip)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .hard_buf(hard_buf),
      .job(job),
      .decode_result(decode_result),
      .map(map),
      .ms_ctrl(ms_ctrl),
      .bypass(bypass),
      .kill(kill)
  );

  bind tvn_fifo tvn_fifo_checker #(
      .Width(Width),
      .Depth(Depth)
  ) u_checker (.*);

  bind tvn_bf tvn_bf_checker #(.Z(Z)) u_checker (.*);

  bind tvn_sched tvn_sched_checker #(
      .Z(Z)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .idle(tb_sched.idle),
      .is_free(is_free),
      .free_event(free_event),
      .alloc_fire(alloc_fire),
      .alloc_buf(hard_buf.alloc_buf),
      .free_valid(hard_buf.free_valid),
      .free_buf(hard_buf.free_buf),
      .write_valid(hard_buf.write_valid),
      .write_buf(hard_buf.write_buf),
      .job_valid(job.valid),
      .job_ready(job.ready),
      .job_op(job.job.op),
      .job_buf(job.job.hard_buf),
      .held(held),
      .load_read_en(load_read_en),
      .load_buf(load_buf),
      .bypass_read_en(bypass_read_en),
      .bypass_buf(bypass_buf),
      .map_valid(map.valid),
      .map_ready(map.ready),
      .map_col(map.col),
      .map_cells(map.cells),
      .slot_free_hard(ms_ctrl.slot_free[0]),
      .load_active(load_active),
      .start_valid(ms_ctrl.start_valid),
      .start_ready(ms_ctrl.start_ready),
      .start_tag(ms_ctrl.start_tag),
      .start_gen(ms_ctrl.start_gen),
      .result_valid(decode_result.valid),
      .result_ready(decode_result.ready),
      .result_tag(decode_result.tag),
      .result_gen(decode_result.gen),
      .header_valid(bypass.header_valid),
      .header_ready(bypass.header_ready),
      .header(bypass.header),
      .data_valid(bypass.data_valid),
      .data_ready(bypass.data_ready),
      .data(bypass.data),
      .data_last(bypass.data_last),
      .bypass_col(bypass_col),
      .kill_valid(kill.valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen)
  );

  // bit-flipping handshakes, observed for timing only
  logic flip_start_fire;
  tag_t flip_start_tag;
  gen_t flip_start_gen;
  logic flip_result_fire;
  tag_t flip_result_tag;
  gen_t flip_result_gen;
  logic flip_result_success;
  logic flip_result_killed;
  logic [3:0] flip_result_passes;
  logic [CorrCountWidth-1:0] flip_result_corrected;

  if (EnableBitFlip) begin : g_flip_probe
    assign flip_start_fire = u_dut.g_bit_flip.u_bf.start_valid && u_dut.g_bit_flip.u_bf.start_ready;
    assign flip_start_tag = u_dut.g_bit_flip.u_bf.start_tag;
    assign flip_start_gen = u_dut.g_bit_flip.u_bf.start_gen;
    assign flip_result_fire = u_dut.g_bit_flip.u_bf.result_valid &&
        u_dut.g_bit_flip.u_bf.result_ready;
    assign flip_result_tag = u_dut.g_bit_flip.u_bf.result_tag;
    assign flip_result_gen = u_dut.g_bit_flip.u_bf.result_gen;
    assign flip_result_success = u_dut.g_bit_flip.u_bf.result_success;
    assign flip_result_killed = u_dut.g_bit_flip.u_bf.result_killed;
    assign flip_result_passes = u_dut.g_bit_flip.u_bf.result_passes;
    assign flip_result_corrected = u_dut.g_bit_flip.u_bf.result_corrected;
  end else begin : g_no_flip_probe
    assign flip_start_fire = 1'b0;
    assign flip_start_tag = '0;
    assign flip_start_gen = '0;
    assign flip_result_fire = 1'b0;
    assign flip_result_tag = '0;
    assign flip_result_gen = '0;
    assign flip_result_success = 1'b0;
    assign flip_result_killed = 1'b0;
    assign flip_result_passes = '0;
    assign flip_result_corrected = '0;
  end

  // codewords with errors and their model decode, per buffer
  byte info[K];
  byte clean[N];
  byte hard[N];
  byte decision[N];
  logic [Z-1:0] fill_syndrome[Rows];
  logic [Z-1:0] fill_word[Cols];
  logic [Z-1:0] expected_decision[Buffers][Cols];
  bit expected_success[Buffers];
  int expected_passes[Buffers];
  int expected_corrected[Buffers];
  int count_flip_success;
  int count_flip_failure;
  int count_flip_killed;
  int count_flip_zero;

  // reference state
  logic [Z-1:0] contents[Buffers][Cols];
  ref_buf_e ref_buf[Buffers];
  int ref_job[Buffers];
  job_rec_t jobs[int];
  int hard_order[$];
  int bypass_order[$];
  result_t expected_results[$];
  gen_t next_gen[TagCount];
  bit tag_live[TagCount];
  int handed[$];

  // syndrome-unit side
  bit filling;
  int fill_buf;
  int fill_col;
  int fill_row;
  int submitted;

  // streams in progress
  int load_id;
  int load_col;
  longint load_first_valid;
  int bypass_id;
  int bypass_col;
  int header_index;

  // core model
  bit core_busy;
  int core_id;
  bit core_offer;
  int core_delay;
  bit core_drop_result;
  int core_block;

  longint cycle;
  int errors;
  int count_release;
  int count_syn_free;
  int count_bypass;
  int count_hard;
  int count_starts;
  int count_results;
  int count_dropped_results;
  int count_columns;
  int count_busy_checks;
  int count_resets;
  int kills_by_phase[7];
  int oldest_live;
  int kills_stale;
  int count_submit_kills;
  bit after_reset;

  // traffic knobs, changed by phase
  int ready_percent;
  int kill_permille;
  int job_percent;
  bit draining;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("%0t cycle %0d: %s", $time, cycle, what);
  endtask

  function automatic logic [Z-1:0] random_column();
    logic [Words*32-1:0] word;
    for (int i = 0; i < Words; i++) word[i*32+:32] = $urandom;
    return word[Z-1:0];
  endfunction

  // a clean, lightly or heavily corrupted codeword, or two parity errors in one lane
  task automatic make_read(input int b);
    int unsigned threshold;
    int kind = $urandom_range(0, 99);
    int passes;
    tvn_model_make_codeword($urandom % 32, $urandom % (1 << 24), $urandom % 4, $urandom, info,
                            clean);
    threshold = kind < 15 ? 0 : kind < 55 ? 4295000 : kind < 65 ? 2147500 : 85900000;
    for (int n = 0; n < N; n++) begin
      hard[n] = clean[n];
      if ($urandom < threshold) hard[n] ^= 1;
    end
    if (kind >= 55 && kind < 65) begin
      int column = InfoCols + 1 + $urandom % 6;
      int lane = $urandom % Z;
      hard[column*Z+lane] ^= 1;
      hard[(column+1)*Z+lane] ^= 1;
    end
    for (int c = 0; c < Cols; c++) begin
      for (int i = 0; i < Z; i++) fill_word[c][i] = hard[c*Z+i][0];
    end
    for (int r = 0; r < Rows; r++) begin
      fill_syndrome[r] = '0;
      for (int c = 0; c < Cols; c++) begin
        int shift;
        if (tvn_code_pkg::BaseShift[r][c] < 0) continue;
        shift = tvn_code_pkg::BaseShift[r][c] % Z;
        for (int i = 0; i < Z; i++) fill_syndrome[r][i] ^= hard[c*Z+(i+shift)%Z][0];
      end
    end

    expected_success[b] = tvn_model_bf_decode(hard, PassCap, decision, passes) != 0;
    expected_passes[b] = passes;
    expected_corrected[b] = 0;
    for (int n = 0; n < N; n++) expected_corrected[b] += int'(decision[n] != hard[n]);
    for (int c = 0; c < Cols; c++) begin
      for (int i = 0; i < Z; i++) expected_decision[b][c][i] = decision[c*Z+i][0];
    end
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic logic [Z*SoftCountWidth-1:0] hard_cells(input logic [Z-1:0] bits);
    logic [Z*SoftCountWidth-1:0] cells = '0;
    for (int lane = 0; lane < Z; lane++) cells[lane*SoftCountWidth] = bits[lane];
    return cells;
  endfunction

  task automatic reset_reference();
    for (int b = 0; b < Buffers; b++) begin
      ref_buf[b] = RefFree;
      ref_job[b] = -1;
    end
    jobs.delete();
    hard_order.delete();
    bypass_order.delete();
    expected_results.delete();
    handed.delete();
    for (int t = 0; t < TagCount; t++) tag_live[t] = 0;
    filling = 0;
    load_id = -1;
    bypass_id = -1;
    core_busy = 0;
    core_offer = 0;
    core_block = 0;
  endtask

  // drop killed hard jobs that can no longer have begun
  task automatic retire_killed_hard();
    while (hard_order.size() != 0 && jobs[hard_order[0]].killed &&
           cycle - jobs[hard_order[0]].kill_cycle > PickWindow) begin
      int id = hard_order.pop_front();
      if (ref_buf[jobs[id].job.hard_buf] == RefKilled && ref_job[jobs[id].job.hard_buf] == id) begin
        ref_buf[jobs[id].job.hard_buf] = RefFree;
      end
      jobs[id].phase = PhaseDone;
    end
  endtask

  // drive inputs at the falling edge, then score the transfers of the next rising edge
  task automatic step();
    bit alloc_fire;
    bit job_fire;
    bit map_fire;
    bit start_fire;
    bit result_fire;
    bit decode_fire;
    bit header_fire;
    bit data_fire;
    bit kill_now;
    int kill_id;

    @(negedge clk);
    cycle++;

    // sequencer and syndrome unit
    if (!(hard_buf.alloc_valid && !hard_buf.alloc_ready)) begin
      hard_buf.alloc_valid = !filling && !draining && submitted < Jobs &&
          (chance(30) || after_reset);
    end
    hard_buf.write_valid = 0;
    hard_buf.syndrome_valid = 0;
    hard_buf.free_valid = 0;
    if (filling && chance(80)) begin
      if (fill_col < Cols) begin
        hard_buf.write_valid = 1;
        hard_buf.write_buf   = hard_buf_t'(fill_buf);
        hard_buf.write_col   = 7'(fill_col);
        hard_buf.write_data  = EnableBitFlip ? fill_word[fill_col] : random_column();
      end
      if (fill_row < Rows && fill_col >= Cols / 2) begin
        hard_buf.syndrome_valid = 1;
        hard_buf.syndrome_buf   = hard_buf_t'(fill_buf);
        hard_buf.syndrome_row   = 3'(fill_row);
        hard_buf.syndrome_data  = EnableBitFlip ? fill_syndrome[fill_row] : random_column();
      end
    end
    if (filling && fill_col >= Cols && fill_row >= Rows && chance(50)) begin
      // burst ends, either dropped here or handed to the sequencer
      if (chance(8)) begin
        hard_buf.free_valid = 1;
        hard_buf.free_buf   = hard_buf_t'(fill_buf);
      end
    end

    if (!(job.valid && !job.ready)) begin
      job.valid = 0;
      if (handed.size() != 0 && chance(job_percent)) begin
        int pick = $urandom_range(0, handed.size() - 1);
        int b = handed[pick];
        int tag;
        int roll = $urandom_range(0, 99);
        do tag = $urandom_range(0, TagCount - 1); while (tag_live[tag]);
        handed.delete(pick);
        job.valid = 1;
        job.job = '0;
        job.job.op = roll < 12 ? JobRelease : roll < 45 ? JobBypass : JobHard;
        job.job.tag = tag_t'(tag);
        job.job.gen = next_gen[tag];
        job.job.hard_buf = hard_buf_t'(b);
        job.job.depth = DepthHard;
        job.job.page_type = 3'($urandom_range(0, 6));
        job.job.wl_group = 3'($urandom);
        job.job.seed = $urandom;
        job.job.iter_limit = 6'($urandom_range(1, IterCap));
      end
    end

    // kills aimed at every stage
    kill.valid = 0;
    kill_now   = $urandom_range(0, 999) < kill_permille;
    begin
      int live[$];
      int rare[$];
      for (int id = oldest_live; id < submitted; id++) begin
        if (!jobs[id].killed && jobs[id].phase != PhaseDone) live.push_back(id);
        if (!jobs[id].killed && jobs[id].phase inside {PhaseHeader, PhaseStart}) rare.push_back(id);
      end
      // short stages get kills of their own
      if (rare.size() != 0 && kill_permille != 0 && chance(6)) begin
        kill_id = rare[$urandom_range(0, rare.size()-1)];
        kill.valid = 1;
        kill.tag = jobs[kill_id].job.tag;
        kill.gen = jobs[kill_id].job.gen;
      end else if (kill_now && live.size() != 0 && chance(85)) begin
        kill_id = live[$urandom_range(0, live.size()-1)];
        kill.valid = 1;
        kill.tag = jobs[kill_id].job.tag;
        kill.gen = jobs[kill_id].job.gen;
      end else if (job.valid && kill_permille != 0 && chance(2)) begin
        // a job killed in the cycle it is submitted
        kill_id = -1;
        kill.valid = 1;
        kill.tag = job.job.tag;
        kill.gen = job.job.gen;
        count_submit_kills++;
      end else if (kill_now) begin
        kill_id = -1;
        kill.valid = 1;
        kill.tag = tag_t'($urandom);
        kill.gen = gen_t'($urandom);
      end
    end

    // consumers
    map.ready = chance(ready_percent);
    bypass.header_ready = chance(ready_percent);
    bypass.data_ready = chance(ready_percent);
    decode_result.ready = chance(ready_percent);
    ms_ctrl.start_ready = chance(ready_percent);

    // core model
    if (core_block > 0) core_block--;
    else if (chance(1)) core_block = $urandom_range(20, 400);
    ms_ctrl.slot_free = {1'b1, !core_busy && core_block == 0};
    if (core_busy && !core_offer && core_id >= 0) begin
      if (core_delay > 0) core_delay--;
      else begin
        core_offer = 1;
        ms_ctrl.result_valid = 1;
        ms_ctrl.result_slot = 0;
        ms_ctrl.result_tag = jobs[core_id].job.tag;
        ms_ctrl.result_gen = jobs[core_id].job.gen;
        ms_ctrl.result_success = 1'($urandom);
        ms_ctrl.result_iterations = 6'($urandom_range(1, IterCap));
      end
    end
    ms_ctrl.result_valid = core_offer;

    #1;

    // every output against the reference
    alloc_fire = hard_buf.alloc_valid && hard_buf.alloc_ready;
    job_fire = job.valid && job.ready;
    map_fire = map.valid && map.ready;
    start_fire = ms_ctrl.start_valid && ms_ctrl.start_ready;
    result_fire = ms_ctrl.result_valid && ms_ctrl.result_ready;
    decode_fire = decode_result.valid && decode_result.ready;
    header_fire = bypass.header_valid && bypass.header_ready;
    data_fire = bypass.data_valid && bypass.data_ready;

    if (load_id < 0) retire_killed_hard();
    begin
      bit any_free = 0;
      for (int b = 0; b < Buffers; b++) if (ref_buf[b] == RefFree) any_free = 1;
      if (any_free && !hard_buf.alloc_ready) fail("free buffer not offered for allocation");
    end
    if (after_reset && !alloc_fire) fail("allocation refused in the first cycle after reset");
    after_reset = 0;
    if (alloc_fire) begin
      int b = hard_buf.alloc_buf;
      if (ref_buf[b] == RefKilled) begin
        // the killed job never began, so its buffer was freed at the kill
        int id = ref_job[b];
        foreach (hard_order[i]) begin
          if (hard_order[i] == id) begin
            hard_order.delete(i);
            break;
          end
        end
        jobs[id].phase = PhaseDone;
      end else if (ref_buf[b] != RefFree) begin
        fail($sformatf("buffer %0d allocated while in use", b));
      end
    end
    if (job.valid && !job.ready) fail("job refused");

    // busy covers every live job
    for (int id = oldest_live; id < submitted; id++) begin
      if (!jobs[id].killed && jobs[id].accept_cycle < cycle &&
          jobs[id].phase inside {PhaseQueued, PhaseHeader, PhaseStream, PhaseStart, PhaseFlip}) begin
        count_busy_checks++;
        if (!kill.busy[jobs[id].job.tag]) fail($sformatf("tag %0d not busy", jobs[id].job.tag));
      end
    end
    if (idle && kill.busy != '0) fail("busy while idle");

    // hard load
    if (map.valid) begin
      if (load_id < 0) begin
        retire_killed_hard();
        if (hard_order.size() == 0) begin
          fail("load without a queued hard job");
        end else begin
          load_id = hard_order.pop_front();
          load_col = 0;
          load_first_valid = cycle;
          if (jobs[load_id].killed && cycle - jobs[load_id].kill_cycle > PickWindow) begin
            fail("load of a job killed while queued");
          end
          ref_buf[jobs[load_id].job.hard_buf] = RefJob;
          jobs[load_id].phase = PhaseStream;
        end
      end
      if (load_id >= 0) begin
        if (map.col != 7'(load_col))
          fail($sformatf("map column %0d, expected %0d", map.col, load_col));
        if (map.last != (load_col == Cols - 1)) fail("map last misplaced");
        if (map.slot != 0 || map.depth != DepthHard) fail("map slot or depth");
        if (map.page_type != jobs[load_id].job.page_type || map.wl_group != jobs[load_id].job.wl_group) begin
          fail("map page type or wordline group");
        end
        if (map.cells !== hard_cells(contents[jobs[load_id].job.hard_buf][load_col])) begin
          fail($sformatf("map cells differ at column %0d", load_col));
        end
      end
    end
    if (map_fire && load_id >= 0) begin
      count_columns++;
      load_col++;
      if (load_col == Cols) begin
        ref_buf[jobs[load_id].job.hard_buf] = RefFree;
        jobs[load_id].phase = PhaseStart;
      end
    end

    if (ms_ctrl.start_valid) begin
      if (load_id < 0 || jobs[load_id].phase != PhaseStart) begin
        fail("start before a complete load");
      end else begin
        job_t expected = jobs[load_id].job;
        if (ms_ctrl.start_slot != 0 || ms_ctrl.start_tag != expected.tag ||
            ms_ctrl.start_gen != expected.gen || ms_ctrl.start_seed != expected.seed ||
            ms_ctrl.start_limit != expected.iter_limit) begin
          fail("start fields");
        end
      end
    end
    if (start_fire && load_id >= 0) begin
      count_starts++;
      core_busy = 1;
      core_id = load_id;
      core_delay = $urandom_range(2, 60);
      // the core only hears kills from its start on
      core_drop_result = jobs[load_id].killed;
      jobs[load_id].phase = PhaseCore;
      load_id = -1;
    end

    // core result and its forwarding
    if (result_fire) begin
      if (core_drop_result) begin
        count_dropped_results++;
      end else begin
        expected_results.push_back('{ms_ctrl.result_tag, ms_ctrl.result_gen, ms_ctrl.result_success,
                                   ms_ctrl.result_iterations});
      end
      jobs[core_id].phase = PhaseDone;
      core_offer = 0;
      core_busy = 0;
      core_id = -1;
    end
    if (decode_fire) begin
      if (expected_results.size() == 0) begin
        fail("unexpected decode result");
      end else begin
        result_t expected = expected_results.pop_front();
        count_results++;
        if (decode_result.tag != expected.tag || decode_result.gen != expected.gen ||
            decode_result.success != expected.success ||
            decode_result.iterations != expected.iterations || decode_result.soft_job != 0) begin
          fail("decode result fields");
        end
      end
    end

    // bit-flipping decoder, checked against the model
    if (flip_start_fire) begin
      bit found = 0;
      for (int id = oldest_live; id < submitted; id++) begin
        if (!found && jobs[id].job.tag == flip_start_tag && jobs[id].job.gen == flip_start_gen &&
            jobs[id].job.op == JobHard && jobs[id].phase == PhaseQueued && !jobs[id].hard_queued) begin
          found = 1;
          jobs[id].phase = PhaseFlip;
          if (jobs[id].killed) fail("bit-flipping start of a killed job");
        end
      end
      if (!found) fail("bit-flipping start without a queued hard job");
    end
    if (flip_result_fire) begin
      int flip_id = -1;
      for (int id = oldest_live; id < submitted; id++) begin
        if (jobs[id].phase == PhaseFlip) flip_id = id;
      end
      if (flip_id < 0 || flip_result_tag != jobs[flip_id].job.tag ||
          flip_result_gen != jobs[flip_id].job.gen) begin
        fail("bit-flipping result without a job");
      end else if (flip_result_killed) begin
        if (!jobs[flip_id].killed) fail("bit-flipping result killed without a kill");
        ref_buf[jobs[flip_id].job.hard_buf] = RefFree;
        jobs[flip_id].phase = PhaseDone;
        count_flip_killed++;
      end else begin
        int b = jobs[flip_id].job.hard_buf;
        if (jobs[flip_id].killed) fail("bit-flipping result of a killed job");
        if (flip_result_success != expected_success[b] ||
            (expected_success[b] && (flip_result_passes != 4'(expected_passes[b]) ||
             flip_result_corrected != CorrCountWidth'(expected_corrected[b])))) begin
          fail($sformatf(
               "bit-flipping result success %0d/%0d passes %0d/%0d corrected %0d/%0d",
               flip_result_success,
               expected_success[b],
               flip_result_passes,
               expected_passes[b],
               flip_result_corrected,
               expected_corrected[b]
               ));
        end
        jobs[flip_id].phase = PhaseQueued;
        if (expected_success[b]) begin
          int position = 0;
          count_flip_success++;
          if (expected_passes[b] == 0) count_flip_zero++;
          jobs[flip_id].flip_success = 1;
          jobs[flip_id].flip_passes = expected_passes[b];
          jobs[flip_id].flip_corrected = expected_corrected[b];
          expected_results.push_back('{jobs[flip_id].job.tag, jobs[flip_id].job.gen, 1'b1,
                                     IterWidth'(expected_passes[b])});
          while (position < bypass_order.size() && bypass_order[position] < flip_id) position++;
          bypass_order.insert(position, flip_id);
        end else begin
          count_flip_failure++;
          jobs[flip_id].hard_queued = 1;
          hard_order.push_back(flip_id);
        end
      end
    end

    // bypass source
    if (bypass.header_valid && bypass_id < 0) begin
      while (bypass_order.size() != 0 && jobs[bypass_order[0]].killed) begin
        void'(bypass_order.pop_front());
      end
      header_index = -1;
      // a decoded job can join the queue in the cycle a younger one is picked
      foreach (bypass_order[i]) begin
        if (header_index < 0 && !jobs[bypass_order[i]].killed &&
            (!EnableBitFlip || (jobs[bypass_order[i]].job.tag == bypass.header.tag &&
                                jobs[bypass_order[i]].job.gen == bypass.header.gen))) begin
          header_index = i;
        end
      end
      if (header_index < 0) begin
        fail("header without a queued bypass job");
        header_index = 0;
      end
      if (bypass_order.size() != 0) begin
        job_rec_t expected = jobs[bypass_order[header_index]];
        jobs[bypass_order[header_index]].phase = PhaseHeader;
        if (bypass.header.tag != expected.job.tag || bypass.header.gen != expected.job.gen ||
            bypass.header.seed != expected.job.seed || bypass.header.soft_job != 0 ||
            bypass.header.iterations != IterWidth'(expected.flip_passes)) begin
          fail("bypass header fields");
        end
      end
    end
    if (header_fire && bypass_id < 0 && bypass_order.size() != 0) begin
      bypass_id = bypass_order[header_index];
      bypass_order.delete(header_index);
      bypass_col = 0;
      jobs[bypass_id].phase = PhaseStream;
    end
    if (bypass.data_valid) begin
      if (bypass_id < 0) begin
        fail("bypass data without a header");
      end else begin
        int b = jobs[bypass_id].job.hard_buf;
        if (bypass.data !== (jobs[bypass_id].flip_success ? expected_decision[b][bypass_col] :
                             contents[b][bypass_col])) begin
          fail($sformatf("bypass data differs at column %0d", bypass_col));
        end
        if (bypass.data_last != (bypass_col == InfoCols - 1)) fail("bypass last misplaced");
        if (bypass.corrected != CorrCountWidth'(jobs[bypass_id].flip_corrected)) begin
          fail("bypass corrected count");
        end
      end
    end
    if (data_fire && bypass_id >= 0) begin
      count_columns++;
      bypass_col++;
      if (bypass_col == InfoCols) begin
        ref_buf[jobs[bypass_id].job.hard_buf] = RefFree;
        jobs[bypass_id].phase = PhaseDone;
        bypass_id = -1;
      end
    end

    // kills
    if (kill.valid) begin
      bit matched = 0;
      for (int id = oldest_live; id < submitted; id++) begin
        if (jobs[id].job.tag == kill.tag && jobs[id].job.gen == kill.gen && !jobs[id].killed &&
            jobs[id].phase != PhaseDone) begin
          matched = 1;
          kills_by_phase[int'(jobs[id].phase)]++;
          jobs[id].killed = 1;
          jobs[id].kill_cycle = cycle;
          if (jobs[id].phase inside {PhaseQueued, PhaseHeader}) begin
            int b = jobs[id].job.hard_buf;
            if (jobs[id].job.op == JobBypass || jobs[id].flip_success ||
                (EnableBitFlip && !jobs[id].hard_queued)) begin
              ref_buf[b] = RefFree;
              jobs[id].phase = PhaseDone;
            end else begin
              ref_buf[b] = RefKilled;
            end
          end
          if (jobs[id].phase == PhaseCore && core_id == id && !core_offer) begin
            core_busy = 0;
            core_id = -1;
            jobs[id].phase = PhaseDone;
          end
        end
      end
      if (!matched) kills_stale++;
    end

    // buffers and jobs
    if (alloc_fire) begin
      int b = hard_buf.alloc_buf;
      if (EnableBitFlip) make_read(b);
      ref_buf[b] = RefHeld;
      ref_job[b] = -1;
      filling = 1;
      fill_buf = b;
      fill_col = 0;
      fill_row = 0;
    end
    if (hard_buf.write_valid) begin
      contents[fill_buf][fill_col] = hard_buf.write_data;
      fill_col++;
    end
    if (hard_buf.syndrome_valid) fill_row++;
    if (hard_buf.free_valid) begin
      ref_buf[fill_buf] = RefFree;
      filling = 0;
      count_syn_free++;
    end else if (filling && fill_col >= Cols && fill_row >= Rows && hard_buf.alloc_valid == 0 &&
                 chance(
            50
        )) begin
      handed.push_back(fill_buf);
      filling = 0;
    end
    if (job_fire) begin
      int id = submitted++;
      int b = job.job.hard_buf;
      jobs[id] = '{
          job: job.job,
          phase: PhaseQueued,
          killed: 0,
          kill_cycle: 0,
          accept_cycle: cycle,
          hard_queued: !EnableBitFlip && job.job.op == JobHard,
          flip_success: 0,
          flip_passes: 0,
          flip_corrected: 0
      };
      next_gen[job.job.tag]++;
      case (job.job.op)
        JobRelease: begin
          ref_buf[b] = RefFree;
          jobs[id].phase = PhaseDone;
          count_release++;
        end
        JobBypass: begin
          ref_buf[b] = RefJob;
          ref_job[b] = id;
          bypass_order.push_back(id);
          count_bypass++;
        end
        default: begin
          ref_buf[b] = RefJob;
          ref_job[b] = id;
          if (!EnableBitFlip) hard_order.push_back(id);
          count_hard++;
        end
      endcase
      if (kill.valid && kill.tag == job.job.tag && kill.gen == job.job.gen) begin
        jobs[id].killed = 1;
        jobs[id].kill_cycle = cycle;
        if (job.job.op != JobRelease) begin
          ref_buf[b] = RefFree;
          jobs[id].phase = PhaseDone;
        end
      end
    end

    // live tags
    while (oldest_live < submitted && jobs[oldest_live].phase == PhaseDone) oldest_live++;
    for (int t = 0; t < TagCount; t++) tag_live[t] = 0;
    for (int id = oldest_live; id < submitted; id++) begin
      if (jobs[id].phase != PhaseDone) tag_live[jobs[id].job.tag] = 1;
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 0;
    hard_buf.alloc_valid = 0;
    hard_buf.write_valid = 0;
    hard_buf.syndrome_valid = 0;
    hard_buf.free_valid = 0;
    job.valid = 0;
    kill.valid = 0;
    ms_ctrl.result_valid = 0;
    ms_ctrl.slot_free = 2'b11;
    repeat (cycles) begin
      @(negedge clk);
      #1;
      if (hard_buf.alloc_ready || job.ready || ms_ctrl.result_ready || map.valid ||
          ms_ctrl.start_valid || bypass.header_valid || bypass.data_valid || decode_result.valid) begin
        fail("port active during reset");
      end
    end
    reset_reference();
    oldest_live = submitted;
    after_reset = 1;
    rst_n = 1;
    count_resets++;
  endtask

  task automatic drain();
    int guard = 0;
    draining = 1;
    kill_permille = 0;
    ready_percent = 100;
    job_percent = 100;
    while ((filling || handed.size() != 0 || !all_done() ||
            expected_results.size() != 0) && guard < 20000) begin
      step();
      guard++;
    end
    repeat (8) step();
    idle = 1;
    repeat (8) step();
    if (!hard_buf.alloc_ready) fail("no buffer free after drain");
    idle = 0;
    draining = 0;
  endtask

  function automatic bit all_done();
    for (int id = oldest_live; id < submitted; id++) if (jobs[id].phase != PhaseDone) return 0;
    return 1;
  endfunction

  initial begin
    int failures;
    tvn_model_init(Z);
    errors = 0;
    cycle = 0;
    submitted = 0;
    idle = 0;
    draining = 0;
    for (int t = 0; t < TagCount; t++) next_gen[t] = gen_t'($urandom);
    oldest_live = 0;
    foreach (kills_by_phase[p]) kills_by_phase[p] = 0;
    kills_stale = 0;
    count_submit_kills = 0;
    ready_percent = 70;
    kill_permille = 3;
    job_percent = 40;

    apply_reset(4);

    // phases: mixed, heavy backpressure, many kills, free flow
    while (submitted < Jobs) begin
      case ((submitted * 8 / Jobs) % 4)
        0: begin
          ready_percent = 70;
          kill_permille = 3;
        end
        1: begin
          ready_percent = 20;
          kill_permille = 2;
        end
        2: begin
          ready_percent = 50;
          kill_permille = 15;
        end
        default: begin
          ready_percent = 100;
          kill_permille = 1;
        end
      endcase
      step();
      if (submitted == Jobs / 2 && count_resets == 1) begin
        // reset in mid-traffic, then traffic again from the first cycle
        apply_reset(3);
      end
    end
    drain();

    $display("sched_unit Z=%0d: %0d hard, %0d bypass, %0d release jobs, %0d syndrome-unit frees",
             Z, count_hard, count_bypass, count_release, count_syn_free);
    $display("sched_unit: %0d columns checked, %0d starts, %0d results forwarded, %0d dropped",
             count_columns, count_starts, count_results, count_dropped_results);
    $display("sched_unit: kills queued %0d, header %0d, load %0d, start %0d, core %0d, stale %0d",
             kills_by_phase[PhaseQueued], kills_by_phase[PhaseHeader], kills_by_phase[PhaseStream],
             kills_by_phase[PhaseStart], kills_by_phase[PhaseCore], kills_stale);
    $display("sched_unit: %0d jobs killed in their submission cycle", count_submit_kills);
    if (EnableBitFlip) begin
      $display(
          "sched_unit: bit flipping %0d successes (%0d with a clean read), %0d failures, %0d killed",
          count_flip_success, count_flip_zero, count_flip_failure, count_flip_killed);
      $display(
          "sched_unit: bit-flipping results, decode results, bypass headers and data checked against tvn_model_bf_decode");
      if (count_flip_success < Jobs / 10 || count_flip_zero < 5 || count_flip_failure < Jobs / 40 ||
          count_flip_killed < 5) begin
        $display("sched_unit: bit-flipping coverage short");
        errors++;
      end
    end
    $display("sched_unit: %0d busy checks, %0d resets, %0d cycles, %0d errors", count_busy_checks,
             count_resets, cycle, errors);
    failures = errors;
    if (count_hard < Jobs / 4 || count_bypass < Jobs / 5 || count_release < Jobs / 20) failures++;
    if (kills_by_phase[PhaseQueued] < 5 || kills_by_phase[PhaseHeader] < 2 ||
        kills_by_phase[PhaseStream] < 5 || kills_by_phase[PhaseStart] < 2 ||
        kills_by_phase[PhaseCore] < 5 || count_submit_kills < 5) begin
      $display("sched_unit: kill coverage short");
      failures++;
    end
    if (failures == 0) $display("sched_unit: PASS");
    else $display("sched_unit: FAIL");
    $finish;
  end

endmodule
