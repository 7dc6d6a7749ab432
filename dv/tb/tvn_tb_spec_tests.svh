// bounds of the interface specification
localparam int BurstCountBound = 64;
localparam int CancelReach = 8;

function automatic tvn_tb_read spec_waiting_read(tvn_tb_request request);
  foreach (outstanding[i]) if (outstanding[i].request == request) return outstanding[i];
  return null;
endfunction

task automatic spec_wait_last_beat(int count, string what);
  for (int waited = 0; waited < 20000 && meet_last_edges.size() < count; waited++) @(posedge clk);
  expect_that(meet_last_edges.size() >= count, {what, ": the burst ends"});
endtask

// counter and interrupt bit of one burst event

// kind 0 is a clean burst on a free read ID, kinds 1 to 3 a read fault, a short and a long
// burst of a read with no retry
task automatic spec_burst_count(int kind, bit [4:0] event_bits, count_e counter, string what);
  tvn_tb_request request;
  longint first;
  longint last;
  longint rise;
  int unsigned value;
  bit slave_error;

  configure(RegIrqEnable, event_bits);
  meet_clear_log();
  if (kind == 0) unknown_bursts.push_back(int'(rng.below(32)));
  else begin
    request = make_request(free_tag(), CellsClean, 1.0e-3, 0.0, 0);
    forced_errors.push_back(kind);
    send(request);
  end
  spec_wait_last_beat(1, what);
  first = meet_beat0_edges.size() > 0 ? meet_beat0_edges[0] : -1;
  last  = meet_last(meet_last_edges);

  // The read's setup phase comes after the bound, so that its data is taken after it
  // whether the read path registers the counter in the setup or the access phase.
  meet_apb(0, RegCounters + 4 * counter, 0, value, slave_error, last + BurstCountBound + 2);
  wait_cycles(4);
  rise = meet_irq_rises.size() > 0 ? meet_irq_rises[0] : -1;
  $display("tb %s: %s, beats %0d to %0d, irq %0d edges after the last beat, counter %0d",
           test_name, what, first, last, rise - last, value);
  expect_that(
      rise > first && rise <= last + BurstCountBound && meet_irq_rises.size() == 1, $sformatf(
      "%s: irq rises %0d edges after the last beat, bound %0d", what, rise - last, BurstCountBound
      ));
  expect_that(
      value == 1 && !slave_error, $sformatf(
      "%s: counter reads %0d %0d edges after the last beat", what, value, BurstCountBound + 1));
  if (request != null) begin
    wait_done(request);
    expect_that(request.status == StatusUncorrectable && request.reads_used == 1, $sformatf(
                "%s: the request fails with its one read (status %0d)", what, request.status));
  end
  forced_errors.delete();
  drain();
  meet_expect_irq(32'(event_bits), what);
  meet_expect_counts(what, counter, 1);
  meet_settle();
endtask

task automatic test_spec_counter_delay();
  meet_log = 1;
  for (int round = 0; round < 3; round++) begin
    fdata_gap_rate = round == 0 ? 0 : 20;
    spec_burst_count(0, 5'h04, CountUnknownId, "a burst on a free read ID");
    spec_burst_count(1, 5'h10, CountReadFault, "a read fault");
    spec_burst_count(2, 5'h08, CountBadLength, "a short burst");
    spec_burst_count(3, 5'h08, CountBadLength, "a long burst");
  end
  fdata_gap_rate = 0;
  meet_log = 0;
endtask

// cancel against watchdog

task automatic test_spec_cancel_delay();
  tvn_tb_request request;
  longint fire;
  longint taken;
  int wins;
  bit lost;

  configure(RegIrqEnable, 32'h7F);
  meet_log = 1;
  wins = 0;

  // the read is held at the flash command port, so the request cannot commit
  for (int round = 0; round < 2; round++) begin
    lost = 0;
    for (int offset = -CancelReach - 6; offset <= 3; offset++) begin
      fcmd_ready_rate = 0;
      request = make_request(6, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(100 + 300 * round));
      send(request);
      wait_accepted(request);
      fire = request.accept_cycle + cfg.fire_delay(request.budget_code);
      meet_clear_log();
      meet_command_at(cancel_command(6), null, fire + offset);
      wait_done(request);
      wait_cycles(20);
      taken = meet_last(meet_cmd_edges);
      $display("tb spec_cancel_delay: cancel %0d edges from the watchdog, status %0d",
               taken - fire, request.status);
      expect_that(
          taken == fire + offset, $sformatf(
          "the cancel is taken %0d edges from the watchdog, planned %0d", taken - fire, offset));
      if (taken <= fire - CancelReach - 1)
        expect_that(request.status == StatusCancelled, $sformatf(
                    "a cancel taken %0d cycles before the watchdog fires wins (status %0d)",
                    fire - taken,
                    request.status
                    ));
      else if (taken >= fire)
        expect_that(request.status == StatusTimeout, $sformatf(
                    "a cancel taken %0d cycles after the watchdog fires loses (status %0d)",
                    taken - fire,
                    request.status
                    ));
      else
        expect_that(request.status inside {StatusCancelled, StatusTimeout},
                    "a cancel close to the watchdog completes cancelled or timed out");
      if (request.status == StatusCancelled) begin
        wins++;
        expect_that(!lost, "no cancel wins after an earlier cancel has lost");
      end else lost = 1;
      fcmd_ready_rate = 100;
      drain();
      meet_expect_irq(request.status == StatusTimeout ? 32'h40 : 0, $sformatf(
                      "a cancel %0d edges from the watchdog", offset));
      meet_expect_counts($sformatf("a cancel %0d edges from the watchdog", offset), CountTimeout,
                         request.status == StatusTimeout ? 1 : 0, CountIdleCancel,
                         taken > cpl_take_cycle ? 1 : 0);
      meet_settle();
    end
  end
  expect_that(wins > 0, "some cancels win");
  meet_log = 0;
endtask

// tier reported by a request waiting for a soft buffer

// a page whose hard read and table-retry reads fail, with too few reads left for tier 2
function automatic tvn_tb_request spec_failing_request(int tag, int retry_budget,
                                                       int budget_code = 16'hFFFF);
  tvn_tb_request request;
  request = make_request(tag, CellsClean, 1.0e-3, 0.0, retry_budget, budget_code, 0);
  flash.strong_errors(request.page, 140 * Z / 64);
  return request;
endfunction

// two requests hold both soft buffers with their soft reads kept at the channel
task automatic spec_hold_soft_buffers(int first_tag, int retry_budget,
                                      output tvn_tb_request holders[2]);
  foreach (holders[i]) begin
    holders[i] = spec_failing_request(first_tag + i, retry_budget);
    for (int r = 0; r < Soft2Reads; r++) add_rule(holders[i], TierSoft2, r, HeldReadDelay);
    send(holders[i]);
  end
  foreach (holders[i]) wait_soft_reads_waiting(holders[i]);
endtask

task automatic spec_free_soft_buffers(tvn_tb_request holders[2]);
  foreach (holders[i]) send_beat(cancel_command(holders[i].tag));
  foreach (holders[i]) wait_done(holders[i]);
  foreach (outstanding[i]) outstanding[i].ready_cycle = cycle;
  foreach (holders[i])
    expect_that(holders[i].status == StatusCancelled && holders[i].tier == TierSoft2, $sformatf(
                "%s is cancelled in tier 3 (status %0d tier %0d)",
                holders[i].name(),
                holders[i].status,
                holders[i].tier
                ));
  clear_rules();
  drain();
endtask

task automatic spec_expect_waited(tvn_tb_request request, int status, int tier, int reads,
                                  string what);
  $display("tb spec_wait_tier: %s, status %0d tier %0d reads %0d", what, request.status,
           request.tier, request.reads_used);
  expect_that(read_at(request, TierSoft2, 0) == null, {
              what, ": no soft read while both buffers are held"});
  expect_that(request.status == status && request.tier == tier && request.reads_used == reads,
              $sformatf(
              "%s: status %0d tier %0d reads %0d, expected %0d, %0d and %0d",
              what,
              request.status,
              request.tier,
              request.reads_used,
              status,
              tier,
              reads
              ));
endtask

task automatic test_spec_wait_tier();
  tvn_tb_request holders [2];
  tvn_tb_request waiting;

  configure(RegIrqEnable, 32'h7F);
  configure(RegIterLimits, 32'h0014_1404);

  // tier 0 then a wait for tier 3, ended by the watchdog and by a cancel
  soft_only_ladder();
  spec_hold_soft_buffers(1, 3, holders);
  waiting = spec_failing_request(3, 3, budget_for_fire(3000));
  send(waiting);
  wait_done(waiting);
  spec_expect_waited(waiting, StatusTimeout, TierHard, 1,
                     "timeout while waiting for a soft buffer");
  waiting = spec_failing_request(4, 3);
  send(waiting);
  wait_read_returned(waiting);
  wait_cycles(3000);
  expect_that(!waiting.done, "the second request waits for a soft buffer");
  send_beat(cancel_command(4));
  wait_done(waiting);
  spec_expect_waited(waiting, StatusCancelled, TierHard, 1,
                     "cancel while waiting for a soft buffer");
  spec_free_soft_buffers(holders);
  meet_expect_counts("waits for a soft buffer after tier 0", CountTimeout, 1);
  meet_settle();

  // one table-retry entry, then a wait for tier 3
  configure(RegRetryEntries, 32'h111_1111);
  spec_hold_soft_buffers(1, 4, holders);
  waiting = spec_failing_request(3, 4, budget_for_fire(4000));
  send(waiting);
  wait_done(waiting);
  spec_expect_waited(waiting, StatusTimeout, TierRetry, 2,
                     "timeout while waiting for a soft buffer after table retry");
  spec_free_soft_buffers(holders);
  meet_expect_counts("a wait for a soft buffer after table retry", CountTimeout, 1);
  meet_settle();
  configure(RegRetryEntries, 32'h444_4444);
endtask

// read faults and wrong lengths on unknown read IDs

task automatic test_spec_unknown_errors();
  tvn_tb_request request;
  tvn_tb_read read;
  string kinds[4] = '{"", "read fault", "short burst", "long burst"};
  longint stray_last;

  configure(RegIrqEnable, 32'h7F);
  meet_log = 1;
  for (int round = 0; round < 2; round++) begin
    for (int kind = 1; kind <= 3; kind++) begin
      // alone on an idle block
      meet_clear_log();
      unknown_bursts.push_back(int'(rng.below(32)));
      unknown_errors.push_back(kind);
      drain();
      meet_expect_irq(32'h4, {kinds[kind], " on a free read ID"});
      meet_expect_counts({kinds[kind], " on a free read ID"}, CountUnknownId, 1);

      // right in front of a read's burst, which must decode
      request = make_request(free_tag(), CellsClean, 1.0e-3, 0.0, 0);
      add_rule(request, TierHard, 0, HeldReadDelay);
      send(request);
      read = null;
      for (int waited = 0; waited < 20000 && read == null; waited++) begin
        @(posedge clk);
        read = spec_waiting_read(request);
      end
      meet_clear_log();
      unknown_bursts.push_back(read != null ? (read.read_id + 1 + int'(rng.below(31))) % 32 : 0);
      unknown_errors.push_back(kind);
      for (int waited = 0; waited < 20000 && !(burst_active && burst_read == null); waited++)
      @(posedge clk);
      if (read != null) read.ready_cycle = cycle;
      wait_done(request);
      stray_last = meet_last_edges.size() > 0 ? meet_last_edges[0] : -1;
      $display(
          "tb spec_unknown_errors: %s on a free read ID, then a read whose burst starts %0d edges later, status %0d",
          kinds[kind], meet_beat0_edges.size() > 1 ? meet_beat0_edges[1] - stray_last : -1,
          request.status);
      expect_that(meet_beat0_edges.size() > 1 && meet_beat0_edges[1] == stray_last + 1, {
                  kinds[kind], ": the read's burst follows the stray burst at once"});
      expect_that(request.status == StatusOk && request.reads_used == 1, $sformatf(
                  "a read right after a %s on a free read ID completes OK with one read (status %0d)",
                  kinds[kind],
                  request.status
                  ));
      clear_rules();
      drain();
      meet_expect_irq(32'h4, {kinds[kind], " on a free read ID before a read"});
      meet_expect_counts({kinds[kind], " on a free read ID before a read"}, CountUnknownId, 2);
      meet_settle();
    end
  end
  meet_log = 0;
endtask

// a read takes the read ID of a burst that started on it while it was free

task automatic test_spec_id_lookup();
  tvn_tb_request holders[$];
  tvn_tb_request late;
  bit used[32];
  int free_id;
  bit taken_during;

  configure(RegIrqEnable, 32'h7F);
  for (int round = 0; round < 2; round++) begin
    // every read ID but one held at the channel
    holders.delete();
    for (int tag = 0; tag < 31; tag++) begin
      holders.push_back(make_request(tag, CellsClean, 1.0e-3, 0.0, 0));
      add_rule(holders[$], TierHard, 0, HeldReadDelay);
      send(holders[$]);
    end
    for (int waited = 0; waited < 20000 && outstanding.size() < 31; waited++) @(posedge clk);
    expect_that(outstanding.size() == 31, $sformatf(
                "31 reads at the channel (%0d)", outstanding.size()));
    foreach (used[i]) used[i] = 0;
    foreach (outstanding[i]) used[outstanding[i].read_id] = 1;
    free_id = -1;
    foreach (used[i]) if (!used[i] && free_id < 0) free_id = i;

    // a burst on the free ID stops at its middle beat, or at its first on the second round
    pause_at_beat = round == 0 ? BurstBeats / 2 : 1;
    unknown_bursts.push_back(free_id);
    for (int waited = 0; waited < 20000 && !(burst_paused && burst_read == null); waited++)
    @(posedge clk);
    expect_that(burst_paused && burst_id == free_id, "the burst on the free read ID is paused");

    late = make_request(31, CellsClean, 1.0e-3, 0.0, 0);
    send(late);
    for (int waited = 0; waited < 3000 && spec_waiting_read(late) == null; waited++) @(posedge clk);
    taken_during = spec_waiting_read(late) != null && spec_waiting_read(late).read_id == free_id;
    $display("tb spec_id_lookup: burst on read ID %0d paused at beat %0d, read ID taken %0d",
             free_id, pause_at_beat, taken_during);
    expect_that(taken_during, "a read takes the ID of the paused burst and is sent");
    wait_cycles(20);
    pause_at_beat = -1;
    wait_done(late);
    expect_that(late.status == StatusOk && late.reads_used == 1, $sformatf(
                "a read that takes the ID of a burst begun while it was free completes OK with one read (status %0d, reads %0d)",
                late.status,
                late.reads_used
                ));
    foreach (outstanding[i]) outstanding[i].ready_cycle = cycle;
    clear_rules();
    foreach (holders[i]) wait_done(holders[i]);
    foreach (holders[i])
    expect_that(holders[i].status == StatusOk, $sformatf("%s completes OK", holders[i].name()));
    drain();
    meet_expect_irq(32'h4, "a burst begun on a free read ID");
    meet_expect_counts("a burst begun on a free read ID", CountUnknownId, 1);
    meet_settle();
  end
endtask

// start wait behind table-retry traffic

// Per the *Microarchitecture* (Recovery sequencer, Record hold), a start that has waited
// StartHoldLimit cycles with queue room is held, and every start is granted within
// StartWaitBound cycles.
localparam int StartHoldLimit = 8;
localparam int StartWaitBound = 9;

// budget code of every request, 262,144 cycles, far above the longest ladder of the test
localparam int StartWaitBudget = 4095;

// Tags 0 to 23 climb the retry table and tags 24 to 31 take fresh requests. Bursts are one
// beat long, so most reads fail on their length and a wave of reads retires in a few
// hundred cycles at Z = 64.
localparam int StartWaitRetryTags = 24;
localparam int StartWaitRetryBudget = 4;
localparam int StartWaitEntries = 32'h444_4444;
localparam int StartWaitReadTime = 100;
localparam int StartWaitWaves = 48;
localparam int StartWaitFresh = 3;
localparam int StartWaitOpen = 48;
localparam int StartWaitSpread = 24;
localparam int StartWaitSettle = 64;

// Every fresh request and one table-retry request in six are given one whole burst, on the
// hard read or on a random table retry, so that they complete OK with data to compare. A
// table retry that delivers writes the die's history, which later tier 0 reads must carry.
// Each whole burst added about 260 cycles to the run at Z = 64, so the share is kept near
// the third of the requests that the data check asks for.
localparam int StartWaitWholeShare = 6;
localparam real StartWaitBer = 1.0e-3;

// minimum stimulus
localparam int StartWaitMetMin = 40;
localparam int StartWaitHeldMin = 20;
localparam int StartWaitHistoryMin = 20;

bit start_watch;
bit start_on_offer;
bit start_met_grant;
longint start_offer_cycle;
int start_offer_tag;
longint start_offer_room;
longint start_grant_run;

// figures for the log
int start_count;
int start_withdrawn;
int start_over_bound;
int start_beside_grant;
int start_held;
int start_at_grant;
int start_late_after_hold;
int start_waits[StartWaitBound+2];
longint start_wait_longest = -1;
longint start_room_wait_longest = -1;
int start_longest_tag = -1;
longint start_longest_at = -1;
longint start_offer_cycles;
longint start_offer_full;
longint start_offer_at_grant;
longint start_grants;
longint start_hard_grants;
longint start_long_runs;
longint start_grant_run_longest;
longint start_watch_cycles;
tvn_tb_request start_met_requests[$];
tvn_tb_request start_held_requests[$];

// The monitors read interfaces inside tvn_top, which the netlist does not have.
`ifndef TVN_GLS
// Sampled on the falling edge, so every value is the one the next rising edge takes.
always @(negedge clk)
  if (!rst_n || !start_watch) begin
    start_on_offer  = 0;
    start_grant_run = 0;
  end else begin
    bit low_grant;
    bit room;
    start_watch_cycles++;

    // tier 0 or 1 read-ID grants
    low_grant = dut.read_alloc.valid && dut.read_alloc.ready && dut.read_alloc.tier <= TierRetry;
    if (low_grant) begin
      start_grants++;
      if (dut.read_alloc.tier == TierHard) start_hard_grants++;
      start_grant_run++;
      if (start_grant_run > start_grant_run_longest) start_grant_run_longest = start_grant_run;
      if (start_grant_run == StartWaitBound) start_long_runs++;
    end else start_grant_run = 0;

    // an offer that drops, or changes its tag, without ready was withdrawn
    if (start_on_offer && (!dut.start.valid || int'(dut.start.req.tag) != start_offer_tag)) begin
      start_withdrawn++;
      start_on_offer = 0;
    end

    if (dut.start.valid) begin
      if (!start_on_offer) begin
        start_on_offer = 1;
        start_met_grant = 0;
        start_offer_cycle = cycle;
        start_offer_tag = int'(dut.start.req.tag);
        start_offer_room = 0;
      end
      start_offer_cycles++;
      if (low_grant) begin
        start_offer_at_grant++;
        start_met_grant = 1;
      end

      // A stalled job or outcome port is taken as a queue without room, and that cycle is
      // left out of the wait that the bound applies to.
      room = !((dut.job.valid && !dut.job.ready) || (dut.outcome.valid && !dut.outcome.ready));
      if (!room) start_offer_full++;

      // record hold
      if (dut.start.ready && low_grant) begin
        start_at_grant++;
        if (start_at_grant <= 4)
          $display("tb start_wait: start of tag %0d taken in cycle %0d beside a grant to tag %0d",
                   start_offer_tag, cycle, dut.read_alloc.tag);
      end
      if (!dut.start.ready && !low_grant && room && start_offer_room >= StartHoldLimit) begin
        start_late_after_hold++;
        if (start_late_after_hold <= 4)
          $display("tb start_wait: held start of tag %0d not taken in cycle %0d without a grant",
                   start_offer_tag, cycle);
      end

      if (room && !dut.start.ready) start_offer_room++;

      if (dut.start.ready) begin
        start_count++;
        if (start_met_grant) begin
          start_beside_grant++;
          if (sb.busy.exists(start_offer_tag))
            start_met_requests.push_back(sb.busy[start_offer_tag]);
        end
        if (start_offer_room >= StartHoldLimit) begin
          start_held++;
          if (sb.busy.exists(start_offer_tag))
            start_held_requests.push_back(sb.busy[start_offer_tag]);
        end
        start_waits[start_offer_room > StartWaitBound ? StartWaitBound + 1 : start_offer_room]++;
        if (cycle - start_offer_cycle > start_wait_longest) begin
          start_wait_longest = cycle - start_offer_cycle;
          start_longest_tag  = start_offer_tag;
          start_longest_at   = start_offer_cycle;
        end
        if (start_offer_room > start_room_wait_longest) start_room_wait_longest = start_offer_room;
        if (start_offer_room > StartWaitBound) begin
          start_over_bound++;
          if (start_over_bound <= 4)
            $display(
                "tb %s: start of tag %0d offered in cycle %0d waited %0d cycles",
                test_name,
                start_offer_tag,
                start_offer_cycle,
                cycle - start_offer_cycle
            );
        end
        start_on_offer = 0;
      end
    end
  end
`endif

function automatic tvn_tb_request start_wait_whole(int tag, int retry_budget);
  tvn_tb_request request;
  request = make_request(tag, CellsNormal, StartWaitBer, 0.0, retry_budget, StartWaitBudget);
  if (retry_budget == 0) add_rule(request, TierHard, 0, 0, 0, 0, BurstBeats);
  else
    add_rule(request, TierRetry, int'(rng.below(cfg.retry_count(request.page_type))), 0, 0, 0,
             BurstBeats);
  return request;
endfunction

task automatic start_wait_refill();
  if (cmd_beats.size() > 0) return;
  for (int tag = 0; tag < StartWaitRetryTags; tag++)
  if (tag_free(tag)) begin
    if (rng.below(StartWaitWholeShare) == 0) send(start_wait_whole(tag, StartWaitRetryBudget));
    else send(clean_request(tag, StartWaitRetryBudget, StartWaitBudget));
    return;
  end
endtask

function automatic int start_wait_ok(tvn_tb_request requests[$]);
  int count;
  count = 0;
  foreach (requests[i]) if (requests[i].done && requests[i].status == StatusOk) count++;
  return count;
endfunction

task automatic test_start_wait();
  longint longest;
  longint budget;
  int fresh;
  int sent;
  int ok;
  int met_ok;
  int held_ok;
  int decoded;
  int history_reads;
  int zero[ReadLevelCount];
  string waits;

  read_time   = StartWaitReadTime;
  read_jitter = 0;
  short_rate  = 100;
  short_beats = 1;
  configure(RegRetryEntries, StartWaitEntries);
  fcmd_ready_rate = 0;
  start_watch = 1;

  // The command port stays closed while a wave of reads retires. The next read of every tag
  // then waits behind it, and the reads are granted in consecutive cycles once it opens.
  fresh = 0;
  for (int wave = 0; wave < StartWaitWaves; wave++) begin
    do begin
      @(posedge clk);
      start_wait_refill();
    end while (outstanding.size() > 0 || burst_active);
    prune_rules();
    repeat (StartWaitSettle) begin
      @(posedge clk);
      start_wait_refill();
    end

    // fresh starts at a later point of each wave
    fcmd_ready_rate = 100;
    repeat (wave % StartWaitSpread) @(posedge clk);
    sent = 0;
    for (int tag = StartWaitRetryTags; tag < 32 && sent < StartWaitFresh; tag++)
    if (tag_free(tag)) begin
      send(start_wait_whole(tag, 0));
      fresh++;
      sent++;
    end
    repeat (StartWaitOpen) @(posedge clk);
    fcmd_ready_rate = 0;
  end
  fcmd_ready_rate = 100;
  drain(2000000);
  start_watch = 0;

  budget = cfg.budget_cycles(StartWaitBudget);
  longest = 0;
  foreach (sb.all[i])
    if (sb.all[i].complete_cycle - sb.all[i].accept_cycle > longest)
      longest = sb.all[i].complete_cycle - sb.all[i].accept_cycle;
  ok = start_wait_ok(sb.all);
  met_ok = start_wait_ok(start_met_requests);
  held_ok = start_wait_ok(start_held_requests);
  decoded = 0;
  history_reads = 0;
  foreach (zero[i]) zero[i] = 0;
  foreach (sb.all[i]) begin
    if (sb.all[i].status == StatusOk && sb.all[i].outcome != null &&
        sb.all[i].outcome.kind == AttemptDecoded)
      decoded++;
    if (sb.all[i].reads.size() > 0 && !sb.same_offsets(sb.all[i].reads[0].offsets, zero))
      history_reads++;
  end
  waits = "";
  foreach (start_waits[w]) waits = {waits, $sformatf(" %0d", start_waits[w])};
  $display("tb start_wait: %0d starts in %0d cycles, %0d of them fresh, %0d withdrawn",
           start_count, start_watch_cycles, fresh, start_withdrawn);
  $display("tb start_wait: longest start wait %0d cycles, tag %0d offered in cycle %0d",
           start_wait_longest, start_longest_tag, start_longest_at);
  $display("tb start_wait: longest wait with queue room %0d cycles, bound %0d, %0d starts over it",
           start_room_wait_longest, StartWaitBound, start_over_bound);
  $display("tb start_wait: starts by wait of 0 to %0d cycles and over:%s", StartWaitBound, waits);
  $display("tb start_wait: tier 0 or 1 read-ID grants in %0d cycles, %0d of them of tier 0",
           start_grants, start_hard_grants);
  $display("tb start_wait: %0d runs of %0d or more grants in consecutive cycles, longest %0d",
           start_long_runs, StartWaitBound, start_grant_run_longest);
  $display("tb start_wait: a start on offer in %0d cycles, %0d of them beside a tier 0 or 1 grant",
           start_offer_cycles, start_offer_at_grant);
  $display("tb start_wait: %0d starts waited beside a tier 0 or 1 grant, %0d waited %0d or more",
           start_beside_grant, start_held, StartHoldLimit);
  $display("tb start_wait: %0d offer cycles with the job or outcome port stalled",
           start_offer_full);
  $display("tb start_wait: longest request %0d cycles from acceptance to completion", longest);
  $display("tb start_wait: %0d of %0d requests completed OK, %0d at tier 0 and %0d at tier 1, %0d decoded",
           ok, sb.all.size(), sb.tier_ok[TierHard], sb.tier_ok[TierRetry], decoded);
  $display("tb start_wait: %0d output pages compared with the model decode", sb.pages_compared);
  $display("tb start_wait: %0d of %0d starts beside a grant and %0d of %0d held starts completed OK",
           met_ok, start_met_requests.size(), held_ok, start_held_requests.size());
  $display("tb start_wait: %0d tier 0 reads carried offsets from the die history", history_reads);

  foreach (sb.all[i])
    expect_that(sb.all[i].status != StatusTimeout, $sformatf(
                "%s does not time out with a budget of %0d cycles", sb.all[i].name(), budget));
  expect_that(start_over_bound == 0, $sformatf(
              "every start is granted within %0d cycles (longest %0d)",
              StartWaitBound,
              start_room_wait_longest
              ));
  expect_that(start_count == sb.all.size(), $sformatf(
              "a start for every request (%0d starts, %0d requests)", start_count, sb.all.size()));
  expect_that(3 * ok >= sb.all.size(), $sformatf(
              "at least a third of the requests complete OK (%0d of %0d)", ok, sb.all.size()));
  expect_that(sb.pages_compared == ok, $sformatf(
              "the output page of every OK request is compared with the model decode (%0d of %0d)",
              sb.pages_compared,
              ok
              ));
  expect_that(2 * held_ok >= start_held_requests.size(), $sformatf(
              "at least half of the held starts belong to requests that complete OK (%0d of %0d)",
              held_ok,
              start_held_requests.size()
              ));
  expect_that(history_reads >= StartWaitHistoryMin, $sformatf(
              "at least %0d tier 0 reads carry offsets from the die history (%0d)",
              StartWaitHistoryMin,
              history_reads
              ));
  expect_that(start_at_grant == 0, $sformatf(
              "no start is taken in a cycle with a tier 0 or 1 read-ID grant (%0d taken)",
              start_at_grant));
  expect_that(start_late_after_hold == 0, $sformatf(
              {"a start that has waited %0d cycles is taken in the first cycle without a tier 0 ",
               "or 1 grant (%0d cycles missed)"},
              StartHoldLimit,
              start_late_after_hold
              ));
  expect_that(start_beside_grant >= StartWaitMetMin, $sformatf(
              "at least %0d starts meet a tier 0 or 1 read-ID grant (%0d)", StartWaitMetMin,
              start_beside_grant));
  expect_that(start_held >= StartWaitHeldMin, $sformatf(
              "at least %0d starts wait %0d cycles or more (%0d)", StartWaitHeldMin, StartHoldLimit,
              start_held));
  clear_rules();
endtask

// sweep result wait behind table-retry traffic and fresh starts

// The *Microarchitecture*, Record hold, grants a sweep result on offer within this many
// cycles while the sequencer's job and outcome queues have room. An event that has waited
// StartHoldLimit cycles there (8) is held ahead of the round robin.
localparam int SweepResultWaitBound = 13;
localparam int SweepWaitHoldLimit = 8;

// Tags 0 to 5 run valley searches, tags 6 to 13 climb the retry table and tags 14 to 31
// take fresh reads in batches. Only two valley searches hold a sweep slot at a time, and
// the others wait for one.
localparam int SweepWaitValleyTags = 6;
localparam int SweepWaitRetryTags = 14;
localparam int SweepWaitRetryBudget = 6;
localparam int SweepWaitValleyRequests = 80;

// Page types 0 and 2 have two read levels and no table entries, so with two sweep steps
// a valley search is four sweep reads and a valley read. The other types have 8 entries.
localparam int SweepWaitValleyTypes[2] = '{0, 2};
localparam int SweepWaitRetryTypes[5] = '{1, 3, 4, 5, 6};
localparam int SweepWaitEntries = 32'h888_8080;
localparam int SweepWaitConfig = 32'h0020_0402;

// A tier 0 or 1 read of one beat is wrong-length and fails at once, so it holds the
// channel for one beat where a sweep read holds it for BurstBeats.
localparam int SweepWaitShortBeats = 1;

// A batch of fresh reads is sent 0 to 32 cycles after the last sweep burst of a valley
// search has ended, so that their starts and tier 0 read-ID grants meet its sweep result.
// At Z = 64 the result is offered about 30 cycles after that burst.
localparam int SweepWaitDelayMax = 32;

// sweep results that must lose a cycle to a tier 0 or 1 read-ID grant, and that must be
// offered beside a start
localparam int SweepWaitLostMin = 20;
localparam int SweepWaitStartMin = 20;

bit sweep_watch;
bit sweep_on_offer;
longint sweep_offer_cycle;
tag_t sweep_offer_tag;
gen_t sweep_offer_gen;
sweep_slot_t sweep_offer_slot;
page_offsets_t sweep_offer_offsets;
longint sweep_offer_room;
bit sweep_offer_read;
bit sweep_offer_lost;
bit sweep_offer_start;

// figures for the log
int sweep_count;
int sweep_withdrawn;
int sweep_over_bound;
int sweep_held;
int sweep_beside_read;
int sweep_lost_to_read;
int sweep_beside_start;
longint sweep_wait_longest = -1;
longint sweep_room_wait_longest = -1;
int sweep_longest_tag = -1;
longint sweep_longest_at = -1;
longint sweep_offer_cycles;
longint sweep_offer_full;
longint sweep_lost_cycles;
longint sweep_low_grants;
longint sweep_grant_run;
longint sweep_grant_run_longest;
longint sweep_watch_cycles;

// sampled on the falling edge, as the start monitor above
`ifndef TVN_GLS
always @(negedge clk)
  if (!rst_n || !sweep_watch) begin
    sweep_on_offer  = 0;
    sweep_grant_run = 0;
  end else begin
    sweep_watch_cycles++;
    if (dut.read_alloc.valid && dut.read_alloc.ready && dut.read_alloc.tier <= TierRetry) begin
      sweep_low_grants++;
      sweep_grant_run++;
      if (sweep_grant_run > sweep_grant_run_longest) sweep_grant_run_longest = sweep_grant_run;
    end else sweep_grant_run = 0;

    // an offer that drops or changes without ready was withdrawn
    if (sweep_on_offer && (!dut.sweep.result_valid || dut.sweep.result_tag != sweep_offer_tag ||
                           dut.sweep.result_gen != sweep_offer_gen ||
                           dut.sweep.result_slot != sweep_offer_slot ||
                           dut.sweep.result_offsets != sweep_offer_offsets)) begin
      sweep_withdrawn++;
      if (sweep_withdrawn <= 4)
        $display("tb %s: sweep result of tag %0d offered in cycle %0d withdrawn in cycle %0d",
                 test_name, sweep_offer_tag, sweep_offer_cycle, cycle);
      sweep_on_offer = 0;
    end

    if (dut.sweep.result_valid) begin
      if (!sweep_on_offer) begin
        sweep_on_offer = 1;
        sweep_offer_cycle = cycle;
        sweep_offer_tag = dut.sweep.result_tag;
        sweep_offer_gen = dut.sweep.result_gen;
        sweep_offer_slot = dut.sweep.result_slot;
        sweep_offer_offsets = dut.sweep.result_offsets;
        sweep_offer_room = 0;
        sweep_offer_read = 0;
        sweep_offer_lost = 0;
        sweep_offer_start = 0;
      end
      sweep_offer_cycles++;

      // a stalled job or outcome port is taken as a queue without room, as for the start
      if ((dut.job.valid && !dut.job.ready) || (dut.outcome.valid && !dut.outcome.ready))
        sweep_offer_full++;
      else if (!dut.sweep.result_ready) sweep_offer_room++;

      if (dut.read_alloc.valid && dut.read_alloc.tier <= TierRetry) sweep_offer_read = 1;
      if (!dut.sweep.result_ready && dut.read_alloc.valid && dut.read_alloc.ready &&
          dut.read_alloc.tier <= TierRetry) begin
        sweep_offer_lost = 1;
        sweep_lost_cycles++;
      end
      if (dut.start.valid) sweep_offer_start = 1;

      if (dut.sweep.result_ready) begin
        sweep_count++;
        if (sweep_offer_read) sweep_beside_read++;
        if (sweep_offer_lost) sweep_lost_to_read++;
        if (sweep_offer_start) sweep_beside_start++;
        if (sweep_offer_room >= SweepWaitHoldLimit) sweep_held++;
        if (cycle - sweep_offer_cycle > sweep_wait_longest) begin
          sweep_wait_longest = cycle - sweep_offer_cycle;
          sweep_longest_tag  = int'(sweep_offer_tag);
          sweep_longest_at   = sweep_offer_cycle;
        end
        if (sweep_offer_room > sweep_room_wait_longest) sweep_room_wait_longest = sweep_offer_room;
        if (sweep_offer_room > SweepResultWaitBound) begin
          sweep_over_bound++;
          if (sweep_over_bound <= 4)
            $display(
                "tb %s: sweep result of tag %0d offered in cycle %0d waited %0d cycles, %0d with room",
                test_name,
                sweep_offer_tag,
                sweep_offer_cycle,
                cycle - sweep_offer_cycle,
                sweep_offer_room
            );
        end
        sweep_on_offer = 0;
      end
    end
  end
`endif

// every tier 0 read is one beat long, and so is every table retry
function automatic tvn_tb_request sweep_wait_request(int tag);
  tvn_tb_request request;
  if (tag < SweepWaitValleyTags)
    request = clean_request(tag, 63, StartWaitBudget,
                            SweepWaitValleyTypes[rng.below($size(SweepWaitValleyTypes))]);
  else if (tag < SweepWaitRetryTags) begin
    request = clean_request(tag, SweepWaitRetryBudget, StartWaitBudget,
                            SweepWaitRetryTypes[rng.below($size(SweepWaitRetryTypes))]);
    for (int entry = 0; entry < SweepWaitRetryBudget; entry++)
    add_rule(request, TierRetry, entry, 0, 0, 0, SweepWaitShortBeats);
  end else request = clean_request(tag, 0, StartWaitBudget);
  add_rule(request, TierHard, 0, 0, 0, 0, SweepWaitShortBeats);
  return request;
endfunction

// the burst on the channel is the last sweep read of its valley search to arrive
function automatic bit sweep_wait_last_sweep();
  tvn_tb_request request;
  int arrived;
  if (!burst_active || burst_read == null || burst_read.tier != TierValley) return 0;
  request = burst_read.request;
  if (request == null || burst_read.tier_index >= sb.sweep_reads(request)) return 0;
  arrived = 0;
  foreach (request.reads[i])
  if (request.reads[i].tier == TierValley && request.reads[i].tier_index < sb.sweep_reads(request) &&
      request.reads[i].last_cycle >= 0)
    arrived++;
  return arrived == sb.sweep_reads(request) - 1;
endfunction

task automatic test_sweep_wait();
  int requests;
  int valley_sent;
  int retry_sent;
  int fresh_sent;
  int batches;
  int delay;
  tvn_tb_read batch_read;
  tvn_tb_read last_sweep;
  longint longest;
  longint budget;

  if (!$value$plusargs("sweep_requests=%d", requests)) requests = SweepWaitValleyRequests;
  read_time   = 8;
  read_jitter = 24;
  configure(RegRetryEntries, SweepWaitEntries);
  configure(RegSweepConfig, SweepWaitConfig);
  start_watch = 1;
  sweep_watch = 1;

  // valley and retry tags are refilled as they complete, fresh tags only in a batch
  valley_sent = 0;
  retry_sent = 0;
  fresh_sent = 0;
  batches = 0;
  batch_read = null;
  last_sweep = null;
  while (valley_sent < requests) begin
    @(posedge clk);
    if (sweep_wait_last_sweep() && burst_read != last_sweep) begin
      last_sweep = burst_read;
      if (batch_read == null) begin
        batch_read = burst_read;
        delay = int'(rng.range(0, SweepWaitDelayMax));
      end
    end
    if (batch_read != null && batch_read.last_cycle >= 0 && cycle >= batch_read.last_cycle + delay)
    begin
      batch_read = null;
      batches++;
      for (int tag = SweepWaitRetryTags; tag < 32; tag++)
      if (tag_free(tag)) begin
        send(sweep_wait_request(tag));
        fresh_sent++;
      end
    end
    if (cmd_beats.size() > 0) continue;
    for (int tag = 0; tag < SweepWaitRetryTags; tag++) begin
      if (!tag_free(tag)) continue;
      send(sweep_wait_request(tag));
      if (tag < SweepWaitValleyTags) valley_sent++;
      else retry_sent++;
      break;
    end
    if (cycle % 1024 == 0) prune_rules();
  end
  drain(2000000);
  start_watch = 0;
  sweep_watch = 0;

  budget = cfg.budget_cycles(StartWaitBudget);
  longest = 0;
  foreach (sb.all[i])
    if (sb.all[i].complete_cycle - sb.all[i].accept_cycle > longest)
      longest = sb.all[i].complete_cycle - sb.all[i].accept_cycle;
  $display("tb sweep_wait: %0d valley and %0d retry requests, %0d fresh reads in %0d batches, %0d cycles",
           valley_sent, retry_sent, fresh_sent, batches, sweep_watch_cycles);
  $display("tb sweep_wait: %0d sweep results, %0d withdrawn, on offer in %0d cycles",
           sweep_count, sweep_withdrawn, sweep_offer_cycles);
  $display("tb sweep_wait: longest sweep result wait %0d cycles, tag %0d offered in cycle %0d",
           sweep_wait_longest, sweep_longest_tag, sweep_longest_at);
  $display("tb sweep_wait: longest sweep result wait with queue room %0d cycles, bound %0d, %0d over it",
           sweep_room_wait_longest, SweepResultWaitBound, sweep_over_bound);
  $display("tb sweep_wait: %0d sweep results beside a tier 0 or 1 read-ID request, %0d beside a start",
           sweep_beside_read, sweep_beside_start);
  $display("tb sweep_wait: %0d sweep results lost %0d cycles to a tier 0 or 1 grant, %0d waited %0d or more",
           sweep_lost_to_read, sweep_lost_cycles, sweep_held, SweepWaitHoldLimit);
  $display("tb sweep_wait: %0d sweep result cycles with the job or outcome port stalled",
           sweep_offer_full);
  $display("tb sweep_wait: %0d starts, %0d withdrawn, longest wait %0d cycles, tag %0d offered in cycle %0d",
           start_count, start_withdrawn, start_wait_longest, start_longest_tag, start_longest_at);
  $display("tb sweep_wait: longest start wait with queue room %0d cycles, bound %0d, %0d over it",
           start_room_wait_longest, StartWaitBound, start_over_bound);
  $display("tb sweep_wait: %0d starts met a tier 0 or 1 grant, %0d start cycles with a port stalled",
           start_beside_grant, start_offer_full);
  $display("tb sweep_wait: %0d tier 0 or 1 read-ID grants, longest run of grant cycles %0d",
           sweep_low_grants, sweep_grant_run_longest);
  $display("tb sweep_wait: longest request %0d cycles from acceptance to completion", longest);

  foreach (sb.all[i])
    expect_that(sb.all[i].status != StatusTimeout, $sformatf(
                "%s does not time out with a budget of %0d cycles", sb.all[i].name(), budget));
  expect_that(sweep_over_bound == 0, $sformatf(
              "every sweep result is granted within %0d cycles (longest %0d)",
              SweepResultWaitBound,
              sweep_room_wait_longest
              ));
  expect_that(start_over_bound == 0, $sformatf(
              "every start is granted within %0d cycles (longest %0d)",
              StartWaitBound,
              start_room_wait_longest
              ));
  expect_that(sweep_withdrawn == 0 && start_withdrawn == 0, $sformatf(
              "no sweep result or start is withdrawn (%0d and %0d)", sweep_withdrawn,
              start_withdrawn));
  expect_that(sweep_count == valley_sent && sb.tier_ok[TierValley] == valley_sent, $sformatf(
              "one sweep result for each valley request, each OK at tier 2 (%0d results, %0d OK, %0d requests)",
              sweep_count,
              sb.tier_ok[TierValley],
              valley_sent
              ));
  expect_that(start_count == sb.all.size(), $sformatf(
              "a start for every request (%0d starts, %0d requests)", start_count, sb.all.size()));
  expect_that(sweep_lost_to_read >= SweepWaitLostMin, $sformatf(
              "at least %0d sweep results lose a cycle to a tier 0 or 1 read-ID grant (%0d)",
              SweepWaitLostMin,
              sweep_lost_to_read
              ));
  expect_that(sweep_beside_start >= SweepWaitStartMin, $sformatf(
              "at least %0d sweep results are offered beside a start (%0d)",
              SweepWaitStartMin,
              sweep_beside_start
              ));
  clear_rules();
endtask
