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
  localparam int unsigned CellsWidth = Z * SoftCountWidth;

  // pass-cap register values by traffic phase, raw, including out-of-range ones
  localparam int PassCapValues[8] = '{8, 3, 0, 1, 15, 5, 2, 9};

  // a hard job may wait this long for its start while the load port is idle
  localparam int unsigned HardWaitLimit = 3;

  typedef enum {
    RefFree,
    RefHeld,
    RefJob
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
    bit is_soft;
    int fill;
  } job_rec_t;

  typedef struct {
    tag_t tag;
    gen_t gen;
    logic is_soft;
    logic success;
    logic [IterWidth-1:0] iterations;
    peer_mark_t peer;
  } result_t;

  typedef enum {
    CoreFree,
    CoreLoading,
    CoreDecoding,
    CoreOffering
  } core_state_e;

  logic clk = 0;
  logic rst_n;
  logic idle;

  tvn_hard_buf_if #(.Z(Z)) hard_buf ();
  tvn_job_if job ();
  tvn_decode_result_if decode_result ();
  tvn_map_if #(.Z(Z)) map ();
  tvn_ms_ctrl_if ms_ctrl ();
  tvn_source_if #(.Z(Z)) bypass ();
  tvn_soft_read_if #(.Z(Z)) soft_read ();
  tvn_stats_if stats ();
  tvn_config_if config_bus ();
  tvn_kill_if kill ();

  assign config_bus.idle = idle;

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
      .soft_read(soft_read),
      .stats(stats),
      .config_bus(config_bus),
      .kill(kill)
  );

  bind tvn_bf tvn_bf_checker #(.Z(Z)) u_checker (.*);

  // bit-flipping handshakes, observed for timing only
  logic flip_start_fire;
  tag_t flip_start_tag;
  gen_t flip_start_gen;
  logic flip_result_fire;
  tag_t flip_result_tag;
  gen_t flip_result_gen;
  logic flip_result_success;
  logic flip_result_killed;
  logic [BfPassWidth-1:0] flip_result_passes;
  logic [CorrCountWidth-1:0] flip_result_corrected;

  if (EnableBitFlip) begin : g_flip_probe
    assign flip_start_fire = u_dut.u_flip.g_bit_flip.u_bf.start_valid &&
        u_dut.u_flip.g_bit_flip.u_bf.start_ready;
    assign flip_start_tag = u_dut.u_flip.g_bit_flip.u_bf.start_tag;
    assign flip_start_gen = u_dut.u_flip.g_bit_flip.u_bf.start_gen;
    assign flip_result_fire = u_dut.u_flip.g_bit_flip.u_bf.result_valid &&
        u_dut.u_flip.g_bit_flip.u_bf.result_ready;
    assign flip_result_tag = u_dut.u_flip.g_bit_flip.u_bf.result_tag;
    assign flip_result_gen = u_dut.u_flip.g_bit_flip.u_bf.result_gen;
    assign flip_result_success = u_dut.u_flip.g_bit_flip.u_bf.result_success;
    assign flip_result_killed = u_dut.u_flip.g_bit_flip.u_bf.result_killed;
    assign flip_result_passes = u_dut.u_flip.g_bit_flip.u_bf.result_passes;
    assign flip_result_corrected = u_dut.u_flip.g_bit_flip.u_bf.result_corrected;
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
  int count_flip_capped;

  // reference state
  logic [Z-1:0] contents[Buffers][Cols];
  ref_buf_e ref_buf[Buffers];
  job_rec_t jobs[int];
  int hard_order[$];
  int soft_order[$];
  int bypass_order[$];
  result_t expected_results[$];
  gen_t next_gen[TagCount];
  bit tag_live[TagCount];
  int handed[$];

  // soft buffers as the assembler holds them
  bit soft_owned[SoftBufCount];
  tag_t soft_owner_tag[SoftBufCount];
  gen_t soft_owner_gen[SoftBufCount];
  int soft_fill[SoftBufCount];
  logic [CellsWidth-1:0] soft_cells[SoftBufCount][Cols];
  bit soft_pipe_valid[SoftReadLatency];
  logic [CellsWidth-1:0] soft_pipe_cells[SoftReadLatency];
  int soft_read_col;
  bit release_due;
  int release_id;

  // syndrome-unit side
  bit filling;
  int fill_buf;
  int fill_col;
  int fill_row;
  int submitted;

  // streams in progress
  int load_id;
  int load_col;
  bit load_started;
  int bypass_id;
  int bypass_col;
  int header_index;

  // core model, one entry per slot
  core_state_e core_state[2];
  int core_job[2];
  bit core_killed[2];
  int core_delay[2];
  int core_block[2];
  bit core_offer;
  bit hold_h;
  bit both_freed;
  int core_offer_slot;

  // statistics events due in the next cycle
  bit bf_event_due;
  int bf_event_passes;
  bit ms_event_due;
  int ms_event_iterations;

  longint cycle;
  int errors;
  int count_release;
  int count_syn_free;
  int count_bypass;
  int count_hard;
  int count_soft;
  int count_starts;
  int count_soft_starts;
  int count_soft_releases;
  int count_soft_cut;
  int count_results;
  int count_soft_results;
  int count_columns;
  int count_soft_columns;
  int count_busy_checks;
  int count_resets;
  int count_hard_during_soft_decode;
  int count_hard_after_soft_load;
  int count_bf_events;
  int count_peer_results;
  int count_peer_headers;
  int count_ms_events;
  int count_killed_loads;
  int count_killed_soft_loads;
  int kills_by_phase[7];
  int oldest_live;
  int kills_stale;
  int count_submit_kills;
  int count_pick_kills;
  int hard_wait;
  bit hard_eligible_before;
  bit hard_queued_during_soft_load;
  bit after_reset;
  int pass_cap_raw;
  int pass_cap_clamped;
  bit [BfPassCapMax:1] caps_seen;

  // traffic knobs, changed by phase
  int ready_percent;
  int kill_permille;
  int job_percent;
  int soft_percent;
  bit draining;
  int submit_limit;

  // directed pick case
  bit slots_held;
  bit failing_reads;
  int aimed_kill;
  logic [1:0] slot_free_before;

  task automatic fail(input string what);
    errors++;
    $display("%0t cycle %0d: %s", $time, cycle, what);
    $display("sched_unit: FAIL (stopped at the first error)");
    $finish;
  endtask

  function automatic logic [Z-1:0] random_column();
    logic [Words*32-1:0] word;
    for (int i = 0; i < Words; i++) word[i*32+:32] = $urandom;
    return word[Z-1:0];
  endfunction

  function automatic logic [CellsWidth-1:0] random_cells();
    logic [CellsWidth-1:0] cells;
    for (int lane = 0; lane < Z; lane++) cells[lane*SoftCountWidth+:SoftCountWidth] = 3'($urandom);
    return cells;
  endfunction

  // a clean, lightly or heavily corrupted codeword, or two parity errors in one lane
  task automatic make_read(input int b);
    int unsigned threshold;
    int kind = $urandom_range(0, 99);
    int passes;
    if (failing_reads) kind = 99;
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

    // the model clamps the raw register value on its own
    expected_success[b] = tvn_model_bf_decode(hard, pass_cap_raw, decision, passes) != 0;
    expected_passes[b] = passes;
    expected_corrected[b] = 0;
    for (int n = 0; n < N; n++) expected_corrected[b] += int'(decision[n] != hard[n]);
    for (int c = 0; c < Cols; c++) begin
      for (int i = 0; i < Z; i++) expected_decision[b][c][i] = decision[c*Z+i][0];
    end
  endtask

  // Peer marks come from a generator of their own, so the traffic stays that of the seed.
  logic [31:0] peer_state = 32'h2545_F491;

  function automatic peer_mark_t next_peer();
    peer_mark_t peer;
    peer_state ^= peer_state << 13;
    peer_state ^= peer_state >> 17;
    peer_state ^= peer_state << 5;
    peer.valid  = peer_state[31:30] == 2'b00;
    peer.slot   = rebuild_slot_t'(peer_state[8]);
    peer.member = member_t'(peer_state[4:0]);
    return peer.valid ? peer : '0;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic logic [Z*SoftCountWidth-1:0] hard_cells(input logic [Z-1:0] bits);
    logic [Z*SoftCountWidth-1:0] cells = '0;
    for (int lane = 0; lane < Z; lane++) cells[lane*SoftCountWidth] = bits[lane];
    return cells;
  endfunction

  function automatic bit hits(input int id);
    return kill.valid && kill.tag == jobs[id].job.tag && kill.gen == jobs[id].job.gen;
  endfunction

  function automatic void remove_from(ref int order[$], input int id);
    foreach (order[i]) begin
      if (order[i] == id) begin
        order.delete(i);
        return;
      end
    end
  endfunction

  task automatic reset_reference();
    for (int b = 0; b < Buffers; b++) ref_buf[b] = RefFree;
    jobs.delete();
    hard_order.delete();
    soft_order.delete();
    bypass_order.delete();
    expected_results.delete();
    handed.delete();
    for (int t = 0; t < TagCount; t++) tag_live[t] = 0;
    for (int u = 0; u < SoftBufCount; u++) soft_owned[u] = 0;
    for (int i = 0; i < SoftReadLatency; i++) soft_pipe_valid[i] = 0;
    for (int s = 0; s < 2; s++) begin
      core_state[s] = CoreFree;
      core_job[s]   = -1;
      core_block[s] = 0;
    end
    core_offer = 0;
    hold_h = 0;
    both_freed = 0;
    release_due = 0;
    bf_event_due = 0;
    ms_event_due = 0;
    filling = 0;
    load_id = -1;
    load_started = 0;
    bypass_id = -1;
    hard_wait = 0;
    hard_eligible_before = 0;
    hard_queued_during_soft_load = 0;
  endtask

  // a freed slot shows free after a readout time, and slot H is sometimes held until slot S frees
  // so that both come free in one cycle
  task automatic free_slot(input int s);
    core_state[s] = CoreFree;
    core_job[s]   = -1;
    core_block[s] = chance(10) ? $urandom_range(20, 400) : $urandom_range(0, 3);
    if (s == 0 && !(core_state[1] == CoreFree && core_block[1] == 0) && chance(30)) hold_h = 1;
  endtask

  function automatic bit taking_jobs();
    return !draining && submitted < submit_limit;
  endfunction

  // a live hard job waits in the queue that the scheduler loads from
  function automatic bit hard_job_eligible();
    foreach (hard_order[i]) begin
      if (!jobs[hard_order[i]].killed && !hits(hard_order[i])) return 1;
    end
    return 0;
  endfunction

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
    bit soft_req_fire;
    bit kill_now;
    bit hard_eligible;
    int kill_id;

    @(negedge clk);
    cycle++;

    // sequencer and syndrome unit
    if (!(hard_buf.alloc_valid && !hard_buf.alloc_ready)) begin
      hard_buf.alloc_valid = !filling && taking_jobs() && (chance(30) || after_reset);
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
      int free_soft = -1;
      for (int u = SoftBufCount - 1; u >= 0; u--) if (!soft_owned[u]) free_soft = u;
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
        if (failing_reads) job.job.op = JobHard;
        job.job.tag = tag_t'(tag);
        job.job.gen = next_gen[tag];
        job.job.hard_buf = hard_buf_t'(b);
        job.job.soft_buf = soft_buf_t'($urandom);
        job.job.depth = DepthHard;
        job.job.page_type = 3'($urandom_range(0, 6));
        job.job.wl_group = 3'($urandom);
        job.job.seed = $urandom;
        job.job.iter_limit = 6'($urandom_range(1, IterCap));
        if (job.job.op != JobRelease) job.job.peer = next_peer();
      end else if (free_soft >= 0 && taking_jobs() && chance(soft_percent)) begin
        // the merged buffer of a soft tier, owned from its reserve on
        int tag;
        do tag = $urandom_range(0, TagCount - 1); while (tag_live[tag]);
        job.valid = 1;
        job.job = '0;
        job.job.op = JobSoft;
        job.job.tag = tag_t'(tag);
        job.job.gen = next_gen[tag];
        job.job.hard_buf = hard_buf_t'($urandom);
        job.job.soft_buf = soft_buf_t'(free_soft);
        job.job.depth = chance(50) ? DepthSoft2 : DepthSoft3;
        job.job.page_type = 3'($urandom_range(0, 6));
        job.job.wl_group = 3'($urandom);
        job.job.seed = $urandom;
        job.job.iter_limit = 6'($urandom_range(1, IterCap));
      end
    end

    // consumers
    map.ready = chance(ready_percent);
    bypass.header_ready = chance(ready_percent);
    bypass.data_ready = chance(ready_percent);
    decode_result.ready = chance(ready_percent);
    soft_read.req_ready = chance((ready_percent + 100) / 2);

    // assembler answers a column read exactly SoftReadLatency cycles after it is taken
    soft_read.rsp_valid = soft_pipe_valid[SoftReadLatency-1];
    soft_read.rsp_cells = soft_pipe_valid[SoftReadLatency-1] ?
        soft_pipe_cells[SoftReadLatency-1] : random_cells();

    // core model of slot H and slot S
    for (int s = 0; s < 2; s++) begin
      if (core_block[s] > 0) core_block[s]--;
      if (core_state[s] == CoreDecoding && core_delay[s] > 0) core_delay[s]--;
    end
    both_freed = 0;
    if (hold_h && core_state[1] == CoreFree && core_block[1] == 0) begin
      hold_h = 0;
      both_freed = core_state[0] == CoreFree && core_block[0] == 0;
    end
    slot_free_before = ms_ctrl.slot_free;
    ms_ctrl.slot_free = {
      core_state[1] == CoreFree && core_block[1] == 0,
      core_state[0] == CoreFree && core_block[0] == 0 && !hold_h
    };
    if (slots_held) ms_ctrl.slot_free = 2'b00;
    ms_ctrl.start_ready = ms_ctrl.slot_free[ms_ctrl.start_slot] && chance(ready_percent);
    if (!core_offer) begin
      for (int s = 1; s >= 0; s--) begin
        if (core_state[s] == CoreDecoding && core_delay[s] == 0) core_offer_slot = s;
      end
      if (core_state[core_offer_slot] == CoreDecoding && core_delay[core_offer_slot] == 0) begin
        int id = core_job[core_offer_slot];
        core_offer = 1;
        core_state[core_offer_slot] = CoreOffering;
        ms_ctrl.result_slot = core_offer_slot[0];
        ms_ctrl.result_tag = jobs[id].job.tag;
        ms_ctrl.result_gen = jobs[id].job.gen;
        ms_ctrl.result_success = 1'($urandom);
        ms_ctrl.result_iterations = 6'($urandom_range(1, IterCap));
        ms_ctrl.result_peer = jobs[id].job.peer;
      end
    end
    ms_ctrl.result_valid = core_offer;

    // kills aimed at every stage
    kill.valid = 0;
    kill_now = $urandom_range(0, 999) < kill_permille;
    begin
      int live[$];
      int rare[$];
      int streaming[$];
      int decoding[$];
      int hard_live[$];
      for (int id = oldest_live; id < submitted; id++) begin
        if (!jobs[id].killed && jobs[id].phase != PhaseDone) live.push_back(id);
        if (!jobs[id].killed && jobs[id].phase inside {PhaseHeader, PhaseStart}) rare.push_back(id);
        if (!jobs[id].killed && jobs[id].is_soft && jobs[id].phase == PhaseStream) begin
          streaming.push_back(id);
        end
        if (!jobs[id].killed && jobs[id].phase == PhaseCore) decoding.push_back(id);
      end
      foreach (hard_order[i]) if (!jobs[hard_order[i]].killed) hard_live.push_back(hard_order[i]);

      // the oldest hard job killed in the cycle both slots come free, with hard and soft jobs behind it
      if (aimed_kill >= 0) begin
        kill_id = aimed_kill;
        kill.valid = 1;
        kill.tag = jobs[kill_id].job.tag;
        kill.gen = jobs[kill_id].job.gen;
        if (hard_live.size() >= 2 && hard_live[0] == kill_id && soft_order.size() != 0 &&
            load_id < 0 && ms_ctrl.slot_free == 2'b11 && !slot_free_before[0]) begin
          count_pick_kills++;
        end
      end else if (both_freed && load_id < 0 && hard_live.size() >= 2 && soft_order.size() != 0 &&
          kill_permille != 0 && chance(
              50
          )) begin
        kill_id = hard_live[0];
        kill.valid = 1;
        kill.tag = jobs[kill_id].job.tag;
        kill.gen = jobs[kill_id].job.gen;
        count_pick_kills++;
      end else if (rare.size() != 0 && kill_permille != 0 && chance(6)) begin
        kill_id = rare[$urandom_range(0, rare.size()-1)];
        kill.valid = 1;
        kill.tag = jobs[kill_id].job.tag;
        kill.gen = jobs[kill_id].job.gen;
      end else if (streaming.size() != 0 && kill_permille != 0 && $urandom_range(0, 999) < 4) begin
        kill_id = streaming[0];
        kill.valid = 1;
        kill.tag = jobs[kill_id].job.tag;
        kill.gen = jobs[kill_id].job.gen;
      end else if (decoding.size() != 0 && kill_permille != 0 && $urandom_range(0, 999) < 1) begin
        kill_id = decoding[$urandom_range(0, decoding.size()-1)];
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
    soft_req_fire = soft_read.req_valid && soft_read.req_ready;

    begin
      bit any_free = 0;
      for (int b = 0; b < Buffers; b++) if (ref_buf[b] == RefFree) any_free = 1;
      if (any_free && !hard_buf.alloc_ready) fail("free buffer not offered for allocation");
    end
    if (after_reset && !alloc_fire) fail("allocation refused in the first cycle after reset");
    after_reset = 0;
    if (alloc_fire && ref_buf[hard_buf.alloc_buf] != RefFree) begin
      fail($sformatf("buffer %0d allocated while in use", hard_buf.alloc_buf));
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

    // statistics events of the last cycle's handshakes
    if (stats.bf_valid != bf_event_due) fail("bit-flipping statistics event");
    else if (bf_event_due && stats.bf_passes != BfPassWidth'(bf_event_passes)) begin
      fail("bit-flipping statistics passes");
    end
    if (stats.ms_valid != ms_event_due) fail("min-sum statistics event");
    else if (ms_event_due && stats.ms_iterations != IterWidth'(ms_event_iterations)) begin
      fail("min-sum statistics iterations");
    end
    count_bf_events += int'(stats.bf_valid);
    count_ms_events += int'(stats.ms_valid);
    bf_event_due = flip_result_fire && !flip_result_killed;
    bf_event_passes = flip_result_passes;
    ms_event_due = result_fire;
    ms_event_iterations = ms_ctrl.result_iterations;

    // hard jobs never wait behind soft ones
    hard_eligible = hard_job_eligible() && ms_ctrl.slot_free[0];
    if (ms_ctrl.start_valid && !load_started && ms_ctrl.start_slot && hard_eligible_before &&
        load_id < 0) begin
      fail("soft load started ahead of a waiting hard job");
    end
    if (hard_eligible && load_id < 0 && !ms_ctrl.start_valid) begin
      hard_wait++;
      if (hard_wait > HardWaitLimit) fail("hard job waits while the load port is idle");
    end else begin
      hard_wait = 0;
    end
    if (hard_job_eligible() && load_id >= 0 && jobs[load_id].is_soft)
      hard_queued_during_soft_load = 1;

    // start, offered before the first column
    if (ms_ctrl.start_valid) begin
      if (load_id < 0) begin
        if ((ms_ctrl.start_slot ? soft_order.size() : hard_order.size()) == 0) begin
          fail("start without a queued job");
        end else begin
          if (ms_ctrl.start_slot) begin
            load_id = soft_order.pop_front();
          end else begin
            load_id = hard_order.pop_front();
            if (hard_queued_during_soft_load) count_hard_after_soft_load++;
          end
          hard_queued_during_soft_load = 0;
          jobs[load_id].phase = PhaseStart;
          load_col = 0;
          load_started = 0;
          soft_read_col = 0;
        end
      end
      if (load_id >= 0) begin
        job_t expected = jobs[load_id].job;
        if (jobs[load_id].killed || hits(load_id)) fail("start of a killed job");
        if (load_started) fail("second start for one load");
        if (ms_ctrl.start_slot != jobs[load_id].is_soft || ms_ctrl.start_tag != expected.tag ||
            ms_ctrl.start_gen != expected.gen || ms_ctrl.start_seed != expected.seed ||
            ms_ctrl.start_limit != expected.iter_limit || ms_ctrl.start_peer != expected.peer) begin
          fail("start fields");
        end
        if (!ms_ctrl.slot_free[ms_ctrl.start_slot]) fail("start toward a busy slot");
      end
    end
    if (start_fire && load_id >= 0) begin
      int s = int'(jobs[load_id].is_soft);
      load_started = 1;
      jobs[load_id].phase = PhaseStream;
      if (s == 0 && core_state[1] inside {CoreDecoding, CoreOffering})
        count_hard_during_soft_decode++;
      if (s == 1) count_soft_starts++;
      else count_starts++;
      core_state[s] = CoreLoading;
      core_job[s] = load_id;
      core_killed[s] = 0;
    end

    // soft column reads
    if (soft_read.req_valid) begin
      if (load_id < 0 || !jobs[load_id].is_soft || !load_started) begin
        fail("soft read outside a soft load");
      end else if (soft_read.req_buf != jobs[load_id].job.soft_buf ||
                   soft_read.req_col != 7'(soft_read_col)) begin
        fail($sformatf(
             "soft read of buffer %0d column %0d, expected %0d column %0d",
             soft_read.req_buf,
             soft_read.req_col,
             jobs[load_id].job.soft_buf,
             soft_read_col
             ));
      end
    end
    for (int i = SoftReadLatency - 1; i > 0; i--) begin
      soft_pipe_valid[i] = soft_pipe_valid[i-1];
      soft_pipe_cells[i] = soft_pipe_cells[i-1];
    end
    soft_pipe_valid[0] = soft_req_fire;
    if (soft_req_fire) begin
      soft_pipe_cells[0] = soft_cells[soft_read.req_buf][soft_read.req_col];
      soft_read_col++;
    end

    // load columns toward the mapper
    if (map.valid) begin
      if (load_id < 0 || !load_started) begin
        fail("load column before its start");
      end else begin
        job_rec_t loaded = jobs[load_id];
        logic [CellsWidth-1:0] expected_cells;
        bit check_cells = 1;
        if (map.col != 7'(load_col))
          fail($sformatf("map column %0d, expected %0d", map.col, load_col));
        if (map.last != (load_col == Cols - 1)) fail("map last misplaced");
        if (map.slot != loaded.is_soft ||
            map.depth != (loaded.is_soft ? loaded.job.depth : DepthHard)) begin
          fail("map slot or depth");
        end
        if (map.page_type != loaded.job.page_type || map.wl_group != loaded.job.wl_group) begin
          fail("map page type or wordline group");
        end
        if (loaded.is_soft) begin
          // a killed job's buffer may already hold the next owner's reads
          check_cells = loaded.fill == soft_fill[loaded.job.soft_buf];
          expected_cells = soft_cells[loaded.job.soft_buf][load_col];
        end else begin
          expected_cells = hard_cells(contents[loaded.job.hard_buf][load_col]);
        end
        if (check_cells && map.cells !== expected_cells) begin
          fail($sformatf("map cells differ at column %0d", load_col));
        end
      end
    end
    if (release_due) begin
      job_rec_t released = jobs[release_id];
      if (!soft_read.release_valid) begin
        fail("soft buffer not released after its load");
      end else if (soft_read.release_buf != released.job.soft_buf ||
                   soft_read.release_tag != released.job.tag ||
                   soft_read.release_gen != released.job.gen) begin
        fail("soft release fields");
      end
      if (soft_owned[released.job.soft_buf] &&
          soft_owner_tag[released.job.soft_buf] == released.job.tag &&
          soft_owner_gen[released.job.soft_buf] == released.job.gen) begin
        soft_owned[released.job.soft_buf] = 0;
      end
      count_soft_releases++;
      release_due = 0;
    end else if (soft_read.release_valid) begin
      fail("soft release without a finished load");
    end
    if (map_fire && load_id >= 0 && load_started) begin
      int s = int'(jobs[load_id].is_soft);
      if (s == 1) count_soft_columns++;
      else count_columns++;
      load_col++;
      if (load_col == Cols) begin
        if (s == 0) ref_buf[jobs[load_id].job.hard_buf] = RefFree;
        if (s == 1) begin
          release_due = 1;
          release_id  = load_id;
        end
        if (core_killed[s]) begin
          free_slot(s);
          jobs[load_id].phase = PhaseDone;
          if (s == 1) count_killed_soft_loads++;
          else count_killed_loads++;
        end else begin
          core_state[s] = CoreDecoding;
          core_delay[s] = s == 1 ? $urandom_range(30, 600) : $urandom_range(2, 60);
          jobs[load_id].phase = PhaseCore;
        end
        load_id = -1;
        load_started = 0;
      end
    end

    // core result and its forwarding
    if (result_fire) begin
      int s = core_offer_slot;
      expected_results.push_back('{ms_ctrl.result_tag, ms_ctrl.result_gen, ms_ctrl.result_slot,
                                 ms_ctrl.result_success, ms_ctrl.result_iterations,
                                 jobs[core_job[s]].job.peer});
      jobs[core_job[s]].phase = PhaseDone;
      core_offer = 0;
      free_slot(s);
    end
    if (decode_fire) begin
      if (expected_results.size() == 0) begin
        fail("unexpected decode result");
      end else begin
        result_t expected = expected_results.pop_front();
        count_results++;
        if (decode_result.soft_job) count_soft_results++;
        if (decode_result.tag != expected.tag || decode_result.gen != expected.gen ||
            decode_result.success != expected.success ||
            decode_result.iterations != expected.iterations ||
            decode_result.soft_job != expected.is_soft || decode_result.peer != expected.peer) begin
          fail("decode result fields");
        end
        if (decode_result.peer.valid) count_peer_results++;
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
        if (flip_result_passes > BfPassWidth'(pass_cap_clamped)) fail("bit flipping past its cap");
        if (flip_result_success != expected_success[b] ||
            (expected_success[b] && (flip_result_passes != BfPassWidth'(expected_passes[b]) ||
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
        if (!expected_success[b] && expected_passes[b] == pass_cap_clamped) begin
          count_flip_capped++;
          caps_seen[pass_cap_clamped] = 1;
        end
        jobs[flip_id].phase = PhaseQueued;
        if (expected_success[b]) begin
          int position = 0;
          count_flip_success++;
          if (expected_passes[b] == 0) count_flip_zero++;
          jobs[flip_id].flip_success = 1;
          jobs[flip_id].flip_passes = expected_passes[b];
          jobs[flip_id].flip_corrected = expected_corrected[b];
          expected_results.push_back('{jobs[flip_id].job.tag, jobs[flip_id].job.gen, 1'b0, 1'b1,
                                     IterWidth'(expected_passes[b]), jobs[flip_id].job.peer});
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
            bypass.header.iterations != IterWidth'(expected.flip_passes) ||
            bypass.header.plain || bypass.header.peer != expected.job.peer) begin
          fail("bypass header fields");
        end
        if (bypass.header.peer.valid) count_peer_headers++;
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
      for (int u = 0; u < SoftBufCount; u++) begin
        if (soft_owned[u] && soft_owner_tag[u] == kill.tag && soft_owner_gen[u] == kill.gen) begin
          soft_owned[u] = 0;
        end
      end
      for (int id = oldest_live; id < submitted; id++) begin
        if (jobs[id].job.tag == kill.tag && jobs[id].job.gen == kill.gen && !jobs[id].killed &&
            jobs[id].phase != PhaseDone) begin
          matched = 1;
          kills_by_phase[int'(jobs[id].phase)]++;
          jobs[id].killed = 1;
          jobs[id].kill_cycle = cycle;
          if (jobs[id].phase inside {PhaseQueued, PhaseHeader, PhaseStart}) begin
            // a queued or offered job is dropped at once
            if (jobs[id].phase == PhaseStart && start_fire) fail("start taken in its kill cycle");
            if (!jobs[id].is_soft) ref_buf[jobs[id].job.hard_buf] = RefFree;
            remove_from(hard_order, id);
            remove_from(soft_order, id);
            remove_from(bypass_order, id);
            if (load_id == id) load_id = -1;
            jobs[id].phase = PhaseDone;
          end
          for (int s = 0; s < 2; s++) begin
            if (core_job[s] == id && core_state[s] == CoreLoading) core_killed[s] = 1;
            if (core_job[s] == id && core_state[s] == CoreDecoding) begin
              free_slot(s);
              jobs[id].phase = PhaseDone;
            end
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
      bit killed_now = kill.valid && kill.tag == job.job.tag && kill.gen == job.job.gen;
      jobs[id] = '{
          job: job.job,
          phase: PhaseQueued,
          killed: 0,
          kill_cycle: 0,
          accept_cycle: cycle,
          hard_queued: !EnableBitFlip && job.job.op == JobHard,
          flip_success: 0,
          flip_passes: 0,
          flip_corrected: 0,
          is_soft: job.job.op == JobSoft,
          fill: 0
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
          bypass_order.push_back(id);
          count_bypass++;
        end
        JobSoft: begin
          int u = job.job.soft_buf;
          soft_fill[u]++;
          jobs[id].fill = soft_fill[u];
          for (int c = 0; c < Cols; c++) soft_cells[u][c] = random_cells();
          soft_owned[u] = !killed_now;
          soft_owner_tag[u] = job.job.tag;
          soft_owner_gen[u] = job.job.gen;
          soft_order.push_back(id);
          count_soft++;
        end
        default: begin
          ref_buf[b] = RefJob;
          if (!EnableBitFlip) hard_order.push_back(id);
          count_hard++;
        end
      endcase
      if (killed_now) begin
        jobs[id].killed = 1;
        jobs[id].kill_cycle = cycle;
        if (job.job.op != JobRelease) begin
          if (job.job.op != JobSoft) ref_buf[b] = RefFree;
          remove_from(hard_order, id);
          remove_from(soft_order, id);
          remove_from(bypass_order, id);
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
    for (int u = 0; u < SoftBufCount; u++) if (soft_owned[u]) tag_live[soft_owner_tag[u]] = 1;
    if (release_due) tag_live[jobs[release_id].job.tag] = 1;

    // what the scheduler sees in the next cycle
    hard_eligible_before = hard_eligible;
  endtask

  task automatic apply_reset(input int cycles);
    if (release_due || (load_id >= 0 && load_started && jobs[load_id].is_soft)) count_soft_cut++;
    rst_n = 0;
    hard_buf.alloc_valid = 0;
    hard_buf.write_valid = 0;
    hard_buf.syndrome_valid = 0;
    hard_buf.free_valid = 0;
    job.valid = 0;
    kill.valid = 0;
    ms_ctrl.result_valid = 0;
    ms_ctrl.slot_free = 2'b11;
    ms_ctrl.start_ready = 0;
    soft_read.req_ready = 0;
    soft_read.rsp_valid = 0;
    repeat (cycles) begin
      @(negedge clk);
      #1;
      if (hard_buf.alloc_ready || job.ready || ms_ctrl.result_ready || map.valid ||
          ms_ctrl.start_valid || bypass.header_valid || bypass.data_valid || decode_result.valid ||
          soft_read.req_valid || soft_read.release_valid || stats.bf_valid || stats.ms_valid) begin
        fail("port active during reset");
      end
    end
    reset_reference();
    oldest_live = submitted;
    after_reset = 1;
    rst_n = 1;
    count_resets++;
  endtask

  function automatic bit all_done();
    for (int id = oldest_live; id < submitted; id++) if (jobs[id].phase != PhaseDone) return 0;
    return 1;
  endfunction

  task automatic drain();
    int guard = 0;
    draining = 1;
    kill_permille = 0;
    ready_percent = 100;
    job_percent = 100;
    while ((filling || handed.size() != 0 || !all_done() || release_due ||
            expected_results.size() != 0) && guard < 20000) begin
      step();
      guard++;
    end
    repeat (8) step();
    idle = 1;
    repeat (8) step();
    if (!hard_buf.alloc_ready) fail("no buffer free after drain");
    if (!all_done() || release_due || expected_results.size() != 0) fail("work left after drain");
    for (int u = 0; u < SoftBufCount; u++) if (soft_owned[u]) fail("soft buffer never released");
    idle = 0;
    draining = 0;
  endtask

  // live hard jobs queued for slot H, and those still on their way there
  function automatic int hard_jobs_queued();
    int count = 0;
    foreach (hard_order[i]) if (!jobs[hard_order[i]].killed) count++;
    return count;
  endfunction

  function automatic int hard_jobs_coming();
    int count = int'(filling) + int'(hard_buf.alloc_valid) + handed.size();
    for (int id = oldest_live; id < submitted; id++) begin
      if (jobs[id].job.op == JobHard && !jobs[id].killed && !jobs[id].hard_queued &&
          jobs[id].phase inside {PhaseQueued, PhaseFlip}) begin
        count++;
      end
    end
    return count;
  endfunction

  // Both slots are held busy while two hard jobs and one soft job queue up, the hard reads with
  // more errors than bit flipping corrects. The slots are then released and the oldest hard job
  // is killed offset cycles from the release, which at offset 0 is the cycle of the pick.
  task automatic pick_kill_case(input int hold, input int offset);
    int guard = 0;
    int target = -1;
    int picks_before = count_pick_kills;
    slots_held = 1;
    failing_reads = 1;
    kill_permille = 0;
    ready_percent = 100;
    job_percent = 100;
    for (int s = 0; s < 2; s++) core_block[s] = 0;
    hold_h = 0;

    // queues filled behind the held slots
    while ((soft_order.size() == 0 || hard_jobs_queued() < 2 || hard_jobs_coming() != 0) &&
           guard < 20000) begin
      soft_percent = soft_order.size() == 0 ? 100 : 0;
      submit_limit = soft_order.size() == 0 || hard_jobs_queued() + hard_jobs_coming() < 2 ?
          submitted + 1 : submitted;
      step();
      guard++;
    end
    if (guard == 20000) fail("pick case queues never filled");
    soft_percent = 0;
    submit_limit = submitted;
    repeat (hold) step();

    // release and kill
    foreach (hard_order[i]) begin
      if (!jobs[hard_order[i]].killed) begin
        target = hard_order[i];
        break;
      end
    end
    for (int t = offset < 0 ? offset : 0; t <= (offset > 0 ? offset : 0); t++) begin
      slots_held = t < 0;
      aimed_kill = t == offset ? target : -1;
      step();
    end
    aimed_kill = -1;
    if (offset == 0 && count_pick_kills == picks_before) fail("pick case kill missed the pick");

    failing_reads = 0;
    submit_limit  = Jobs;
    soft_percent  = 1;
    drain();
  endtask

  // the register changes only while the block is idle
  task automatic set_pass_cap(input int value);
    pass_cap_raw = value;
    pass_cap_clamped = value < 1 ? 1 : value > BfPassCapMax ? BfPassCapMax : value;
    config_bus.cfg.bf_pass_cap = BfPassWidth'(value);
  endtask

  initial begin
    int failures;
    int traffic_phase;
    int buffer_jobs;
    tvn_model_init(Z);
    errors = 0;
    cycle = 0;
    submitted = 0;
    idle = 0;
    draining = 0;
    config_bus.cfg = '0;
    set_pass_cap(PassCapValues[0]);
    caps_seen = '0;
    for (int t = 0; t < TagCount; t++) next_gen[t] = gen_t'($urandom);
    for (int u = 0; u < SoftBufCount; u++) soft_fill[u] = 0;
    oldest_live = 0;
    foreach (kills_by_phase[p]) kills_by_phase[p] = 0;
    kills_stale = 0;
    count_submit_kills = 0;
    count_pick_kills = 0;
    ready_percent = 70;
    kill_permille = 3;
    job_percent = 40;
    soft_percent = 1;
    submit_limit = Jobs;
    slots_held = 0;
    failing_reads = 0;
    aimed_kill = -1;
    traffic_phase = 0;

    apply_reset(4);

    // phases: mixed, heavy backpressure, many kills, free flow, each with its own pass cap
    while (submitted < Jobs) begin
      if (submitted * 8 / Jobs != traffic_phase) begin
        drain();
        traffic_phase = submitted * 8 / Jobs;
        set_pass_cap(PassCapValues[traffic_phase]);
      end
      case (traffic_phase % 4)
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
      job_percent = 40;
      step();
      if (submitted == Jobs / 2 + Jobs / 16 && count_resets == 1) begin
        // reset in mid-traffic, then traffic again from the first cycle
        apply_reset(3);
      end
    end
    drain();

    // kills in and around the cycle that slot H comes free
    for (int hold = 0; hold < 3; hold++) begin
      for (int offset = -1; offset <= 1; offset++) pick_kill_case(hold, offset);
    end

    $display(
        "sched_unit Z=%0d: %0d hard, %0d bypass, %0d soft, %0d release jobs, %0d syndrome-unit frees",
        Z, count_hard, count_bypass, count_soft, count_release, count_syn_free);
    $display("sched_unit: %0d hard and %0d soft columns checked, %0d hard and %0d soft starts",
             count_columns, count_soft_columns, count_starts, count_soft_starts);
    $display("sched_unit: %0d results forwarded (%0d soft), %0d soft releases", count_results,
             count_soft_results, count_soft_releases);
    $display("sched_unit: %0d hard loads during a soft decode, %0d right after a soft load",
             count_hard_during_soft_decode, count_hard_after_soft_load);
    $display("sched_unit: killed loads run to their last column, %0d hard and %0d soft",
             count_killed_loads, count_killed_soft_loads);
    $display("sched_unit: kills queued %0d, header %0d, start %0d, load %0d, core %0d, stale %0d",
             kills_by_phase[PhaseQueued], kills_by_phase[PhaseHeader], kills_by_phase[PhaseStart],
             kills_by_phase[PhaseStream], kills_by_phase[PhaseCore], kills_stale);
    $display(
        "sched_unit: %0d jobs killed in their submission cycle, %0d hard jobs as slot H came free",
        count_submit_kills, count_pick_kills);
    $display("sched_unit: %0d bit-flipping and %0d min-sum statistics events", count_bf_events,
             count_ms_events);
    $display("sched_unit: peer marks checked on %0d decode results and %0d bypass headers",
             count_peer_results, count_peer_headers);
    if (EnableBitFlip) begin
      $display(
          "sched_unit: bit flipping %0d successes (%0d with a clean read), %0d failures (%0d at the cap), %0d killed",
          count_flip_success, count_flip_zero, count_flip_failure, count_flip_capped,
          count_flip_killed);
      $display("sched_unit: failures at pass caps %b (bit p for cap p)", caps_seen);
      $display(
          "sched_unit: bit-flipping results, decode results, bypass headers and data checked against tvn_model_bf_decode");
      if (count_flip_success < Jobs / 10 || count_flip_zero < 5 || count_flip_failure < Jobs / 40 ||
          count_flip_killed < 5 || !caps_seen[1] || !caps_seen[BfPassCapMax] || caps_seen == '0) begin
        $display("sched_unit: bit-flipping coverage short");
        errors++;
      end
    end
    $display("sched_unit: %0d busy checks, %0d resets, %0d cycles, %0d errors", count_busy_checks,
             count_resets, cycle, errors);
    failures = errors;
    buffer_jobs = count_hard + count_bypass + count_release;
    if (count_hard < buffer_jobs / 4 || count_bypass < buffer_jobs / 5 ||
        count_release < buffer_jobs / 20 || count_soft < Jobs / 40) begin
      $display("sched_unit: job mix short");
      failures++;
    end
    if (count_soft_releases + count_soft_cut != count_soft_starts) begin
      $display("sched_unit: %0d soft loads, %0d releases, %0d cut by reset", count_soft_starts,
               count_soft_releases, count_soft_cut);
      failures++;
    end
    if (count_hard_during_soft_decode < 5 || count_hard_after_soft_load < 2 ||
        count_soft_results < 5) begin
      $display("sched_unit: soft coverage short");
      failures++;
    end
    if (kills_by_phase[PhaseQueued] < 5 || kills_by_phase[PhaseHeader] < 2 ||
        kills_by_phase[PhaseStream] < 5 || kills_by_phase[PhaseStart] < 2 ||
        kills_by_phase[PhaseCore] < 5 || count_submit_kills < 5 || count_pick_kills < 2 ||
        count_killed_loads < 2 ||
        count_killed_soft_loads < 2) begin
      $display("sched_unit: kill coverage short");
      failures++;
    end
    if (count_peer_results < 5 || count_peer_headers < 5) begin
      $display("sched_unit: peer coverage short");
      failures++;
    end
    if (failures == 0) $display("sched_unit: PASS");
    else $display("sched_unit: FAIL");
    $finish;
  end

endmodule
