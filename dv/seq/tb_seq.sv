module tb_seq #(
    parameter bit EnableTracker = 1'b1
);
  import tvn_pkg::*;

  localparam int unsigned Z = 64;
  localparam int Tags = 32;
  localparam int ReadIds = 32;
  localparam int Buffers = 4;
  localparam int SoftBuffers = 2;
  localparam int Slots = 2;
  localparam int TableWords = 56;
  localparam int InFlightCap = 8;
  localparam int DrainLimit = 40000;
  localparam int DiscardLatency = 3;
  localparam int SoftReleaseDelay = 8;
  localparam int MeetIdleLimit = 20;
  localparam int MeetResultIdleLimit = 400;
  localparam int HeldFreeLimit = 64;
  localparam int SweepsLive = 2;
  localparam int RebuildSlots = 2;
  localparam int PeerOutstandingCap = 8;
  // stage 1 and 2, then the registered outcome, pulse or discard request
  localparam int DecisionLatency = 3;
  // A history write waits in an owed entry for the output grant. It is seen this many cycles
  // after its passing verdict is taken or after the grant notice, whichever is later, and one
  // cycle later when the other entry is written first.
  localparam int VerdictToHistory = 4;
  localparam int NoticeToHistory = 2;
  // wait bounds of the specification, and the wait at which the record hold engages
  localparam int StartWaitBound = 9;
  localparam int SweepResultWaitBound = 13;
  localparam int StartHoldLimit = 8;

  // phases of a request as the reference sees it
  typedef enum int {
    PhFree,
    PhWaitRead,
    PhReadIssued,
    PhWaitJob,
    PhDecoding,
    PhCrcWait,
    PhOutcomeWait,
    PhDone,
    PhReserve,
    PhGather,
    PhValley,
    PhFailing,
    PhRbdReserve,
    PhRebuild,
    PhRbdFailing
  } phase_e;

  // where a kill landed, for coverage
  typedef enum int {
    KillStartPipe,
    KillWaitRead,
    KillAllocOffered,
    KillAllocCycle,
    KillReadQueued,
    KillReadFlight,
    KillReadDoneOffered,
    KillEventPipe,
    KillWaitJob,
    KillJobOffered,
    KillDecoding,
    KillCrcWait,
    KillOutcomeWait,
    KillReserve,
    KillGather,
    KillValley,
    KillSoftDecode,
    KillRbdReserve,
    KillRebuild,
    KillKinds
  } kill_kind_e;

  // cases the run must reach
  typedef enum int {
    CaseOkHard,
    CaseOkRetry,
    CaseOkValley,
    CaseOkSoft2,
    CaseOkSoft3,
    CaseOkRebuild,
    CaseSkipValley,
    CaseSkipToFail,
    CaseSoftFault,
    CaseSoftFaultDiscards,
    CaseSoft3AfterFault,
    CaseSweepFault,
    CaseSoftRefused,
    CaseSweepRefused,
    CaseInFlightCap,
    CaseHistoryWrite,
    CaseResultFirst,
    CaseStaleMerge,
    CaseDeadGrant,
    CaseSaturated,
    CaseSoftJobKilled,
    CaseMeetStart,
    CaseMeetRetry,
    CaseMeetSweepResult,
    CaseStartHeld,
    CaseSweepResultHeld,
    CaseStripeNoRebuild,
    CaseRbdRefused,
    CaseMismatchAtGrant,
    CaseLateMismatch,
    CasePeerRetry,
    CasePeerErased,
    CasePeerFault,
    CasePeerDecodeFail,
    CasePeerCrcFail,
    CasePeersExhausted,
    CaseRebuiltCrcFail,
    CaseStalePeerDropped,
    CaseStrayPeerDropped,
    CasePeerNoBudget,
    CasePeerCapReached,
    CasePeerBesideStart,
    CaseGrantFirst,
    CaseOwedKilled,
    CaseOwedFull,
    CaseKinds
  } case_e;

  typedef struct {
    phase_e phase;
    bit started;
    bit killed;
    longint kill_cycle;
    gen_t gen;
    request_t req;
    int budget_total;
    int reads;
    int tier;
    int entry;
    page_offsets_t centre;
    page_offsets_t valley;
    bit valley_valid;
    bit result_taken;
    int unit;
    int tier_total;
    int issued;
    int answered;
    longint fault_cycle;
    longint release_due;
    int release_buf;
    job_op_e expect_op;
    int expect_buf;
    status_e expect_status;
    tier_e expect_tier;
    bit expect_rebuild_failed;
    longint decided_cycle;
    longint last_event_cycle;
    int slot;
    // the context manager's grant of the output, after a passing verdict
    bit commit_wait;
    bit committed;
    longint commit_due;
    longint notice_cycle;
    longint verdict_cycle;
    bit history_owed;
  } request_state_t;

  // a peer read as the rebuild unit asked for it
  typedef struct packed {
    logic fail;
    rebuild_slot_t slot;
    member_t member;
    logic [DieWidth-1:0] die;
    logic [PageAddrWidth-1:0] page_addr;
    logic [RetryEntryWidth-1:0] attempt;
  } peer_item_t;

  // one peer of a rebuild in the model of the rebuild unit
  typedef struct {
    member_t member;
    logic [DieWidth-1:0] die;
    logic [PageAddrWidth-1:0] page_addr;
    int attempt;
    bit done;
  } peer_member_t;

  // a rebuild slot as the rebuild unit sees it
  typedef struct {
    bit held;
    tag_t tag;
    gen_t gen;
    int attempts_max;
    int outstanding;
    int peers_done;
    bit ended;
    longint free_due;
    peer_member_t peers[$];
    peer_item_t queue[$];
    logic [DieWidth-1:0] member_die[MembersMax];
    logic [PageAddrWidth-1:0] member_page[MembersMax];
  } rebuild_slot_state_t;

  // an outcome or rebuild failure pulse the sequencer owes in a given cycle
  typedef struct {
    tag_t tag;
    gen_t gen;
    rebuild_slot_t slot;
    member_t member;
    logic erased;
    longint due;
  } owed_t;

  typedef enum int {
    IdFree,
    IdAllocated,
    IdSent
  } id_state_e;

  typedef struct {
    id_state_e state;
    tag_t tag;
    gen_t gen;
    read_kind_e kind;
    int tier;
    read_aux_t aux;
    bit discard;
    bit expect_discard;
    longint alloc_cycle;
    flash_cmd_t expected;
    bit checked;
    longint due;
    bit peer;
  } read_id_state_t;

  typedef enum int {
    BufFree,
    BufAtSyn,
    BufAtSeq,
    BufAtSched
  } buf_state_e;

  typedef struct {
    buf_state_e state;
    tag_t tag;
    gen_t gen;
    longint handover_cycle;
    longint free_due;
    bit peer;
    job_op_e peer_op;
    peer_mark_t peer_mark;
    logic [31:0] peer_seed;
  } buffer_state_t;

  // a soft buffer or sweep slot as its owning unit sees it
  typedef struct {
    bit held;
    tag_t tag;
    gen_t gen;
    longint free_due;
    int count;
    int total;
    longint result_due;
    page_offsets_t result;
  } unit_state_t;

  typedef struct {
    tag_t tag;
    gen_t gen;
    logic pass;
    logic soft_job;
    peer_mark_t peer;
    longint due;
  } result_t;

  typedef struct {
    logic [DieWidth-1:0] die;
    logic [PageTypeWidth-1:0] page_type;
    page_offsets_t offsets;
    longint earliest;
    longint latest;
  } history_write_t;

  // an event port from offer to grant, with its figures in a flood phase
  typedef struct {
    longint offered_at;
    int taken;
    int held;
    int wait_longest;
    longint cycles;
    longint claims;
  } wait_track_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fcmd_valid;
  logic fcmd_ready;
  flash_cmd_t fcmd;

  tvn_start_if start ();
  tvn_outcome_if outcome ();
  tvn_read_alloc_if read_alloc ();
  tvn_read_done_if read_done ();
  tvn_job_if job ();
  tvn_decode_result_if decode_result ();
  tvn_crc_result_if crc_result ();
  tvn_soft_reserve_if soft_reserve ();
  tvn_sweep_if sweep ();
  tvn_history_if history ();
  tvn_committed_if committed ();
  tvn_kill_if kill ();
  tvn_config_if config_bus ();
  tvn_table_if #(.AddrWidth(6)) retry_table ();
  tvn_rbd_reserve_if rbd_reserve ();
  tvn_peer_if peer ();

  tvn_seq #(
      .Z(Z),
      .EnableTracker(EnableTracker)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .outcome(outcome),
      .read_alloc(read_alloc),
      .read_done(read_done),
      .job(job),
      .decode_result(decode_result),
      .crc_result(crc_result),
      .soft_reserve(soft_reserve),
      .sweep(sweep),
      .rbd_reserve(rbd_reserve),
      .peer(peer),
      .history(history),
      .committed(committed),
      .kill(kill),
      .config_bus(config_bus),
      .retry_table(retry_table),
      .fcmd_valid(fcmd_valid),
      .fcmd_ready(fcmd_ready),
      .fcmd(fcmd)
  );

  always #5 clk = ~clk;

  // the rebuild unit keeps ready low for a request killed in that cycle
  assign rbd_reserve.ready = rbd_ready_roll &&
      !(kill.valid && kill.tag == rbd_reserve.tag && kill.gen == rbd_reserve.gen);

  // reference state
  request_state_t requests[Tags];
  read_id_state_t ids[ReadIds];
  buffer_state_t buffers[Buffers];
  unit_state_t soft_units[SoftBuffers];
  unit_state_t slots[Slots];
  level_offsets_t history_model[DieCount];
  level_offsets_t lookup_seen;
  history_write_t history_expected[$];
  history_write_t history_owed[Tags];
  result_t decode_pending[$];
  result_t crc_pending[$];
  logic [31:0] table_model[TableWords];
  config_t cfg_model;

  longint cycle = 0;
  int errors = 0;
  int unsigned rng_state = 1;
  int kill_hits[KillKinds];
  int case_hits[CaseKinds];
  int outcome_count[8];
  int ok_by_tier[7];
  int job_count[4];
  int reads_total = 0;
  int starts_total = 0;
  int kills_total = 0;
  int ok_total = 0;
  int discards_total = 0;
  int history_writes = 0;
  int crc_first = 0;
  int notices_total = 0;
  int notices_first = 0;
  int owed_killed = 0;
  int crc_held_full = 0;
  int max_reads_seen = 0;
  int max_in_flight = 0;
  bit soft_refused_now;
  bit sweep_refused_now;
  bit [Tags-1:0] soft_refused;
  bit [Tags-1:0] sweep_refused;

  // model of the rebuild unit's side
  rebuild_slot_state_t rebuild_slots[RebuildSlots];
  peer_item_t peer_expect[Tags][$];
  owed_t outcomes_owed[$];
  bit rbd_ready_roll = 1'b0;
  bit peer_offer_stale = 1'b0;
  bit peer_offer_stray = 1'b0;
  int peer_offer_slot = 0;
  int peer_pointer = 0;
  logic [RetryBudgetWidth:0] budget_at_rebuild[Tags];
  bit [Tags-1:0] rbd_refused;
  bit [Tags-1:0] late_outcome;
  gen_t late_outcome_gen[Tags];
  bit [Tags-1:0] late_outcome_failed;
  int peer_reads_total = 0;
  int peer_requests_total = 0;
  int rebuilds_total = 0;
  int rebuild_fails_seen = 0;
  int peer_outcomes_seen = 0;
  int most_peers_outstanding = 0;
  int peer_beside_start = 0;
  int peer_beside_result = 0;

  // stimulus controls, set by the test sequence
  bit traffic_on = 1'b0;
  bit debug = 1'b0;
  int starts_left = 0;
  bit kills_on = 1'b1;
  int kill_per_mille = 8;
  // cycles from the offer of a passing verdict to the output grant, and kills of requests
  // that wait for it
  int commit_delay = 12;
  int commit_kill_pct = 0;
  int fcmd_ready_pct = 80;
  int job_ready_pct = 75;
  int outcome_ready_pct = 80;
  int alloc_ready_pct = 80;
  int reserve_ready_pct = 70;
  int multi_fault_pct = 6;
  int hard_pass_pct = 40;
  int soft_pass_pct = 60;
  int flash_latency = 60;
  int stripe_pct = 0;
  // stripes also on page types without table retry, which sweep in the flood phases
  bit stripe_sweeps = 1'b1;
  int members_most = 6;
  int mismatch_pct = 5;
  int peer_erased_pct = 3;
  int rebuilt_pass_pct = 80;
  int peer_req_pct = 70;
  int rbd_ready_pct = 60;
  localparam int StrayPct = 2;
  int fail_bias = 0;
  int budget_mode = 0;
  int reset_request = 0;
  bit start_at_release = 1'b0;
  bit first_cycle_checked = 1'b0;
  longint release_cycle = -1;
  longint job_first_offer = -1;
  bit [Tags-1:0] offered_now;

  // meetings of a held start or sweep result with the grant of a tier 0 or tier 1 read
  bit meet_on = 1'b0;
  bit meet_now;
  int meet_wait = 0;
  int meet_idle = 0;
  int start_held_free = -1;
  int sweep_held_free = -1;
  int held_longest = 0;

  // starts beside back-to-back table retries of other tags
  bit flood_on = 1'b0;
  wait_track_t start_track = '{offered_at: -1, default: 0};
  int start_wait_longest = 0;

  // sweep results beside back-to-back table retries of other tags
  bit result_flood_on = 1'b0;
  wait_track_t result_track = '{offered_at: -1, default: 0};
  int start_taken_wait = -1;
  bit stage1_seen = 1'b0;
  tag_t stage1_seen_tag;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int pick(input int range);
    return int'(next_random() % 32'(range));
  endfunction

  function automatic bit chance(input int percent);
    return pick(100) < percent;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    $display("FAIL tb_seq: stopped at the first error");
    $finish;
  endtask

  // read levels of each page type, from the page type table of the specification
  function automatic void page_levels(input int page_type, output int count, output int levels[4]);
    levels = '{0, 0, 0, 0};
    case (page_type)
      0: begin
        count = 2;
        levels[0] = 3;
        levels[1] = 7;
      end
      1: begin
        count = 3;
        levels[0] = 2;
        levels[1] = 4;
        levels[2] = 6;
      end
      2: begin
        count = 2;
        levels[0] = 1;
        levels[1] = 5;
      end
      3: begin
        count = 4;
        levels[0] = 1;
        levels[1] = 3;
        levels[2] = 5;
        levels[3] = 11;
      end
      4: begin
        count = 4;
        levels[0] = 2;
        levels[1] = 8;
        levels[2] = 13;
        levels[3] = 15;
      end
      5: begin
        count = 4;
        levels[0] = 4;
        levels[1] = 7;
        levels[2] = 9;
        levels[3] = 14;
      end
      default: begin
        count = 3;
        levels[0] = 6;
        levels[1] = 10;
        levels[2] = 12;
      end
    endcase
  endfunction

  function automatic int level_count(input int page_type);
    int count;
    int levels[4];
    page_levels(page_type, count, levels);
    return count;
  endfunction

  function automatic level_offsets_t place(input int page_type, input page_offsets_t page);
    level_offsets_t offsets;
    int count;
    int levels[4];
    offsets = '0;
    page_levels(page_type, count, levels);
    for (int i = 0; i < count; i++) offsets[levels[i]-1] = page[i];
    return offsets;
  endfunction

  function automatic page_offsets_t take(input int page_type, input level_offsets_t offsets);
    page_offsets_t page;
    int count;
    int levels[4];
    page = '0;
    page_levels(page_type, count, levels);
    for (int i = 0; i < count; i++) page[i] = offsets[levels[i]-1];
    return page;
  endfunction

  function automatic offset_t saturate(input int value);
    if (value > 127) begin
      case_hits[CaseSaturated]++;
      return offset_t'(127);
    end
    if (value < -128) begin
      case_hits[CaseSaturated]++;
      return offset_t'(-128);
    end
    return offset_t'(value);
  endfunction

  // reset retry word: -4, 4, -8, 8, ... in every byte
  function automatic logic [31:0] reset_word(input int entry);
    int step;
    logic [7:0] offset;
    step   = 4 * (entry / 2 + 1);
    offset = (entry % 2 == 0) ? 8'(-step) : 8'(step);
    return {offset, offset, offset, offset};
  endfunction

  function automatic int entry_limit(input int page_type);
    int value;
    value = int'(cfg_model.retry_entries[page_type]);
    return value > 8 ? 8 : value;
  endfunction

  function automatic int clamp_iter(input int value);
    if (value < 1) return 1;
    if (value > 20) return 20;
    return value;
  endfunction

  function automatic int sweep_count();
    int value;
    value = int'(cfg_model.sweep_steps);
    return value < 2 ? 2 : value;
  endfunction

  function automatic int tier_reads(input int tag);
    case (requests[tag].tier)
      2: return level_count(int'(requests[tag].req.page_type)) * sweep_count();
      3: return 3;
      default: return 7;
    endcase
  endfunction

  // offsets and routing of the next read of a request, from the ladder of the specification
  task automatic expected_read(input int tag, output read_kind_e kind, output read_aux_t aux,
                               output page_offsets_t page);
    int page_type;
    int count;
    int index;
    int centre_index;
    int size;
    page_offsets_t base;
    page_type = int'(requests[tag].req.page_type);
    count = level_count(page_type);
    aux = '0;
    page = '0;
    if (requests[tag].phase == PhWaitRead) begin
      kind = ReadKindHard;
      case (requests[tag].tier)
        0: page = requests[tag].centre;
        1: page = table_model[8*page_type+requests[tag].entry];
        default: page = requests[tag].valley;
      endcase
    end else if (requests[tag].tier == 2) begin
      int level;
      int step;
      kind = ReadKindSweep;
      index = requests[tag].issued;
      level = index / sweep_count();
      step = index % sweep_count();
      aux.unit = SoftBufWidth'(requests[tag].unit);
      aux.level = PageLevelWidth'(level);
      aux.step = SweepStepWidth'(step);
      page = requests[tag].centre;
      page[level] = saturate(int'(requests[tag].centre[level]) +
                             (step - sweep_count() / 2) * int'(cfg_model.sweep_step));
    end else begin
      kind = ReadKindSoft;
      index = requests[tag].issued;
      aux.unit = SoftBufWidth'(requests[tag].unit);
      aux.level = PageLevelWidth'(requests[tag].tier == 4);
      aux.step = SweepStepWidth'(index);
      centre_index = requests[tag].tier == 3 ? 1 : 3;
      size = requests[tag].tier == 3 ? int'(cfg_model.soft2_step) : int'(cfg_model.soft3_step);
      base = requests[tag].valley_valid ? requests[tag].valley : requests[tag].centre;
      for (int level = 0; level < count; level++) begin
        page[level] = saturate(int'(base[level]) + (index - centre_index) * size);
      end
    end
  endtask

  function automatic bit live(input int tag, input gen_t gen);
    return requests[tag].started && !requests[tag].killed && requests[tag].gen == gen &&
        requests[tag].phase != PhDone;
  endfunction

  function automatic int in_flight(input int tag);
    int count;
    count = 0;
    for (int id = 0; id < ReadIds; id++) begin
      if (ids[id].state != IdFree && !ids[id].discard && ids[id].tag == tag_t'(tag) &&
          ids[id].gen == requests[tag].gen)
        count++;
    end
    return count;
  endfunction

  // next rung after a failed attempt, skipping what the budget cannot pay for
  task automatic next_rung(input int tag);
    int from;
    int left;
    int next_entry;
    int valley_reads;
    from = requests[tag].tier;
    left = requests[tag].budget_total - requests[tag].reads;
    next_entry = from == 0 ? 0 : requests[tag].entry + 1;
    valley_reads = level_count(int'(requests[tag].req.page_type)) * sweep_count() + 1;
    requests[tag].issued = 0;
    requests[tag].answered = 0;
    if (from <= 1 && left >= 1 && next_entry < entry_limit(int'(requests[tag].req.page_type))) begin
      requests[tag].tier  = 1;
      requests[tag].entry = next_entry;
      requests[tag].phase = PhWaitRead;
    end else if (EnableTracker && from < 2 && left >= valley_reads) begin
      requests[tag].tier  = 2;
      requests[tag].phase = PhReserve;
    end else if (from < 3 && left >= 3) begin
      if (EnableTracker && from < 2) case_hits[CaseSkipValley]++;
      requests[tag].tier  = 3;
      requests[tag].phase = PhReserve;
    end else if (from < 4 && left >= 7) begin
      requests[tag].tier  = 4;
      requests[tag].phase = PhReserve;
    end else if (requests[tag].req.stripe_enable && cfg_model.rebuild_enable) begin
      requests[tag].tier = 5;
      requests[tag].phase = PhRbdReserve;
      budget_at_rebuild[tag] = (RetryBudgetWidth + 1)'(requests[tag].budget_total -
                                                        requests[tag].reads);
    end else begin
      if (from < 3) case_hits[CaseSkipToFail]++;
      if (requests[tag].req.stripe_enable) case_hits[CaseStripeNoRebuild]++;
      requests[tag].phase = PhOutcomeWait;
      requests[tag].expect_status = StatusUncorrectable;
      requests[tag].expect_tier = TierFail;
      requests[tag].decided_cycle = cycle;
    end
    if (requests[tag].phase == PhReserve) requests[tag].tier_total = tier_reads(tag);
  endtask

  function automatic bit tag_drained(input int tag);
    if (kill.busy[tag] || offered_now[tag]) return 1'b0;
    for (int id = 0; id < ReadIds; id++) begin
      if (ids[id].state != IdFree && ids[id].tag == tag_t'(tag)) return 1'b0;
    end
    for (int b = 0; b < Buffers; b++) begin
      if (buffers[b].state != BufFree && buffers[b].tag == tag_t'(tag)) return 1'b0;
    end
    for (int b = 0; b < SoftBuffers; b++) begin
      if (soft_units[b].held && soft_units[b].tag == tag_t'(tag)) return 1'b0;
    end
    for (int s = 0; s < Slots; s++) begin
      if (slots[s].held && slots[s].tag == tag_t'(tag)) return 1'b0;
    end
    foreach (decode_pending[i]) if (decode_pending[i].tag == tag_t'(tag)) return 1'b0;
    foreach (crc_pending[i]) if (crc_pending[i].tag == tag_t'(tag)) return 1'b0;
    if (decode_result.valid && decode_result.tag == tag_t'(tag)) return 1'b0;
    if (crc_result.valid && crc_result.tag == tag_t'(tag)) return 1'b0;
    if (read_done.valid && read_done.tag == tag_t'(tag)) return 1'b0;
    if (sweep.result_valid && sweep.result_tag == tag_t'(tag)) return 1'b0;
    if (start.valid && start.req.tag == tag_t'(tag)) return 1'b0;
    if (peer.req_valid && peer.req_tag == tag_t'(tag)) return 1'b0;
    for (int s = 0; s < RebuildSlots; s++) begin
      if (rebuild_slots[s].held && rebuild_slots[s].tag == tag_t'(tag)) return 1'b0;
    end
    foreach (outcomes_owed[i]) if (outcomes_owed[i].tag == tag_t'(tag)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit all_quiet();
    if (kill.busy != '0 || fcmd_valid || job.valid || outcome.valid || read_alloc.valid) return 0;
    if (start.valid || read_done.valid || decode_result.valid || crc_result.valid) return 0;
    if (soft_reserve.valid || sweep.reserve_valid || sweep.result_valid) return 0;
    if (rbd_reserve.valid || peer.req_valid) return 0;
    if (outcomes_owed.size() != 0) return 0;
    for (int s = 0; s < RebuildSlots; s++) if (rebuild_slots[s].held) return 0;
    if (decode_pending.size() != 0 || crc_pending.size() != 0) return 0;
    if (history_expected.size() != 0) return 0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (requests[tag].started && !requests[tag].killed && requests[tag].phase != PhDone) return 0;
      if (requests[tag].commit_wait) return 0;
    end
    for (int id = 0; id < ReadIds; id++) if (ids[id].state != IdFree) return 0;
    for (int b = 0; b < Buffers; b++) if (buffers[b].state != BufFree) return 0;
    for (int b = 0; b < SoftBuffers; b++) if (soft_units[b].held) return 0;
    for (int s = 0; s < Slots; s++) if (slots[s].held) return 0;
    return 1;
  endfunction

  function automatic int sweeps_live();
    int count;
    count = 0;
    for (int tag = 0; tag < Tags; tag++) begin
      int page_type;
      page_type = int'(requests[tag].req.page_type);
      if (live(tag, requests[tag].gen) && entry_limit(page_type) == 0) count++;
    end
    return count;
  endfunction

  function automatic request_t new_request(input int tag);
    request_t req;
    int mode;
    req = '0;
    req.tag = tag_t'(tag);
    req.gen = requests[tag].gen + 1'b1;
    req.die = DieWidth'(pick(32));
    req.page_addr = PageAddrWidth'(next_random());
    req.cw_index = CwIndexWidth'(pick(4));
    req.page_type = PageTypeWidth'(pick(7));
    req.wl_group = WlGroupWidth'(pick(8));
    req.stripe_index = stripe_t'(pick(StripeCount));
    mode = budget_mode == 0 ? pick(5) : budget_mode - 1;

    // a few sweeps at a time, and every other request climbs the table
    if (mode == 6) begin
      int fitting [$];
      bit sweeper;
      sweeper = sweeps_live() < SweepsLive;
      for (int p = 0; p < 7; p++) if ((entry_limit(p) == 0) == sweeper) fitting.push_back(p);
      if (fitting.size() > 0) req.page_type = PageTypeWidth'(fitting[pick(fitting.size())]);
    end

    case (mode)
      0: req.retry_budget = '0;
      1: req.retry_budget = RetryBudgetWidth'(1 + pick(3));
      2: req.retry_budget = RetryBudgetWidth'(40 + pick(24));
      3: req.retry_budget = RetryBudgetWidth'(3 + pick(12));
      // one read for each of eight retry entries, and nothing after
      5: req.retry_budget = RetryBudgetWidth'(8);
      // the same for a page type with retry entries, else one sweep and its valley read
      6: begin
        int page_type;
        page_type = int'(req.page_type);
        if (entry_limit(page_type) > 0) req.retry_budget = RetryBudgetWidth'(8);
        else req.retry_budget = RetryBudgetWidth'(level_count(page_type) * sweep_count() + 1);
      end
      default: req.retry_budget = RetryBudgetWidth'(pick(64));
    endcase
    req.stripe_enable = chance(stripe_pct) &&
        (stripe_sweeps || entry_limit(int'(req.page_type)) > 0);
    return req;
  endfunction

  task automatic clear_model();
    for (int tag = 0; tag < Tags; tag++) begin
      requests[tag].phase = PhFree;
      requests[tag].started = 1'b0;
      requests[tag].killed = 1'b0;
      requests[tag].release_due = -1;
      requests[tag].commit_wait = 1'b0;
      requests[tag].committed = 1'b0;
      requests[tag].commit_due = -1;
      requests[tag].history_owed = 1'b0;
    end
    // a read granted in its kill cycle just before a reset is never discarded
    for (int id = 0; id < ReadIds; id++) begin
      ids[id].state = IdFree;
      ids[id].expect_discard = 1'b0;
    end
    for (int b = 0; b < Buffers; b++) begin
      buffers[b].state = BufFree;
      buffers[b].peer  = 1'b0;
    end
    for (int b = 0; b < SoftBuffers; b++) soft_units[b].held = 1'b0;
    for (int s = 0; s < Slots; s++) slots[s].held = 1'b0;
    for (int s = 0; s < RebuildSlots; s++) begin
      rebuild_slots[s].held = 1'b0;
      rebuild_slots[s].peers.delete();
      rebuild_slots[s].queue.delete();
    end
    for (int tag = 0; tag < Tags; tag++) peer_expect[tag].delete();
    outcomes_owed.delete();
    rbd_refused = '0;
    late_outcome = '0;
    peer_offer_stale = 1'b0;
    for (int die = 0; die < DieCount; die++) history_model[die] = '0;
    history_expected.delete();
    decode_pending.delete();
    crc_pending.delete();
    soft_refused = '0;
    sweep_refused = '0;
    job_first_offer = -1;
    meet_wait = 0;
    meet_idle = 0;
    start_held_free = -1;
    sweep_held_free = -1;
    start_track.offered_at = -1;
    result_track.offered_at = -1;
    stage1_seen = 1'b0;
  endtask

  task automatic record_kill_coverage(input int tag);
    longint since;
    since = cycle + 1 - requests[tag].last_event_cycle;
    if (since <= 2) begin
      if (requests[tag].phase == PhWaitRead && requests[tag].reads == 0) kill_hits[KillStartPipe]++;
      else kill_hits[KillEventPipe]++;
    end
    case (requests[tag].phase)
      PhWaitRead: begin
        if (read_alloc.valid && read_alloc.tag == tag_t'(tag)) kill_hits[KillAllocOffered]++;
        else kill_hits[KillWaitRead]++;
      end
      PhReadIssued: begin
        bit queued;
        bit offered;
        queued  = 1'b0;
        offered = read_done.valid && read_done.tag == tag_t'(tag);
        for (int id = 0; id < ReadIds; id++) begin
          if (ids[id].state == IdAllocated && ids[id].tag == tag_t'(tag)) queued = 1'b1;
        end
        if (offered) kill_hits[KillReadDoneOffered]++;
        else if (queued) kill_hits[KillReadQueued]++;
        else kill_hits[KillReadFlight]++;
      end
      PhWaitJob: begin
        if (job.valid && job.job.tag == tag_t'(tag)) kill_hits[KillJobOffered]++;
        else kill_hits[KillWaitJob]++;
        if (job.valid && !job.ready && job.job.tag == tag_t'(tag) && job.job.op == JobSoft)
          case_hits[CaseSoftJobKilled]++;
      end
      PhDecoding: begin
        if (requests[tag].tier >= 3) kill_hits[KillSoftDecode]++;
        else kill_hits[KillDecoding]++;
      end
      PhCrcWait: kill_hits[KillCrcWait]++;
      PhOutcomeWait: kill_hits[KillOutcomeWait]++;
      PhReserve: kill_hits[KillReserve]++;
      PhGather, PhFailing: kill_hits[KillGather]++;
      PhValley: kill_hits[KillValley]++;
      PhRbdReserve: kill_hits[KillRbdReserve]++;
      PhRebuild, PhRbdFailing: kill_hits[KillRebuild]++;
      default: ;
    endcase
  endtask

  // one clock of the environment: observe the transfers of the cycle, then drive the next
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      if (start.ready || read_done.ready || decode_result.ready || crc_result.ready ||
          outcome.valid || read_alloc.valid || read_alloc.discard_valid || job.valid || fcmd_valid ||
          read_alloc.discard_request_valid || soft_reserve.valid || soft_reserve.release_valid ||
          sweep.reserve_valid || sweep.result_ready || sweep.release_valid || history.write_valid ||
          rbd_reserve.valid || peer.req_ready || peer.outcome_valid)
        fail("handshake open during reset");
      clear_model();

      // everything is offered during reset and nothing may be taken
      start.valid <= 1'b1;
      start.req <= new_request(pick(Tags));
      read_done.valid <= 1'b1;
      read_done.result <= read_result_e'(pick(7));
      decode_result.valid <= 1'b1;
      crc_result.valid <= 1'b1;
      sweep.result_valid <= 1'b1;
      peer.req_valid <= 1'b1;
      rbd_ready_roll <= 1'b1;
      kill.valid <= chance(50);
      committed.valid <= chance(50);
      committed.tag <= tag_t'(pick(Tags));
      committed.gen <= gen_t'(pick(16));
      read_alloc.ready <= 1'b1;
      soft_reserve.ready <= 1'b1;
      sweep.reserve_ready <= 1'b1;
      fcmd_ready <= 1'b1;
      job.ready <= 1'b1;
      outcome.ready <= 1'b1;
      history.lookup_offsets <= '0;

      if (reset_request > 1) begin
        reset_request <= reset_request - 1;
      end else if (reset_request == 1) begin
        reset_request <= 0;
        rst_n <= 1'b1;
        release_cycle <= cycle + 1;
        start.valid <= 1'b0;
        read_done.valid <= 1'b0;
        decode_result.valid <= 1'b0;
        crc_result.valid <= 1'b0;
        sweep.result_valid <= 1'b0;
        peer.req_valid <= 1'b0;
        rbd_ready_roll <= 1'b0;
        kill.valid <= 1'b0;
        committed.valid <= 1'b0;
        read_alloc.ready <= 1'b0;
        soft_reserve.ready <= 1'b0;
        sweep.reserve_ready <= 1'b0;
        if (start_at_release) begin
          int tag;
          tag = pick(Tags);
          start.valid <= 1'b1;
          start.req   <= new_request(tag);
        end
      end
    end else if (reset_request > 0) begin
      rst_n <= 1'b0;
    end else begin
      environment_step();
    end
  end

  task automatic observe_kill();
    int   tag;
    tag_t kill_tag_now;
    gen_t kill_gen_now;
    if (!kill.valid) return;
    kill_tag_now = kill.tag;
    kill_gen_now = kill.gen;
    tag = int'(kill_tag_now);

    // a request whose data passed but whose output was not granted writes no history
    if (requests[tag].started && requests[tag].gen == kill_gen_now && !requests[tag].killed) begin
      if (requests[tag].committed)
        fail($sformatf("tag %0d killed after its output grant", tag));
      if (requests[tag].history_owed) begin
        owed_killed++;
        case_hits[CaseOwedKilled]++;
      end
      requests[tag].commit_wait = 1'b0;
      requests[tag].commit_due = -1;
      requests[tag].history_owed = 1'b0;
      if (requests[tag].phase == PhDone) begin
        requests[tag].killed = 1'b1;
        requests[tag].kill_cycle = cycle;
      end
    end
    if (requests[tag].started && requests[tag].gen == kill_gen_now && !requests[tag].killed &&
        requests[tag].phase != PhDone) begin
      // stage 2 decided the failed tier a cycle before its discard request, ahead of this kill
      if (requests[tag].phase == PhFailing &&
          cycle >= requests[tag].fault_cycle + DiscardLatency) begin
        next_rung(tag);
        if (requests[tag].phase == PhOutcomeWait)
          requests[tag].decided_cycle = requests[tag].fault_cycle + DiscardLatency - 1;
      end
      if (requests[tag].phase == PhRbdFailing &&
          cycle >= requests[tag].fault_cycle + DiscardLatency)
        rebuild_failed(tag);
      record_kill_coverage(tag);
      requests[tag].killed = 1'b1;
      requests[tag].kill_cycle = cycle;
      kills_total++;
      for (int id = 0; id < ReadIds; id++) begin
        if (ids[id].state != IdFree && ids[id].tag == kill_tag_now && ids[id].gen == kill_gen_now)
          ids[id].discard = 1'b1;
      end
      // queued work of the generation may or may not be dropped by the other units
      for (int i = decode_pending.size() - 1; i >= 0; i--) begin
        if (decode_pending[i].tag == kill_tag_now && decode_pending[i].gen == kill_gen_now &&
            chance(
                50
            ))
          decode_pending.delete(i);
      end
      for (int i = crc_pending.size() - 1; i >= 0; i--) begin
        if (crc_pending[i].tag == kill_tag_now && crc_pending[i].gen == kill_gen_now && chance(50))
          crc_pending.delete(i);
      end
    end
    // the assembler and the tracker free what the generation holds on their own kill ports
    for (int b = 0; b < SoftBuffers; b++) begin
      if (soft_units[b].held && soft_units[b].tag == kill_tag_now &&
          soft_units[b].gen == kill_gen_now)
        soft_units[b].held = 1'b0;
    end
    for (int s = 0; s < Slots; s++) begin
      if (slots[s].held && slots[s].tag == kill_tag_now && slots[s].gen == kill_gen_now)
        slots[s].held = 1'b0;
    end

    // The rebuild unit frees the slot on its own kill port. Events of the generation that
    // stage 1 or 2 had not decided on owe nothing.
    if (requests[tag].gen == kill_gen_now) peer_expect[tag].delete();
    for (int s = 0; s < RebuildSlots; s++) begin
      if (rebuild_slots[s].held && rebuild_slots[s].tag == kill_tag_now &&
          rebuild_slots[s].gen == kill_gen_now && !rebuild_slots[s].ended)
        end_rebuild(s, 1 + pick(4));
    end
    for (int i = outcomes_owed.size() - 1; i >= 0; i--) begin
      if (outcomes_owed[i].tag == kill_tag_now && outcomes_owed[i].gen == kill_gen_now &&
          outcomes_owed[i].due > cycle)
        outcomes_owed.delete(i);
    end
  endtask

  // history of the read-level tracker: registered lookup, write after the lookup of its cycle
  task automatic observe_history();
    // the answer the command of a read granted now is formed with
    lookup_seen = EnableTracker ? history_model[history.lookup_die] : '0;
    history.lookup_offsets <= EnableTracker ? history_model[history.lookup_die] : '0;

    if (history.write_valid) begin
      int count;
      int levels[4];
      int found;
      page_offsets_t written;
      history_writes++;
      case_hits[CaseHistoryWrite]++;
      written = take(int'(history.write_page_type),
                     place(int'(history.write_page_type), history.write_offsets));
      found = -1;
      foreach (history_expected[i]) begin
        if (found < 0 && history.write_die == history_expected[i].die &&
            history.write_page_type == history_expected[i].page_type &&
            written == take(int'(history_expected[i].page_type),
                            place(int'(history_expected[i].page_type), history_expected[i].offsets)) &&
            cycle >= history_expected[i].earliest && cycle <= history_expected[i].latest)
          found = i;
      end
      if (found < 0) begin
        fail($sformatf(
             "history write die %0d type %0d offsets %h in cycle %0d that no granted completion asked for",
             history.write_die, history.write_page_type, history.write_offsets, cycle));
        foreach (history_expected[i])
        $display("  expected die %0d type %0d offsets %h in cycles %0d to %0d",
                 history_expected[i].die, history_expected[i].page_type,
                 history_expected[i].offsets, history_expected[i].earliest,
                 history_expected[i].latest);
      end else begin
        history_expected.delete(found);
      end
      page_levels(int'(history.write_page_type), count, levels);
      for (int i = 0; i < count; i++)
      history_model[history.write_die][levels[i]-1] = history.write_offsets[i];
    end
    for (int i = history_expected.size() - 1; i >= 0; i--) begin
      if (cycle > history_expected[i].latest) begin
        fail($sformatf("history write of die %0d due by cycle %0d was not made",
                       history_expected[i].die, history_expected[i].latest));
        history_expected.delete(i);
      end
    end
  endtask

  task automatic observe_alloc();
    int tag;
    int id;
    read_kind_e kind;
    read_aux_t aux;
    page_offsets_t page;
    flash_cmd_t command;
    bit checked;
    if (!(read_alloc.valid && read_alloc.ready)) return;
    checked = 1'b1;
    tag = int'(read_alloc.tag);
    id = int'(read_alloc.read_id);
    if (ids[id].state != IdFree) fail("read ID granted twice");
    command = '0;
    if (requests[tag].killed && requests[tag].gen == read_alloc.gen &&
        cycle > requests[tag].kill_cycle) begin
      fail($sformatf("read allocated for tag %0d after its kill", tag));
    end else if (requests[tag].killed && requests[tag].gen == read_alloc.gen) begin
      ids[id].expect_discard = 1'b1;
      kill_hits[KillAllocCycle]++;
      checked = 1'b0;
    end else if (read_alloc.tier == TierRebuild) begin
      peer_alloc(tag, command);
      command.read_id = read_id_t'(id);
    end else if (!live(
            tag, read_alloc.gen
        ) || !(requests[tag].phase == PhWaitRead ||
               ((requests[tag].phase == PhGather || requests[tag].phase == PhFailing) &&
                requests[tag].issued < requests[tag].tier_total))) begin
      fail($sformatf("read allocated for tag %0d out of turn (phase %0d)", tag, requests[tag].phase
           ));
    end else begin
      int flight;
      if (requests[tag].phase == PhWaitRead && requests[tag].tier == 0) begin
        if (history.lookup_die != requests[tag].req.die)
          fail($sformatf(
               "tag %0d history lookup of die %0d, request die %0d",
               tag,
               history.lookup_die,
               requests[tag].req.die
               ));
        requests[tag].centre = take(int'(requests[tag].req.page_type), lookup_seen);
      end
      expected_read(tag, kind, aux, page);
      if (read_alloc.kind != kind || int'(read_alloc.tier) != requests[tag].tier ||
          read_alloc.aux != aux)
        fail($sformatf(
             "tag %0d read %0d: kind %0d tier %0d aux %h, expected %0d %0d %h",
             tag,
             requests[tag].reads,
             read_alloc.kind,
             read_alloc.tier,
             read_alloc.aux,
             kind,
             requests[tag].tier,
             aux
             ));
      flight = in_flight(tag);
      if (flight >= InFlightCap)
        fail($sformatf("tag %0d has %0d reads in flight at a new allocation", tag, flight));
      if (flight + 1 > max_in_flight) max_in_flight = flight + 1;
      if (flight + 1 == InFlightCap) case_hits[CaseInFlightCap]++;
      if (requests[tag].reads >= requests[tag].budget_total)
        fail($sformatf("tag %0d exceeds its %0d reads", tag, requests[tag].budget_total));
      command.read_id = read_id_t'(id);
      command.die = requests[tag].req.die;
      command.page_addr = requests[tag].req.page_addr;
      command.cw_index = requests[tag].req.cw_index;
      command.page_type = requests[tag].req.page_type;
      command.offsets = place(int'(requests[tag].req.page_type), page);
      if (requests[tag].phase == PhWaitRead) requests[tag].phase = PhReadIssued;
      else requests[tag].issued++;
      requests[tag].reads++;
      if (requests[tag].reads > max_reads_seen) max_reads_seen = requests[tag].reads;
    end
    ids[id].state = IdAllocated;
    ids[id].tag = read_alloc.tag;
    ids[id].gen = read_alloc.gen;
    ids[id].kind = read_alloc.kind;
    ids[id].tier = int'(read_alloc.tier);
    ids[id].aux = read_alloc.aux;
    ids[id].discard = 1'b0;
    ids[id].alloc_cycle = cycle;
    ids[id].expected = command;
    ids[id].checked = checked;
    ids[id].peer = read_alloc.tier == TierRebuild;
    reads_total++;
  endtask

  // A peer read takes the next request the rebuild unit made for the tag, at the die and page
  // address of the peer, and is not paid from the budget. A failed rebuild still sends a read
  // granted up to its decision in stage 2.
  task automatic peer_alloc(input int tag, output flash_cmd_t command);
    peer_item_t item;
    read_aux_t aux;
    page_offsets_t page;
    int page_type;
    int flight;
    command = '0;
    if (!live(
            tag, read_alloc.gen
        ) || !(requests[tag].phase == PhRebuild || (requests[tag].phase == PhRbdFailing && cycle <
                                                    requests[tag].fault_cycle + DiscardLatency)) ||
            peer_expect[tag].size() == 0) begin
      fail($sformatf(
           "peer read allocated for tag %0d out of turn (phase %0d, %0d asked for)",
           tag,
           requests[tag].phase,
           peer_expect[tag].size()
           ));
      return;
    end
    item = peer_expect[tag].pop_front();
    page_type = int'(requests[tag].req.page_type);
    aux = peer_aux(rebuild_slot_t'(requests[tag].slot), item.member);
    if (read_alloc.kind != ReadKindHard || read_alloc.aux != aux)
      fail($sformatf(
           "tag %0d peer read kind %0d aux %h, expected member %0d aux %h",
           tag,
           read_alloc.kind,
           read_alloc.aux,
           item.member,
           aux
           ));
    if (history.lookup_die != item.die)
      fail($sformatf(
           "tag %0d peer read looks up die %0d, peer die %0d", tag, history.lookup_die, item.die));
    if (item.attempt == 0) begin
      page = take(page_type, lookup_seen);
    end else begin
      page = table_model[8*page_type+int'(item.attempt)-1];
      case_hits[CasePeerRetry]++;
    end
    flight = in_flight(tag);
    if (flight >= InFlightCap)
      fail($sformatf("tag %0d has %0d reads in flight at a peer read", tag, flight));
    if (flight + 1 == InFlightCap) case_hits[CasePeerCapReached]++;
    if (dut.u_issue.budgets[tag] != budget_at_rebuild[tag])
      fail($sformatf(
           "tag %0d budget %0d at a peer read, %0d when the rebuild began",
           tag,
           dut.u_issue.budgets[tag],
           budget_at_rebuild[tag]
           ));
    if (budget_at_rebuild[tag] == 0) case_hits[CasePeerNoBudget]++;
    command.die = item.die;
    command.page_addr = item.page_addr;
    command.cw_index = requests[tag].req.cw_index;
    command.page_type = requests[tag].req.page_type;
    command.offsets = place(page_type, page);
    peer_reads_total++;
  endtask

  // releases of a failed tier, or of a grant that met its kill
  task automatic observe_releases();
    if (soft_reserve.release_valid) begin
      int b;
      int tag;
      if (debug)
        $display(
            "cycle %0d: soft release %0d by tag %0d gen %0d",
            cycle,
            soft_reserve.release_buf,
            soft_reserve.release_tag,
            soft_reserve.release_gen
        );
      b   = int'(soft_reserve.release_buf);
      tag = int'(soft_reserve.release_tag);
      if (requests[tag].gen == soft_reserve.release_gen && requests[tag].release_due >= 0) begin
        if (requests[tag].release_due != cycle || requests[tag].release_buf != b)
          fail($sformatf(
               "tag %0d released soft buffer %0d at cycle %0d, owed %0d at %0d",
               tag,
               b,
               cycle,
               requests[tag].release_buf,
               requests[tag].release_due
               ));
        requests[tag].release_due = -1;
      end else if (!(requests[tag].killed && requests[tag].gen == soft_reserve.release_gen)) begin
        fail($sformatf("tag %0d released soft buffer %0d it was not done with", tag, b));
      end
      if (soft_units[b].held && soft_units[b].tag == soft_reserve.release_tag &&
          soft_units[b].gen == soft_reserve.release_gen)
        soft_units[b].held = 1'b0;
    end
    for (int t = 0; t < Tags; t++) begin
      if (requests[t].release_due >= 0 && cycle > requests[t].release_due) begin
        fail($sformatf("tag %0d soft buffer %0d never released", t, requests[t].release_buf));
        requests[t].release_due = -1;
      end
    end
    if (sweep.release_valid) begin
      int s;
      int tag;
      s   = int'(sweep.release_slot);
      tag = int'(sweep.release_tag);
      if (live(
              tag, sweep.release_gen
          ) && !(requests[tag].phase == PhFailing && requests[tag].tier == 2 &&
                 requests[tag].unit == s))
        fail($sformatf("tag %0d released sweep slot %0d while using it", tag, s));
      if (slots[s].held && slots[s].tag == sweep.release_tag && slots[s].gen == sweep.release_gen)
        slots[s].held = 1'b0;
    end
  endtask

  task automatic observe_discard_request();
    int tag;
    int marked;
    if (read_alloc.discard_request_valid) begin
      tag = int'(read_alloc.discard_tag);
      marked = 0;
      for (int id = 0; id < ReadIds; id++) begin
        if (ids[id].state != IdFree && ids[id].tag == read_alloc.discard_tag &&
            ids[id].gen == read_alloc.discard_gen && !ids[id].discard) begin
          ids[id].discard = 1'b1;
          marked++;
        end
      end
      if (live(tag, read_alloc.discard_gen) && requests[tag].phase == PhFailing) begin
        if (cycle != requests[tag].fault_cycle + DiscardLatency)
          fail($sformatf(
               "tag %0d discard request %0d cycles after its fault",
               tag,
               cycle - requests[tag].fault_cycle
               ));
        if (requests[tag].tier >= 3) begin
          if (marked > 0) case_hits[CaseSoftFaultDiscards]++;
          requests[tag].release_due = cycle + SoftReleaseDelay;
          requests[tag].release_buf = requests[tag].unit;
        end else if (slots[requests[tag].unit].held &&
                     slots[requests[tag].unit].tag == tag_t'(tag) &&
                     slots[requests[tag].unit].gen == requests[tag].gen) begin
          fail($sformatf("tag %0d sweep slot not released with its discard", tag));
        end
        if (requests[tag].tier == 3) begin
          next_rung(tag);
          if (requests[tag].tier == 4) case_hits[CaseSoft3AfterFault]++;
        end else begin
          next_rung(tag);
        end
      end else if (live(tag, read_alloc.discard_gen) && requests[tag].phase == PhRbdFailing) begin
        if (cycle != requests[tag].fault_cycle + DiscardLatency)
          fail($sformatf(
               "tag %0d discard request %0d cycles after its failed rebuild",
               tag,
               cycle - requests[tag].fault_cycle
               ));
        rebuild_failed(tag);
      end else if (!(requests[tag].killed && requests[tag].gen == read_alloc.discard_gen)) begin
        fail($sformatf("discard request for tag %0d that has no failed tier", tag));
      end
    end
    for (int t = 0; t < Tags; t++) begin
      if (live(
              t, requests[t].gen
          ) && requests[t].phase == PhRbdFailing &&
              cycle > requests[t].fault_cycle + DiscardLatency) begin
        fail($sformatf("tag %0d failed rebuild never discarded", t));
        rebuild_failed(t);
      end
      if (live(
              t, requests[t].gen
          ) && requests[t].phase == PhFailing &&
              cycle > requests[t].fault_cycle + DiscardLatency) begin
        fail($sformatf("tag %0d failed tier never discarded", t));
        next_rung(t);
      end
    end
  endtask


  // model of the rebuild unit
  function automatic bit peer_current(input int tag, input gen_t gen, input peer_mark_t mark);
    return live(tag, gen) && requests[tag].phase == PhRebuild &&
        requests[tag].slot == int'(mark.slot);
  endfunction

  task automatic owe_outcome(input int tag, input peer_mark_t mark, input logic erased);
    owed_t owed;
    owed.tag = tag_t'(tag);
    owed.gen = requests[tag].gen;
    owed.slot = mark.slot;
    owed.member = mark.member;
    owed.erased = erased;
    owed.due = cycle + DecisionLatency;
    outcomes_owed.push_back(owed);
  endtask

  // stage 2 decided the failed rebuild a cycle before its discard request
  task automatic rebuild_failed(input int tag);
    requests[tag].phase = PhOutcomeWait;
    requests[tag].expect_status = StatusUncorrectable;
    requests[tag].expect_tier = TierFail;
    requests[tag].decided_cycle = requests[tag].fault_cycle + DiscardLatency - 1;
    peer_expect[tag].delete();
  endtask

  // The slot stays held for a few cycles after the rebuild ends, as the rebuild unit frees it
  // once no transfer into it is in progress.
  task automatic end_rebuild(input int s, input int delay);
    rebuild_slots[s].ended = 1'b1;
    rebuild_slots[s].queue.delete();
    rebuild_slots[s].free_due = cycle + delay;
  endtask

  // the rebuild fails, and the end of the rebuild goes ahead of any read still queued
  task automatic fail_rebuild(input int s);
    peer_item_t item;
    item = '0;
    item.fail = 1'b1;
    item.slot = rebuild_slot_t'(s);
    rebuild_slots[s].queue.delete();
    rebuild_slots[s].queue.push_back(item);
  endtask

  task automatic queue_peer_read(input int s, input int index);
    peer_item_t item;
    item = '0;
    item.slot = rebuild_slot_t'(s);
    item.member = rebuild_slots[s].peers[index].member;
    item.die = rebuild_slots[s].peers[index].die;
    item.page_addr = rebuild_slots[s].peers[index].page_addr;
    item.attempt = RetryEntryWidth'(rebuild_slots[s].peers[index].attempt);
    rebuild_slots[s].queue.push_back(item);
  endtask

  function automatic int peer_index(input int s, input member_t member);
    foreach (rebuild_slots[s].peers[i]) if (rebuild_slots[s].peers[i].member == member) return i;
    return -1;
  endfunction

  // A peer that passed its CRC is accumulated. After the last one the rebuilt word goes to the
  // output unit, and its verdict comes back without a peer mark.
  task automatic peer_member_done(input int s, input member_t member);
    int index;
    index = peer_index(s, member);
    if (index < 0 || rebuild_slots[s].ended || rebuild_slots[s].peers[index].done) return;
    rebuild_slots[s].peers[index].done = 1'b1;
    rebuild_slots[s].outstanding--;
    rebuild_slots[s].peers_done++;
    if (rebuild_slots[s].peers_done == rebuild_slots[s].peers.size()) begin
      result_t result;
      result.tag = rebuild_slots[s].tag;
      result.gen = rebuild_slots[s].gen;
      result.soft_job = 1'b0;
      result.peer = '0;
      result.pass = chance(rebuilt_pass_pct);
      result.due = cycle + 4 + pick(30);
      crc_pending.push_back(result);
      end_rebuild(s, int'(result.due - cycle));
    end
  endtask

  // a peer outcome as the rebuild unit takes it
  task automatic peer_outcome_taken();
    int s;
    int index;
    s = int'(peer.outcome_slot);
    if (!rebuild_slots[s].held || rebuild_slots[s].ended ||
        rebuild_slots[s].tag != peer.outcome_tag || rebuild_slots[s].gen != peer.outcome_gen)
      return;
    index = peer_index(s, peer.outcome_member);
    if (index < 0) return;
    rebuild_slots[s].outstanding--;
    if (peer.outcome_erased) begin
      fail_rebuild(s);
    end else if (rebuild_slots[s].peers[index].attempt + 1 >= rebuild_slots[s].attempts_max) begin
      case_hits[CasePeersExhausted]++;
      fail_rebuild(s);
    end else begin
      rebuild_slots[s].peers[index].attempt++;
      queue_peer_read(s, index);
    end
  endtask

  // a slot taken: members in order, one of them lost, each at attempt 0
  task automatic observe_rebuild_reserve();
    int s;
    int tag;
    int peers;
    int lost;
    int page_type;
    int retries;
    if (rbd_reserve.valid && !rbd_reserve.ready) rbd_refused[rbd_reserve.tag] = 1'b1;
    if (!(rbd_reserve.valid && rbd_reserve.ready)) return;
    s   = int'(rbd_reserve.grant);
    tag = int'(rbd_reserve.tag);
    if (rebuild_slots[s].held) fail($sformatf("rebuild slot %0d granted while held", s));
    if (!live(tag, rbd_reserve.gen) || requests[tag].phase != PhRbdReserve) begin
      fail($sformatf(
           "rebuild slot reserved for tag %0d out of turn (phase %0d)", tag, requests[tag].phase));
      return;
    end
    if (rbd_reserve.die != requests[tag].req.die ||
        rbd_reserve.page_addr != requests[tag].req.page_addr ||
        rbd_reserve.page_type != requests[tag].req.page_type ||
        rbd_reserve.stripe_index != requests[tag].req.stripe_index)
      fail($sformatf(
           "tag %0d reservation die %0d page %h type %0d stripe %0d, expected %0d %h %0d %0d",
           tag,
           rbd_reserve.die,
           rbd_reserve.page_addr,
           rbd_reserve.page_type,
           rbd_reserve.stripe_index,
           requests[tag].req.die,
           requests[tag].req.page_addr,
           requests[tag].req.page_type,
           requests[tag].req.stripe_index
           ));
    if (rbd_refused[tag]) case_hits[CaseRbdRefused]++;
    rbd_refused[tag] = 1'b0;
    requests[tag].phase = PhRebuild;
    requests[tag].slot = s;
    rebuilds_total++;

    page_type = int'(requests[tag].req.page_type);
    retries = int'(cfg_model.peer_retries) > 8 ? 8 : int'(cfg_model.peer_retries);
    rebuild_slots[s].held = 1'b1;
    rebuild_slots[s].ended = 1'b0;
    rebuild_slots[s].tag = rbd_reserve.tag;
    rebuild_slots[s].gen = rbd_reserve.gen;
    rebuild_slots[s].attempts_max = 1 +
        (retries < entry_limit(page_type) ? retries : entry_limit(page_type));
    rebuild_slots[s].outstanding = 0;
    rebuild_slots[s].peers_done = 0;
    rebuild_slots[s].peers.delete();
    rebuild_slots[s].queue.delete();
    peers = 1 + pick(members_most);
    lost  = pick(peers + 1);
    for (int member = 0; member <= peers; member++) begin
      rebuild_slots[s].member_die[member]  = DieWidth'(next_random());
      rebuild_slots[s].member_page[member] = PageAddrWidth'(next_random());
      if (member != lost) begin
        peer_member_t entry;
        entry.member = member_t'(member);
        entry.die = rebuild_slots[s].member_die[member];
        entry.page_addr = rebuild_slots[s].member_page[member];
        entry.attempt = 0;
        entry.done = 1'b0;
        rebuild_slots[s].peers.push_back(entry);
      end
    end
    // A stripe mismatch is found at the grant, or as a second lost member after some of the
    // peer reads.
    if (chance(mismatch_pct)) begin
      case_hits[CaseMismatchAtGrant]++;
      fail_rebuild(s);
    end else begin
      int reads_before_mismatch;
      reads_before_mismatch = chance(mismatch_pct) ? 1 + pick(peers) : -1;
      foreach (rebuild_slots[s].peers[i]) begin
        queue_peer_read(s, i);
        if (i + 1 == reads_before_mismatch) begin
          peer_item_t item;
          item = '0;
          item.fail = 1'b1;
          item.slot = rebuild_slot_t'(s);
          rebuild_slots[s].queue.push_back(item);
          case_hits[CaseLateMismatch]++;
          break;
        end
      end
    end
  endtask

  // a peer read done of the rebuild: a hard job for a good burst, else an outcome
  task automatic peer_read_done(input int tag, input int id, input int b);
    peer_mark_t mark;
    mark.valid  = 1'b1;
    mark.slot   = rebuild_slot_t'(requests[tag].slot);
    mark.member = aux_member(read_done.aux);
    if (int'(read_done.aux.unit) != requests[tag].slot)
      fail($sformatf(
           "tag %0d peer read done of slot %0d, holds %0d",
           tag,
           read_done.aux.unit,
           requests[tag].slot
           ));
    case (read_done.result)
      ReadClean, ReadErrors: begin
        buffers[b].peer = 1'b1;
        buffers[b].peer_op = read_done.result == ReadClean ? JobBypass : JobHard;
        buffers[b].peer_mark = mark;
        buffers[b].peer_seed = {
          1'b1, ids[id].expected.page_addr, ids[id].expected.die, requests[tag].req.cw_index
        };
      end
      ReadErased: begin
        owe_outcome(tag, mark, 1'b1);
        case_hits[CasePeerErased]++;
      end
      default: begin
        owe_outcome(tag, mark, 1'b0);
        case_hits[CasePeerFault]++;
      end
    endcase
  endtask

  // A hard job of a peer, with the peer's mark and seed. A job queued before its rebuild
  // failed is still sent, and the rebuild unit drops the word.
  task automatic peer_job(input int tag, input int b);
    result_t result;
    if (requests[tag].gen == job.job.gen && !requests[tag].killed) begin
      if (!buffers[b].peer || job.job.op != buffers[b].peer_op ||
          job.job.peer != buffers[b].peer_mark)
        fail($sformatf(
             "tag %0d peer job op %0d mark %h on buffer %0d, expected %0d op %0d mark %h",
             tag,
             job.job.op,
             job.job.peer,
             b,
             buffers[b].peer,
             buffers[b].peer_op,
             buffers[b].peer_mark
             ));
    end else if (requests[tag].killed && requests[tag].gen == job.job.gen) begin
      if (buffers[b].handover_cycle >= requests[tag].kill_cycle ||
          job_first_offer > requests[tag].kill_cycle || cycle > requests[tag].kill_cycle)
        fail($sformatf("tag %0d peer job sent after its kill", tag));
    end else begin
      fail($sformatf("tag %0d peer job for a finished request", tag));
    end
    if (job.job.seed != buffers[b].peer_seed || job.job.page_type != requests[tag].req.page_type ||
        job.job.wl_group != requests[tag].req.wl_group || job.job.depth != DepthHard ||
        int'(job.job.iter_limit) != clamp_iter(
            int'(cfg_model.iter_hard)
        ))
      fail($sformatf(
           "peer job fields of tag %0d: seed %h, expected %h",
           tag,
           job.job.seed,
           buffers[b].peer_seed
           ));
    buffers[b].state = BufAtSched;
    buffers[b].free_due = cycle + 5 + pick(30);
    buffers[b].peer = 1'b0;
    result.tag = job.job.tag;
    result.gen = job.job.gen;
    result.soft_job = 1'b0;
    result.peer = job.job.peer;
    if (job.job.op == JobHard) begin
      result.pass = chance(hard_pass_pct + 30 - fail_bias / 2);
      result.due  = cycle + 3 + pick(40);
      decode_pending.push_back(result);
    end else begin
      result.pass = chance(85);
      result.due  = cycle + 8 + pick(40);
      crc_pending.push_back(result);
    end
  endtask

  // Peer requests taken by the sequencer, its peer outcomes and its rebuild failure pulses,
  // each matched against what the model owes in that cycle.
  task automatic observe_peer_channel();
    if (peer.req_valid && peer.req_ready) begin
      int tag;
      peer_item_t item;
      peer_mark_t mark;
      tag = int'(peer.req_tag);
      item.fail = peer.req_fail;
      item.slot = peer.req_slot;
      item.member = peer.req_member;
      item.die = peer.req_die;
      item.page_addr = peer.req_page_addr;
      item.attempt = peer.req_attempt;
      peer_requests_total++;
      if (start.valid && !start.ready && flood_on) begin
        peer_beside_start++;
        case_hits[CasePeerBesideStart]++;
      end
      if (sweep.result_valid && !sweep.result_ready && result_flood_on) peer_beside_result++;
      mark = '0;
      mark.slot = item.slot;
      if (peer_offer_stray) begin
        case_hits[CaseStrayPeerDropped]++;
      end else if (peer_offer_stale || rebuild_slots[item.slot].ended ||
                   !rebuild_slots[item.slot].held ||
          rebuild_slots[item.slot].tag != peer.req_tag ||
          rebuild_slots[item.slot].gen != peer.req_gen) begin
        // offered by an owner that has ended since
        case_hits[CaseStalePeerDropped]++;
      end else if (peer_current(tag, peer.req_gen, mark)) begin
        if (item.fail) begin
          requests[tag].phase = PhRbdFailing;
          requests[tag].fault_cycle = cycle;
          requests[tag].expect_rebuild_failed = 1'b1;
          end_rebuild(int'(item.slot), 1 + pick(3));
        end else begin
          peer_expect[tag].push_back(item);
          rebuild_slots[item.slot].outstanding++;
          if (rebuild_slots[item.slot].outstanding > most_peers_outstanding)
            most_peers_outstanding = rebuild_slots[item.slot].outstanding;
        end
      end else begin
        fail($sformatf("peer request of tag %0d taken for a request not in its rebuild", tag));
      end
      peer.req_valid <= 1'b0;
    end

    if (peer.outcome_valid) begin
      int found;
      found = -1;
      peer_outcomes_seen++;
      foreach (outcomes_owed[i]) begin
        owed_t owed;
        owed = outcomes_owed[i];
        if (found < 0 && owed.due == cycle && owed.tag == peer.outcome_tag &&
            owed.gen == peer.outcome_gen && owed.slot == peer.outcome_slot &&
            owed.member == peer.outcome_member && owed.erased == peer.outcome_erased)
          found = i;
      end
      if (found < 0)
        fail($sformatf(
             "peer outcome tag %0d gen %0d slot %0d member %0d erased %0d not owed",
             peer.outcome_tag,
             peer.outcome_gen,
             peer.outcome_slot,
             peer.outcome_member,
             peer.outcome_erased
             ));
      else outcomes_owed.delete(found);
      peer_outcome_taken();
    end
    foreach (outcomes_owed[i]) begin
      if (outcomes_owed[i].due < cycle) begin
        fail($sformatf(
             "peer outcome of tag %0d member %0d missing",
             outcomes_owed[i].tag,
             outcomes_owed[i].member
             ));
        outcomes_owed.delete(i);
        break;
      end
    end

    for (int s = 0; s < RebuildSlots; s++) begin
      if (rebuild_slots[s].held && rebuild_slots[s].ended && cycle >= rebuild_slots[s].free_due)
        rebuild_slots[s].held = 1'b0;
    end
  endtask

  // A request that names a live request outside its rebuild, or the other slot, must be taken
  // and dropped. Requests waiting for a slot are left alone, since a request never comes in the
  // cycle of its own grant.
  task automatic offer_stray();
    int tag;
    peer_item_t item;
    tag = pick(Tags);
    if (!live(tag, requests[tag].gen) || requests[tag].phase == PhRbdReserve) return;
    if (peer.req_valid && !peer.req_ready) return;
    item = '0;
    item.fail = chance(30);
    item.slot = requests[tag].phase == PhRebuild ? rebuild_slot_t'(1 - requests[tag].slot) :
        rebuild_slot_t'(pick(RebuildSlots));
    item.member = member_t'(pick(MembersMax));
    item.die = DieWidth'(next_random());
    item.page_addr = PageAddrWidth'(next_random());
    item.attempt = RetryEntryWidth'(pick(RetryEntriesMax + 1));
    peer.req_valid <= 1'b1;
    peer.req_fail <= item.fail;
    peer.req_tag <= tag_t'(tag);
    peer.req_gen <= requests[tag].gen;
    peer.req_slot <= item.slot;
    peer.req_member <= item.member;
    peer.req_die <= item.die;
    peer.req_page_addr <= item.page_addr;
    peer.req_attempt <= item.attempt;
    peer_offer_stray = 1'b1;
  endtask

  // The rebuild unit offers one request at a time, the slots in turn, a read only while fewer
  // than eight of its slot are outstanding. A request whose owner has ended stays on offer now
  // and then, and the sequencer must take and drop it.
  task automatic drive_peer();
    int free_slot;
    peer.lookup_die <= rebuild_slots[peer.lookup_slot].member_die[peer.lookup_member];
    peer.lookup_page_addr <= rebuild_slots[peer.lookup_slot].member_page[peer.lookup_member];

    if (peer.req_valid && !peer.req_ready && peer_offer_stray) begin
      // withdrawn before its request can take a slot
      if (requests[peer.req_tag].phase == PhRbdReserve) peer.req_valid <= 1'b0;
    end else if (peer.req_valid && !peer.req_ready) begin
      if (!peer_offer_stale && rebuild_slots[peer_offer_slot].ended) begin
        if (chance(50)) peer_offer_stale = 1'b1;
        else peer.req_valid <= 1'b0;
      end
    end else if (cfg_model.rebuild_enable && chance(StrayPct)) begin
      offer_stray();
    end else if (chance(peer_req_pct)) begin
      for (int offset = 0; offset < RebuildSlots; offset++) begin
        int s;
        s = (peer_pointer + offset) % RebuildSlots;
        if (rebuild_slots[s].held && !rebuild_slots[s].ended && rebuild_slots[s].queue.size() > 0 &&
            (rebuild_slots[s].queue[0].fail ||
             rebuild_slots[s].outstanding < PeerOutstandingCap)) begin
          peer_item_t item;
          item = rebuild_slots[s].queue.pop_front();
          peer.req_valid <= 1'b1;
          peer.req_fail <= item.fail;
          peer.req_tag <= rebuild_slots[s].tag;
          peer.req_gen <= rebuild_slots[s].gen;
          peer.req_slot <= item.slot;
          peer.req_member <= item.member;
          peer.req_die <= item.die;
          peer.req_page_addr <= item.page_addr;
          peer.req_attempt <= item.attempt;
          peer_offer_slot = s;
          peer_offer_stale = 1'b0;
          peer_offer_stray = 1'b0;
          peer_pointer = s + 1;
          break;
        end
      end
    end

    free_slot = -1;
    for (int s = RebuildSlots - 1; s >= 0; s--) if (!rebuild_slots[s].held) free_slot = s;
    rbd_ready_roll <= free_slot >= 0 && chance(rbd_ready_pct);
    rbd_reserve.grant <= rebuild_slot_t'(free_slot < 0 ? 0 : free_slot);
  endtask

  task automatic observe_reservations();
    observe_rebuild_reserve();
    if (soft_reserve.valid && !soft_reserve.ready) soft_refused[soft_reserve.tag] = 1'b1;
    if (sweep.reserve_valid && !sweep.reserve_ready) sweep_refused[sweep.reserve_tag] = 1'b1;

    if (soft_reserve.valid && soft_reserve.ready) begin
      int b;
      int tag;
      if (debug)
        $display(
            "cycle %0d: soft grant %0d to tag %0d gen %0d",
            cycle,
            soft_reserve.grant,
            soft_reserve.tag,
            soft_reserve.gen
        );
      b   = int'(soft_reserve.grant);
      tag = int'(soft_reserve.tag);
      if (soft_units[b].held) fail($sformatf("soft buffer %0d granted while held", b));
      if (live(
              tag, soft_reserve.gen
          ) && requests[tag].phase == PhReserve && requests[tag].tier >= 3) begin
        if (int'(soft_reserve.tier) != requests[tag].tier)
          fail($sformatf(
               "soft reservation of tag %0d names tier %0d in tier %0d",
               tag,
               soft_reserve.tier,
               requests[tag].tier
               ));
        requests[tag].unit = b;
        requests[tag].phase = PhGather;
        requests[tag].issued = 0;
        requests[tag].answered = 0;
        if (soft_refused[tag]) case_hits[CaseSoftRefused]++;
      end else if (requests[tag].killed && requests[tag].gen == soft_reserve.gen &&
                   requests[tag].kill_cycle == cycle) begin
        case_hits[CaseDeadGrant]++;
      end else begin
        fail($sformatf(
             "soft buffer reserved for tag %0d out of turn (phase %0d tier %0d killed %0d)",
             tag,
             requests[tag].phase,
             requests[tag].tier,
             requests[tag].killed
             ));
      end
      soft_refused[tag] = 1'b0;
      soft_units[b].held = 1'b1;
      soft_units[b].tag = soft_reserve.tag;
      soft_units[b].gen = soft_reserve.gen;
      soft_units[b].free_due = -1;
    end

    if (sweep.reserve_valid && sweep.reserve_ready) begin
      int s;
      int tag;
      s   = int'(sweep.reserve_grant);
      tag = int'(sweep.reserve_tag);
      if (slots[s].held) fail($sformatf("sweep slot %0d granted while held", s));
      if (live(
              tag, sweep.reserve_gen
          ) && requests[tag].phase == PhReserve && requests[tag].tier == 2) begin
        if (sweep.reserve_page_type != requests[tag].req.page_type ||
            sweep.reserve_centre != requests[tag].centre)
          fail($sformatf(
               "tag %0d sweep reserve type %0d centre %h, expected %0d %h",
               tag,
               sweep.reserve_page_type,
               sweep.reserve_centre,
               requests[tag].req.page_type,
               requests[tag].centre
               ));
        requests[tag].unit = s;
        requests[tag].phase = PhGather;
        requests[tag].issued = 0;
        requests[tag].answered = 0;
        requests[tag].result_taken = 1'b0;
        if (sweep_refused[tag]) case_hits[CaseSweepRefused]++;
      end else if (requests[tag].killed && requests[tag].gen == sweep.reserve_gen &&
                   requests[tag].kill_cycle == cycle) begin
        case_hits[CaseDeadGrant]++;
      end else begin
        fail($sformatf(
             "sweep slot reserved for tag %0d out of turn (phase %0d tier %0d killed %0d)",
             tag,
             requests[tag].phase,
             requests[tag].tier,
             requests[tag].killed
             ));
      end
      sweep_refused[tag] = 1'b0;
      slots[s].held = 1'b1;
      slots[s].tag = sweep.reserve_tag;
      slots[s].gen = sweep.reserve_gen;
      slots[s].count = 0;
      slots[s].total = level_count(int'(sweep.reserve_page_type)) * sweep_count();
      slots[s].result_due = -1;
    end
  endtask

  task automatic observe_read_done();
    int tag;
    int id;
    if (!(read_done.valid && read_done.ready)) return;
    tag = int'(read_done.tag);
    id = int'(read_done.read_id);
    requests[tag].last_event_cycle = cycle;
    if (read_done.kind == ReadKindHard) begin
      int b;
      b = int'(read_done.hard_buf);
      if (read_done.result == ReadClean || read_done.result == ReadErrors) begin
        buffers[b].state = BufAtSeq;
        buffers[b].handover_cycle = cycle;
        buffers[b].peer = 1'b0;
      end
      if (live(tag, read_done.gen) && requests[tag].phase == PhReadIssued) begin
        case (read_done.result)
          ReadClean: begin
            requests[tag].phase = PhWaitJob;
            requests[tag].expect_op = JobBypass;
            requests[tag].expect_buf = b;
          end
          ReadErrors: begin
            requests[tag].phase = PhWaitJob;
            requests[tag].expect_op = JobHard;
            requests[tag].expect_buf = b;
          end
          ReadErased: begin
            requests[tag].phase = PhOutcomeWait;
            requests[tag].expect_status = StatusErased;
            requests[tag].expect_tier = tier_e'(requests[tag].tier);
            requests[tag].decided_cycle = cycle;
          end
          default: next_rung(tag);
        endcase
      end else if (ids[id].peer && live(
              tag, read_done.gen
          ) && requests[tag].phase == PhRebuild && !ids[id].discard) begin
        peer_read_done(tag, id, b);
      end
    end else if (live(
            tag, read_done.gen
        ) && requests[tag].phase == PhGather && !ids[id].discard &&
            ids[id].tier == requests[tag].tier) begin
      if (read_done.result == ReadMerged || read_done.result == ReadSwept) begin
        requests[tag].answered++;
        if (requests[tag].answered == requests[tag].tier_total) begin
          if (requests[tag].tier >= 3) begin
            requests[tag].phase = PhWaitJob;
            requests[tag].expect_op = JobSoft;
          end else if (requests[tag].result_taken) begin
            requests[tag].phase = PhWaitRead;
          end else begin
            requests[tag].phase = PhValley;
          end
        end
      end else begin
        requests[tag].phase = PhFailing;
        requests[tag].fault_cycle = cycle;
        if (requests[tag].tier == 2) case_hits[CaseSweepFault]++;
        else case_hits[CaseSoftFault]++;
      end
    end
    ids[id].state = IdFree;
    read_done.valid <= 1'b0;
  endtask

  task automatic observe_job();
    int tag;
    if (job.valid && job_first_offer < 0) job_first_offer = cycle;
    if (!(job.valid && job.ready)) return;
    tag = int'(job.job.tag);
    job_count[job.job.op]++;
    if (job.job.op == JobSoft) begin
      int b;
      int depth_tier;
      b = int'(job.job.soft_buf);
      depth_tier = requests[tag].tier;
      if (live(tag, job.job.gen)) begin
        if (requests[tag].phase != PhWaitJob || requests[tag].expect_op != JobSoft ||
            requests[tag].unit != b)
          fail($sformatf("tag %0d soft job on buffer %0d not expected", tag, b));
        requests[tag].phase = PhDecoding;
      end else if (requests[tag].killed && requests[tag].gen == job.job.gen) begin
        // the scheduler drops a job taken in its kill cycle, and none may follow
        if (cycle > requests[tag].kill_cycle)
          fail($sformatf(
               "tag %0d soft job sent %0d cycles after its kill",
               tag,
               cycle - requests[tag].kill_cycle
               ));
      end else begin
        fail($sformatf("tag %0d soft job for a finished request", tag));
      end
      if (job.job.depth != (depth_tier == 3 ? DepthSoft2 : DepthSoft3) ||
          int'(job.job.iter_limit) != clamp_iter(
              depth_tier == 3 ? int'(cfg_model.iter_soft2) : int'(cfg_model.iter_soft3)
          ) || job.job.page_type != requests[tag].req.page_type ||
              job.job.wl_group != requests[tag].req.wl_group || job.job.seed != {
              1'b1, requests[tag].req.page_addr, requests[tag].req.die, requests[tag].req.cw_index})
        fail($sformatf("soft job fields of tag %0d", tag));
      // the scheduler releases the buffer after its load
      if (soft_units[b].held && soft_units[b].tag == job.job.tag && soft_units[b].gen == job.job.gen)
        soft_units[b].free_due = cycle + 2 + pick(20);
      begin
        result_t result;
        result.tag = job.job.tag;
        result.gen = job.job.gen;
        result.soft_job = 1'b1;
        result.peer = '0;
        result.pass = chance(soft_pass_pct);
        result.due = cycle + 10 + pick(60);
        decode_pending.push_back(result);
      end
    end else begin
      int b;
      b = int'(job.job.hard_buf);
      if (buffers[b].state != BufAtSeq || buffers[b].tag != job.job.tag ||
          buffers[b].gen != job.job.gen)
        fail($sformatf("job for buffer %0d that the sequencer does not hold", b));
      if (job.job.op == JobRelease) begin
        if (live(
                tag, job.job.gen
            ) && ((requests[tag].phase == PhWaitJob && requests[tag].expect_buf == b) ||
                  buffers[b].peer))
          fail($sformatf("tag %0d released a buffer it should decode", tag));
        buffers[b].state = BufAtSched;
        buffers[b].free_due = cycle + 1 + pick(4);
      end else if (job.job.peer.valid || buffers[b].peer) begin
        peer_job(tag, b);
      end else begin
        if (live(tag, job.job.gen)) begin
          if (requests[tag].phase != PhWaitJob || requests[tag].expect_op != job.job.op ||
              requests[tag].expect_buf != b)
            fail($sformatf("tag %0d job op %0d not expected", tag, job.job.op));
          requests[tag].phase = job.job.op == JobHard ? PhDecoding : PhCrcWait;
        end else if (requests[tag].killed && requests[tag].gen == job.job.gen) begin
          // allowed only for a job already on offer when the kill came
          if (buffers[b].handover_cycle >= requests[tag].kill_cycle ||
              job_first_offer > requests[tag].kill_cycle || cycle > requests[tag].kill_cycle)
            fail($sformatf("tag %0d job op %0d sent after its kill", tag, job.job.op));
        end else begin
          fail($sformatf("tag %0d job for a finished request", tag));
        end
        if (job.job.seed != {1'b1, requests[tag].req.page_addr, requests[tag].req.die,
                             requests[tag].req.cw_index})
          fail("job seed");
        if (job.job.page_type != requests[tag].req.page_type ||
            job.job.wl_group != requests[tag].req.wl_group || job.job.depth != DepthHard ||
            int'(job.job.iter_limit) != clamp_iter(
                int'(cfg_model.iter_hard)
            ) || job.job.peer != '0)
          fail($sformatf("job fields of tag %0d", tag));
        buffers[b].state = BufAtSched;
        buffers[b].free_due = cycle + 5 + pick(30);
        begin
          result_t result;
          result.tag = job.job.tag;
          result.gen = job.job.gen;
          result.soft_job = 1'b0;
          result.peer = '0;
          if (job.job.op == JobHard) begin
            result.pass = chance(hard_pass_pct - fail_bias / 2);
            result.due  = cycle + 3 + pick(40);
            decode_pending.push_back(result);
          end else begin
            result.pass = chance(70 - fail_bias / 2);
            result.due  = cycle + 8 + pick(40);
            crc_pending.push_back(result);
          end
        end
      end
    end
    job_first_offer = -1;
  endtask

  task automatic request_ok(input int tag);
    int page_type;
    requests[tag].phase = PhDone;
    ok_total++;
    ok_by_tier[requests[tag].tier]++;
    case_hits[CaseOkHard+requests[tag].tier]++;
    if (EnableTracker && requests[tag].tier > 0 && requests[tag].tier < 5) begin
      history_write_t expected;
      page_type = int'(requests[tag].req.page_type);
      expected.die = requests[tag].req.die;
      expected.page_type = requests[tag].req.page_type;
      case (requests[tag].tier)
        1: expected.offsets = table_model[8*page_type+requests[tag].entry];
        2: expected.offsets = requests[tag].valley;
        default:
        expected.offsets = requests[tag].valley_valid ? requests[tag].valley : requests[tag].centre;
      endcase
      requests[tag].verdict_cycle = cycle;
      history_owed[tag] = expected;
      requests[tag].history_owed = 1'b1;
      if (requests[tag].committed) owe_history(tag);
    end
  endtask

  // the owed write once both the verdict and the grant notice are in
  task automatic owe_history(input int tag);
    history_write_t expected;
    expected = history_owed[tag];
    expected.earliest = requests[tag].verdict_cycle + VerdictToHistory;
    if (requests[tag].notice_cycle + NoticeToHistory > expected.earliest)
      expected.earliest = requests[tag].notice_cycle + NoticeToHistory;
    expected.latest = expected.earliest + 1;
    history_expected.push_back(expected);
    requests[tag].history_owed = 1'b0;
  endtask

  task automatic observe_results();
    if (decode_result.valid && decode_result.ready) begin
      int tag;
      tag = int'(decode_result.tag);
      requests[tag].last_event_cycle = cycle;
      if (decode_result.peer.valid) begin
        if (peer_current(
                tag, decode_result.gen, decode_result.peer
            ) && !decode_result.success) begin
          owe_outcome(tag, decode_result.peer, 1'b0);
          case_hits[CasePeerDecodeFail]++;
        end
      end else if (live(tag, decode_result.gen) && requests[tag].phase == PhDecoding) begin
        if (decode_result.success) begin
          requests[tag].phase = PhCrcWait;
        end else begin
          next_rung(tag);
        end
      end
      decode_result.valid <= 1'b0;
    end

    if (crc_result.valid && !dut.u_arbiter.crc_room) begin
      crc_held_full++;
      case_hits[CaseOwedFull]++;
    end
    if (crc_result.valid && crc_result.ready) begin
      int tag;
      tag = int'(crc_result.tag);
      requests[tag].last_event_cycle = cycle;
      if (crc_result.peer.valid) begin
        if (peer_current(tag, crc_result.gen, crc_result.peer)) begin
          if (crc_result.pass) begin
            peer_member_done(int'(crc_result.peer.slot), crc_result.peer.member);
          end else begin
            owe_outcome(tag, crc_result.peer, 1'b0);
            case_hits[CasePeerCrcFail]++;
          end
        end
      end else if (live(
              tag, crc_result.gen
          ) && (requests[tag].phase == PhCrcWait || requests[tag].phase == PhDecoding)) begin
        if (requests[tag].phase == PhDecoding) crc_first++;
        if (crc_result.pass) request_ok(tag);
        else next_rung(tag);
      end else if (live(tag, crc_result.gen) && requests[tag].phase == PhRebuild) begin
        // the verdict of the rebuilt word
        if (crc_result.pass) begin
          request_ok(tag);
        end else begin
          case_hits[CaseRebuiltCrcFail]++;
          requests[tag].expect_rebuild_failed = 1'b1;
          requests[tag].phase = PhOutcomeWait;
          requests[tag].expect_status = StatusUncorrectable;
          requests[tag].expect_tier = TierFail;
          requests[tag].decided_cycle = cycle;
        end
      end
      crc_result.valid <= 1'b0;
    end

    if (sweep.result_valid && sweep.result_ready) begin
      int s;
      int tag;
      s = int'(sweep.result_slot);
      tag = int'(sweep.result_tag);
      requests[tag].last_event_cycle = cycle;
      if (live(tag, sweep.result_gen)) begin
        if (requests[tag].tier != 2 || requests[tag].unit != s ||
            !(requests[tag].phase == PhGather || requests[tag].phase == PhValley)) begin
          fail($sformatf("tag %0d sweep result in phase %0d", tag, requests[tag].phase));
        end else begin
          requests[tag].valley = sweep.result_offsets;
          requests[tag].valley_valid = 1'b1;
          requests[tag].result_taken = 1'b1;
          if (requests[tag].phase == PhGather) case_hits[CaseResultFirst]++;
          else requests[tag].phase = PhWaitRead;
        end
      end
      if (slots[s].held && slots[s].tag == sweep.result_tag && slots[s].gen == sweep.result_gen)
        slots[s].held = 1'b0;
      sweep.result_valid <= 1'b0;
    end

    if (outcome.valid && outcome.ready) begin
      int tag;
      tag = int'(outcome.tag);
      outcome_count[outcome.status]++;
      if (outcome.rebuild_failed) rebuild_fails_seen++;
      if (live(tag, outcome.gen)) begin
        if (requests[tag].phase != PhOutcomeWait || requests[tag].expect_status != outcome.status ||
            requests[tag].expect_tier != outcome.tier ||
            requests[tag].expect_rebuild_failed != outcome.rebuild_failed)
          fail($sformatf(
               "tag %0d outcome status %0d tier %0d rebuild failed %0d not expected (phase %0d)",
               tag,
               outcome.status,
               outcome.tier,
               outcome.rebuild_failed,
               requests[tag].phase
               ));
        requests[tag].phase = PhDone;
      end else if (requests[tag].killed && requests[tag].gen == outcome.gen) begin
        if (requests[tag].phase != PhOutcomeWait ||
            requests[tag].decided_cycle >= requests[tag].kill_cycle ||
            requests[tag].expect_rebuild_failed != outcome.rebuild_failed)
          fail($sformatf(
               "tag %0d outcome after its kill (phase %0d, decided %0d, killed %0d, rebuild failed %0d)",
               tag,
               requests[tag].phase,
               requests[tag].decided_cycle,
               requests[tag].kill_cycle,
               outcome.rebuild_failed
               ));
        requests[tag].phase = PhDone;
      end else if (late_outcome[tag] && late_outcome_gen[tag] == outcome.gen) begin
        if (late_outcome_failed[tag] != outcome.rebuild_failed)
          fail($sformatf("tag %0d late outcome, rebuild failed %0d", tag, outcome.rebuild_failed));
        late_outcome[tag] = 1'b0;
      end else begin
        fail($sformatf("tag %0d outcome for no request", tag));
      end
    end
  endtask

  function automatic bit record_read_offered();
    return read_alloc.valid && read_alloc.kind == ReadKindHard &&
        (read_alloc.tier == TierHard || read_alloc.tier == TierRetry);
  endfunction

  function automatic bit record_claimed_now();
    return record_read_offered() && read_alloc.ready;
  endfunction

  // held start or sweep result, until taken
  task automatic track_hold(inout int held_free, input bit valid, input bit ready,
                            input bit claimed, input string name, input int tag);
    if (held_free < 0) return;
    if (valid && ready) begin
      if (held_free > held_longest) held_longest = held_free;
      held_free = -1;
    end else if (!valid) begin
      fail($sformatf("held %s withdrawn", name));
      held_free = -1;
    end else if (!claimed && ++held_free > HeldFreeLimit) begin
      fail($sformatf(
           "%s of tag %0d still held %0d cycles after the read's grant", name, tag, HeldFreeLimit));
      held_free = -1;
    end
  endtask

  // A start or sweep result must wait in the grant cycle of a tier 0 or tier 1 read, and go
  // through after it. Cycles of a later read grant do not count against it.
  task automatic observe_meet();
    bit claimed;
    claimed = record_claimed_now();
    if (claimed && start.valid && start.ready)
      fail($sformatf(
           "start of tag %0d taken while a tier %0d read of tag %0d was on offer",
           start.req.tag,
           read_alloc.tier,
           read_alloc.tag
           ));
    if (claimed && sweep.result_valid && sweep.result_ready)
      fail($sformatf(
           "sweep result of tag %0d taken while a tier %0d read of tag %0d was on offer",
           sweep.result_tag,
           read_alloc.tier,
           read_alloc.tag
           ));

    track_hold(start_held_free, start.valid, start.ready, claimed, "start", int'(start.req.tag));
    track_hold(sweep_held_free, sweep.result_valid, sweep.result_ready, claimed, "sweep result",
               int'(sweep.result_tag));

    // the grant of the read meets the events offered in its cycle
    if (claimed) begin
      if (start.valid && !start.ready && start_held_free < 0) begin
        start_held_free = 0;
        case_hits[CaseMeetStart]++;
        if (read_alloc.tier == TierRetry) case_hits[CaseMeetRetry]++;
      end
      if (sweep.result_valid && !sweep.result_ready && sweep_held_free < 0) begin
        sweep_held_free = 0;
        case_hits[CaseMeetSweepResult]++;
        if (read_alloc.tier == TierRetry) case_hits[CaseMeetRetry]++;
      end
    end
  endtask

  // wait of the event taken this cycle, or -1
  function automatic int track_wait(inout wait_track_t track, input bit valid, input bit ready,
                                    input bit counting, input case_e held_case);
    int waited;
    if (counting) begin
      track.cycles++;
      if (record_claimed_now()) track.claims++;
    end
    if (!valid) begin
      track.offered_at = -1;
      return -1;
    end
    if (track.offered_at < 0) track.offered_at = cycle;
    if (!ready) return -1;

    waited = int'(cycle - track.offered_at);
    track.offered_at = -1;
    if (counting) begin
      track.taken++;
      if (waited >= StartHoldLimit) begin
        track.held++;
        case_hits[held_case]++;
      end
      if (waited > track.wait_longest) track.wait_longest = waited;
    end
    return waited;
  endfunction

  // Every start is granted within the start wait bound while the job and outcome queues have
  // room. The flood phases take every job and outcome at once, so they always have room there.
  task automatic observe_start_wait();
    start_taken_wait = track_wait(start_track, start.valid, start.ready, flood_on, CaseStartHeld);
    if (start_taken_wait > start_wait_longest) start_wait_longest = start_taken_wait;
    if (start.valid && !start.ready && (flood_on || result_flood_on) &&
        cycle - start_track.offered_at >= StartWaitBound)
      fail($sformatf(
           "start of tag %0d offered in cycle %0d not granted within %0d cycles",
           start.req.tag,
           start_track.offered_at,
           StartWaitBound
           ));
  endtask

  // The same for sweep results, which may also lose a cycle to a held start and up to three
  // behind an event of their own tag in stage 1. A held result must also be taken in the first
  // cycle without a tier 0 or tier 1 read grant, a held start or an event of its tag in stage 1.
  // The bound alone cannot tell a grant by the hold from a few more cycles in the round robin.
  task automatic observe_result_wait();
    void'(track_wait(
        result_track, sweep.result_valid, sweep.result_ready, result_flood_on, CaseSweepResultHeld
    ));
    if (sweep.result_valid && !sweep.result_ready && result_flood_on) begin
      if (cycle - result_track.offered_at >= SweepResultWaitBound) begin
        fail($sformatf(
             "sweep result of tag %0d offered in cycle %0d not granted within %0d cycles",
             sweep.result_tag,
             result_track.offered_at,
             SweepResultWaitBound
             ));
      end else if (cycle - result_track.offered_at >= StartHoldLimit && !record_claimed_now() &&
                   start_taken_wait < StartHoldLimit &&
                   !(stage1_seen && stage1_seen_tag == sweep.result_tag)) begin
        fail($sformatf(
             "held sweep result of tag %0d offered in cycle %0d passed over in a free cycle",
             sweep.result_tag,
             result_track.offered_at
             ));
      end
    end

    // the event taken now is in stage 1 next cycle
    stage1_seen = 1'b1;
    if (start.valid && start.ready) stage1_seen_tag = start.req.tag;
    else if (read_done.valid && read_done.ready) stage1_seen_tag = read_done.tag;
    else if (decode_result.valid && decode_result.ready) stage1_seen_tag = decode_result.tag;
    else if (crc_result.valid && crc_result.ready) stage1_seen_tag = crc_result.tag;
    else if (sweep.result_valid && sweep.result_ready) stage1_seen_tag = sweep.result_tag;
    else if (peer.req_valid && peer.req_ready) stage1_seen_tag = peer.req_tag;
    else stage1_seen = 1'b0;
  endtask

  // In the meeting phase a tier 0 or tier 1 read is held on offer for a few cycles, and then
  // granted in the cycle that a new start and any due sweep result are first offered. Starts
  // and results wait for such a cycle unless no read has been on offer for a while, results
  // longer, because new starts bring the reads.
  task automatic plan_meet();
    bit candidate;
    bit free_id;
    meet_now = 1'b0;
    if (!meet_on) return;
    free_id = 1'b0;
    for (int id = 0; id < ReadIds; id++) if (ids[id].state == IdFree) free_id = 1'b1;
    candidate = record_read_offered() && !read_alloc.ready &&
        !(kill.valid && kill.tag == read_alloc.tag && kill.gen == read_alloc.gen);
    if (!candidate) begin
      meet_wait = 0;
      meet_idle++;
    end else begin
      meet_idle = 0;
      if (meet_wait == 0) begin
        meet_wait = 1 + pick(3);
      end else begin
        meet_wait--;
        meet_now = meet_wait == 0 && free_id;
      end
    end
  endtask

  function automatic bit meet_gate(input int idle_limit);
    return !meet_on || meet_now || meet_idle > idle_limit;
  endfunction

  task automatic environment_step();
    if (cycle == release_cycle && start_at_release) begin
      if (!(start.valid && start.ready)) fail("start not taken in the first cycle after reset");
      first_cycle_checked = 1'b1;
    end

    observe_meet();
    observe_start_wait();
    observe_result_wait();

    // a kill applies before the transfers of its own cycle
    observe_kill();
    observe_history();
    observe_peer_channel();

    // discard of a read granted in its kill cycle
    if (read_alloc.discard_valid) begin
      int id;
      id = int'(read_alloc.discard_id);
      if (!ids[id].expect_discard) fail($sformatf("unexpected discard of read ID %0d", id));
      ids[id].expect_discard = 1'b0;
      ids[id].discard = 1'b1;
      discards_total++;
    end
    for (int id = 0; id < ReadIds; id++) begin
      if (ids[id].expect_discard && cycle > ids[id].alloc_cycle + 1) begin
        fail($sformatf("read ID %0d granted in its kill cycle was not discarded", id));
        ids[id].expect_discard = 1'b0;
      end
    end

    if (start.valid && start.ready) begin
      int tag;
      tag = int'(start.req.tag);
      // The context manager takes every outcome at once and matches its generation, so a
      // tag can start again while the outcome of its killed request still waits here.
      if (requests[tag].started && requests[tag].killed && requests[tag].phase == PhOutcomeWait &&
          requests[tag].decided_cycle < requests[tag].kill_cycle) begin
        late_outcome[tag] = 1'b1;
        late_outcome_gen[tag] = requests[tag].gen;
        late_outcome_failed[tag] = requests[tag].expect_rebuild_failed;
      end
      requests[tag].started = 1'b1;
      requests[tag].killed = 1'b0;
      requests[tag].gen = start.req.gen;
      requests[tag].req = start.req;
      requests[tag].reads = 0;
      requests[tag].budget_total = 1 + int'(start.req.retry_budget);
      requests[tag].tier = 0;
      requests[tag].entry = 0;
      requests[tag].centre = '0;
      requests[tag].valley = '0;
      requests[tag].valley_valid = 1'b0;
      requests[tag].result_taken = 1'b0;
      requests[tag].issued = 0;
      requests[tag].answered = 0;
      requests[tag].release_due = -1;
      requests[tag].phase = PhWaitRead;
      requests[tag].expect_rebuild_failed = 1'b0;
      requests[tag].last_event_cycle = cycle;
      requests[tag].commit_wait = 1'b0;
      requests[tag].committed = 1'b0;
      requests[tag].commit_due = -1;
      requests[tag].history_owed = 1'b0;
      starts_total++;
    end

    observe_alloc();
    observe_releases();
    observe_discard_request();
    observe_reservations();

    if (fcmd_valid && fcmd_ready) begin
      int id;
      id = int'(fcmd.read_id);
      if (ids[id].state != IdAllocated)
        fail($sformatf("flash command for read ID %0d not allocated", id));
      else if (ids[id].checked && fcmd != ids[id].expected)
        fail($sformatf(
             "flash command for read ID %0d: got %h expected %h", id, fcmd, ids[id].expected));
      ids[id].state = IdSent;
      ids[id].due   = cycle + flash_latency / 3 + pick(flash_latency);
    end

    observe_read_done();
    observe_job();
    observe_results();

    // buffers return to their pools
    for (int b = 0; b < Buffers; b++) begin
      if (buffers[b].state == BufAtSched && cycle >= buffers[b].free_due)
        buffers[b].state = BufFree;
    end
    for (int b = 0; b < SoftBuffers; b++) begin
      if (soft_units[b].held && soft_units[b].free_due >= 0 && cycle >= soft_units[b].free_due)
        soft_units[b].held = 1'b0;
    end

    drive_next();
  endtask

  task automatic drive_next();
    bit   offer_kill;
    tag_t offer_tag;
    gen_t offer_gen;
    offered_now = '0;
    plan_meet();
    offer_kill = 1'b0;
    offer_tag  = '0;
    offer_gen  = '0;

    // flash side: bursts come back as read done events
    if (!read_done.valid || (read_done.valid && read_done.ready)) begin
      int chosen;
      chosen = -1;
      // The lowest read ID first, and while rebuilds run the burst due first, because their
      // peer reads queue up enough bursts to starve the highest IDs.
      for (int id = 0; id < ReadIds; id++) begin
        if (ids[id].state == IdSent && cycle >= ids[id].due &&
            (chosen < 0 || (cfg_model.rebuild_enable && ids[id].due < ids[chosen].due)))
          chosen = id;
      end
      if (chosen >= 0) begin
        int tag;
        read_result_e result;
        int roll;
        int free_buffer;
        bit send;
        tag  = int'(ids[chosen].tag);
        roll = pick(100);
        send = 1'b1;
        if (ids[chosen].kind == ReadKindHard && (flood_on || result_flood_on)) begin
          result = roll < 50 ? ReadFault : ReadBadLength;
        end else if (ids[chosen].peer) begin
          if (roll < 35) result = ReadClean;
          else if (roll < 80) result = ReadErrors;
          else if (roll < 80 + peer_erased_pct) result = ReadErased;
          else if (roll < 90 + peer_erased_pct / 2) result = ReadFault;
          else result = ReadBadLength;
        end else if (ids[chosen].kind == ReadKindHard) begin
          if (roll < 15 - fail_bias / 8) result = ReadClean;
          else if (roll < 60) result = ReadErrors;
          else if (roll < 64) result = ReadErased;
          else if (roll < 82) result = ReadFault;
          else result = ReadBadLength;
        end else begin
          if (roll < multi_fault_pct / 2) result = ReadFault;
          else if (roll < multi_fault_pct) result = ReadBadLength;
          else result = ids[chosen].kind == ReadKindSoft ? ReadMerged : ReadSwept;
        end
        free_buffer = -1;
        for (int b = 0; b < Buffers; b++)
        if (free_buffer < 0 && buffers[b].state == BufFree) free_buffer = b;
        if (ids[chosen].discard) begin
          // a burst discarded after its first beat still ends at the sequencer
          if (ids[chosen].kind != ReadKindHard && chance(30)) begin
            result = ids[chosen].kind == ReadKindSoft ? ReadMerged : ReadSwept;
            if (ids[chosen].kind == ReadKindSoft) case_hits[CaseStaleMerge]++;
          end else begin
            send = 1'b0;
            ids[chosen].state = IdFree;
          end
        end else if ((result == ReadClean || result == ReadErrors) && free_buffer < 0) begin
          send = 1'b0;
          ids[chosen].due = cycle + 4;
        end
        if (send) begin
          offered_now[tag]  = 1'b1;
          ids[chosen].state = IdAllocated;
          read_done.valid <= 1'b1;
          read_done.tag <= ids[chosen].tag;
          read_done.gen <= ids[chosen].gen;
          read_done.read_id <= read_id_t'(chosen);
          read_done.kind <= ids[chosen].kind;
          read_done.aux <= ids[chosen].aux;
          read_done.result <= result;
          read_done.zero_count <= CountWidth'(next_random());
          read_done.syndrome_weight <= CountWidth'(next_random());
          if (result == ReadClean || result == ReadErrors) begin
            read_done.hard_buf <= hard_buf_t'(free_buffer);
            buffers[free_buffer].state = BufAtSyn;
            buffers[free_buffer].tag   = ids[chosen].tag;
            buffers[free_buffer].gen   = ids[chosen].gen;
          end else begin
            read_done.hard_buf <= hard_buf_t'(pick(Buffers));
          end
          // the tracker counts the figures of a good sweep burst of its owner
          if (result == ReadSwept && !ids[chosen].discard) begin
            int s;
            s = int'(ids[chosen].aux.unit);
            if (slots[s].held && slots[s].tag == ids[chosen].tag &&
                slots[s].gen == ids[chosen].gen) begin
              slots[s].count++;
              if (slots[s].count == slots[s].total) slots[s].result_due = cycle + pick(8);
            end
          end
          // now and then a kill lands in the cycle the event is first offered
          if (traffic_on && kills_on && chance(3) && live(tag, ids[chosen].gen) &&
              !requests[tag].committed) begin
            offer_kill = 1'b1;
            offer_tag  = ids[chosen].tag;
            offer_gen  = ids[chosen].gen;
          end
        end
      end
    end

    drive_results();
    drive_commit();
    drive_kill(offer_kill, offer_tag, offer_gen);
    drive_peer();
  endtask

  // grant notices of the context manager, one a cycle, never for a killed request
  task automatic drive_commit();
    committed.valid <= 1'b0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (requests[tag].commit_wait && !requests[tag].killed && requests[tag].commit_due >= 0 &&
          cycle >= requests[tag].commit_due) begin
        committed.valid <= 1'b1;
        committed.tag <= tag_t'(tag);
        committed.gen <= requests[tag].gen;
        requests[tag].commit_wait = 1'b0;
        requests[tag].committed = 1'b1;
        requests[tag].notice_cycle = cycle + 1;
        notices_total++;
        if (requests[tag].phase != PhDone) begin
          notices_first++;
          case_hits[CaseGrantFirst]++;
        end
        if (requests[tag].history_owed) owe_history(tag);
        break;
      end
    end
  endtask

  task automatic drive_results();
    if (!decode_result.valid || decode_result.ready) begin
      decode_result.valid <= 1'b0;
      foreach (decode_pending[i]) begin
        if (cycle >= decode_pending[i].due) begin
          offered_now[decode_pending[i].tag] = 1'b1;
          decode_result.valid <= 1'b1;
          decode_result.tag <= decode_pending[i].tag;
          decode_result.gen <= decode_pending[i].gen;
          decode_result.success <= decode_pending[i].pass;
          decode_result.soft_job <= decode_pending[i].soft_job;
          decode_result.peer <= decode_pending[i].peer;
          decode_result.iterations <= IterWidth'(1 + pick(20));
          // the output unit reports the crc of a success, sometimes before the decode result is taken
          if (decode_pending[i].pass) begin
            result_t result;
            result = decode_pending[i];
            result.pass = chance(70 - fail_bias / 2);
            result.due = cycle + pick(12);
            crc_pending.push_back(result);
          end
          decode_pending.delete(i);
          break;
        end
      end
    end
    if (!crc_result.valid || crc_result.ready) begin
      crc_result.valid <= 1'b0;
      foreach (crc_pending[i]) begin
        if (cycle >= crc_pending[i].due) begin
          offered_now[crc_pending[i].tag] = 1'b1;
          crc_result.valid <= 1'b1;
          crc_result.tag   <= crc_pending[i].tag;
          crc_result.gen   <= crc_pending[i].gen;
          crc_result.pass  <= crc_pending[i].pass;
          crc_result.peer  <= crc_pending[i].peer;
          // the output unit asks for the grant as soon as the word has passed
          if (crc_pending[i].pass && !crc_pending[i].peer.valid &&
              live(int'(crc_pending[i].tag), crc_pending[i].gen) &&
              !requests[crc_pending[i].tag].commit_wait) begin
            requests[crc_pending[i].tag].commit_wait = 1'b1;
            requests[crc_pending[i].tag].commit_due = cycle + 1 + pick(commit_delay);
          end
          crc_pending.delete(i);
          break;
        end
      end
    end
    // valley result once every figure of the slot is in, random offsets on the page levels
    if ((!sweep.result_valid || sweep.result_ready) && meet_gate(MeetResultIdleLimit)) begin
      sweep.result_valid <= 1'b0;
      for (int s = 0; s < Slots; s++) begin
        if (slots[s].held && slots[s].result_due >= 0 && cycle >= slots[s].result_due) begin
          page_offsets_t offsets;
          offsets = '0;
          for (
              int level = 0;
              level < level_count(int'(requests[slots[s].tag].req.page_type));
              level++
          )
          offsets[level] = offset_t'(next_random());
          slots[s].result_due = -1;
          offered_now[slots[s].tag] = 1'b1;
          sweep.result_valid <= 1'b1;
          sweep.result_slot <= sweep_slot_t'(s);
          sweep.result_tag <= slots[s].tag;
          sweep.result_gen <= slots[s].gen;
          sweep.result_offsets <= offsets;
          break;
        end
      end
    end
  endtask

  // the context manager never ends a request once its output is granted
  function automatic bit killable(input int tag);
    return !requests[tag].committed;
  endfunction

  task automatic drive_kill(input bit offer_kill, input tag_t offer_tag, input gen_t offer_gen);
    bit alloc_kill;
    bit killing;
    alloc_kill = 1'b0;
    killing = traffic_on && kills_on;
    kill.valid <= 1'b0;
    if (offer_kill && killable(int'(offer_tag))) begin
      kill.valid <= 1'b1;
      kill.tag   <= offer_tag;
      kill.gen   <= offer_gen;
    end else if (killing && pick(1000) < kill_per_mille) begin
      int tag;
      tag = pick(Tags);
      if (requests[tag].started && !requests[tag].killed &&
          (requests[tag].phase != PhDone || requests[tag].commit_wait) &&
          killable(tag) && !(start.valid && start.req.tag == tag_t'(tag))) begin
        kill.valid <= 1'b1;
        kill.tag   <= tag_t'(tag);
        kill.gen   <= requests[tag].gen;
      end
    end else if (killing && chance(commit_kill_pct)) begin
      // cancel or time out a request whose data passed while its output waits for the grant
      int first;
      first = pick(Tags);
      for (int offset = 0; offset < Tags; offset++) begin
        int tag;
        tag = (first + offset) % Tags;
        if (requests[tag].commit_wait && !requests[tag].killed) begin
          kill.valid <= 1'b1;
          kill.tag   <= tag_t'(tag);
          kill.gen   <= requests[tag].gen;
          break;
        end
      end
    end else if (killing && read_alloc.valid && !read_alloc.ready && killable(
            int'(read_alloc.tag)
        ) && chance(
            10
        )) begin
      // grant the held request in the cycle of its kill
      kill.valid <= 1'b1;
      kill.tag   <= read_alloc.tag;
      kill.gen   <= read_alloc.gen;
      alloc_kill = 1'b1;
    end else if (killing && (soft_reserve.valid || sweep.reserve_valid || rbd_reserve.valid) &&
                 chance(
            4
        )) begin
      // a reservation meets its kill, granted or not
      kill.valid <= 1'b1;
      if (soft_reserve.valid) begin
        kill.tag <= soft_reserve.tag;
        kill.gen <= soft_reserve.gen;
      end else if (sweep.reserve_valid) begin
        kill.tag <= sweep.reserve_tag;
        kill.gen <= sweep.reserve_gen;
      end else begin
        kill.tag <= rbd_reserve.tag;
        kill.gen <= rbd_reserve.gen;
      end
    end else if (killing && job.valid && !job.ready && job.job.op != JobRelease && live(
            int'(job.job.tag), job.job.gen
        ) && killable(
            int'(job.job.tag)
        ) && chance(
            job.job.op == JobSoft ? 60 : 20
        )) begin
      // kill a request whose job is on offer, most often a soft one
      kill.valid <= 1'b1;
      kill.tag   <= job.job.tag;
      kill.gen   <= job.job.gen;
    end else if (killing && peer.req_valid && !peer.req_fail && live(
            int'(peer.req_tag), peer.req_gen
        ) && killable(
            int'(peer.req_tag)
        ) && chance(
            2
        )) begin
      // the owner of the peer request on offer ends
      kill.valid <= 1'b1;
      kill.tag   <= peer.req_tag;
      kill.gen   <= peer.req_gen;
    end else if (killing && chance(3)) begin
      // kill a request in a phase of the sweep or soft tiers, the short ones first
      int chosen;
      chosen = -1;
      for (int tag = 0; tag < Tags; tag++) begin
        if (chosen < 0 && live(
                tag, requests[tag].gen
            ) && (requests[tag].phase == PhValley ||
                  (requests[tag].phase == PhDecoding && requests[tag].tier >= 3)))
          chosen = tag;
      end
      if (chosen < 0) begin
        int tag;
        tag = pick(Tags);
        if (live(
                tag, requests[tag].gen
            ) && (requests[tag].phase == PhReserve || requests[tag].phase == PhGather ||
                  requests[tag].phase == PhRbdReserve || requests[tag].phase == PhRebuild))
          chosen = tag;
      end
      if (chosen >= 0 && killable(chosen)) begin
        kill.valid <= 1'b1;
        kill.tag   <= tag_t'(chosen);
        kill.gen   <= requests[chosen].gen;
      end
    end else if (killing && chance(2)) begin
      // kill an event that has just been taken
      for (int tag = 0; tag < Tags; tag++) begin
        if (requests[tag].started && !requests[tag].killed &&
            (requests[tag].phase != PhDone || requests[tag].commit_wait) && killable(tag) &&
            requests[tag].last_event_cycle >= cycle - 1) begin
          kill.valid <= 1'b1;
          kill.tag   <= tag_t'(tag);
          kill.gen   <= requests[tag].gen;
          break;
        end
      end
    end
    drive_readies(alloc_kill);
    drive_start();
  endtask

  task automatic drive_readies(input bit force_alloc);
    int free_ids  [$];
    int free_soft;
    int free_slot;
    for (int id = 0; id < ReadIds; id++) if (ids[id].state == IdFree) free_ids.push_back(id);
    if (meet_on && record_read_offered() && !read_alloc.ready && !meet_now && !force_alloc) begin
      read_alloc.ready   <= 1'b0;
      read_alloc.read_id <= read_id_t'(pick(ReadIds));
    end else if (free_ids.size() > 0 && (force_alloc || meet_now || chance(alloc_ready_pct))) begin
      read_alloc.ready   <= 1'b1;
      read_alloc.read_id <= read_id_t'(free_ids[pick(free_ids.size())]);
    end else begin
      read_alloc.ready   <= 1'b0;
      read_alloc.read_id <= read_id_t'(pick(ReadIds));
    end
    fcmd_ready <= chance(fcmd_ready_pct);
    job.ready <= chance(job_ready_pct);
    outcome.ready <= chance(outcome_ready_pct);

    // lowest free buffer or slot first
    free_soft = -1;
    for (int b = SoftBuffers - 1; b >= 0; b--) if (!soft_units[b].held) free_soft = b;
    free_slot = -1;
    for (int s = Slots - 1; s >= 0; s--) if (!slots[s].held) free_slot = s;
    soft_reserve.ready  <= free_soft >= 0 && chance(reserve_ready_pct);
    soft_reserve.grant  <= soft_buf_t'(free_soft < 0 ? 0 : free_soft);
    sweep.reserve_ready <= free_slot >= 0 && chance(reserve_ready_pct);
    sweep.reserve_grant <= sweep_slot_t'(free_slot < 0 ? 0 : free_slot);
  endtask

  task automatic drive_start();
    if (start.valid && !start.ready) return;
    start.valid <= 1'b0;
    if (traffic_on && starts_left > 0 && meet_gate(
            MeetIdleLimit
        ) && chance(
            meet_now || flood_on || result_flood_on ? 100 : 30
        )) begin
      int first;
      // a meeting or a flood looks for any free tag, other starts try one
      first = pick(Tags);
      for (
          int offset = 0; offset < (meet_now || flood_on || result_flood_on ? Tags : 1); offset++
      ) begin
        int tag;
        tag = (first + offset) % Tags;
        if ((!requests[tag].started || requests[tag].killed || requests[tag].phase == PhDone) &&
            !requests[tag].commit_wait && tag_drained(
                tag
            ) && !(start.valid && start.req.tag == tag_t'(tag))) begin
          start.valid <= 1'b1;
          start.req   <= new_request(tag);
          starts_left--;
          break;
        end
      end
    end
  endtask

  // register access to the retry table
  task automatic table_write(input int index, input logic [31:0] value);
    @(posedge clk);
    retry_table.write <= 1'b1;
    retry_table.addr  <= 6'(index);
    retry_table.wdata <= value;
    @(posedge clk);
    retry_table.write <= 1'b0;
    if (index < TableWords) table_model[index] = value;
  endtask

  task automatic table_check(input string label);
    int mismatches;
    mismatches = 0;
    for (int index = 0; index < 64; index++) begin
      logic [31:0] expected;
      @(posedge clk);
      retry_table.addr <= 6'(index);
      @(posedge clk);
      @(negedge clk);
      expected = index < TableWords ? table_model[index] : 32'h0;
      if (retry_table.rdata !== expected) begin
        mismatches++;
        fail($sformatf(
             "%s: table word %0d reads %h, expected %h", label, index, retry_table.rdata, expected
             ));
      end
    end
    $display("  retry table readback (%s): 64 words, %0d mismatches", label, mismatches);
  endtask

  task automatic set_config(input int entries[7], input int iter_hard, input int sweep_steps,
                            input int sweep_step, input int soft2_step, input int soft3_step);
    for (int p = 0; p < 7; p++) cfg_model.retry_entries[p] = RetryEntryWidth'(entries[p]);
    cfg_model.iter_hard = IterWidth'(iter_hard);
    cfg_model.iter_soft2 = IterWidth'(pick(26));
    cfg_model.iter_soft3 = IterWidth'(pick(26));
    cfg_model.sweep_steps = SweepStepWidth'(sweep_steps);
    cfg_model.sweep_step = StepSizeWidth'(sweep_step);
    cfg_model.soft2_step = StepSizeWidth'(soft2_step);
    cfg_model.soft3_step = StepSizeWidth'(soft3_step);
    cfg_model.sweep_margin = CountWidth'(next_random());
    config_bus.cfg <= cfg_model;
  endtask

  // rebuild tier: enable, peer retries and the share of commands that name a stripe
  task automatic set_rebuild(input bit enable, input int retries, input int stripes);
    cfg_model.rebuild_enable = enable;
    cfg_model.peer_retries = PeerRetryWidth'(retries);
    stripe_pct = stripes;
    config_bus.cfg <= cfg_model;
  endtask

  // offsets the tracker kept from earlier traffic, random in every die
  task automatic history_fill();
    for (int die = 0; die < DieCount; die++) begin
      for (int level = 0; level < ReadLevels; level++)
      history_model[die][level] = offset_t'(next_random());
    end
  endtask

  task automatic drain(input string label);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (!all_quiet() && waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_quiet()) begin
      fail($sformatf("%s: did not drain, busy %h", label, kill.busy));
      for (int tag = 0; tag < Tags; tag++) begin
        if (requests[tag].started && !requests[tag].killed && requests[tag].phase != PhDone ||
            kill.busy[tag])
          $display(
              "  tag %0d stuck in phase %0d tier %0d after %0d reads (%0d of %0d issued, %0d answered), killed %0d, state %0d",
              tag,
              requests[tag].phase,
              requests[tag].tier,
              requests[tag].reads,
              requests[tag].issued,
              requests[tag].tier_total,
              requests[tag].answered,
              requests[tag].killed,
              dut.contexts[tag].state
          );
      end
    end
  endtask

  // ready percentages of the command, job, outcome, read-ID and reservation ports
  task automatic set_readiness(input int fcmd_pct, input int job_pct, input int outcome_pct,
                               input int alloc_pct, input int reserve_pct);
    fcmd_ready_pct = fcmd_pct;
    job_ready_pct = job_pct;
    outcome_ready_pct = outcome_pct;
    alloc_ready_pct = alloc_pct;
    reserve_ready_pct = reserve_pct;
  endtask

  task automatic run_phase(input string label, input int count, input int budgets, input int bias);
    int reads_before;
    int starts_before;
    int ok_before;
    reads_before = reads_total;
    starts_before = starts_total;
    ok_before = ok_total;
    budget_mode = budgets;
    fail_bias = bias;
    starts_left = count;
    @(posedge clk);
    traffic_on = 1'b1;
    while (starts_left > 0) @(posedge clk);
    drain(label);
    $display("  %s: %0d requests, %0d reads, %0d OK", label, starts_total - starts_before,
             reads_total - reads_before, ok_total - ok_before);
  endtask

  task automatic reset_pulse(input int cycles, input bit start_after);
    start_at_release = start_after;
    reset_request = cycles;
    wait (rst_n == 1'b0);
    wait (rst_n == 1'b1);
    @(posedge clk);
    @(posedge clk);
  endtask

  // one flood phase, then the usual settings
  task automatic flood_phase(input string label, input int entries[7], input int retries,
                             input int stripes, input int members, input int count,
                             input int budgets);
    set_config(entries, 12, 3, 4, 4, 2);
    set_rebuild(stripes > 0, retries, stripes);
    members_most  = members;
    peer_req_pct  = 100;
    rbd_ready_pct = 100;
    set_readiness(100, 100, 100, 100, 70);
    flash_latency = 3;
    run_phase(label, count, budgets, 0);
    set_readiness(80, 75, 80, 80, 70);
    flash_latency = 60;
    peer_req_pct  = 70;
    rbd_ready_pct = 60;
    members_most  = 6;
  endtask

  // Every hard read fails, so that each request climbs all eight retry entries. The given share
  // of requests goes on to a rebuild of up to four peers, whose reads fail too, so that their
  // peer requests meet the waiting starts.
  task automatic start_flood(input string label, input int stripes);
    int entries[7];
    int beside_before;
    entries = '{8, 8, 8, 8, 8, 8, 8};
    start_track = '{offered_at: -1, default: 0};
    beside_before = peer_beside_start;
    flood_on = 1'b1;
    flood_phase(label, entries, 2, stripes, 4, 300, 6);
    flood_on = 1'b0;
    $display(
        "  %0d starts beside a tier 0 or tier 1 read grant in %0d of %0d cycles, %0d held to the limit, longest wait %0d cycles, %0d peer requests taken while a start waited",
        start_track.taken, start_track.claims, start_track.cycles, start_track.held,
        start_track.wait_longest, peer_beside_start - beside_before);
    if (start_track.held < 20) fail("too few starts waited for the record hold");
    if (stripes > 0 && peer_beside_start - beside_before < 20)
      fail("too few peer requests taken while a start waited");
  endtask

  // Sweep results of two tags at a time beside the table retries of all the others, so that
  // results wait for the record hold. Kills are left out, because they would end most sweeps
  // before their result.
  task automatic result_flood(input string label, input int stripes);
    int entries[7];
    int beside_before;
    entries = '{0, 8, 0, 8, 8, 8, 8};
    kills_on = 1'b0;
    stripe_sweeps = 1'b0;
    result_track = '{offered_at: -1, default: 0};
    beside_before = peer_beside_result;
    result_flood_on = 1'b1;
    flood_phase(label, entries, 0, stripes, 2, stripes > 0 ? 600 : 300, 7);
    result_flood_on = 1'b0;
    kills_on = 1'b1;
    stripe_sweeps = 1'b1;
    $display(
        "  %0d sweep results beside a tier 0 or tier 1 read grant in %0d of %0d cycles, %0d held to the limit, longest wait %0d cycles, %0d peer requests taken while a result waited",
        result_track.taken, result_track.claims, result_track.cycles, result_track.held,
        result_track.wait_longest, peer_beside_result - beside_before);
    if (result_track.held == 0) fail("no sweep result waited for the record hold");
    if (stripes > 0 && peer_beside_result == beside_before)
      fail("no peer request taken while a sweep result waited");
  endtask

  initial begin
    int seed;
    int entries[7];
    int meet_starts;
    int owed_before;
    int meet_results;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    rng_state = 32'(seed) * 32'h9E3779B9 + 1;
    if (rng_state == 0) rng_state = 1;
    $display("tb_seq: seed %0d, tracker %0d", seed, EnableTracker);

    for (int index = 0; index < TableWords; index++) table_model[index] = reset_word(index % 8);
    cfg_model = '0;
    cfg_model.retry_entries = {7{4'd4}};
    cfg_model.iter_hard = 6'd16;
    config_bus.cfg = cfg_model;
    retry_table.write = 1'b0;
    retry_table.addr = '0;
    retry_table.wdata = '0;
    peer.req_valid = 1'b0;
    peer.req_fail = 1'b0;
    peer.lookup_die = '0;
    peer.lookup_page_addr = '0;
    rbd_reserve.grant = '0;
    for (int s = 0; s < RebuildSlots; s++) begin
      rebuild_slots[s].member_die  = '{default: '0};
      rebuild_slots[s].member_page = '{default: '0};
    end
    start.valid = 1'b0;
    read_done.valid = 1'b0;
    decode_result.valid = 1'b0;
    crc_result.valid = 1'b0;
    decode_result.peer = '0;
    crc_result.peer = '0;
    sweep.result_valid = 1'b0;
    kill.valid = 1'b0;
    committed.valid = 1'b0;
    committed.tag = '0;
    committed.gen = '0;
    fcmd_ready = 1'b0;
    job.ready = 1'b0;
    outcome.ready = 1'b0;
    read_alloc.ready = 1'b0;
    read_alloc.read_id = '0;
    soft_reserve.ready = 1'b0;
    soft_reserve.grant = '0;
    sweep.reserve_ready = 1'b0;
    sweep.reserve_grant = '0;
    history.lookup_offsets = '0;
    clear_model();

    // power-on reset, then the reset contents of the table
    reset_pulse(4, 1'b0);
    table_check("after power-on reset");

    // table retry as before, soft tiers out of reach of most budgets, and commands that name
    // a stripe end uncorrectable while the rebuild is off
    entries = '{4, 4, 4, 4, 4, 4, 4};
    set_config(entries, 16, 3, 4, 4, 2);
    set_rebuild(1'b0, 4, 30);
    run_phase("reset table, default entries", 300, 1, 0);

    // short retry, so that the ladder climbs to the sweep and the soft tiers
    history_fill();
    entries = '{0, 1, 1, 2, 0, 1, 2};
    hard_pass_pct = 20;
    set_config(entries, 12, 3, 4, 5, 3);
    set_rebuild(1'b1, 4, 30);
    run_phase("ladder to the soft tiers", 300, 0, 30);

    // budgets that fit some tiers only
    entries = '{0, 0, 1, 0, 0, 1, 0};
    hard_pass_pct = 10;
    set_config(entries, 8, 4, 6, 15, 15);
    run_phase("tiers skipped by budget", 300, 4, 40);

    // long sweeps against slow flash, at the in-flight cap
    history_fill();
    flash_latency = 240;
    set_config(entries, 8, 15, 15, 3, 2);
    run_phase("long sweeps, slow flash", 120, 3, 40);
    flash_latency = 60;

    // no retry entries and budgets that pay for a sweep, so valley reads get decoded
    history_fill();
    entries = '{0, 0, 0, 0, 0, 0, 0};
    hard_pass_pct = 45;
    set_config(entries, 10, 3, 7, 5, 4);
    run_phase("valley reads", 200, 3, 20);

    // faults in the tiers of several reads
    multi_fault_pct = 30;
    set_config(entries, 20, 2, 3, 8, 8);
    run_phase("faults in multi-read tiers", 300, 3, 40);
    multi_fault_pct = 6;

    // reservations refused most of the time
    reserve_ready_pct = 8;
    soft_pass_pct = 30;
    set_config(entries, 20, 0, 9, 7, 1);
    run_phase("reservations refused", 200, 3, 40);
    reserve_ready_pct = 70;
    soft_pass_pct = 60;

    // Rebuilds straight after the first read, with up to eleven peers against slow flash, so
    // that a rebuild reaches eight reads in flight. No budget is left for any peer read.
    history_fill();
    entries = '{3, 1, 2, 0, 4, 2, 1};
    set_config(entries, 10, 3, 4, 4, 2);
    set_rebuild(1'b1, 3, 100);
    members_most  = 11;
    flash_latency = 160;
    run_phase("rebuilds after the first read", 150, 1, 40);
    flash_latency = 60;

    // rebuild slots refused most of the time, with more stripe mismatches and erased peers
    entries = '{8, 8, 8, 8, 8, 8, 8};
    set_config(entries, 10, 3, 4, 4, 2);
    set_rebuild(1'b1, 8, 60);
    rbd_ready_pct = 6;
    mismatch_pct = 20;
    peer_erased_pct = 8;
    run_phase("rebuild slots refused", 200, 0, 40);
    rbd_ready_pct = 60;
    mismatch_pct = 5;
    peer_erased_pct = 3;
    members_most = 6;

    for (int index = 0; index < TableWords; index++) table_write(index, next_random());
    table_write(60, 32'hDEADBEEF);
    table_check("after random writes");
    entries = '{8, 7, 6, 5, 4, 3, 2};
    hard_pass_pct = 40;
    set_config(entries, 25, 5, 2, 4, 4);
    set_rebuild(1'b1, 5, 40);
    run_phase("random table, budget 0", 200, 1, 40);
    run_phase("random table, small budgets", 300, 2, 60);
    run_phase("random table, large budgets", 300, 3, 80);

    // backpressure on every output
    set_readiness(20, 25, 20, 30, 30);
    kill_per_mille = 20;
    multi_fault_pct = 12;
    entries = '{2, 2, 2, 2, 2, 2, 2};
    set_config(entries, 20, 3, 5, 6, 3);
    run_phase("backpressure, kills", 400, 0, 60);
    set_readiness(80, 75, 80, 80, 70);
    kill_per_mille = 8;
    multi_fault_pct = 6;

    // reset in mid-traffic, with a start in the first cycle after it
    starts_left = 1000;
    traffic_on = 1'b1;
    repeat (400) @(posedge clk);
    reset_pulse(3, 1'b1);
    starts_left = 0;
    if (!first_cycle_checked) fail("no start offered in the first cycle after reset");
    for (int index = 0; index < TableWords; index++) table_model[index] = reset_word(index % 8);
    drain("after mid-traffic reset");
    table_check("after mid-traffic reset");
    entries = '{1, 1, 1, 1, 1, 1, 1};
    set_config(entries, 12, 3, 4, 4, 2);
    run_phase("after mid-traffic reset", 200, 0, 30);

    // starts and sweep results offered in the grant cycle of tier 0 and tier 1 reads
    meet_starts  = case_hits[CaseMeetStart];
    meet_results = case_hits[CaseMeetSweepResult];
    history_fill();
    entries = '{1, 0, 2, 1, 0, 1, 3};
    hard_pass_pct = 25;
    set_config(entries, 12, 3, 4, 4, 2);
    set_rebuild(1'b0, 0, 0);
    meet_on = 1'b1;
    run_phase("starts and sweep results at read grants", 400, 3, 40);
    meet_on = 1'b0;
    meet_starts = case_hits[CaseMeetStart] - meet_starts;
    meet_results = case_hits[CaseMeetSweepResult] - meet_results;
    $display("  %0d starts and %0d sweep results offered at a read grant in that phase",
             meet_starts, meet_results);
    if (meet_starts < 100 || (EnableTracker && meet_results < 5))
      fail("too few starts or sweep results met a read grant");

    // starts beside tier 0 and tier 1 reads of other tags granted nearly every cycle, without
    // and then with peer requests of rebuilds
    start_flood("starts beside back-to-back table retries", 0);
    start_flood("starts beside back-to-back table retries and peer reads", 25);

    // sweep results of two tags at a time beside the table retries of all the others, the same
    if (EnableTracker) begin
      result_flood("sweep results beside back-to-back table retries", 0);
      result_flood("sweep results beside back-to-back table retries and peer reads", 40);
    end else begin
      $display("  sweep results beside back-to-back table retries: skipped, no read-level tracker");
    end

    // Output grants that come late, as behind a stream held by out_tready, with cancels and
    // timeouts of requests that wait for them. Their history writes must never be made.
    owed_before = owed_killed;
    history_fill();
    entries = '{3, 2, 1, 0, 4, 2, 1};
    hard_pass_pct = 30;
    set_config(entries, 12, 3, 4, 4, 2);
    set_rebuild(1'b1, 3, 30);
    commit_delay = 400;
    commit_kill_pct = 6;
    run_phase("late grants, kills after the crc", 400, 3, 30);
    commit_delay = 12;
    commit_kill_pct = 0;
    owed_before = owed_killed - owed_before;
    $display("  %0d owed history writes dropped by a kill in that phase", owed_before);
    if (EnableTracker && owed_before < 20) fail("too few kills met an owed history write");

    // summary
    $display("  starts %0d, reads %0d, OK %0d, erased %0d, uncorrectable %0d, killed %0d",
             starts_total, reads_total, ok_total, outcome_count[StatusErased],
             outcome_count[StatusUncorrectable], kills_total);
    $display("  OK by tier: %0d %0d %0d %0d %0d %0d; history writes %0d", ok_by_tier[0],
             ok_by_tier[1], ok_by_tier[2], ok_by_tier[3], ok_by_tier[4], ok_by_tier[5],
             history_writes);
    $display(
        "  rebuilds %0d: peer requests %0d, peer reads %0d, peer outcomes %0d, failed rebuilds %0d, most peers outstanding %0d",
        rebuilds_total, peer_requests_total, peer_reads_total, peer_outcomes_seen,
        rebuild_fails_seen, most_peers_outstanding);
    $display(
        "  jobs: release %0d, bypass %0d, hard %0d, soft %0d; discards %0d; crc before decode result %0d; longest ladder %0d reads; most in flight %0d",
        job_count[JobRelease], job_count[JobBypass], job_count[JobHard], job_count[JobSoft],
        discards_total, crc_first, max_reads_seen, max_in_flight);
    $display(
        "  grant notices %0d, %0d of them before the verdict was taken; owed writes killed %0d; crc held for a free entry %0d cycles",
        notices_total, notices_first, owed_killed, crc_held_full);
    $display("  longest hold of a start or sweep result after a read grant: %0d cycles",
             held_longest);
    $display("  longest wait of a start: %0d cycles", start_wait_longest);
    $write("  kills by state:");
    for (int kind = 0; kind < KillKinds; kind++) $write(" %0d", kill_hits[kind]);
    $write("\n  cases:");
    for (int kind = 0; kind < CaseKinds; kind++) $write(" %0d", case_hits[kind]);
    $write("\n");
    for (int kind = 0; kind < KillKinds; kind++) begin
      if (kill_hits[kind] == 0 && !(kind == KillValley && !EnableTracker))
        fail($sformatf("no kill landed in state %0d", kind));
    end
    for (int kind = 0; kind < CaseKinds; kind++) begin
      bit tracker_case;
      bit needs_sweep;
      tracker_case = kind == CaseOkValley || kind == CaseSkipValley || kind == CaseSweepFault ||
          kind == CaseSweepRefused || kind == CaseResultFirst || kind == CaseHistoryWrite ||
          kind == CaseMeetSweepResult || kind == CaseSweepResultHeld ||
          kind == CaseOwedKilled || kind == CaseOwedFull;
      // only a sweep has more than 7 reads, and only history offsets reach saturation
      needs_sweep = kind == CaseInFlightCap || kind == CaseSaturated;
      if ((EnableTracker || !(tracker_case || needs_sweep)) && case_hits[kind] == 0)
        fail($sformatf("case %0d never reached", kind));
      if (!EnableTracker && tracker_case && case_hits[kind] != 0)
        fail($sformatf("case %0d reached without the tracker", kind));
    end
    if (max_in_flight != (EnableTracker ? InFlightCap : 7))
      fail($sformatf("most reads in flight %0d", max_in_flight));
    if (outcome_count[StatusErased] == 0 || outcome_count[StatusUncorrectable] == 0 ||
        rebuild_fails_seen == 0 || ok_total == 0)
      fail("an outcome kind was never reached");

    if (errors == 0) $display("PASS tb_seq seed %0d", seed);
    else $display("FAIL tb_seq seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #100_000_000;
    $display("FAIL tb_seq: simulation timeout");
    $finish;
  end

endmodule
