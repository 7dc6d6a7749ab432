// kill points of a victim's soft job, relative to the end of its merge
typedef enum int {
  KillBeforeMerge,
  KillWhileQueued,
  KillInOwnDecode,
  KillByWatchdog,
  KillKinds
} kill_kind_e;

localparam int KillRoundsPerKind = 8;

// a page whose hard read and 2-bit soft decode both fail, so its soft decode runs to the limit
function automatic tvn_tb_request soft2_failing_request(int tag, int die);
  tvn_tb_request request;
  tvn_tb_attempt attempt;
  for (int tries = 0; tries < 20; tries++) begin
    request = make_request(tag, CellsNormal, 3.0e-2, 0.0, 3, 16'hFFFF, -1, die);
    attempt = soft2_probe(request);
    if (attempt != null && !attempt.success()) return request;
  end
  sb.error("no page at raw BER 3e-2 fails its 2-bit soft decode");
  return request;
endfunction

task automatic wait_status_idle(int limit, output bit idle, output longint waited);
  int unsigned status;
  longint start;
  start = cycle;
  apb_read(RegStatus, status);
  while (!(status[0] == 1'b1 && status[13:8] == 0) && cycle - start < limit)
    apb_read(RegStatus, status);
  idle   = status[0] == 1'b1 && status[13:8] == 0;
  waited = cycle - start;
endtask

function automatic longint merge_cycle(tvn_tb_request request);
  longint merged;
  tvn_tb_read read;
  merged = -1;
  for (int i = 0; i < Soft2Reads; i++) begin
    read = read_at(request, TierSoft2, i);
    if (read == null || read.last_cycle < 0) return -1;
    if (read.last_cycle > merged) merged = read.last_cycle;
  end
  return merged;
endfunction

// hard reads whose jobs reach the scheduler just ahead of the victim's soft job
localparam int CrowdCount = 5;

// kills one cycle apart, from this many cycles before the end of the last soft burst
localparam int SweepBefore = 6;
localparam int SweepSpan = 32;

// the last soft burst is returned at a chosen cycle and the victim is killed a given number
// of cycles after that burst ends, by a cancel or by its watchdog
task automatic sweep_kill(bit by_watchdog, int offset, inout longint release_to_end);
  tvn_tb_request victim;
  tvn_tb_read last;
  longint returned_at;
  longint target;
  longint fire;
  longint waited;
  bit idle;

  victim = soft2_failing_request(1, 1 + (offset + SweepBefore) % 31);
  if (by_watchdog) victim.budget_code = budget_for_fire(4000);
  for (int i = 0; i < Soft2Reads; i++) add_rule(victim, TierSoft2, i, HeldReadDelay);
  send(victim);
  wait_soft_reads_waiting(victim);
  release_read(victim, 0, cycle);
  release_read(victim, 1, cycle);
  for (int i = 0; i < 20000 && reads_returned(victim, TierSoft2) < 2; i++) @(posedge clk);
  wait_cycles(20);
  fire = victim.accept_cycle + cfg.fire_delay(victim.budget_code);

  if (by_watchdog) returned_at = fire - release_to_end - offset;
  else returned_at = cycle + 10;
  if (returned_at <= cycle) returned_at = cycle + 1;
  release_read(victim, 2, returned_at);
  if (!by_watchdog) begin
    target = returned_at + release_to_end + offset - 1;
    while (cycle < target) @(posedge clk);
    send_beat(cancel_command(victim.tag));
  end
  wait_done(victim, 400000);
  drain();
  wait_status_idle(IdleBound, idle, waited);
  expect_that(idle, $sformatf("STATUS.IDLE within %0d cycles of the last completion", IdleBound));
  if (!idle) wait_status_idle(40000, idle, waited);
  check_stats();

  last = read_at(victim, TierSoft2, 2);
  if (last != null && last.last_cycle >= 0) release_to_end = last.last_cycle - returned_at;
  $display(
      "tb soft_kill: %s %0d cycles after the last soft burst ended, status %0d, idle after %0d cycles",
      by_watchdog ? "watchdog" : "cancel", merge_cycle(victim) < 0 ? -1 : sb.kill_cycle(victim
      ) - merge_cycle(victim), victim.status, waited);
  expect_that(victim.status == (by_watchdog ? StatusTimeout : StatusCancelled), $sformatf(
              "%s killed at the end of its merge completes as %s (status %0d)",
              victim.name(),
              by_watchdog ? "timed out" : "cancelled",
              victim.status
              ));
  clear_rules();
  wait_cycles(50);
endtask

// A blocker's failing soft decode holds the core, the victim's soft tier takes the buffer
// that the blocker's load released, and hard jobs of a crowd of other requests arrive just
// ahead of the victim's soft job. The statistics are read after every round, so a
// soft job that is decoded after its kill shows up in the round that killed it.
task automatic test_soft_kill();
  int seen[KillKinds];
  int exact_rounds;
  soft_only_ladder();
  configure(RegIterLimits, 32'h0014_1402);
  foreach (seen[i]) seen[i] = 0;
  exact_rounds = 0;

  for (int round = 0; round < KillRoundsPerKind * int'(KillKinds); round++) begin
    kill_kind_e kind;
    bit stalled;
    tvn_tb_request blocker;
    tvn_tb_request victim;
    tvn_tb_request crowd[CrowdCount];
    tvn_tb_attempt probe;
    longint fire;
    longint target;
    longint merged;
    longint kill;
    longint waited;
    bit idle;
    kill_kind_e landed;
    int expected_status;
    string where;

    kind = kill_kind_e'(round % KillKinds);
    stalled = kind == KillWhileQueued || kind == KillByWatchdog;
    blocker = soft2_failing_request(0, 0);
    if (kind == KillWhileQueued || kind == KillInOwnDecode || rng.below(3) != 0)
      victim = soft2_failing_request(1, 1 + round % 31);
    else victim = soft2_request(1, Soft2Ber, 3);
    if (kind == KillByWatchdog) victim.budget_code = budget_for_fire(6000 + rng.below(1500));
    probe = soft2_probe(victim);
    add_rule(victim, TierHard, 0, HeldReadDelay);
    for (int i = 0; i < Soft2Reads; i++) add_rule(victim, TierSoft2, i, HeldReadDelay);
    foreach (crowd[i]) begin
      crowd[i] = make_request(2 + i, stalled ? CellsClean : CellsNormal, 8.0e-3, 0.0, 0);
      add_rule(crowd[i], TierHard, 0, HeldReadDelay);
    end

    send(blocker);
    send(victim);
    foreach (crowd[i]) send(crowd[i]);
    // the victim's soft tier reserves the buffer that the blocker's load has just released
    wait_soft_merged(blocker, TierSoft2);
    wait_cycles(300);
    foreach (outstanding[k])
    if (outstanding[k].request == victim && outstanding[k].tier == TierHard)
      outstanding[k].ready_cycle = cycle;
    wait_soft_reads_waiting(victim);
    for (int i = 0; i < CrowdCount; i++)
    for (int waited = 0; waited < 20000 && crowd[i].reads.size() == 0; waited++) @(posedge clk);
    @(posedge clk);
    fire   = victim.accept_cycle + cfg.fire_delay(victim.budget_code);

    // the victim's soft bursts are returned from this cycle on, with the crowd just before;
    // a stalled output stream keeps the crowd's bypass jobs from draining
    target = cycle;
    if (kind == KillInOwnDecode) target = blocker.reads[$].last_cycle + 5800 + rng.below(400);
    if (kind == KillByWatchdog) target = fire - 1500 + rng.below(1800);
    if (target < cycle + 1) target = cycle + 1;
    foreach (crowd[i]) begin
      foreach (outstanding[k])
      if (outstanding[k].request == crowd[i])
        outstanding[k].ready_cycle = target - 250 + rng.below(60);
    end
    if (stalled) out_ready_rate = 0;

    case (kind)
      // the last soft burst is returned around the cancel, mostly after it
      KillBeforeMerge: begin
        release_read(victim, 0, target);
        release_read(victim, 1, target + rng.below(100));
        for (int i = 0; i < 20000 && reads_returned(victim, TierSoft2) < 2; i++) @(posedge clk);
        target = cycle + 50 + rng.below(400);
        release_read(victim, 2, target - 60 + rng.below(110));
        while (cycle < target) @(posedge clk);
        send_beat(cancel_command(victim.tag));
      end
      KillWhileQueued: begin
        for (int i = 0; i < Soft2Reads; i++) release_read(victim, i, target + rng.below(100));
        wait_soft_merged(victim, TierSoft2);
        target = cycle + rng.below(800);
        while (cycle < target && !blocker.done) @(posedge clk);
        send_beat(cancel_command(victim.tag));
      end
      KillInOwnDecode: begin
        for (int i = 0; i < Soft2Reads; i++) release_read(victim, i, target + rng.below(100));
        wait_done(blocker);
        wait_cycles(rng.below(600));
        send_beat(cancel_command(victim.tag));
      end
      // the merge ends up to 1,500 cycles before the watchdog or 300 after it
      KillByWatchdog: begin
        for (int i = 0; i < Soft2Reads; i++)
        release_read(victim, i, target - 60 - (i == 2 ? 0 : rng.below(300)));
      end
      default: ;
    endcase

    wait_done(victim, 400000);
    wait_cycles(200);
    out_ready_rate = 100;
    wait_done(blocker, 400000);
    for (int i = 0; i < Soft2Reads; i++) release_read(victim, i, cycle);
    drain();

    // STATUS.IDLE returns within its bound, then any late decode is given time to land
    wait_status_idle(IdleBound, idle, waited);
    expect_that(idle, $sformatf(
                "STATUS.IDLE within %0d cycles of round %0d's last completion", IdleBound, round));
    if (!idle) wait_status_idle(40000, idle, waited);
    check_stats();

    merged = merge_cycle(victim);
    kill = sb.kill_cycle(victim);
    expected_status = victim.cancel_cycle >= 0 && victim.cancel_cycle < fire ? StatusCancelled :
        StatusTimeout;
    if (merged < 0 || kill < merged) landed = KillBeforeMerge;
    else if (kill < blocker.complete_cycle) landed = KillWhileQueued;
    else landed = KillInOwnDecode;
    if (kind == KillByWatchdog && expected_status == StatusTimeout) seen[KillByWatchdog]++;
    if (probe != null && probe.ms_iterations > 0 && (merged < 0 || kill + KillReach <
        merged + LoadCyclesMin + longint'(probe.ms_iterations - 1) * IterationCyclesMin)) begin
      seen[landed]++;
      exact_rounds++;
      where = "exact";
      expect_that(victim.status == expected_status, $sformatf(
                  "round %0d: %s killed before its soft decode could end completes with status %0d (status %0d, %s)",
                  round,
                  victim.name(),
                  expected_status,
                  victim.status,
                  sb.history(
                      victim
                  )
                  ));
    end else where = "either";
    $display("%s",
             $sformatf(
                 {"tb soft_kill: round %0d %s, victim %s, kill %0d cycles after its merge ",
                  "(count %s, %0d soft iterations in the model), blocker done %0d cycles after ",
                  "the kill, status %0d tier %0d, idle after %0d cycles"}, round, kind.name(),
                   victim.name(), merged < 0 ? -1 : kill - merged, where,
                   probe == null ? -1 : probe.ms_iterations, blocker.complete_cycle - kill,
                   victim.status, victim.tier, waited));
    clear_rules();
    wait_cycles(50);
  end

  $display(
      "tb soft_kill: %0d rounds with the soft decode's count decided, %0d killed before the merge, %0d while queued, %0d in the load or decode, %0d by the watchdog",
      exact_rounds, seen[KillBeforeMerge], seen[KillWhileQueued], seen[KillInOwnDecode],
      seen[KillByWatchdog]);
  begin
    longint release_to_end;
    release_to_end = BurstBeats + 2;
    for (int step = 0; step < 2 * SweepSpan; step++)
    sweep_kill(step >= SweepSpan, step % SweepSpan - SweepBefore, release_to_end);
  end

  foreach (seen[i])
    expect_that(seen[i] > 0, $sformatf(
                "a round kills the victim %s",
                kill_kind_e'(i) == KillBeforeMerge ? "before its merge" :
                                       kill_kind_e'(i) == KillWhileQueued ?
                                       "while its job waits" : kill_kind_e'(i) == KillInOwnDecode ?
                                       "in its own load or decode" : "by its watchdog"
                ));
endtask
