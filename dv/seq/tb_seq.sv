module tb_seq;
  import tvn_pkg::*;

  localparam int unsigned Z = 64;
  localparam int Tags = 32;
  localparam int ReadIds = 32;
  localparam int Buffers = 4;
  localparam int TableWords = 56;
  localparam int DrainLimit = 20000;

  // phases of a request as the reference sees it
  typedef enum int {
    PhFree,
    PhWaitRead,
    PhReadIssued,
    PhWaitJob,
    PhDecoding,
    PhCrcWait,
    PhOutcomeWait,
    PhDone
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
    KillKinds
  } kill_kind_e;

  typedef struct {
    phase_e phase;
    bit started;
    bit killed;
    longint kill_cycle;
    gen_t gen;
    request_t req;
    int read_limit;
    int reads;
    int read_tier;
    job_op_e expect_op;
    int expect_buf;
    status_e expect_status;
    tier_e expect_tier;
    longint decided_cycle;
    longint last_event_cycle;
    int decode_owed;
  } request_state_t;

  typedef enum int {
    IdFree,
    IdAllocated,
    IdSent,
    IdReturning
  } id_state_e;

  typedef struct {
    id_state_e state;
    tag_t tag;
    gen_t gen;
    bit discard;
    bit expect_discard;
    longint alloc_cycle;
    flash_cmd_t expected;
    longint due;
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
  } buffer_state_t;

  typedef struct {
    tag_t   tag;
    gen_t   gen;
    logic   pass;
    longint due;
  } result_t;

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
  tvn_kill_if kill ();
  tvn_config_if config_bus ();
  tvn_table_if #(.AddrWidth(6)) retry_table ();

  tvn_seq #(
      .Z(Z)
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
      .kill(kill),
      .config_bus(config_bus),
      .retry_table(retry_table),
      .fcmd_valid(fcmd_valid),
      .fcmd_ready(fcmd_ready),
      .fcmd(fcmd)
  );

  always #5 clk = ~clk;

  // reference state
  request_state_t requests[Tags];
  read_id_state_t ids[ReadIds];
  buffer_state_t buffers[Buffers];
  result_t decode_pending[$];
  result_t crc_pending[$];
  logic [31:0] table_model[TableWords];
  config_t cfg_model;

  longint cycle = 0;
  int errors = 0;
  int unsigned rng_state = 1;
  int kill_hits[KillKinds];
  int outcome_count[8];
  int job_count[4];
  int reads_total = 0;
  int starts_total = 0;
  int kills_total = 0;
  int ok_total = 0;
  int discards_total = 0;
  int stale_releases = 0;
  int crc_first = 0;
  int max_reads_seen = 0;

  // stimulus controls, set by the test sequence
  bit traffic_on = 1'b0;
  int starts_left = 0;
  int kill_per_mille = 8;
  int fcmd_ready_pct = 80;
  int job_ready_pct = 75;
  int outcome_ready_pct = 80;
  int alloc_ready_pct = 80;
  int fail_bias = 0;
  int budget_mode = 0;
  int reset_request = 0;
  bit start_at_release = 1'b0;
  bit first_cycle_checked = 1'b0;
  longint release_cycle = -1;
  longint job_first_offer = -1;
  bit [Tags-1:0] offered_now;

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
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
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

  function automatic int iter_limit();
    int value;
    value = int'(cfg_model.iter_hard);
    if (value < 1) return 1;
    if (value > 20) return 20;
    return value;
  endfunction

  function automatic flash_cmd_t expected_command(input int tag, input read_id_t read_id);
    flash_cmd_t command;
    int count;
    int levels[4];
    int entry;
    logic [31:0] word;
    command = '0;
    command.read_id = read_id;
    command.die = requests[tag].req.die;
    command.page_addr = requests[tag].req.page_addr;
    command.cw_index = requests[tag].req.cw_index;
    command.page_type = requests[tag].req.page_type;
    if (requests[tag].reads > 0) begin
      entry = requests[tag].reads - 1;
      word  = table_model[8*int'(requests[tag].req.page_type)+entry];
      page_levels(int'(requests[tag].req.page_type), count, levels);
      for (int i = 0; i < count; i++) begin
        command.offsets[levels[i]-1] = word[8*i+:8];
      end
    end
    return command;
  endfunction

  function automatic bit live(input int tag, input gen_t gen);
    return requests[tag].started && !requests[tag].killed && requests[tag].gen == gen &&
        requests[tag].phase != PhDone;
  endfunction

  // ladder of the specification after a failed attempt
  task automatic failed_attempt(input int tag);
    if (requests[tag].reads < requests[tag].read_limit) begin
      requests[tag].phase = PhWaitRead;
    end else begin
      requests[tag].phase = PhOutcomeWait;
      requests[tag].expect_status = StatusUncorrectable;
      requests[tag].expect_tier = TierFail;
      requests[tag].decided_cycle = cycle;
    end
  endtask

  function automatic bit tag_drained(input int tag);
    if (kill.busy[tag] || offered_now[tag]) return 1'b0;
    for (int id = 0; id < ReadIds; id++) begin
      if (ids[id].state != IdFree && ids[id].tag == tag_t'(tag)) return 1'b0;
    end
    for (int b = 0; b < Buffers; b++) begin
      if (buffers[b].state != BufFree && buffers[b].tag == tag_t'(tag)) return 1'b0;
    end
    foreach (decode_pending[i]) if (decode_pending[i].tag == tag_t'(tag)) return 1'b0;
    foreach (crc_pending[i]) if (crc_pending[i].tag == tag_t'(tag)) return 1'b0;
    if (decode_result.valid && decode_result.tag == tag_t'(tag)) return 1'b0;
    if (crc_result.valid && crc_result.tag == tag_t'(tag)) return 1'b0;
    if (read_done.valid && read_done.tag == tag_t'(tag)) return 1'b0;
    if (start.valid && start.req.tag == tag_t'(tag)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit all_quiet();
    if (kill.busy != '0 || fcmd_valid || job.valid || outcome.valid || read_alloc.valid) return 0;
    if (start.valid || read_done.valid || decode_result.valid || crc_result.valid) return 0;
    if (decode_pending.size() != 0 || crc_pending.size() != 0) return 0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (requests[tag].started && !requests[tag].killed && requests[tag].phase != PhDone) return 0;
    end
    for (int id = 0; id < ReadIds; id++) if (ids[id].state != IdFree) return 0;
    for (int b = 0; b < Buffers; b++) if (buffers[b].state != BufFree) return 0;
    return 1;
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
    mode = budget_mode == 0 ? pick(4) : budget_mode - 1;
    case (mode)
      0: req.retry_budget = '0;
      1: req.retry_budget = RetryBudgetWidth'(1 + pick(3));
      2: req.retry_budget = RetryBudgetWidth'(40 + pick(24));
      default: req.retry_budget = RetryBudgetWidth'(pick(64));
    endcase
    return req;
  endfunction

  task automatic clear_model();
    for (int tag = 0; tag < Tags; tag++) begin
      requests[tag].phase = PhFree;
      requests[tag].started = 1'b0;
      requests[tag].killed = 1'b0;
      requests[tag].decode_owed = 0;
    end
    for (int id = 0; id < ReadIds; id++) ids[id].state = IdFree;
    for (int b = 0; b < Buffers; b++) buffers[b].state = BufFree;
    decode_pending.delete();
    crc_pending.delete();
    job_first_offer = -1;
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
      end
      PhDecoding: kill_hits[KillDecoding]++;
      PhCrcWait: kill_hits[KillCrcWait]++;
      PhOutcomeWait: kill_hits[KillOutcomeWait]++;
      default: ;
    endcase
  endtask

  // one clock of the environment: observe the transfers of the cycle, then drive the next
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      if (start.ready || read_done.ready || decode_result.ready || crc_result.ready ||
          outcome.valid || read_alloc.valid || read_alloc.discard_valid || job.valid || fcmd_valid)
        fail("handshake open during reset");
      clear_model();

      // everything is offered during reset and nothing may be taken
      start.valid <= 1'b1;
      start.req <= new_request(pick(Tags));
      read_done.valid <= 1'b1;
      read_done.result <= read_result_e'(pick(5));
      decode_result.valid <= 1'b1;
      crc_result.valid <= 1'b1;
      kill.valid <= chance(50);
      read_alloc.ready <= 1'b1;
      fcmd_ready <= 1'b1;
      job.ready <= 1'b1;
      outcome.ready <= 1'b1;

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
        kill.valid <= 1'b0;
        read_alloc.ready <= 1'b0;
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

  task automatic environment_step();
    bit   kill_now;
    tag_t kill_tag_now;
    gen_t kill_gen_now;

    // a kill driven last edge is in effect this cycle
    kill_now = kill.valid;
    kill_tag_now = kill.tag;
    kill_gen_now = kill.gen;

    if (cycle == release_cycle && start_at_release) begin
      if (!(start.valid && start.ready)) fail("start not taken in the first cycle after reset");
      first_cycle_checked = 1'b1;
    end

    // kill, applied before the transfers of its own cycle
    if (kill_now) begin
      int tag;
      tag = int'(kill_tag_now);
      if (requests[tag].started && requests[tag].gen == kill_gen_now && !requests[tag].killed &&
          requests[tag].phase != PhDone) begin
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
          if (crc_pending[i].tag == kill_tag_now && crc_pending[i].gen == kill_gen_now && chance(
                  50
              ))
            crc_pending.delete(i);
        end
      end
    end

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

    // start
    if (start.valid && start.ready) begin
      int tag;
      tag = int'(start.req.tag);
      requests[tag].started = 1'b1;
      requests[tag].killed = 1'b0;
      requests[tag].gen = start.req.gen;
      requests[tag].req = start.req;
      requests[tag].reads = 0;
      requests[tag].read_limit = 1 +
          ((int'(start.req.retry_budget) < entry_limit(int'(start.req.page_type))) ?
           int'(start.req.retry_budget) : entry_limit(int'(start.req.page_type)));
      requests[tag].phase = PhWaitRead;
      requests[tag].last_event_cycle = cycle;
      requests[tag].decode_owed = 0;
      starts_total++;
    end

    // read allocation
    if (read_alloc.valid && read_alloc.ready) begin
      int tag;
      int id;
      tag = int'(read_alloc.tag);
      id  = int'(read_alloc.read_id);
      if (ids[id].state != IdFree) fail("read ID granted twice");
      if (read_alloc.kind != ReadKindHard) fail("read kind is not hard");
      if (requests[tag].killed && requests[tag].gen == read_alloc.gen &&
          cycle > requests[tag].kill_cycle) begin
        fail($sformatf("read allocated for tag %0d after its kill", tag));
      end else if (requests[tag].killed && requests[tag].gen == read_alloc.gen) begin
        ids[id].expect_discard = 1'b1;
        kill_hits[KillAllocCycle]++;
      end else if (!live(tag, read_alloc.gen) || requests[tag].phase != PhWaitRead) begin
        fail($sformatf("read allocated for tag %0d out of turn", tag));
      end
      if (read_alloc.tier != (requests[tag].reads == 0 ? TierHard : TierRetry))
        fail($sformatf("tag %0d read %0d has tier %0d", tag, requests[tag].reads, read_alloc.tier));
      if (requests[tag].reads >= requests[tag].read_limit)
        fail($sformatf("tag %0d exceeds its %0d reads", tag, requests[tag].read_limit));
      ids[id].state = IdAllocated;
      ids[id].tag = read_alloc.tag;
      ids[id].gen = read_alloc.gen;
      ids[id].discard = 1'b0;
      ids[id].alloc_cycle = cycle;
      ids[id].expected = expected_command(tag, read_id_t'(id));
      requests[tag].read_tier = requests[tag].reads == 0 ? 0 : 1;
      requests[tag].reads++;
      if (requests[tag].reads > max_reads_seen) max_reads_seen = requests[tag].reads;
      reads_total++;
      if (!requests[tag].killed) requests[tag].phase = PhReadIssued;
    end

    // flash command
    if (fcmd_valid && fcmd_ready) begin
      int id;
      id = int'(fcmd.read_id);
      if (ids[id].state != IdAllocated)
        fail($sformatf("flash command for read ID %0d not allocated", id));
      else if (fcmd != ids[id].expected)
        fail($sformatf(
             "flash command for read ID %0d: got %h expected %h", id, fcmd, ids[id].expected));
      ids[id].state = IdSent;
      ids[id].due   = cycle + 20 + pick(60);
    end

    // read done
    if (read_done.valid && read_done.ready) begin
      int tag;
      int b;
      tag = int'(read_done.tag);
      b   = int'(read_done.hard_buf);
      if (read_done.result == ReadClean || read_done.result == ReadErrors) begin
        buffers[b].state = BufAtSeq;
        buffers[b].handover_cycle = cycle;
      end
      requests[tag].last_event_cycle = cycle;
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
            requests[tag].expect_tier = tier_e'(requests[tag].read_tier);
            requests[tag].decided_cycle = cycle;
          end
          default: failed_attempt(tag);
        endcase
      end
      read_done.valid <= 1'b0;
    end

    // jobs
    if (job.valid && job_first_offer < 0) job_first_offer = cycle;
    if (job.valid && job.ready) begin
      int tag;
      int b;
      tag = int'(job.job.tag);
      b   = int'(job.job.hard_buf);
      job_count[job.job.op]++;
      if (buffers[b].state != BufAtSeq || buffers[b].tag != job.job.tag || buffers[b].gen != job.job.gen)
        fail($sformatf("job for buffer %0d that the sequencer does not hold", b));
      if (job.job.op == JobRelease) begin
        if (live(
                tag, job.job.gen
            ) && requests[tag].phase == PhWaitJob && requests[tag].expect_buf == b)
          fail($sformatf("tag %0d released a buffer it should decode", tag));
        stale_releases++;
        buffers[b].state = BufAtSched;
        buffers[b].free_due = cycle + 1 + pick(4);
      end else if (job.job.op == JobSoft) begin
        fail("soft job");
      end else begin
        if (live(tag, job.job.gen)) begin
          if (requests[tag].phase != PhWaitJob || requests[tag].expect_op != job.job.op ||
              requests[tag].expect_buf != b)
            fail($sformatf("tag %0d job op %0d not expected", tag, job.job.op));
          requests[tag].phase = job.job.op == JobHard ? PhDecoding : PhCrcWait;
        end else if (requests[tag].killed && requests[tag].gen == job.job.gen) begin
          // allowed only for a job already on offer when the kill came
          if (buffers[b].handover_cycle >= requests[tag].kill_cycle ||
              job_first_offer > requests[tag].kill_cycle)
            fail($sformatf("tag %0d job op %0d sent after its kill", tag, job.job.op));
        end else begin
          fail($sformatf("tag %0d job for a finished request", tag));
        end
        if (job.job.seed != {1'b1, requests[tag].req.page_addr, requests[tag].req.die,
                             requests[tag].req.cw_index})
          fail("job seed");
        if (job.job.page_type != requests[tag].req.page_type ||
            job.job.wl_group != requests[tag].req.wl_group || job.job.depth != DepthHard ||
            job.job.soft_buf != 1'b0 || int'(job.job.iter_limit) != iter_limit())
          fail($sformatf("job fields of tag %0d", tag));
        buffers[b].state = BufAtSched;
        buffers[b].free_due = cycle + 5 + pick(30);
        if (job.job.op == JobHard) begin
          result_t result;
          result.tag  = job.job.tag;
          result.gen  = job.job.gen;
          result.pass = chance(40 - fail_bias / 2);
          result.due  = cycle + 3 + pick(40);
          decode_pending.push_back(result);
          if (requests[tag].gen == job.job.gen) requests[tag].decode_owed++;
        end else begin
          result_t result;
          result.tag  = job.job.tag;
          result.gen  = job.job.gen;
          result.pass = chance(70 - fail_bias / 2);
          result.due  = cycle + 8 + pick(40);
          crc_pending.push_back(result);
        end
      end
      job_first_offer = -1;
    end

    // decode results
    if (decode_result.valid && decode_result.ready) begin
      int tag;
      tag = int'(decode_result.tag);
      requests[tag].last_event_cycle = cycle;
      if (requests[tag].gen == decode_result.gen) requests[tag].decode_owed--;
      if (live(tag, decode_result.gen) && requests[tag].phase == PhDecoding) begin
        if (decode_result.success) begin
          requests[tag].phase = PhCrcWait;
        end else begin
          failed_attempt(tag);
        end
      end
      decode_result.valid <= 1'b0;
    end

    // crc results
    if (crc_result.valid && crc_result.ready) begin
      int tag;
      tag = int'(crc_result.tag);
      requests[tag].last_event_cycle = cycle;
      if (live(
              tag, crc_result.gen
          ) && (requests[tag].phase == PhCrcWait || requests[tag].phase == PhDecoding)) begin
        if (requests[tag].phase == PhDecoding) crc_first++;
        if (crc_result.pass) begin
          requests[tag].phase = PhDone;
          ok_total++;
        end else begin
          failed_attempt(tag);
        end
      end
      crc_result.valid <= 1'b0;
    end

    // outcomes
    if (outcome.valid && outcome.ready) begin
      int tag;
      tag = int'(outcome.tag);
      outcome_count[outcome.status]++;
      if (live(tag, outcome.gen)) begin
        if (requests[tag].phase != PhOutcomeWait || requests[tag].expect_status != outcome.status ||
            requests[tag].expect_tier != outcome.tier)
          fail($sformatf(
               "tag %0d outcome status %0d tier %0d not expected (phase %0d)",
               tag,
               outcome.status,
               outcome.tier,
               requests[tag].phase
               ));
        if (outcome.status == StatusUncorrectable &&
            requests[tag].reads != requests[tag].read_limit)
          fail($sformatf(
               "tag %0d uncorrectable after %0d of %0d reads",
               tag,
               requests[tag].reads,
               requests[tag].read_limit
               ));
        requests[tag].phase = PhDone;
      end else if (requests[tag].killed && requests[tag].gen == outcome.gen) begin
        if (requests[tag].phase != PhOutcomeWait ||
            requests[tag].decided_cycle >= requests[tag].kill_cycle)
          fail($sformatf("tag %0d outcome after its kill", tag));
        requests[tag].phase = PhDone;
      end else begin
        fail($sformatf("tag %0d outcome for no request", tag));
      end
    end

    // buffers return to the pool
    for (int b = 0; b < Buffers; b++) begin
      if (buffers[b].state == BufAtSched && cycle >= buffers[b].free_due)
        buffers[b].state = BufFree;
    end

    drive_next();
  endtask

  task automatic drive_next();
    bit   offer_kill;
    tag_t offer_tag;
    gen_t offer_gen;
    offered_now = '0;
    offer_kill  = 1'b0;
    offer_tag   = '0;
    offer_gen   = '0;
    // flash side: bursts come back as read done events
    if (!read_done.valid || (read_done.valid && read_done.ready)) begin
      int chosen;
      chosen = -1;
      for (int id = 0; id < ReadIds; id++) begin
        if (chosen < 0 && ids[id].state == IdSent && cycle >= ids[id].due) chosen = id;
      end
      if (chosen >= 0) begin
        int tag;
        read_result_e result;
        int roll;
        int free_buffer;
        tag  = int'(ids[chosen].tag);
        roll = pick(100);
        if (roll < 15 - fail_bias / 8) result = ReadClean;
        else if (roll < 60) result = ReadErrors;
        else if (roll < 64) result = ReadErased;
        else if (roll < 82) result = ReadFault;
        else result = ReadBadLength;
        free_buffer = -1;
        for (int b = 0; b < Buffers; b++)
        if (free_buffer < 0 && buffers[b].state == BufFree) free_buffer = b;
        if (ids[chosen].discard) begin
          ids[chosen].state = IdFree;
        end else if ((result == ReadClean || result == ReadErrors) && free_buffer < 0) begin
          ids[chosen].due = cycle + 4;
        end else begin
          offered_now[tag]  = 1'b1;
          ids[chosen].state = IdFree;
          read_done.valid <= 1'b1;
          read_done.tag <= ids[chosen].tag;
          read_done.gen <= ids[chosen].gen;
          read_done.read_id <= read_id_t'(chosen);
          read_done.kind <= ReadKindHard;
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
          // now and then a kill lands in the cycle the event is first offered
          if (traffic_on && chance(3) && live(tag, ids[chosen].gen)) begin
            offer_kill = 1'b1;
            offer_tag  = ids[chosen].tag;
            offer_gen  = ids[chosen].gen;
          end
        end
      end
    end

    drive_results();
    drive_kill(offer_kill, offer_tag, offer_gen);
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
          decode_result.soft_job <= 1'b0;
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
          crc_pending.delete(i);
          break;
        end
      end
    end
  endtask

  task automatic drive_kill(input bit offer_kill, input tag_t offer_tag, input gen_t offer_gen);
    bit alloc_kill;
    alloc_kill = 1'b0;
    kill.valid <= 1'b0;
    if (offer_kill) begin
      kill.valid <= 1'b1;
      kill.tag   <= offer_tag;
      kill.gen   <= offer_gen;
    end else if (traffic_on && pick(1000) < kill_per_mille) begin
      int tag;
      tag = pick(Tags);
      if (requests[tag].started && !requests[tag].killed && requests[tag].phase != PhDone &&
          !(start.valid && start.req.tag == tag_t'(tag))) begin
        kill.valid <= 1'b1;
        kill.tag   <= tag_t'(tag);
        kill.gen   <= requests[tag].gen;
      end
    end else if (traffic_on && read_alloc.valid && !read_alloc.ready && chance(10)) begin
      // grant the held request in the cycle of its kill
      kill.valid <= 1'b1;
      kill.tag   <= read_alloc.tag;
      kill.gen   <= read_alloc.gen;
      alloc_kill = 1'b1;
    end else if (traffic_on && job.valid && !job.ready && job.job.op != JobRelease && live(
            int'(job.job.tag), job.job.gen
        ) && chance(
            20
        )) begin
      // kill a request whose job is on offer
      kill.valid <= 1'b1;
      kill.tag   <= job.job.tag;
      kill.gen   <= job.job.gen;
    end else if (traffic_on && chance(2)) begin
      // kill an event that has just been taken
      for (int tag = 0; tag < Tags; tag++) begin
        if (requests[tag].started && !requests[tag].killed && requests[tag].phase != PhDone &&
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
    int free_ids[$];
    for (int id = 0; id < ReadIds; id++) if (ids[id].state == IdFree) free_ids.push_back(id);
    if (free_ids.size() > 0 && (force_alloc || chance(alloc_ready_pct))) begin
      read_alloc.ready   <= 1'b1;
      read_alloc.read_id <= read_id_t'(free_ids[pick(free_ids.size())]);
    end else begin
      read_alloc.ready   <= 1'b0;
      read_alloc.read_id <= read_id_t'(pick(ReadIds));
    end
    fcmd_ready <= chance(fcmd_ready_pct);
    job.ready <= chance(job_ready_pct);
    outcome.ready <= chance(outcome_ready_pct);
  endtask

  task automatic drive_start();
    if (start.valid && !start.ready) return;
    start.valid <= 1'b0;
    if (traffic_on && starts_left > 0 && chance(30)) begin
      int tag;
      tag = pick(Tags);
      if ((!requests[tag].started || requests[tag].killed || requests[tag].phase == PhDone) &&
          tag_drained(
              tag
          ) && !(start.valid && start.req.tag == tag_t'(tag))) begin
        start.valid <= 1'b1;
        start.req   <= new_request(tag);
        starts_left--;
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

  task automatic set_config(input int entries[7], input int iter_hard);
    for (int p = 0; p < 7; p++) cfg_model.retry_entries[p] = RetryEntryWidth'(entries[p]);
    cfg_model.iter_hard = IterWidth'(iter_hard);
    config_bus.cfg <= cfg_model;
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
              "  tag %0d stuck in phase %0d after %0d reads, killed %0d, gen %0d, state %0d gen %0d wanted %0d alloc %0d/%0d",
              tag,
              requests[tag].phase,
              requests[tag].reads,
              requests[tag].killed,
              requests[tag].gen,
              dut.contexts[tag].state,
              dut.contexts[tag].gen,
              dut.issue_wanted[tag],
              dut.alloc_valid,
              dut.alloc_tag
          );
      end
    end
  endtask

  task automatic run_phase(input string label, input int count, input int entries[7],
                           input int iter_hard, input int budgets, input int bias);
    int reads_before;
    int starts_before;
    reads_before  = reads_total;
    starts_before = starts_total;
    set_config(entries, iter_hard);
    budget_mode = budgets;
    fail_bias   = bias;
    starts_left = count;
    @(posedge clk);
    traffic_on = 1'b1;
    while (starts_left > 0) @(posedge clk);
    drain(label);
    $display("  %s: %0d requests, %0d reads, entries %p, iter %0d", label,
             starts_total - starts_before, reads_total - reads_before, entries, iter_hard);
  endtask

  task automatic reset_pulse(input int cycles, input bit start_after);
    start_at_release = start_after;
    reset_request = cycles;
    wait (rst_n == 1'b0);
    wait (rst_n == 1'b1);
    @(posedge clk);
    @(posedge clk);
  endtask

  initial begin
    int seed;
    int entries[7];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'(seed) * 32'h9E3779B9 + 1;
    if (rng_state == 0) rng_state = 1;
    $display("tb_seq: seed %0d", seed);

    for (int index = 0; index < TableWords; index++) table_model[index] = reset_word(index % 8);
    cfg_model = '0;
    cfg_model.retry_entries = {7{4'd4}};
    cfg_model.iter_hard = 6'd16;
    config_bus.cfg = cfg_model;
    retry_table.write = 1'b0;
    retry_table.addr = '0;
    retry_table.wdata = '0;
    start.valid = 1'b0;
    read_done.valid = 1'b0;
    decode_result.valid = 1'b0;
    crc_result.valid = 1'b0;
    kill.valid = 1'b0;
    fcmd_ready = 1'b0;
    job.ready = 1'b0;
    outcome.ready = 1'b0;
    read_alloc.ready = 1'b0;
    read_alloc.read_id = '0;
    clear_model();

    // power-on reset, then the reset contents of the table
    reset_pulse(4, 1'b0);
    table_check("after power-on reset");

    // ladder phases
    entries = '{4, 4, 4, 4, 4, 4, 4};
    run_phase("reset table, default entries", 300, entries, 16, 0, 0);

    entries = '{0, 1, 2, 3, 8, 9, 15};
    run_phase("entries 0 to 8 and above", 300, entries, 0, 0, 40);

    for (int index = 0; index < TableWords; index++) table_write(index, next_random());
    table_write(60, 32'hDEADBEEF);
    table_check("after random writes");
    entries = '{8, 7, 6, 5, 4, 3, 2};
    run_phase("random table, budget 0", 200, entries, 25, 1, 40);
    run_phase("random table, small budgets", 300, entries, 63, 2, 60);
    run_phase("random table, large budgets", 300, entries, 5, 3, 80);

    // backpressure on every output
    fcmd_ready_pct = 20;
    job_ready_pct = 25;
    outcome_ready_pct = 20;
    alloc_ready_pct = 30;
    kill_per_mille = 20;
    entries = '{8, 8, 8, 8, 8, 8, 8};
    run_phase("backpressure, kills", 300, entries, 20, 0, 60);
    fcmd_ready_pct = 80;
    job_ready_pct = 75;
    outcome_ready_pct = 80;
    alloc_ready_pct = 80;
    kill_per_mille = 8;

    // reset in mid-traffic, with a start in the first cycle after it
    set_config(entries, 20);
    starts_left = 1000;
    traffic_on  = 1'b1;
    repeat (400) @(posedge clk);
    reset_pulse(3, 1'b1);
    starts_left = 0;
    if (!first_cycle_checked) fail("no start offered in the first cycle after reset");
    for (int index = 0; index < TableWords; index++) table_model[index] = reset_word(index % 8);
    drain("after mid-traffic reset");
    table_check("after mid-traffic reset");
    entries = '{5, 5, 5, 5, 5, 5, 5};
    run_phase("after mid-traffic reset", 200, entries, 12, 0, 30);

    // summary
    $display("  starts %0d, reads %0d, OK %0d, erased %0d, uncorrectable %0d, killed %0d",
             starts_total, reads_total, ok_total, outcome_count[StatusErased],
             outcome_count[StatusUncorrectable], kills_total);
    $display(
        "  jobs: release %0d, bypass %0d, hard %0d; discards %0d; crc before decode result %0d; longest ladder %0d reads",
        job_count[JobRelease], job_count[JobBypass], job_count[JobHard], discards_total, crc_first,
        max_reads_seen);
    $display(
        "  kills by state: start pipe %0d, wait read %0d, alloc offered %0d, alloc cycle %0d, read queued %0d, read in flight %0d, read done offered %0d, event pipe %0d, wait job %0d, job offered %0d, decoding %0d, crc wait %0d, outcome wait %0d",
        kill_hits[KillStartPipe], kill_hits[KillWaitRead], kill_hits[KillAllocOffered],
        kill_hits[KillAllocCycle], kill_hits[KillReadQueued], kill_hits[KillReadFlight],
        kill_hits[KillReadDoneOffered], kill_hits[KillEventPipe], kill_hits[KillWaitJob],
        kill_hits[KillJobOffered], kill_hits[KillDecoding], kill_hits[KillCrcWait],
        kill_hits[KillOutcomeWait]);
    for (int kind = 0; kind < KillKinds; kind++) begin
      if (kill_hits[kind] == 0) fail($sformatf("no kill landed in state %0d", kind));
    end
    if (max_reads_seen < 9) fail("no ladder reached 9 reads");
    if (outcome_count[StatusErased] == 0 || outcome_count[StatusUncorrectable] == 0 || ok_total == 0)
      fail("an outcome kind was never reached");

    if (errors == 0) $display("PASS tb_seq seed %0d", seed);
    else $display("FAIL tb_seq seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_seq: simulation timeout");
    $finish;
  end

endmodule
