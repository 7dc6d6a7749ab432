`include "tvn_tb_rng.svh"

module tb_ctx;
  import tvn_pkg::*;

  parameter int unsigned Z = 64;

  // figures from the interface specification
  localparam int Tags = 32;
  localparam int ReadIds = 32;
  localparam int Units = 8;
  localparam int OutputBeats = Z / 2;
  localparam int Guard = OutputBeats + 64;
  localparam int AtOnceCodes = Guard / 64;
  localparam int StreamDelay = OutputBeats + 2;
  localparam int StartWaitMax = 40;
  localparam int BudgetCodeMax = 65535;
  localparam int ReadsUsedMax = 127;
  localparam int TierRebuildValue = 5;
  localparam int TierFailValue = 6;

  localparam int StOk = 0;
  localparam int StUncorrectable = 1;
  localparam int StErased = 2;
  localparam int StTimeout = 3;
  localparam int StCancelled = 4;

  typedef enum int {
    MIdle,
    MActive,
    MPending,
    MCommitted,
    MDone,
    MFinished
  } model_state_e;

  typedef struct {
    model_state_e state;
    int gen;
    int die;
    int page_addr;
    int cw_index;
    int page_type;
    int wl_group;
    int retry_budget;
    int stripe_enable;
    int stripe_index;
    longint accepted;
    longint budget;
    longint fire;
    longint stall_base;
    longint last_active;
    bit started;
    bit start_taken;
    bit killed;
    bit presented;
    bit allow_ok;
    bit allow_outcome;
    bit allow_timeout;
    bit allow_cancel;
    int outcome_status;
    int outcome_tier;
    bit outcome_failed;
    bit fail_counted;
    int reads;
    int tier;
    int reads_low;
    int reads_high;
    int tier_low;
    int tier_high;
    int corrected;
    int iterations;
    int start_wait;
  } model_context_t;

  typedef struct {
    bit valid;
    bit discard;
    int tag;
    int gen;
    int kind;
    int tier;
    int aux;
  } model_read_t;

  typedef struct {
    int tag;
    int gen;
    int corrected;
    int iterations;
    int verdict;
    longint taken;
  } response_t;

  typedef struct {
    longint due;
    int tag;
  } stream_t;

  typedef struct {
    int tag;
    int gen;
  } probe_t;

  typedef struct {
    int tag;
    int gen;
    int status;
    int tier;
    bit rebuild_failed;
  } outcome_t;

  typedef struct {
    longint taken;
    int die;
    int status;
    int tier;
  } stats_event_t;

  typedef struct {
    longint taken;
    int tag;
    int stripe_index;
  } accept_event_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cmd_tvalid;
  logic cmd_tready;
  logic [127:0] cmd_tdata;
  logic cpl_tvalid;
  logic cpl_tready;
  logic [63:0] cpl_tdata;

  tvn_start_if start_if ();
  tvn_outcome_if outcome_if ();
  tvn_read_alloc_if alloc_if ();
  tvn_read_lookup_if lookup_if ();
  tvn_commit_if commit_if ();
  tvn_committed_if committed_if ();
  tvn_kill_if kill_seq ();
  tvn_kill_if kill_syn ();
  tvn_kill_if kill_sched ();
  tvn_kill_if kill_ms ();
  tvn_kill_if kill_out ();
  tvn_kill_if kill_asm ();
  tvn_kill_if kill_trk ();
  tvn_kill_if kill_rbd ();
  tvn_accept_if accept_if ();
  tvn_config_if config_if ();
  tvn_event_if event_if ();
  tvn_stats_if stats_if ();

  always #5 clk = ~clk;

  tvn_ctx #(
      .Z(Z)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .cpl_tvalid(cpl_tvalid),
      .cpl_tready(cpl_tready),
      .cpl_tdata(cpl_tdata),
      .start(start_if),
      .outcome(outcome_if),
      .read_alloc(alloc_if),
      .read_lookup(lookup_if),
      .commit(commit_if),
      .committed(committed_if),
      .kill_seq(kill_seq),
      .kill_syn(kill_syn),
      .kill_sched(kill_sched),
      .kill_ms(kill_ms),
      .kill_out(kill_out),
      .kill_asm(kill_asm),
      .kill_trk(kill_trk),
      .kill_rbd(kill_rbd),
      .accept(accept_if),
      .config_bus(config_if),
      .events(event_if),
      .stats(stats_if)
  );

  bind tvn_fifo tvn_fifo_checker #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo_checker (.*);

  tvn_tb_rng rng;
  longint cycle;
  int errors;

  // reference model
  model_context_t ctx[Tags];
  model_read_t reads[ReadIds];
  response_t responses[$];
  stream_t streams[$];
  longint expect_busy_tag[$];
  longint expect_bad_opcode[$];
  longint expect_idle_cancel[$];
  stats_event_t expect_stats[$];
  accept_event_t expect_accept[$];
  longint expect_rebuild_done[$];
  longint expect_rebuild_fail[$];
  int timeout_events;
  int timeout_completions;
  longint stall_cycles;
  logic [Tags-1:0] busy_prev;
  bit quiet_prev;
  bit cpl_held;
  bit start_held;

  // unit models
  logic [Tags-1:0] busy_hold[Units];
  longint busy_until[Units][Tags];
  longint busy_until_last;
  logic [Tags-1:0] busy_force[Units];
  int busy_release_max;
  bit seq_live[Tags];
  int seq_gen[Tags];
  int seq_tier[Tags];
  bit commit_waiting;

  // knobs
  real p_command;
  real p_alloc;
  real p_outcome;
  real p_commit;
  real p_free;
  real p_discard;
  real p_discard_request;
  int alloc_focus;
  real p_stale;
  real p_cpl_ready;
  real p_start_ready;
  int reset_gap;
  int reset_left;
  bit draining;
  bit hold_cpl;
  bit hold_start;

  // directed actions by cycle
  logic [127:0] plan_command[longint];
  probe_t plan_commit[longint];
  outcome_t plan_outcome[longint];
  probe_t plan_discard[longint];
  bit plan_cpl_ready[longint];

  // coverage
  int n_accept;
  int n_busy_tag;
  int n_bad;
  int n_idle_cancel;
  int n_status[5];
  int n_kill;
  int n_start;
  int n_alloc;
  int n_alloc_stall;
  int n_grant;
  int n_notice;
  int n_refuse;
  int n_race;
  int n_at_once;
  int n_reset;
  int n_first_cycle;
  int n_read_on_take;
  int n_lookup;
  int n_discarded_lookup;
  int n_busy_wait;
  int n_probe_grant;
  int n_probe_refuse;
  int n_max_budget;
  int n_waiting_max;
  int n_discard_request;
  int n_discard_request_multi;
  int n_stats;
  int n_idle_new_units;
  int n_idle_late;
  int n_accept_seen;
  int n_rebuild_done;
  int n_rebuild_fail;
  int n_fail_dropped;
  int n_saturated;

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    $display("ctx_unit: FAIL (stopped at the first error)");
    $finish;
  endfunction

  function automatic void need(string name, int count, int minimum);
    if (count < minimum) fail($sformatf("only %0d %s, at least %0d needed", count, name, minimum));
  endfunction

  function automatic logic [127:0] make_command(int opcode, int tag, int die, int page_type,
                                                int wl_group, int page_addr, int cw_index,
                                                int retry_budget, int budget_code);
    logic [127:0] beat;
    beat = '0;
    beat[7:0] = 8'(opcode);
    beat[12:8] = 5'(tag);
    beat[20:16] = 5'(die);
    beat[26:24] = 3'(page_type);
    beat[30:28] = 3'(wl_group);
    beat[55:32] = 24'(page_addr);
    beat[65:64] = 2'(cw_index);
    beat[77:72] = 6'(retry_budget);
    beat[95:80] = 16'(budget_code);
    return beat;
  endfunction

  function automatic logic [127:0] with_stripe(logic [127:0] beat, int stripe_enable,
                                               int stripe_index);
    beat[96] = 1'(stripe_enable);
    beat[103:100] = 4'(stripe_index);
    return beat;
  endfunction

  function automatic logic [127:0] random_read(int tag, int budget_code);
    logic [127:0] beat;
    beat = make_command(
        1,
        tag,
        rng.range(
            0, 31
        ),
        rng.range(
            0, 6
        ),
        rng.range(
            0, 7
        ),
        int'(rng.next() & 24'hffffff),
        rng.range(
            0, 3
        ),
        rng.range(
            0, 63
        ),
        budget_code
    );
    // reserved bits carry noise, which the block must ignore
    beat[127:104] = 24'(rng.next());
    beat[99:97] = 3'(rng.next());
    beat[15:13] = 3'(rng.next());
    return with_stripe(beat, rng.range(0, 1), rng.range(0, 15));
  endfunction

  function automatic int random_budget_code();
    int pick;
    pick = rng.range(0, 9);
    if (pick < 4) return rng.range(0, AtOnceCodes + 3);
    if (pick < 8) return rng.range(AtOnceCodes, 60);
    return rng.range(100, 3000);
  endfunction

  function automatic int any_unit_busy(int tag);
    for (int u = 0; u < Units; u++) begin
      if (busy_hold[u][tag] || busy_force[u][tag] || cycle < busy_until[u][tag]) return 1;
    end
    return 0;
  endfunction

  function automatic int busy_tag_count();
    int n = 0;
    for (int t = 0; t < Tags; t++) if (ctx[t].state != MIdle) n++;
    return n;
  endfunction

  function automatic int pick_free_tag();
    int start = rng.range(0, Tags - 1);
    for (int k = 0; k < Tags; k++) begin
      if (ctx[(start+k)%Tags].state == MIdle && !any_unit_busy((start + k) % Tags)) begin
        return (start + k) % Tags;
      end
    end
    return start;
  endfunction

  function automatic int pick_live_tag();
    int start = rng.range(0, Tags - 1);
    for (int k = 0; k < Tags; k++) if (seq_live[(start+k)%Tags]) return (start + k) % Tags;
    return -1;
  endfunction

  function automatic int pick_valid_read();
    int start = rng.range(0, ReadIds - 1);
    for (int k = 0; k < ReadIds; k++)
    if (reads[(start+k)%ReadIds].valid) return (start + k) % ReadIds;
    return -1;
  endfunction

  function automatic void release_units(int tag, int delay_max);
    for (int u = 0; u < Units; u++) begin
      if (busy_hold[u][tag]) begin
        busy_hold[u][tag]  = 1'b0;
        busy_until[u][tag] = cycle + longint'(rng.range(0, delay_max));
        if (busy_until[u][tag] > busy_until_last) busy_until_last = busy_until[u][tag];
      end
    end
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < Tags; t++) begin
      ctx[t] = '{state: MIdle, default: 0};
      ctx[t].state = MIdle;
      seq_live[t] = 1'b0;
      for (int u = 0; u < Units; u++) begin
        busy_hold[u][t]  = 1'b0;
        busy_until[u][t] = 0;
      end
    end
    for (int r = 0; r < ReadIds; r++) reads[r] = '{default: 0};
    responses.delete();
    streams.delete();
    expect_busy_tag.delete();
    expect_bad_opcode.delete();
    expect_idle_cancel.delete();
    expect_stats.delete();
    expect_accept.delete();
    expect_rebuild_done.delete();
    expect_rebuild_fail.delete();
    timeout_events = 0;
    timeout_completions = 0;
    commit_waiting = 1'b0;
    cpl_held = 1'b0;
    start_held = 1'b0;
    busy_prev = '0;
    quiet_prev = 1'b1;
  endfunction

  // a terminal event set on an active context, grant handled by the caller
  function automatic void finish_context(int tag, bit outcome_hit, int status, int tier,
                                         bit fire_hit, bit cancel_hit);
    ctx[tag].state = MFinished;
    ctx[tag].allow_ok = 1'b0;
    ctx[tag].allow_outcome = outcome_hit;
    ctx[tag].allow_timeout = fire_hit;
    ctx[tag].allow_cancel = cancel_hit;
    ctx[tag].outcome_status = status;
    ctx[tag].outcome_tier = tier;
  endfunction

  function automatic void check_event_queue(ref longint queue[$], input bit seen, string name);
    if (seen) begin
      if (queue.size() == 0 || cycle - queue[0] > 2 || cycle - queue[0] < 1) begin
        fail($sformatf("unexpected %s event", name));
      end
      if (queue.size() != 0) void'(queue.pop_front());
    end
    if (queue.size() != 0 && cycle - queue[0] > 2) begin
      fail($sformatf("missing %s event", name));
      void'(queue.pop_front());
    end
  endfunction

  function automatic int saturated(int reads);
    return reads > ReadsUsedMax ? ReadsUsedMax : reads;
  endfunction

  function automatic void check_completion(logic [63:0] beat);
    int tag;
    int status;
    int tier;
    int iterations;
    int reads_used;
    int corrected;
    longint limit;
    tag = int'(beat[4:0]);
    status = int'(beat[10:8]);
    tier = int'(beat[14:12]);
    iterations = int'(beat[21:16]);
    reads_used = int'(beat[30:24]);
    corrected = int'(beat[47:32]);
    if (beat[7:5] != 0 || beat[11] || beat[15] || beat[23:22] != 0 || beat[31]
        || beat[63:48] != 0) begin
      fail($sformatf("completion %h has reserved bits set", beat));
    end
    if (ctx[tag].presented || !(ctx[tag].state inside {MDone, MFinished})) begin
      fail($sformatf("completion for tag %0d in model state %s", tag, ctx[tag].state.name()));
      return;
    end
    limit = ctx[tag].accepted + ctx[tag].budget + (stall_cycles - ctx[tag].stall_base);
    if (cycle > limit) begin
      fail($sformatf("tag %0d completion at %0d, budget ends at %0d", tag, cycle, limit));
    end
    if (reads_used < saturated(
            ctx[tag].reads_low
        ) || reads_used > saturated(
            ctx[tag].reads_high
        )) begin
      fail($sformatf(
           "tag %0d reads_used %0d, expected %0d to %0d",
           tag,
           reads_used,
           saturated(
               ctx[tag].reads_low
           ),
           saturated(
               ctx[tag].reads_high
           )
           ));
    end
    if (ctx[tag].state == MDone) begin
      if (status != StOk || corrected != ctx[tag].corrected
          || iterations != ctx[tag].iterations) begin
        fail($sformatf(
             "tag %0d completion %h, expected OK with %0d corrected, %0d iterations",
             tag,
             beat,
             ctx[tag].corrected,
             ctx[tag].iterations
             ));
      end
      if (tier < ctx[tag].tier_low || tier > ctx[tag].tier_high) begin
        fail($sformatf(
             "tag %0d tier %0d, expected %0d to %0d",
             tag,
             tier,
             ctx[tag].tier_low,
             ctx[tag].tier_high
             ));
      end
    end else begin
      int tier_low = ctx[tag].tier_low;
      int tier_high = ctx[tag].tier_high;
      if (ctx[tag].allow_outcome && status == ctx[tag].outcome_status) begin
        tier_low = tier_low > ctx[tag].outcome_tier ? tier_low : ctx[tag].outcome_tier;
        tier_high = tier_high > ctx[tag].outcome_tier ? tier_high : ctx[tag].outcome_tier;
        ctx[tag].allow_timeout = 1'b0;
        ctx[tag].allow_cancel = 1'b0;
      end else if (ctx[tag].allow_timeout && status == StTimeout) begin
        ctx[tag].allow_outcome = 1'b0;
        ctx[tag].allow_cancel  = 1'b0;
      end else if (ctx[tag].allow_cancel && status == StCancelled) begin
        ctx[tag].allow_outcome = 1'b0;
        ctx[tag].allow_timeout = 1'b0;
      end else begin
        fail($sformatf(
             "tag %0d status %0d not allowed (outcome %0d/%0d timeout %0d cancel %0d)",
             tag,
             status,
             ctx[tag].allow_outcome,
             ctx[tag].outcome_status,
             ctx[tag].allow_timeout,
             ctx[tag].allow_cancel
             ));
      end
      if (corrected != 0 || iterations != 0) begin
        fail($sformatf("tag %0d status %0d carries corrected or iterations", tag, status));
      end
      if (tier < tier_low || tier > tier_high) begin
        fail($sformatf("tag %0d tier %0d, expected %0d to %0d", tag, tier, tier_low, tier_high));
      end
    end
    if (status == StTimeout) begin
      timeout_completions++;
      if (timeout_events < timeout_completions) fail("timeout completion before its event");
    end
    if (status < 5) n_status[status]++;
    if (status == StUncorrectable && tier != TierFailValue) begin
      fail($sformatf("tag %0d uncorrectable at tier %0d", tag, tier));
    end
    if (reads_used == ReadsUsedMax && ctx[tag].reads_low > ReadsUsedMax) n_saturated++;
    ctx[tag].presented = 1'b1;
  endfunction

  // one cycle of the model, on the values seen before the clock edge
  function automatic void model_cycle();
    model_state_e pre_state[Tags];
    int pre_gen[Tags];
    int pre_reads[Tags];
    int pre_tier[Tags];
    logic [127:0] c;
    bit cmd_take;
    int c_tag;
    int c_opcode;
    bit c_read;
    bit c_cancel;
    bit alloc_take;
    bit commit_take;
    bit outcome_take;
    bit fail_counted_now;
    bit cpl_take;
    int cpl_tag;
    logic [Tags-1:0] busy_now;
    bit quiet_now;

    if (!rst_n) begin
      if (cmd_tready || cpl_tvalid || alloc_if.ready || commit_if.req_ready || outcome_if.ready ||
          committed_if.valid) begin
        fail("a port is open during reset");
      end
      model_reset();
      return;
    end

    for (int t = 0; t < Tags; t++) begin
      pre_state[t] = ctx[t].state;
      pre_gen[t]   = ctx[t].gen;
      pre_reads[t] = ctx[t].reads;
      pre_tier[t]  = ctx[t].tier;
      if (pre_state[t] == MActive) ctx[t].last_active = cycle;
      busy_now[t] = kill_seq.busy[t] | kill_syn.busy[t] | kill_sched.busy[t] | kill_ms.busy[t]
          | kill_out.busy[t] | kill_asm.busy[t] | kill_trk.busy[t] | kill_rbd.busy[t];
    end

    // combinational outputs
    if (!cmd_tready) fail("cmd_tready low out of reset");
    begin
      bit any_free = 1'b0;
      bit any_valid = 1'b0;
      for (int r = 0; r < ReadIds; r++) begin
        if (reads[r].valid) any_valid = 1'b1;
        else any_free = 1'b1;
      end
      if (alloc_if.ready !== any_free) fail("read allocation ready disagrees with free IDs");
      if (alloc_if.ready && reads[alloc_if.read_id].valid) fail("allocated read ID is in use");
      // IDLE rises one cycle after the last busy tag, read ID and unit busy bit have ended
      quiet_now = busy_tag_count() == 0 && !any_valid && busy_now == '0;
      if (config_if.idle !== (busy_tag_count() == 0 && !any_valid && quiet_prev)) begin
        fail($sformatf(
             "idle %0d with %0d busy tags, quiet the cycle before %0d",
             config_if.idle,
             busy_tag_count(),
             quiet_prev
             ));
      end
      if (quiet_now && !quiet_prev) n_idle_late++;
      if (busy_tag_count() == 0 && !any_valid
          && (kill_asm.busy | kill_trk.busy | kill_rbd.busy) != '0
          && (kill_seq.busy | kill_syn.busy | kill_sched.busy | kill_ms.busy | kill_out.busy) == '0) begin
        n_idle_new_units++;
      end
      if (int'(config_if.busy_count) != busy_tag_count()) begin
        fail($sformatf("busy count %0d, expected %0d", config_if.busy_count, busy_tag_count()));
      end
    end
    begin
      int id = int'(lookup_if.id);
      read_entry_t entry;
      entry = lookup_if.entry;
      n_lookup++;
      if (entry.valid !== reads[id].valid) begin
        fail($sformatf("lookup %0d valid %0d, expected %0d", id, entry.valid, reads[id].valid));
      end else if (reads[id].valid) begin
        if (entry.discard !== reads[id].discard || int'(entry.tag) != reads[id].tag
            || int'(entry.gen) != reads[id].gen || int'(entry.kind) != reads[id].kind
            || int'(entry.tier) != reads[id].tier || int'(entry.aux) != reads[id].aux) begin
          fail($sformatf(
               "lookup %0d gives %p, expected discard %0d tag %0d gen %0d kind %0d tier %0d aux %0h",
               id,
               entry,
               reads[id].discard,
               reads[id].tag,
               reads[id].gen,
               reads[id].kind,
               reads[id].tier,
               reads[id].aux
               ));
        end
        if (reads[id].discard) n_discarded_lookup++;
      end
    end

    // events
    check_event_queue(expect_busy_tag, event_if.events.busy_tag, "busy_tag");
    check_event_queue(expect_bad_opcode, event_if.events.bad_opcode, "bad_opcode");
    check_event_queue(expect_idle_cancel, event_if.events.idle_cancel, "idle_cancel");
    if (event_if.events.unknown_id || event_if.events.bad_length || event_if.events.read_fault
        || event_if.events.miscorrection) begin
      fail("context manager raised another unit's event");
    end
    if (event_if.events.rebuild_start || event_if.events.stripe_mismatch
        || event_if.events.rebuild_crc) begin
      fail("context manager raised a rebuild event of another unit");
    end
    if (event_if.events.timeout) timeout_events++;

    // rebuilt completions, the cycle after the beat is taken
    if (event_if.events.rebuild_done) begin
      if (expect_rebuild_done.size() == 0 || expect_rebuild_done[0] != cycle - 1) begin
        fail("rebuild_done with no rebuilt completion taken in the cycle before");
      end else begin
        void'(expect_rebuild_done.pop_front());
        n_rebuild_done++;
      end
    end
    if (expect_rebuild_done.size() != 0 && expect_rebuild_done[0] < cycle - 1) begin
      fail("rebuilt completion taken with no rebuild_done");
      void'(expect_rebuild_done.pop_front());
    end

    // failed rebuilds, the cycle after their outcome ends the request
    if (event_if.events.rebuild_fail) begin
      if (expect_rebuild_fail.size() == 0 || expect_rebuild_fail[0] != cycle - 1) begin
        fail("rebuild_fail with no failed rebuild ending a request in the cycle before");
      end else begin
        void'(expect_rebuild_fail.pop_front());
        n_rebuild_fail++;
      end
    end
    if (expect_rebuild_fail.size() != 0 && expect_rebuild_fail[0] < cycle - 1) begin
      fail("failed rebuild ended a request with no rebuild_fail");
      void'(expect_rebuild_fail.pop_front());
    end

    // accepted reads toward the rebuild unit, the cycle after acceptance
    if (accept_if.valid) begin
      if (expect_accept.size() == 0 || expect_accept[0].taken != cycle - 1) begin
        fail("accept pulse with no read accepted in the cycle before");
      end else begin
        accept_event_t a = expect_accept.pop_front();
        if (int'(accept_if.tag) != a.tag || int'(accept_if.stripe_index) != a.stripe_index) begin
          fail($sformatf(
               "accept tag %0d stripe %0d, expected %0d %0d",
               accept_if.tag,
               accept_if.stripe_index,
               a.tag,
               a.stripe_index
               ));
        end
        n_accept_seen++;
      end
    end
    if (expect_accept.size() != 0 && expect_accept[0].taken < cycle - 1) begin
      fail("read accepted with no accept pulse");
      void'(expect_accept.pop_front());
    end

    // completion statistics, one cycle after the beat is taken
    if (stats_if.done_valid) begin
      if (expect_stats.size() == 0 || expect_stats[0].taken != cycle - 1) begin
        fail("statistics event with no completion taken in the cycle before");
      end else begin
        stats_event_t e = expect_stats.pop_front();
        if (int'(stats_if.done_die) != e.die || int'(stats_if.done_status) != e.status
            || int'(stats_if.done_tier) != e.tier) begin
          fail($sformatf(
               "statistics event die %0d status %0d tier %0d, expected %0d %0d %0d",
               stats_if.done_die,
               stats_if.done_status,
               stats_if.done_tier,
               e.die,
               e.status,
               e.tier
               ));
        end
        n_stats++;
      end
    end
    if (expect_stats.size() != 0 && expect_stats[0].taken < cycle - 1) begin
      fail("completion taken with no statistics event");
      void'(expect_stats.pop_front());
    end

    // commit responses, and the sequencer's notice of each grant
    if (committed_if.valid && !(commit_if.rsp_valid && commit_if.rsp_grant))
      fail($sformatf("grant notice for tag %0d without a grant", committed_if.tag));
    if (commit_if.rsp_valid) begin
      if (responses.size() == 0) begin
        fail("commit response without a request");
      end else begin
        response_t r = responses.pop_front();
        if (r.verdict == 1 && !commit_if.rsp_grant) fail($sformatf("tag %0d refused", r.tag));
        if (r.verdict == 0 && commit_if.rsp_grant) fail($sformatf("tag %0d granted", r.tag));
        if (commit_if.rsp_grant && !(committed_if.valid && int'(committed_if.tag) == r.tag &&
                                     int'(committed_if.gen) == r.gen))
          fail($sformatf("grant of tag %0d generation %0d without its notice (valid %0d tag %0d gen %0d)",
                         r.tag, r.gen, committed_if.valid, committed_if.tag, committed_if.gen));
        if (commit_if.rsp_grant && committed_if.valid) n_notice++;
        if (r.verdict == 2) begin
          if (commit_if.rsp_grant) begin
            ctx[r.tag].state = MCommitted;
          end else begin
            ctx[r.tag].state = MFinished;
          end
        end
        if (r.gen == ctx[r.tag].gen && r.taken == ctx[r.tag].fire - 1 && commit_if.rsp_grant) begin
          n_probe_grant++;
        end
        if (r.gen == ctx[r.tag].gen && r.taken == ctx[r.tag].fire + 1 && !commit_if.rsp_grant) begin
          n_probe_refuse++;
        end
        if (commit_if.rsp_grant) begin
          n_grant++;
          streams.push_back('{due: cycle + StreamDelay, tag: r.tag});
        end else begin
          n_refuse++;
        end
        commit_waiting = 1'b0;
      end
    end
    if (responses.size() != 0 && cycle - responses[0].taken > 2) begin
      fail("commit request not answered within two cycles");
      void'(responses.pop_front());
      commit_waiting = 1'b0;
    end

    // kill
    if (kill_seq.valid) begin
      int t = int'(kill_seq.tag);
      int g = int'(kill_seq.gen);
      n_kill++;
      if (!kill_syn.valid || !kill_sched.valid || !kill_ms.valid || !kill_out.valid
          || !kill_asm.valid || !kill_trk.valid || !kill_rbd.valid
          || kill_syn.tag != kill_seq.tag || kill_sched.tag != kill_seq.tag
          || kill_ms.tag != kill_seq.tag || kill_out.tag != kill_seq.tag
          || kill_asm.tag != kill_seq.tag || kill_trk.tag != kill_seq.tag
          || kill_rbd.tag != kill_seq.tag
          || kill_syn.gen != kill_seq.gen || kill_out.gen != kill_seq.gen
          || kill_sched.gen != kill_seq.gen || kill_ms.gen != kill_seq.gen
          || kill_asm.gen != kill_seq.gen || kill_trk.gen != kill_seq.gen
          || kill_rbd.gen != kill_seq.gen) begin
        fail("kill differs between units");
      end
      if (!(ctx[t].state inside {MFinished, MPending}) || ctx[t].gen != g || ctx[t].killed
          || !(ctx[t].allow_timeout || ctx[t].allow_cancel)) begin
        fail($sformatf("kill of tag %0d gen %0d in model state %s", t, g, ctx[t].state.name()));
      end
      if (ctx[t].started && !ctx[t].start_taken) fail("kill overtook the start of its context");
      ctx[t].killed = 1'b1;
      for (int r = 0; r < ReadIds; r++) begin
        if (reads[r].valid && reads[r].tag == t && reads[r].gen == g) reads[r].discard = 1'b1;
      end
      seq_live[t] = 1'b0;
      release_units(t, busy_release_max);
    end else if (kill_syn.valid || kill_sched.valid || kill_ms.valid || kill_out.valid
                 || kill_asm.valid || kill_trk.valid || kill_rbd.valid) begin
      fail("kill differs between units");
    end

    // ladder start
    if (start_if.valid && !start_held) begin
      int t = int'(start_if.req.tag);
      request_t q;
      q = start_if.req;
      if (ctx[t].started || int'(q.gen) != ctx[t].gen || ctx[t].last_active < cycle - 1) begin
        fail($sformatf("start of tag %0d gen %0d not expected", t, q.gen));
      end
      if (busy_prev[t]) fail($sformatf("start of tag %0d while a unit is busy with it", t));
      if (int'(q.die) != ctx[t].die || int'(q.page_addr) != ctx[t].page_addr
          || int'(q.cw_index) != ctx[t].cw_index || int'(q.page_type) != ctx[t].page_type
          || int'(q.wl_group) != ctx[t].wl_group || int'(q.retry_budget) != ctx[t].retry_budget
          || int'(q.stripe_enable) != ctx[t].stripe_enable
          || int'(q.stripe_index) != ctx[t].stripe_index) begin
        fail($sformatf("start of tag %0d carries the wrong request", t));
      end
      ctx[t].started = 1'b1;
      n_start++;
    end
    if (start_if.valid && start_if.ready) begin
      int t = int'(start_if.req.tag);
      ctx[t].start_taken = 1'b1;
      seq_live[t] = 1'b1;
      seq_gen[t] = ctx[t].gen;
      seq_tier[t] = 0;
      for (int u = 0; u < Units; u++) busy_hold[u][t] = u == 0 || rng.chance(0.5);
    end
    start_held = start_if.valid && !start_if.ready;

    // start progress
    for (int t = 0; t < Tags; t++) begin
      if (pre_state[t] == MActive && !ctx[t].started && !busy_now[t] && start_if.ready) begin
        ctx[t].start_wait++;
        if (ctx[t].start_wait == StartWaitMax) fail($sformatf("start of tag %0d starved", t));
      end else begin
        ctx[t].start_wait = 0;
      end
    end

    // read tracker, where a discard request leaves a read allocated in its cycle alone
    if (alloc_if.discard_request_valid) begin
      int hits = 0;
      for (int r = 0; r < ReadIds; r++) begin
        if (reads[r].valid && reads[r].tag == int'(alloc_if.discard_tag)
            && reads[r].gen == int'(alloc_if.discard_gen)) begin
          if (!reads[r].discard) hits++;
          reads[r].discard = 1'b1;
        end
      end
      n_discard_request++;
      if (hits > 1) n_discard_request_multi++;
    end
    alloc_take = alloc_if.valid && alloc_if.ready;
    if (alloc_take) begin
      int t = int'(alloc_if.tag);
      int id = int'(alloc_if.read_id);
      bit live = pre_state[t] == MActive && pre_gen[t] == int'(alloc_if.gen);
      reads[id] = '{
          valid: 1'b1,
          discard: !live,
          tag: t,
          gen: int'(alloc_if.gen),
          kind: int'(alloc_if.kind),
          tier: int'(alloc_if.tier),
          aux: int'(alloc_if.aux)
      };
      n_alloc++;
      if (live) begin
        ctx[t].reads++;
        if (int'(alloc_if.tier) > ctx[t].tier) ctx[t].tier = int'(alloc_if.tier);
      end
    end else if (alloc_if.valid) begin
      n_alloc_stall++;
    end
    if (lookup_if.free_valid) reads[lookup_if.free_id].valid = 1'b0;
    if (alloc_if.discard_valid && reads[alloc_if.discard_id].valid) begin
      reads[alloc_if.discard_id].discard = 1'b1;
    end

    // commands
    c = cmd_tdata;
    cmd_take = cmd_tvalid && cmd_tready;
    c_tag = int'(c[12:8]);
    c_opcode = int'(c[7:0]);
    c_read = cmd_take && c_opcode == 1 && c[26:24] != 3'd7;
    c_cancel = cmd_take && c_opcode == 2;
    if (cmd_take && !c_read && !c_cancel) begin
      expect_bad_opcode.push_back(cycle);
      n_bad++;
    end
    if (c_read && pre_state[c_tag] != MIdle) begin
      expect_busy_tag.push_back(cycle);
      n_busy_tag++;
    end
    if (c_cancel && pre_state[c_tag] == MIdle) begin
      expect_idle_cancel.push_back(cycle);
      n_idle_cancel++;
    end

    // terminal events on active contexts
    commit_take = commit_if.req_valid && commit_if.req_ready;
    outcome_take = outcome_if.valid && outcome_if.ready;
    fail_counted_now = 1'b0;
    for (int t = 0; t < Tags; t++) begin
      bit grant_hit;
      bit outcome_hit;
      bit fire_hit;
      bit cancel_hit;
      int hits;
      if (pre_state[t] != MActive) continue;
      grant_hit = commit_take && int'(commit_if.req_tag) == t && int'(commit_if.req_gen) == pre_gen[t];
      outcome_hit = outcome_take && int'(outcome_if.tag) == t && int'(outcome_if.gen) == pre_gen[t];
      fire_hit = cycle == ctx[t].fire;
      cancel_hit = c_cancel && c_tag == t;
      hits = int'(outcome_hit) + int'(fire_hit) + int'(cancel_hit);
      if (!grant_hit && hits == 0) continue;
      ctx[t].reads_low  = pre_reads[t];
      ctx[t].tier_low   = pre_tier[t];
      ctx[t].reads_high = ctx[t].reads;
      ctx[t].tier_high  = ctx[t].tier;
      if (int'(grant_hit) + hits > 1) n_race++;
      finish_context(t, outcome_hit, int'(outcome_if.status), int'(outcome_if.tier), fire_hit,
                     cancel_hit);

      // the outcome goes ahead of a timeout or cancel of its cycle, a grant ahead of it
      ctx[t].outcome_failed = outcome_hit && outcome_if.rebuild_failed;
      ctx[t].fail_counted   = ctx[t].outcome_failed && !grant_hit;
      if (ctx[t].fail_counted) begin
        expect_rebuild_fail.push_back(cycle);
        fail_counted_now = 1'b1;
      end
      if (grant_hit) begin
        ctx[t].corrected = int'(commit_if.req_corrected);
        ctx[t].iterations = int'(commit_if.req_iterations);
        ctx[t].state = hits == 0 ? MCommitted : MPending;
      end
    end
    if (outcome_take && outcome_if.rebuild_failed) begin
      int t = int'(outcome_if.tag);
      if (int'(outcome_if.gen) == pre_gen[t] && !fail_counted_now) n_fail_dropped++;
    end
    if (commit_take) begin
      int t = int'(commit_if.req_tag);
      int verdict = 0;
      if (pre_state[t] == MActive && int'(commit_if.req_gen) == pre_gen[t]) begin
        verdict = ctx[t].state == MCommitted ? 1 : 2;
      end
      responses.push_back(
          '{tag: t, gen: int'(commit_if.req_gen), corrected: int'(commit_if.req_corrected),
          iterations: int'(commit_if.req_iterations), verdict: verdict, taken: cycle});
      commit_waiting = 1'b1;
    end

    // output stream end
    if (commit_if.done_valid) begin
      int t = int'(commit_if.done_tag);
      if (ctx[t].state != MCommitted) fail($sformatf("done for tag %0d not committed", t));
      ctx[t].state = MDone;
    end

    // completions
    cpl_take = cpl_tvalid && cpl_tready;
    cpl_tag  = int'(cpl_tdata[4:0]);
    if (cpl_tvalid && !cpl_held) check_completion(cpl_tdata);
    if (cpl_take) begin
      int status = int'(cpl_tdata[10:8]);
      bit kill_expected = status == StTimeout || status == StCancelled;
      if (ctx[cpl_tag].killed != kill_expected) begin
        fail($sformatf("tag %0d status %0d with kill %0d", cpl_tag, status, ctx[cpl_tag].killed));
      end
      if (cmd_take && c_tag == cpl_tag) n_read_on_take++;
      expect_stats.push_back('{taken: cycle, die: ctx[cpl_tag].die, status: status,
                             tier: int'(cpl_tdata[14:12])});
      if (status == StOk && int'(cpl_tdata[14:12]) == TierRebuildValue) begin
        expect_rebuild_done.push_back(cycle);
      end
      if (ctx[cpl_tag].fail_counted != (status == StUncorrectable && ctx[cpl_tag].outcome_failed))
      begin
        fail($sformatf(
             "tag %0d status %0d with failed rebuild outcome %0d and count %0d",
             cpl_tag,
             status,
             ctx[cpl_tag].outcome_failed,
             ctx[cpl_tag].fail_counted
             ));
      end
      ctx[cpl_tag].state = MIdle;
      ctx[cpl_tag].presented = 1'b0;
      seq_live[cpl_tag] = 1'b0;
      release_units(cpl_tag, busy_release_max);
    end
    cpl_held = cpl_tvalid && !cpl_tready;

    // acceptance, after the tag's old completion has been looked at
    if (c_read && pre_state[c_tag] == MIdle) begin
      int code = int'(c[95:80]);
      longint budget = 64 * (longint'(code) + 1);
      ctx[c_tag] = '{state: MIdle, default: 0};
      ctx[c_tag].gen = (pre_gen[c_tag] + 1) % 16;
      ctx[c_tag].die = int'(c[20:16]);
      ctx[c_tag].page_addr = int'(c[55:32]);
      ctx[c_tag].cw_index = int'(c[65:64]);
      ctx[c_tag].page_type = int'(c[26:24]);
      ctx[c_tag].wl_group = int'(c[30:28]);
      ctx[c_tag].retry_budget = int'(c[77:72]);
      ctx[c_tag].stripe_enable = int'(c[96]);
      ctx[c_tag].stripe_index = int'(c[103:100]);
      expect_accept.push_back('{taken: cycle, tag: c_tag, stripe_index: int'(c[103:100])});
      ctx[c_tag].accepted = cycle;
      ctx[c_tag].budget = budget;
      ctx[c_tag].stall_base = stall_cycles;
      ctx[c_tag].last_active = -10;
      n_accept++;
      if (code == BudgetCodeMax) n_max_budget++;
      if (budget <= Guard) begin
        ctx[c_tag].state = MFinished;
        ctx[c_tag].allow_timeout = 1'b1;
        ctx[c_tag].fire = cycle;
        n_at_once++;
      end else begin
        ctx[c_tag].state = MActive;
        ctx[c_tag].fire  = cycle + budget - Guard;
      end
    end

    // completions that can no longer arrive in time
    begin
      int waiting = 0;
      for (int t = 0; t < Tags; t++) begin
        if (ctx[t].state inside {MFinished, MDone} && !ctx[t].presented) waiting++;
      end
      if (waiting > n_waiting_max) n_waiting_max = waiting;
    end
    for (int t = 0; t < Tags; t++) begin
      if (ctx[t].state != MIdle && !ctx[t].presented
          && cycle == ctx[t].accepted + ctx[t].budget + (stall_cycles - ctx[t].stall_base) + 1) begin
        fail($sformatf("tag %0d has no completion within its budget", t));
      end
    end

    if (!cpl_tready) stall_cycles++;
    busy_prev  = busy_now;
    quiet_prev = quiet_now;
  endfunction

  // stimulus for the next cycle
  task automatic drive_next();
    longint next = cycle;
    bit next_rst_n;

    next_rst_n = 1'b1;
    if (reset_left > 0) begin
      reset_left--;
      next_rst_n = 1'b0;
    end else if (reset_gap > 0 && !draining && rng.below(reset_gap) == 0) begin
      reset_left = rng.range(0, 4);
      next_rst_n = 1'b0;
      n_reset++;
    end
    rst_n <= next_rst_n;

    // command
    cmd_tvalid <= 1'b0;
    cmd_tdata <= 128'(rng.next());
    if (plan_command.exists(next)) begin
      cmd_tvalid <= 1'b1;
      cmd_tdata  <= plan_command[next];
      plan_command.delete(next);
    end else if (next_rst_n && !rst_n) begin
      cmd_tvalid <= 1'b1;
      cmd_tdata  <= random_read(rng.range(0, Tags - 1), random_budget_code());
      n_first_cycle++;
    end else if (!draining && rng.chance(p_command)) begin
      int kind = rng.range(0, 19);
      cmd_tvalid <= 1'b1;
      if (kind < 12) begin
        cmd_tdata <=
            random_read(kind < 10 ? pick_free_tag() : rng.range(0, Tags - 1), random_budget_code());
      end else if (kind < 17) begin
        cmd_tdata <= make_command(
            2,
            kind < 16 && pick_live_tag() >= 0 ? pick_live_tag() : rng.range(
                0, Tags - 1
            ),
            0,
            rng.range(
                0, 7
            ),
            0,
            0,
            0,
            0,
            0
        );
      end else if (kind < 19) begin
        cmd_tdata <= make_command(rng.range(3, 255), rng.range(0, Tags - 1), 0, 0, 0, 0, 0, 0, 0);
      end else begin
        cmd_tdata <= make_command(1, pick_free_tag(), 0, 7, 0, 0, 0, 0, 20);
      end
    end else if (draining && busy_tag_count() != 0) begin
      for (int t = 0; t < Tags; t++) begin
        if (ctx[t].state == MActive) begin
          cmd_tvalid <= 1'b1;
          cmd_tdata  <= make_command(2, t, 0, 0, 0, 0, 0, 0, 0);
          break;
        end
      end
    end

    // recovery sequencer
    if (!(alloc_if.valid && !alloc_if.ready) || !next_rst_n) begin
      alloc_if.valid <= 1'b0;
      if (next_rst_n && rng.chance(p_alloc)) begin
        int t = alloc_focus >= 0 && seq_live[alloc_focus] ? alloc_focus : pick_live_tag();
        bit stale = t < 0 || rng.chance(p_stale);
        if (stale) t = rng.range(0, Tags - 1);
        alloc_if.valid <= 1'b1;
        alloc_if.tag   <= 5'(t);
        alloc_if.gen   <= stale ? 4'(rng.next()) : 4'(seq_gen[t]);
        alloc_if.kind  <= read_kind_e'(rng.range(0, 2));
        if (!stale && seq_tier[t] < TierRebuildValue && rng.chance(0.3)) seq_tier[t]++;
        alloc_if.tier <= tier_e'(stale ? rng.range(0, TierRebuildValue) : seq_tier[t]);
        alloc_if.aux  <= read_aux_t'(rng.next());
      end
    end
    outcome_if.valid <= 1'b0;
    outcome_if.tag <= 5'(rng.next());
    outcome_if.rebuild_failed <= rng.chance(0.5);
    if (plan_outcome.exists(next)) begin
      outcome_t o = plan_outcome[next];
      plan_outcome.delete(next);
      outcome_if.valid <= 1'b1;
      outcome_if.tag <= 5'(o.tag);
      outcome_if.gen <= 4'(o.gen);
      outcome_if.status <= status_e'(o.status);
      outcome_if.tier <= tier_e'(o.tier);
      outcome_if.rebuild_failed <= o.rebuild_failed;
    end else if (next_rst_n && rng.chance(p_outcome)) begin
      int t = pick_live_tag();
      bit stale = t < 0 || rng.chance(p_stale);
      if (stale) t = rng.range(0, Tags - 1);
      outcome_if.valid <= 1'b1;
      outcome_if.tag   <= 5'(t);
      outcome_if.gen   <= stale ? 4'(rng.next()) : 4'(seq_gen[t]);
      // a request in the rebuild tier ends uncorrectable, never erased
      if (rng.chance(0.5) || (!stale && seq_tier[t] == TierRebuildValue)) begin
        outcome_if.status <= StatusUncorrectable;
        outcome_if.tier <= TierFail;
        outcome_if.rebuild_failed <= (!stale && seq_tier[t] == TierRebuildValue) || rng.chance(0.3);
      end else begin
        outcome_if.status <= StatusErased;
        outcome_if.tier <= tier_e'(stale ? 0 : seq_tier[t]);
        outcome_if.rebuild_failed <= 1'b0;
      end
    end
    alloc_if.discard_valid <= 1'b0;
    if (rng.chance(p_discard)) begin
      int r = pick_valid_read();
      if (r >= 0) begin
        alloc_if.discard_valid <= 1'b1;
        alloc_if.discard_id <= 5'(r);
      end
    end
    alloc_if.discard_request_valid <= 1'b0;
    alloc_if.discard_tag <= 5'(rng.next());
    alloc_if.discard_gen <= 4'(rng.next());
    if (plan_discard.exists(next)) begin
      alloc_if.discard_request_valid <= 1'b1;
      alloc_if.discard_tag <= 5'(plan_discard[next].tag);
      alloc_if.discard_gen <= 4'(plan_discard[next].gen);
      plan_discard.delete(next);
    end else if (next_rst_n && rng.chance(p_discard_request)) begin
      int r = pick_valid_read();
      alloc_if.discard_request_valid <= 1'b1;
      if (r >= 0 && !rng.chance(p_stale)) begin
        alloc_if.discard_tag <= 5'(reads[r].tag);
        alloc_if.discard_gen <= 4'(reads[r].gen);
      end
    end

    // syndrome unit
    lookup_if.id <= 5'(rng.next());
    lookup_if.free_valid <= 1'b0;
    if (rng.chance(p_free)) begin
      int r = pick_valid_read();
      if (r >= 0) begin
        lookup_if.free_valid <= 1'b1;
        lookup_if.free_id <= 5'(r);
      end
    end

    // output unit
    commit_if.req_valid  <= 1'b0;
    commit_if.done_valid <= 1'b0;
    if (streams.size() != 0 && streams[0].due == next) begin
      commit_if.done_valid <= 1'b1;
      commit_if.done_tag   <= 5'(streams[0].tag);
      void'(streams.pop_front());
    end
    if (plan_commit.exists(next)) begin
      probe_t p = plan_commit[next];
      plan_commit.delete(next);
      commit_if.req_valid <= 1'b1;
      commit_if.req_tag <= 5'(p.tag);
      commit_if.req_gen <= 4'(p.gen);
      commit_if.req_corrected <= 16'(rng.next());
      commit_if.req_iterations <= 6'(rng.range(0, 20));
    end else if (next_rst_n && !commit_waiting && streams.size() == 0 && rng.chance(p_commit)) begin
      int t = pick_live_tag();
      bit stale = t < 0 || rng.chance(p_stale);
      if (stale) t = rng.range(0, Tags - 1);
      commit_if.req_valid <= 1'b1;
      commit_if.req_tag <= 5'(t);
      commit_if.req_gen <= stale ? 4'(rng.next()) : 4'(seq_gen[t]);
      commit_if.req_corrected <= 16'(rng.next());
      commit_if.req_iterations <= 6'(rng.range(0, 20));
      commit_waiting = 1'b1;
    end

    // host and sequencer readiness
    if (plan_cpl_ready.exists(next)) begin
      cpl_tready <= plan_cpl_ready[next];
      plan_cpl_ready.delete(next);
    end else begin
      cpl_tready <= hold_cpl ? 1'b0 : rng.chance(p_cpl_ready);
    end
    start_if.ready <= hold_start ? 1'b0 : rng.chance(p_start_ready);

    // busy vectors
    begin
      logic [Units-1:0][Tags-1:0] busy;
      for (int u = 0; u < Units; u++) begin
        busy[u] = busy_hold[u] | busy_force[u];
        if (next < busy_until_last) begin
          for (int t = 0; t < Tags; t++) if (next < busy_until[u][t]) busy[u][t] = 1'b1;
        end
      end
      kill_seq.busy <= busy[0];
      kill_syn.busy <= busy[1];
      kill_sched.busy <= busy[2];
      kill_ms.busy <= busy[3];
      kill_out.busy <= busy[4];
      kill_asm.busy <= busy[5];
      kill_trk.busy <= busy[6];
      kill_rbd.busy <= busy[7];
    end
  endtask

  // cycle watchdog: a run that has not finished by then has hung
  always @(posedge clk) begin
    if (cycle > ($test$plusargs("short") ? 64'd400_000 : 64'd6_000_000)) begin
      $display("ctx_unit: FAIL (cycle watchdog at cycle %0d)", cycle);
      $finish;
    end
  end

  // model and stimulus share one process so that their order is fixed
  initial begin
    forever begin
      @(posedge clk);
      model_cycle();
      cycle++;
      drive_next();
    end
  end

  task automatic idle_knobs();
    p_command = 0.0;
    p_alloc = 0.0;
    p_outcome = 0.0;
    p_commit = 0.0;
    p_free = 0.0;
    p_discard = 0.0;
    p_discard_request = 0.0;
    alloc_focus = -1;
    p_stale = 0.0;
    p_cpl_ready = 1.0;
    p_start_ready = 1.0;
    reset_gap = 0;
    busy_release_max = 4;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // stop new work, cancel what is left and wait for every completion
  task automatic drain(string phase);
    int waited = 0;
    draining = 1'b1;
    p_alloc = 0.0;
    p_outcome = 0.0;
    p_commit = 0.0;
    p_free = 0.3;
    p_cpl_ready = 1.0;
    p_start_ready = 1.0;
    hold_cpl = 1'b0;
    while ((busy_tag_count() != 0 || pick_valid_read() >= 0 || streams.size() != 0)
           && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(4);
    if (busy_tag_count() != 0)
      fail($sformatf("%s: %0d tags never completed", phase, busy_tag_count()));
    if (timeout_events != timeout_completions) begin
      fail($sformatf(
           "%s: %0d timeout events for %0d timeout completions",
           phase,
           timeout_events,
           timeout_completions
           ));
    end
    if (!config_if.idle) fail($sformatf("%s: block not idle after drain", phase));
    draining = 1'b0;
    $display("%-9s done at cycle %0d, %0d errors so far", phase, cycle, errors);
  endtask

  function automatic int next_gen(int tag);
    return (ctx[tag].gen + 1) % 16;
  endfunction

  task automatic accept_at(longint at, int tag, int code);
    plan_command[at] = random_read(tag, code);
  endtask

  // commit probes around the fire cycle
  task automatic budget_probe(int code);
    longint t0;
    longint d;
    @(negedge clk);
    t0 = cycle + 2;
    accept_at(t0, 0, code);
    accept_at(t0 + 1, 1, code);
    accept_at(t0 + 4, 2, code);
    d = 64 * (longint'(code) + 1) - Guard;
    if (d > 0) begin
      plan_commit[t0+d-1]   = '{tag: 0, gen: next_gen(0)};
      plan_commit[t0+1+d+1] = '{tag: 1, gen: next_gen(1)};
      plan_commit[t0+4+d]   = '{tag: 2, gen: next_gen(2)};
      while (cycle <= t0 + d + 8) @(negedge clk);
    end else begin
      while (cycle <= t0 + 8) @(negedge clk);
    end
    drain($sformatf("budget %0d", code));
  endtask

  task automatic wait_started(int tag);
    int waited = 0;
    while (!ctx[tag].start_taken && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (!ctx[tag].start_taken) fail($sformatf("tag %0d never started", tag));
  endtask

  task automatic directed_races();
    longint t0;
    longint d;
    int code = AtOnceCodes + 2;
    d = 64 * (code + 1) - Guard;

    // cancel, outcome and commit on the fire cycle, and cancels around it
    @(negedge clk);
    t0 = cycle + 2;
    for (int t = 0; t < 6; t++) accept_at(t0 + t, t, code);
    plan_command[t0+d] = make_command(2, 0, 0, 0, 0, 0, 0, 0, 0);
    plan_outcome[t0+1+d] = '{
        tag: 1,
        gen: next_gen(1),
        status: 1,
        tier: TierFailValue,
        rebuild_failed: 1
    };
    plan_commit[t0+2+d] = '{tag: 2, gen: next_gen(2)};
    plan_command[t0+3+d-1] = make_command(2, 3, 0, 0, 0, 0, 0, 0, 0);
    plan_command[t0+4+d+1] = make_command(2, 4, 0, 0, 0, 0, 0, 0, 0);
    plan_command[t0+5+10] = make_command(2, 5, 0, 0, 0, 0, 0, 0, 0);
    plan_commit[t0+5+10] = '{tag: 5, gen: next_gen(5)};
    while (cycle <= t0 + 5 + d + 10) @(negedge clk);
    drain("fire race");

    // cancel on a committed context, then on a completing one
    @(negedge clk);
    t0 = cycle + 2;
    accept_at(t0, 7, 2000);
    accept_at(t0 + 1, 8, 2000);
    plan_commit[t0+5]   = '{tag: 7, gen: next_gen(7)};
    plan_command[t0+9]  = make_command(2, 7, 0, 0, 0, 0, 0, 0, 0);
    plan_outcome[t0+12] = '{tag: 8, gen: next_gen(8), status: 2, tier: 0, rebuild_failed: 0};
    plan_command[t0+13] = make_command(2, 8, 0, 0, 0, 0, 0, 0, 0);
    while (cycle <= t0 + 20 + StreamDelay) @(negedge clk);
    drain("committed");

    // cancel while the start waits on the start port
    @(negedge clk);
    hold_start = 1'b1;
    accept_at(cycle + 2, 13, 2000);
    while (!(start_if.valid && start_if.req.tag == 5'd13)) @(negedge clk);
    plan_command[cycle+1] = make_command(2, 13, 0, 0, 0, 0, 0, 0, 0);
    wait_cycles(20);
    if (ctx[13].killed) fail("kill sent while the start was held");
    hold_start = 1'b0;
    drain("start held");

    // read and cancel in the cycle the completion beat is taken
    for (int k = 0; k < 2; k++) begin
      int tag = 9 + k;
      @(negedge clk);
      hold_cpl = 1'b1;
      accept_at(cycle + 2, tag, 2000);
      plan_command[cycle+6] = make_command(2, tag, 0, 0, 0, 0, 0, 0, 0);
      while (!(cpl_tvalid && cpl_tdata[4:0] == 5'(tag))) @(negedge clk);
      plan_cpl_ready[cycle+1] = 1'b1;
      plan_command[cycle+1] = k == 0 ? random_read(tag, 2000) :
          make_command(2, tag, 0, 0, 0, 0, 0, 0, 0);
      wait_cycles(3);
      hold_cpl = 1'b0;
      drain("on take");
    end
  endtask

  // 31 timeouts on one cycle and a grant just before them
  task automatic directed_full_queue();
    longint t0;
    longint fire;
    int code = 40;
    @(negedge clk);
    t0   = cycle + 2;
    fire = t0 + 64 * (code + 1) - Guard;
    for (int t = 0; t < Tags - 1; t++) accept_at(t0 + 64 * t, t, code - t);
    accept_at(t0 + 1, Tags - 1, 3000);
    plan_commit[fire-1] = '{tag: Tags - 1, gen: next_gen(Tags - 1)};
    while (cycle <= fire + Guard + 10) @(negedge clk);
    drain("full queue");
  endtask

  // new request waits for a unit that still holds the old one
  task automatic directed_reuse_unit(int unit, int tag);
    int gen_before;
    longint released;
    @(negedge clk);
    accept_at(cycle + 2, tag, 3000);
    wait_started(tag);
    busy_force[unit][tag] = 1'b1;
    gen_before = ctx[tag].gen;
    plan_command[cycle+2] = make_command(2, tag, 0, 0, 0, 0, 0, 0, 0);
    while (ctx[tag].state != MIdle) @(negedge clk);
    wait_cycles(4);
    if (config_if.idle) fail($sformatf("idle with unit %0d busy on tag %0d", unit, tag));
    accept_at(cycle + 2, tag, 3000);
    wait_cycles(300);
    if (ctx[tag].started) fail("reused tag started while a unit was busy with it");
    else n_busy_wait++;
    busy_force[unit][tag] = 1'b0;
    released = cycle;
    wait_started(tag);
    if (ctx[tag].gen != (gen_before + 1) % 16) fail("reused tag did not get the next generation");
    if (cycle - released > 10) fail("start came late after the unit released the tag");
    drain($sformatf("reuse %0d", unit));
  endtask

  // several reads of one request discarded by one request, and a stale request that hits none
  task automatic directed_discard_request();
    int tag = 20;
    int multi_before;
    @(negedge clk);
    accept_at(cycle + 2, tag, 3000);
    wait_started(tag);
    alloc_focus = tag;
    p_alloc = 0.8;
    p_free = 0.0;
    wait_cycles(12);
    multi_before = n_discard_request_multi;
    plan_discard[cycle+2] = '{tag: tag, gen: (ctx[tag].gen + 1) % 16};
    plan_discard[cycle+4] = '{tag: tag, gen: ctx[tag].gen};
    wait_cycles(8);
    if (n_discard_request_multi == multi_before) fail("discard request hit fewer than two reads");
    alloc_focus = -1;
    p_alloc = 0.0;
    plan_command[cycle+2] = make_command(2, tag, 0, 0, 0, 0, 0, 0, 0);
    drain("discard request");
  endtask

  task automatic directed_reuse();
    int tag = 12;
    directed_reuse_unit(2, tag);
    directed_reuse_unit(5, tag + 1);
    directed_reuse_unit(6, tag + 2);
    directed_reuse_unit(7, tag + 3);

    // the budget keeps running while the start waits
    @(negedge clk);
    busy_force[3][tag] = 1'b1;
    accept_at(cycle + 2, tag, AtOnceCodes + 1);
    wait_cycles(64 * (AtOnceCodes + 2) + 40);
    if (ctx[tag].started) fail("start sent while a unit was busy with the tag");
    busy_force[3][tag] = 1'b0;
    drain("reuse timeout");
  endtask

  // Two requests go past 127 reads, one of them climbing into the rebuild tier. One is
  // granted and completes OK, the other ends uncorrectable.
  task automatic directed_saturation();
    int tag = 24;
    int waited = 0;
    int saturated_before = n_saturated;
    int done_before = n_rebuild_done;
    @(negedge clk);
    accept_at(cycle + 2, tag, 3000);
    accept_at(cycle + 3, tag + 1, 3000);
    wait_started(tag);
    wait_started(tag + 1);
    p_alloc = 0.9;
    p_free  = 0.6;
    for (int k = 0; k < 2; k++) begin
      alloc_focus = tag + k;
      while (ctx[tag+k].reads < ReadsUsedMax + 8 && waited < 5000) begin
        @(negedge clk);
        waited++;
      end
    end
    alloc_focus = -1;
    p_alloc = 0.0;
    wait_cycles(4);
    if (ctx[tag].reads <= ReadsUsedMax || ctx[tag+1].reads <= ReadsUsedMax) begin
      fail("saturation requests did not get past 127 reads");
    end
    if (ctx[tag].tier != TierRebuildValue) fail("saturation request never reached tier 5");
    plan_commit[cycle+2] = '{tag: tag, gen: ctx[tag].gen};
    plan_outcome[cycle+4] = '{
        tag: tag + 1,
        gen: ctx[tag+1].gen,
        status: 1,
        tier: TierFailValue,
        rebuild_failed: 1
    };
    wait_cycles(StreamDelay + 20);
    drain("saturation");
    if (n_saturated != saturated_before + 2) fail("saturated reads_used not seen on both tags");
    if (n_rebuild_done != done_before + 1) fail("rebuilt completion gave no rebuild_done");
  endtask

  // requests that climb into the rebuild tier and are granted, one after another
  task automatic directed_rebuilt();
    int done_before = n_rebuild_done;
    for (int k = 0; k < 3; k++) begin
      int tag = 26 + k;
      int waited = 0;
      @(negedge clk);
      accept_at(cycle + 2, tag, 3000);
      wait_started(tag);
      alloc_focus = tag;
      p_alloc = 0.9;
      p_free = 0.6;
      while (ctx[tag].tier != TierRebuildValue && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      alloc_focus = -1;
      p_alloc = 0.0;
      wait_cycles(4);
      if (ctx[tag].tier != TierRebuildValue) fail("rebuilt request never reached tier 5");
      plan_commit[cycle+2] = '{tag: tag, gen: ctx[tag].gen};
      wait_cycles(StreamDelay + 20);
    end
    drain("rebuilt");
    if (n_rebuild_done != done_before + 3) fail("rebuilt completions without rebuild_done");
  endtask

  // Failed rebuild outcomes that end their request, and others that find it ended by a
  // cancel, a grant or a timeout. Only the first and the one beside a cancel are counted.
  task automatic directed_rebuild_fail();
    longint t0;
    longint d;
    int code = AtOnceCodes + 2;
    int counted_before = n_rebuild_fail;
    int dropped_before = n_fail_dropped;
    int status_before[5] = n_status;
    d = 64 * (code + 1) - Guard;
    @(negedge clk);
    t0 = cycle + 2;
    for (int t = 0; t < 4; t++) accept_at(t0 + t, t, 2000);
    accept_at(t0 + 4, 4, code);
    for (int t = 0; t < 5; t++) begin
      longint at;
      at = t == 4 ? t0 + 4 + d + 2 : t0 + 20 + 4 * t;
      plan_outcome[at] = '{
          tag: t,
          gen: next_gen(t),
          status: 1,
          tier: TierFailValue,
          rebuild_failed: 1
      };
    end
    plan_command[t0+21] = make_command(2, 1, 0, 0, 0, 0, 0, 0, 0);
    plan_command[t0+28] = make_command(2, 2, 0, 0, 0, 0, 0, 0, 0);
    plan_commit[t0+32]  = '{tag: 3, gen: next_gen(3)};
    while (cycle <= t0 + 40 + d + StreamDelay) @(negedge clk);
    drain("rebuild fail");
    if (n_rebuild_fail != counted_before + 2) begin
      fail($sformatf("%0d failed rebuilds counted, expected 2", n_rebuild_fail - counted_before));
    end
    if (n_fail_dropped != dropped_before + 3) begin
      fail($sformatf(
           "%0d failed rebuild outcomes dropped, expected 3", n_fail_dropped - dropped_before));
    end
    if (n_status[StUncorrectable] != status_before[StUncorrectable] + 2
        || n_status[StCancelled] != status_before[StCancelled] + 1
        || n_status[StTimeout] != status_before[StTimeout] + 1
        || n_status[StOk] != status_before[StOk] + 1) begin
      fail("failed rebuilds beside a cancel, a grant and a timeout gave the wrong completions");
    end
  endtask

  task automatic directed_basic();
    longint t0;
    @(negedge clk);
    p_alloc = 0.3;
    p_free = 0.1;
    t0 = cycle + 2;
    for (int t = 0; t < Tags; t++) accept_at(t0 + t, t, 2000);
    wait_cycles(Tags + 50);
    for (int t = 0; t < Tags; t++) begin
      if (t % 3 == 0) plan_commit[cycle+2+3*t] = '{tag: t, gen: ctx[t].gen};
      else if (t % 3 == 1)
        plan_outcome[cycle+2+3*t] = '{
            tag: t,
            gen: ctx[t].gen,
            status: 1,
            tier: TierFailValue,
            rebuild_failed: t % 2
        };
      else plan_command[cycle+2+3*t] = make_command(2, t, 0, 0, 0, 0, 0, 0, 0);
    end
    wait_cycles(3 * Tags + StreamDelay + 20);
    p_alloc = 0.0;
    drain("basic");
  endtask

  task automatic random_phase(string name, int cycles, int resets);
    @(negedge clk);
    p_command = 0.25;
    p_alloc = 0.3;
    p_outcome = 0.02;
    p_commit = 0.05;
    p_free = 0.15;
    p_discard = 0.02;
    p_discard_request = 0.01;
    p_stale = 0.1;
    p_cpl_ready = 0.7;
    p_start_ready = 0.8;
    busy_release_max = 30;
    reset_gap = resets;
    wait_cycles(cycles);
    idle_knobs();
    drain(name);
  endtask

  initial begin
    int seed = 1;
    int cycles = 40000;
    bit long_budget = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    if ($test$plusargs("short")) long_budget = 1'b0;
    rng = new(longint'(seed));
    errors = 0;
    cycle = 0;
    reset_left = 3;
    draining = 1'b0;
    hold_cpl = 1'b0;
    hold_start = 1'b0;
    idle_knobs();
    model_reset();
    cmd_tvalid = 1'b0;
    cpl_tready = 1'b0;
    alloc_if.valid = 1'b0;
    alloc_if.discard_valid = 1'b0;
    alloc_if.discard_request_valid = 1'b0;
    outcome_if.valid = 1'b0;
    commit_if.req_valid = 1'b0;
    commit_if.done_valid = 1'b0;
    lookup_if.free_valid = 1'b0;
    lookup_if.id = '0;
    start_if.ready = 1'b0;
    kill_seq.busy = '0;
    kill_syn.busy = '0;
    kill_sched.busy = '0;
    kill_ms.busy = '0;
    kill_out.busy = '0;
    kill_asm.busy = '0;
    kill_trk.busy = '0;
    kill_rbd.busy = '0;
    for (int u = 0; u < Units; u++) busy_force[u] = '0;
    busy_until_last = 0;

    $display("ctx_unit: Z %0d, guard %0d, seed %0d", Z, Guard, seed);
    wait_cycles(10);
    drain("reset");
    directed_basic();
    budget_probe(0);
    if (AtOnceCodes > 1) budget_probe(AtOnceCodes - 1);
    budget_probe(AtOnceCodes);
    budget_probe(AtOnceCodes + 1);
    budget_probe(40);
    if (long_budget) budget_probe(BudgetCodeMax);
    directed_races();
    directed_full_queue();
    directed_reuse();
    directed_discard_request();
    directed_saturation();
    directed_rebuilt();
    directed_rebuild_fail();
    random_phase("random", cycles, 0);
    random_phase("resets", cycles / 2, 1500);

    $display("accepted %0d, busy tag %0d, bad opcode %0d, idle cancel %0d", n_accept, n_busy_tag,
             n_bad, n_idle_cancel);
    $display("completions ok %0d, uncorrectable %0d, erased %0d, timeout %0d, cancelled %0d",
             n_status[0], n_status[1], n_status[2], n_status[3], n_status[4]);
    $display("at once %0d, same-cycle races %0d, grants %0d (%0d notices), refusals %0d, kills %0d, starts %0d",
             n_at_once, n_race, n_grant, n_notice, n_refuse, n_kill, n_start);
    $display("allocations %0d (%0d stalled), lookups %0d (%0d discarded), resets %0d", n_alloc,
             n_alloc_stall, n_lookup, n_discarded_lookup, n_reset);
    $display("first-cycle commands %0d, commands on the taken cycle %0d, busy waits %0d",
             n_first_cycle, n_read_on_take, n_busy_wait);
    $display("fire probes granted %0d, refused %0d, maximum budgets %0d, most waiting %0d",
             n_probe_grant, n_probe_refuse, n_max_budget, n_waiting_max);
    $display("discard requests %0d (%0d over several reads), statistics events %0d",
             n_discard_request, n_discard_request_multi, n_stats);
    $display("idle cycles held only by the assembler, tracker or rebuild busy bits %0d",
             n_idle_new_units);
    $display("cycles with nothing busy and idle still low from the cycle before %0d", n_idle_late);
    $display("accept pulses %0d, rebuilt completions %0d, saturated reads_used %0d", n_accept_seen,
             n_rebuild_done, n_saturated);
    $display("failed rebuilds counted %0d, their outcomes dropped after the end %0d",
             n_rebuild_fail, n_fail_dropped);

    // the run must have reached every case it claims to check
    need("OK completions", n_status[StOk], 20);
    need("uncorrectable completions", n_status[StUncorrectable], 10);
    need("erased completions", n_status[StErased], 10);
    need("timeout completions", n_status[StTimeout], 20);
    need("cancelled completions", n_status[StCancelled], 20);
    need("timeouts at acceptance", n_at_once, 5);
    need("same-cycle terminal events", n_race, 3);
    need("commit refusals", n_refuse, 20);
    need("grant notices", n_notice, 20);
    need("kills", n_kill, 40);
    need("busy tag drops", n_busy_tag, 10);
    need("bad opcode drops", n_bad, 10);
    need("idle cancels", n_idle_cancel, 10);
    need("resets in traffic", n_reset, 3);
    need("commands in the first cycle after reset", n_first_cycle, 3);
    need("commands on the completion cycle", n_read_on_take, 2);
    need("starts held back by a busy unit", n_busy_wait, 3);
    need("discard requests", n_discard_request, 20);
    need("discard requests over several reads", n_discard_request_multi, 2);
    need("statistics events", n_stats, 100);
    need("cycles held from idle by the assembler, tracker or rebuild unit", n_idle_new_units, 8);
    need("cycles of idle held one cycle late", n_idle_late, 8);
    need("accept pulses", n_accept_seen, 200);
    need("rebuilt completions", n_rebuild_done, 4);
    need("failed rebuilds counted", n_rebuild_fail, 20);
    need("failed rebuild outcomes dropped after the end", n_fail_dropped, 6);
    need("saturated reads_used", n_saturated, 2);
    need("allocations with no free read ID", n_alloc_stall, 1);
    need("lookups of discarded reads", n_discarded_lookup, 20);
    need("completions waiting at once", n_waiting_max, 30);
    need("grants one cycle before the fire", n_probe_grant, 3);
    need("refusals one cycle after the fire", n_probe_refuse, 3);
    if (long_budget) need("maximum budgets", n_max_budget, 1);
    if (errors == 0) $display("ctx_unit: PASS");
    else $display("ctx_unit: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
