// raw error rates where the hard decode fails and the 2-bit or only the 3-bit soft decode works
localparam real Soft2Ber = 1.0e-2;
localparam int SoftTimeoutFires[6] = '{1500, 2500, 3500, 5000, 7000, 10000};
localparam real Soft3Ber = 1.6e-2;

// rule_for takes the position of a request in rule_request as the position of its rule in
// every other list, so all seven lists must have the same length
function automatic bit rules_in_step();
  int count;
  count = rule_request.size();
  return rule_tier.size() == count && rule_index.size() == count && rule_delay.size() == count &&
      rule_fault.size() == count && rule_garbage.size() == count && rule_beats.size() == count;
endfunction

function automatic string rule_sizes();
  return $sformatf(
      "%0d requests, %0d tiers, %0d indices, %0d delays, %0d faults, %0d garbage, %0d lengths",
      rule_request.size(),
      rule_tier.size(),
      rule_index.size(),
      rule_delay.size(),
      rule_fault.size(),
      rule_garbage.size(),
      rule_beats.size()
  );
endfunction

// a burst length in beats below BurstBeats makes the read wrong-length, 0 keeps it whole
function automatic void add_rule(tvn_tb_request request, int tier, int index, int delay = 0,
                                 bit fault = 0, bit garbage = 0, int beats = 0);
  if (!rules_in_step())
    sb.error($sformatf("fault rule lists out of step before a rule is added (%s)", rule_sizes()));
  rule_request.push_back(request);
  rule_tier.push_back(tier);
  rule_index.push_back(index);
  rule_delay.push_back(delay);
  rule_fault.push_back(fault);
  rule_garbage.push_back(garbage);
  rule_beats.push_back(beats);
endfunction

function automatic void clear_rules();
  rule_request.delete();
  rule_tier.delete();
  rule_index.delete();
  rule_delay.delete();
  rule_fault.delete();
  rule_garbage.delete();
  rule_beats.delete();
endfunction

// rules of completed requests, dropped so that a long test keeps its rule search short
function automatic void prune_rules();
  for (int i = rule_request.size() - 1; i >= 0; i--)
  if (rule_request[i].done) begin
    rule_request.delete(i);
    rule_tier.delete(i);
    rule_index.delete(i);
    rule_delay.delete(i);
    rule_fault.delete(i);
    rule_garbage.delete(i);
    rule_beats.delete(i);
  end
endfunction

// reads held at the channel until the test returns them
localparam int HeldReadDelay = 1000000;

function automatic tvn_tb_read waiting_read(tvn_tb_request request, int tier, int index);
  foreach (outstanding[i])
  if (outstanding[i].request == request && outstanding[i].tier == tier &&
      outstanding[i].tier_index == index)
    return outstanding[i];
  return null;
endfunction

// the read is returned from the given cycle on, when it is still held at the channel
function automatic void release_read(tvn_tb_request request, int index, longint at);
  tvn_tb_read read;
  read = waiting_read(request, TierSoft2, index);
  if (read != null) read.ready_cycle = at;
endfunction

task automatic wait_soft_reads_waiting(tvn_tb_request request, int limit = 100000);
  int waited;
  waited = 0;
  while (waited < limit && !(waiting_read(request, TierSoft2, 0) != null &&
         waiting_read(request, TierSoft2, 1) != null && waiting_read(request, TierSoft2, 2) != null))
  begin
    @(posedge clk);
    waited++;
  end
  expect_that(waited < limit, $sformatf("%s has its three soft reads at the channel", request.name()));
endtask

function automatic tvn_tb_read read_at(tvn_tb_request request, int tier, int index);
  foreach (request.reads[i])
  if (request.reads[i].tier == tier && request.reads[i].tier_index == index)
    return request.reads[i];
  return null;
endfunction

function automatic int reads_returned(tvn_tb_request request, int tier);
  int count;
  count = 0;
  foreach (request.reads[i])
  if (request.reads[i].tier == tier && request.reads[i].last_cycle >= 0) count++;
  return count;
endfunction

// the model's view of a page before it is sent: the 2-bit soft decode at the zero centre,
// or null when the hard read already ends the request
function automatic tvn_tb_attempt soft2_probe(tvn_tb_request request);
  tvn_tb_request probe;
  tvn_tb_attempt attempt;
  int page_offsets[PageLevelsMax];
  int offsets[ReadLevelCount];
  bits_t bits;
  probe = reread(request.tag, request);
  foreach (offsets[i]) offsets[i] = 0;
  attempt = sb.evaluate(probe, flash.read(probe.page, probe.page_type, offsets), 0, 0);
  if (attempt.terminal()) return null;
  probe.counts = new[cfg.n];
  foreach (probe.counts[i]) probe.counts[i] = 0;
  for (int r = 0; r < Soft2Reads; r++) begin
    foreach (page_offsets[l]) page_offsets[l] = (r - 1) * cfg.soft_step(DepthSoft2);
    sb.level_offsets(probe.page_type, page_offsets, offsets);
    bits = flash.read(probe.page, probe.page_type, offsets);
    foreach (bits[i]) probe.counts[i] += bits[i];
  end
  attempt = sb.evaluate_soft(probe, DepthSoft2);
  sb.soft_decodes--;
  return attempt;
endfunction

// the hard read fails and the 2-bit soft read decodes
function automatic bit soft2_recovers(tvn_tb_request request);
  tvn_tb_attempt attempt;
  attempt = soft2_probe(request);
  return attempt != null && attempt.success();
endfunction

function automatic tvn_tb_request soft2_request(int tag, real raw_ber, int retry_budget,
                                                int strong_count = 0);
  tvn_tb_request request;
  for (int attempt = 0; attempt < 20; attempt++) begin
    request = make_request(tag, CellsNormal, raw_ber, 0.0, retry_budget);
    flash.strong_errors(request.page, strong_count);
    if (soft2_recovers(request)) return request;
  end
  sb.error($sformatf("no page at raw BER %0.1e recovers in the 2-bit soft tier", raw_ber));
  return request;
endfunction

// a page whose hard read the bit-flipping decoder leaves to the min-sum core, which decodes it
function automatic tvn_tb_request min_sum_request(int tag, real raw_ber);
  tvn_tb_request request;
  tvn_tb_attempt attempt;
  int offsets[ReadLevelCount];
  foreach (offsets[i]) offsets[i] = 0;
  for (int tries = 0; tries < 40; tries++) begin
    request = make_request(tag, CellsNormal, raw_ber, 0.0, 0);
    attempt = sb.evaluate(request, flash.read(request.page, request.page_type, offsets), 0, 0);
    if (attempt.ms_ran && attempt.success()) return request;
  end
  sb.error($sformatf("no page at raw BER %0.1e needs the min-sum core", raw_ber));
  return request;
endfunction

// every page type, every wordline group
task automatic configure_llr(int depth, int unsigned table_word);
  for (int p = 0; p < PageTypeCount; p++)
    for (int w = 0; w < 8; w++) configure(RegLlrTable + 4 * (24 * p + 3 * w + depth), table_word);
endtask

// tier 0 straight to tier 3: no table entries, and three reads left after the hard read
task automatic soft_only_ladder();
  configure(RegRetryEntries, 0);
endtask

task automatic wait_soft_merged(tvn_tb_request request, int tier, int limit = 100000);
  int reads;
  reads = tier == TierSoft2 ? Soft2Reads : Soft3Reads;
  for (int waited = 0; waited < limit && !request.done && reads_returned(request, tier) < reads;
       waited++)
    @(posedge clk);
  expect_that(reads_returned(request, tier) == reads, $sformatf(
              "%s returned every read of tier %0d", request.name(), tier));
endtask

task automatic wait_tier_read(tvn_tb_request request, int tier, int index, int limit = 100000);
  for (int waited = 0; waited < limit && read_at(request, tier, index) == null; waited++)
    @(posedge clk);
  expect_that(read_at(request, tier, index) != null, $sformatf(
              "%s sent read %0d of tier %0d", request.name(), index, tier));
endtask

task automatic test_soft();
  tvn_tb_request requests[$];
  read_jitter = 300;
  out_ready_rate = 80;
  for (int i = 0; i < 12; i++) begin
    requests.push_back(make_request(i, CellsNormal, i < 6 ? Soft2Ber : Soft3Ber, 0.0, 15));
    send(requests[$]);
  end
  foreach (requests[i]) wait_done(requests[i], 400000);
  $display("tb soft: %s", sb.summary());
  expect_that(sb.tier_ok[TierSoft2] > 0, "some pages recover in the 2-bit soft tier");
  expect_that(sb.tier_ok[TierSoft3] > 0, "some pages recover in the 3-bit soft tier");
endtask

// retention pulls the high levels much further than the low ones, so no table entry fits
// every level of the page and the sweep finds each level on its own
task automatic test_valley();
  tvn_tb_request request;
  int page_types[3] = '{0, 2, 1};
  configure(RegRetryEntries, 32'h2222222);
  configure(RegIterLimits, 32'h0014_1408);
  configure(RegSweepConfig, 32'h0001_060B);
  read_jitter = 200;
  for (int i = 0; i < 9; i++) begin
    request = make_request(i, CellsNormal, 1.0e-3, i < 6 ? 36.0 : 42.0, 63, 16'hFFFF,
                           page_types[i%3], i, page_types[i%3] == 2 ? 10.0 : 0.0);
    send(request);
  end
  drain();
  $display("tb valley: %s", sb.summary());
  if (EnableTracker)
    expect_that(sb.tier_ok[TierValley] > 0, "some shifted pages recover in valley search");
  else expect_that(sb.tier_entered[TierValley] == 0, "valley search is skipped without the tracker");
endtask

// cells at their state centres read the same at every sweep offset, so every bin is zero
// and every sweep read has the same syndrome weight
task automatic test_valley_flat();
  tvn_tb_request flat;
  tvn_tb_request minima;
  tvn_tb_read valley_read;
  real position;
  int steps;
  int step;
  int counts[8] = '{60, 10, 60, 10, 60, 60, 60, 60};
  int levels[$];
  int expected[ReadLevelCount];

  flat = make_request(1, CellsClean, 1.0e-3, 0.0, 63, 16'hFFFF, 0);
  flash.strong_errors(flat.page, 140);
  send(flat);
  wait_done(flat, 400000);
  if (EnableTracker) begin
    valley_read = read_at(flat, TierValley, sb.sweep_reads(flat));
    expect_that(valley_read != null, "the flat page gets a valley read");
    if (valley_read != null)
      expect_that(sb.same_offsets(valley_read.offsets, flat.reads[0].offsets),
                  "the flat page is read at the centre");
  end
  expect_that(flat.status == StatusUncorrectable && flat.tier == UncorrectableTier,
              "the flat page goes on up the ladder to uncorrectable");

  // two bins of equal minimum count around page level 1, the lower one taken
  steps = cfg.sweep_steps();
  step  = cfg.sweep_step();
  minima = make_request(2, CellsClean, 1.0e-3, 0.0, 63, 16'hFFFF, 0);
  flash.strong_errors(minima.page, 140);
  levels = page_levels(0);
  foreach (counts[i]) begin
    position = flash.level_position(levels[1]) + real'((i - steps / 2) * step) + real'(step) / 2.0;
    flash.place_cells(minima.page, levels[1], position, counts[i]);
  end
  send(minima);
  wait_done(minima, 400000);
  foreach (expected[i]) expected[i] = 0;
  expected[levels[1]-1] = (1 - steps / 2) * step + step / 2;
  if (EnableTracker) begin
    valley_read = read_at(minima, TierValley, sb.sweep_reads(minima));
    expect_that(valley_read != null, "the page with two minima gets a valley read");
    if (valley_read != null)
      expect_that(sb.same_offsets(valley_read.offsets, expected), $sformatf(
                  "the page with two minima is read at %s, the lower minimum",
                  sb.offsets_text(expected)));
  end
  expect_that(minima.done && minima.tier == UncorrectableTier, "the page with two minima goes on up the ladder");

  // a bin exactly SWEEP_MARGIN below both neighbours does not qualify, one cell fewer does
  for (int below = 0; below < 2; below++) begin
    tvn_tb_request margin_page;
    int edge_counts[8];
    int margin;
    margin = cfg.sweep_margin();
    edge_counts = '{60, 60, 60, 60, 60, 60, 60, 60};
    edge_counts[1] = 60 - margin - below;
    margin_page = make_request(3 + below, CellsClean, 1.0e-3, 0.0, 63, 16'hFFFF, 0);
    flash.strong_errors(margin_page.page, 140);
    foreach (edge_counts[i]) begin
      position = flash.level_position(levels[1]) + real'((i - steps / 2) * step) + real'(step) / 2.0;
      flash.place_cells(margin_page.page, levels[1], position, edge_counts[i]);
    end
    send(margin_page);
    wait_done(margin_page, 400000);
    if (!EnableTracker) continue;
    valley_read = read_at(margin_page, TierValley, sb.sweep_reads(margin_page));
    expect_that(valley_read != null, "the margin-edge page gets a valley read");
    if (valley_read == null) continue;
    if (below == 1)
      expect_that(sb.same_offsets(valley_read.offsets, expected), $sformatf(
                  "a bin %0d cells narrower than its neighbours is read at %s", margin + 1,
                  sb.offsets_text(expected)));
    else
      expect_that(valley_read.offsets[levels[1]-1] != expected[levels[1]-1], $sformatf(
                  "a bin exactly %0d cells narrower than its neighbours is not taken as the valley",
                  margin));
  end
endtask

// a table-retry success is written to the die and read back by the next request to it
task automatic test_history();
  tvn_tb_request first;
  tvn_tb_request same_die;
  tvn_tb_request other_die;
  tvn_tb_request later;
  int retry[ReadLevelCount];
  int expected[ReadLevelCount];
  int found;

  found = -1;
  for (int attempt = 0; attempt < 12 && found < 0; attempt++) begin
    first = make_request(1, CellsNormal, 1.0e-3, 32.0, 8, 16'hFFFF, 3, 5);
    send(first);
    wait_done(first);
    if (first.status == StatusOk && first.tier == TierRetry) found = first.reads.size() - 2;
  end
  expect_that(found >= 0, "a shifted page on die 5 recovers in table retry");
  if (found < 0) return;
  cfg.retry_offsets(3, found, retry);

  // same page type and same die, another page type, another die
  same_die = make_request(2, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, 3, 5);
  send(same_die);
  wait_done(same_die);
  other_die = make_request(3, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, 3, 6);
  send(other_die);
  wait_done(other_die);
  later = make_request(4, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, 4, 5);
  send(later);
  wait_done(later);

  if (EnableTracker) expected = retry;
  else foreach (expected[i]) expected[i] = 0;
  expect_that(sb.same_offsets(same_die.reads[0].offsets, expected), $sformatf(
              "die 5 is read at %s after its retry success", sb.offsets_text(expected)));
  foreach (expected[i]) expected[i] = 0;
  expect_that(sb.same_offsets(other_die.reads[0].offsets, expected),
              "die 6 is read at zero offsets");

  // QLC middle shares none of the QLC lower levels
  expect_that(sb.same_offsets(later.reads[0].offsets, expected),
              "another page type of die 5 keeps zero offsets on its own levels");
  history_limits();
endtask

// A table retry at +122 and -122 is written to die 9, and the next request to die 9 fails
// its tier 0, valley and first 2-bit soft reads, so that its sweep and soft offsets run past
// both ends of the DAC range. Clean pages read alike at any offset.
task automatic history_limits();
  tvn_tb_request writer;
  tvn_tb_request climber;
  bit [1:0] sweep_limits;
  bit [1:0] soft_limits;

  configure(RegRetryTable, 32'h0000_867A);
  configure(RegRetryEntries, 32'h444_4441);
  writer = clean_request(6, 1, 16'hFFFF, 0, 9);
  add_rule(writer, TierHard, 0, 0, 1);
  send(writer);
  wait_done(writer);
  expect_that(writer.status == StatusOk && writer.tier == TierRetry, $sformatf(
              "the writer completes OK in table retry (status %0d tier %0d)", writer.status,
              writer.tier));

  // no table entry, three sweep steps, steps of 15
  configure(RegRetryEntries, 32'h444_4440);
  configure(RegSoftSteps, 32'hF0F);
  configure(RegSweepConfig, 32'h0020_0F03);
  climber = clean_request(7, 2 * 3 + 1 + Soft2Reads + Soft3Reads, 16'hFFFF, 0, 9);
  add_rule(climber, TierHard, 0, 0, 1);
  add_rule(climber, TierValley, 2 * 3, 0, 1);
  add_rule(climber, TierSoft2, 1, 0, 1);
  send(climber);
  wait_done(climber);
  expect_that(climber.status == StatusOk && climber.tier == TierSoft3, $sformatf(
              "the climber completes OK in the 3-bit soft tier (status %0d tier %0d, %s)",
              climber.status, climber.tier, sb.history(climber)));

  // reads at either limit
  sweep_limits = 0;
  soft_limits = 0;
  foreach (climber.reads[i])
    foreach (climber.reads[i].offsets[k]) begin
      if (climber.reads[i].tier == TierValley) begin
        if (climber.reads[i].offsets[k] == 127) sweep_limits[0] = 1;
        if (climber.reads[i].offsets[k] == -128) sweep_limits[1] = 1;
      end
      if (climber.reads[i].tier >= TierSoft2) begin
        if (climber.reads[i].offsets[k] == 127) soft_limits[0] = 1;
        if (climber.reads[i].offsets[k] == -128) soft_limits[1] = 1;
      end
    end
  if (EnableTracker)
    expect_that(sweep_limits == 2'b11 && soft_limits == 2'b11, $sformatf(
                "sweep and soft reads reach 127 and -128 (sweep %b, soft %b)", sweep_limits,
                soft_limits));
  clear_rules();
endtask

task automatic test_soft_cancel();
  tvn_tb_request request;
  tvn_tb_request blocker;
  tvn_tb_request reference;
  tvn_tb_read last;
  longint latency;
  longint target;
  int ok;
  int cancelled;

  soft_only_ladder();

  // before the first soft read is sent
  request = soft2_request(1, Soft2Ber, 3);
  send(request);
  wait_read_returned(request);
  fcmd_ready_rate = 0;
  for (int waited = 0; waited < 20000 && !(presented_read != null && presented_read.request ==
       request && presented_read.tier == TierSoft2); waited++)
    @(posedge clk);
  expect_that(presented_read != null && presented_read.tier == TierSoft2,
              "the first soft read waits on the flash command port");
  send_beat(cancel_command(1));
  wait_done(request);
  fcmd_ready_rate = 100;
  expect_that(request.status == StatusCancelled, "cancel before the first soft read");
  expect_idle("a cancel before the first soft read", request);

  // soft reads outstanding
  request = soft2_request(2, Soft2Ber, 3);
  send(request);
  wait_read_returned(request);
  hold_bursts = 1;
  wait_tier_read(request, TierSoft2, 2);
  wait_cycles(20);
  send_beat(cancel_command(2));
  wait_done(request);
  hold_bursts = 0;
  expect_that(request.status == StatusCancelled, "cancel with soft reads outstanding");
  expect_idle("a cancel with soft reads outstanding", request);

  // in the middle of a soft burst
  request = soft2_request(3, Soft2Ber, 3);
  send(request);
  pause_tier = TierSoft2;
  pause_at_beat = BurstBeats / 2;
  for (int waited = 0; waited < 20000 && !(burst_paused && burst_read != null &&
       burst_read.request == request); waited++)
    @(posedge clk);
  expect_that(burst_paused, "a soft burst is paused at its middle beat");
  send_beat(cancel_command(3));
  wait_done(request);
  pause_at_beat = -1;
  pause_tier = -1;
  expect_that(request.status == StatusCancelled, "cancel in the middle of a soft burst");
  expect_idle("a cancel in the middle of a soft burst", request);

  // during the soft decode, on a page that takes many iterations
  request = soft2_request(4, 1.3e-2, 3);
  send(request);
  wait_soft_merged(request, TierSoft2);
  wait_cycles(400);
  expect_that(!request.done, "the soft decode is still running");
  send_beat(cancel_command(4));
  wait_done(request);
  expect_that(request.status == StatusCancelled, "cancel during the soft decode");
  expect_idle("a cancel during the soft decode", request);

  // while its result waits for the output unit
  out_ready_rate = 0;
  blocker = make_request(5, CellsClean);
  send(blocker);
  while (!out_tvalid) @(posedge clk);
  request = soft2_request(6, Soft2Ber, 3);
  send(request);
  wait_soft_merged(request, TierSoft2);
  wait_cycles(8000);
  send_beat(cancel_command(6));
  wait_done(request);
  out_ready_rate = 100;
  wait_done(blocker);
  expect_that(blocker.status == StatusOk && request.status == StatusCancelled,
              "a soft result waiting for the output unit is cancelled, the streaming one is not");
  expect_idle("a cancel of a soft result waiting for the output unit");

  // at its commit, found from an undisturbed read of the same page
  reference = soft2_request(7, Soft2Ber, 3);
  send(reference);
  wait_done(reference);
  expect_that(reference.status == StatusOk && reference.tier == TierSoft2,
              "a reference page recovers in the 2-bit soft tier");
  if (reference.status != StatusOk) return;
  last = reference.outcome_read;
  latency = reference.first_beat_cycle - last.last_cycle;
  $display("tb soft_cancel: last soft beat to first output beat %0d cycles", latency);
  ok = 0;
  cancelled = 0;
  for (int offset = -8; offset <= 4; offset++) begin
    request = reread(8, reference);
    send(request);
    wait_soft_merged(request, TierSoft2);
    target = request.outcome_read != null ? request.outcome_read.last_cycle + latency + offset - 1 : cycle;
    while (cycle < target) @(posedge clk);
    send_beat(cancel_command(8));
    wait_done(request);
    sweep_report("soft_cancel", offset, request);
    if (request.status == StatusOk) ok++;
    if (request.status == StatusCancelled) cancelled++;
    wait_cycles(50);
  end
  expect_that(ok > 0 && cancelled > 0, "the soft cancel sweep straddles the commit");
  expect_idle("the soft commit sweep");

  // The reads of a cancelled soft tier are held until the next soft request merges into the
  // buffer that the cancel released, and their bursts come back inverted in between its own.
  begin
    tvn_tb_request stale;
    tvn_tb_request fresh;
    tvn_tb_read first;
    tvn_tb_read last;
    stale = soft2_request(9, Soft2Ber, 3);
    for (int i = 0; i < Soft2Reads; i++) add_rule(stale, TierSoft2, i, HeldReadDelay, 0, 1);
    send(stale);
    wait_soft_reads_waiting(stale);
    send_beat(cancel_command(stale.tag));
    wait_done(stale);
    expect_that(stale.status == StatusCancelled, "cancel with every soft read held at the channel");
    fresh = soft2_request(10, Soft2Ber, 3);
    for (int i = 0; i < Soft2Reads; i++) add_rule(fresh, TierSoft2, i, HeldReadDelay);
    send(fresh);
    wait_soft_reads_waiting(fresh);
    for (int i = 0; i < Soft2Reads; i++) begin
      release_read(fresh, i, cycle + 120 * i);
      release_read(stale, i, cycle + 120 * i + 60);
    end
    wait_done(fresh, 400000);
    expect_that(fresh.status == StatusOk && fresh.tier == TierSoft2,
                "stale bursts of a cancelled tier are not merged into the next owner of its buffer");
    first = read_at(fresh, TierSoft2, 0);
    last = read_at(stale, TierSoft2, 0);
    expect_that(first != null && last != null && last.last_cycle > first.last_cycle,
                "a stale burst returns during the merge");
    clear_rules();
    expect_idle("stale soft bursts after a cancel");
  end

  // a watchdog that fires inside the soft tier, found by moving the fire time
  begin
    bit seen;
    seen = 0;
    foreach (SoftTimeoutFires[i]) begin
      tvn_tb_request request;
      if (seen) break;
      request = soft2_request(free_tag(), Soft2Ber, 3);
      request.budget_code = budget_for_fire(SoftTimeoutFires[i]);
      send(request);
      wait_done(request);
      if (request.status == StatusTimeout && request.tier >= TierSoft2) seen = 1;
    end
    expect_that(seen, "a request times out in a soft tier");
    expect_idle("a timeout in a soft tier");
  end
endtask

// cells at their state centres with strong errors: every tier fails, every sweep is flat
function automatic tvn_tb_request flat_request(int tag, int budget_code = 16'hFFFF);
  tvn_tb_request request;
  request = make_request(tag, CellsClean, 1.0e-3, 0.0, 63, budget_code, 0);
  flash.strong_errors(request.page, 140);
  return request;
endfunction

// valley pages with every read of the sweep taking its time
task automatic test_sweep_cancel();
  tvn_tb_request request;
  tvn_tb_request holders[2];
  tvn_tb_request waiting;
  tvn_tb_read fifth;
  longint to_fifth;
  configure(RegRetryEntries, 0);
  configure(RegIterLimits, 32'h0014_1404);
  read_time = 300;

  // cancel in the middle of the sweep
  request = flat_request(1);
  send(request);
  for (int waited = 0; waited < 100000 && reads_returned(request, TierValley) < 5 &&
       !request.done; waited++)
    @(posedge clk);
  fifth = read_at(request, TierValley, 4);
  to_fifth = fifth != null && fifth.last_cycle >= 0 ? fifth.last_cycle - request.accept_cycle : 4000;
  if (EnableTracker)
    expect_that(reads_returned(request, TierValley) >= 5, "five sweep reads returned");
  send_beat(cancel_command(1));
  wait_done(request);
  expect_that(request.status == StatusCancelled, "cancel during a sweep");
  expect_idle("a cancel during a sweep", request);

  // watchdog at the same point of the sweep
  request = flat_request(2, budget_for_fire(to_fifth));
  send(request);
  wait_done(request);
  expect_that(request.status == StatusTimeout, "timeout during a sweep");
  if (EnableTracker)
    expect_that(request.tier == TierValley, $sformatf(
                "the sweep timeout reports tier 2 (tier %0d)", request.tier));
  expect_idle("a timeout during a sweep", request);

  // two sweeps hold both slots on a slow first read, and a third waits and is cancelled
  for (int i = 0; i < 2; i++) begin
    holders[i] = flat_request(3 + i);
    add_rule(holders[i], TierValley, 0, 40000);
    send(holders[i]);
  end
  waiting = flat_request(5);
  send(waiting);
  for (int waited = 0; waited < 40000 && !(read_at(holders[0], TierValley, 0) != null &&
       read_at(holders[1], TierValley, 0) != null); waited++)
    @(posedge clk);
  wait_cycles(8000);
  if (EnableTracker) begin
    expect_that(read_at(holders[0], TierValley, 0) != null &&
                read_at(holders[1], TierValley, 0) != null, "two sweeps hold the slots");
    expect_that(read_at(waiting, TierValley, 0) == null, "a third sweep waits for a slot");
  end
  send_beat(cancel_command(5));
  wait_done(waiting);
  expect_that(waiting.status == StatusCancelled, "a sweep waiting for a slot is cancelled");
  foreach (holders[i]) wait_done(holders[i], 400000);
  expect_idle("a cancel waiting for a sweep slot");
endtask

// the second read of tier 3 faults, and its third read comes back late with inverted data
// while the reads of tier 4 are being merged
task automatic test_soft_fault();
  tvn_tb_request request;
  tvn_tb_read straggler;
  tvn_tb_read first;
  tvn_tb_read last;
  soft_only_ladder();
  for (int i = 0; i < 4; i++) begin
    request = soft2_request(1, Soft2Ber, 10);
    add_rule(request, TierSoft2, 1, 0, 1, 0);
    add_rule(request, TierSoft2, 2, 350, 0, 1);
    for (int k = 3; k < Soft3Reads; k++) add_rule(request, TierSoft3, k, 700);
    send(request);
    wait_done(request, 400000);
    straggler = read_at(request, TierSoft2, 2);
    for (int waited = 0; waited < 20000 && straggler != null && straggler.last_cycle < 0; waited++)
      @(posedge clk);
    first = read_at(request, TierSoft3, 0);
    last  = read_at(request, TierSoft3, Soft3Reads - 1);
    expect_that(request.status == StatusOk && request.tier == TierSoft3, $sformatf(
                "%s recovers in the 3-bit soft tier after the fault (status %0d tier %0d)",
                request.name(), request.status, request.tier));
    if (straggler != null && first != null && last != null)
      $display("tb soft_fault: tier 4 sent at %0d, late tier-3 burst ends at %0d, last tier-4 burst at %0d",
               first.present_cycle, straggler.last_cycle, last.last_cycle);
    expect_that(straggler != null && first != null && last != null &&
                straggler.last_cycle > first.present_cycle && straggler.last_cycle < last.last_cycle,
                "the late tier-3 burst returns while tier 4 merges");
    wait_cycles(100);
  end

  // a fault in the sweep, then the soft tiers around the tier 0 centre
  if (EnableTracker) begin
    request = soft2_request(2, Soft2Ber, 63);
    add_rule(request, TierValley, 3, 0, 1, 0);
    send(request);
    wait_done(request, 400000);
    expect_that(request.tier >= TierSoft2, "a sweep fault moves the ladder to the soft tiers");
  end

  // a fault in tier 4 with nothing left after it
  request = soft2_request(3, Soft3Ber, 10);
  add_rule(request, TierSoft2, 0, 0, 1, 0);
  add_rule(request, TierSoft3, 4, 0, 1, 0);
  send(request);
  wait_done(request, 400000);
  expect_that(request.status == StatusUncorrectable, "a fault in tier 4 ends the ladder");
endtask

// strong wrong cells read the same in every soft read and map to the table's extremes
task automatic test_llr_saturate();
  tvn_tb_request request;
  soft_only_ladder();
  configure_llr(DepthSoft2, 32'h0000_8E27);
  configure_llr(DepthSoft3, 32'h8DEF_1237);
  read_jitter = 200;
  for (int i = 0; i < 8; i++) begin
    request = i < 4 ? soft2_request(i, Soft2Ber, 10, 12) : make_request(i, CellsNormal, Soft3Ber, 0.0, 10);
    if (i >= 4) flash.strong_errors(request.page, 12);
    send(request);
  end
  drain();
  $display("tb llr_saturate: %s", sb.summary());
  expect_that(sb.soft_decodes >= 8, "every page reaches a soft decode");
  expect_that(sb.tier_ok[TierSoft2] > 0, "soft decodes with saturated wrong LLRs succeed");
endtask

localparam int IterationCycles = 314;
localparam int LoadCycles = 72;

task automatic test_soft_preempt();
  tvn_tb_request soft_read;
  tvn_tb_request alone[$];
  tvn_tb_request during[$];
  longint baseline;
  longint latency;
  longint worst;
  int preempting;
  soft_only_ladder();
  configure(RegBfConfig, 1);
  for (int i = 0; i < 4; i++) begin
    alone.push_back(min_sum_request(1 + i, 3.0e-3));
    send(alone[$]);
    wait_done(alone[$]);
  end
  soft_read = soft2_request(0, 1.4e-2, 3);
  send(soft_read);
  wait_soft_merged(soft_read, TierSoft2);
  wait_cycles(200);
  foreach (alone[i]) begin
    if (soft_read.done) break;
    during.push_back(reread(5 + i, alone[i]));
    send(during[$]);
    wait_done(during[$]);
  end
  wait_done(soft_read, 400000);
  worst = 0;
  preempting = 0;
  foreach (during[i]) begin
    if (during[i].status != StatusOk || alone[i].status != StatusOk) continue;
    baseline  = alone[i].first_beat_cycle - alone[i].reads[0].last_cycle;
    latency = during[i].first_beat_cycle - during[i].reads[0].last_cycle;
    $display("tb soft_preempt: hard read %0d alone %0d cycles, during the soft decode %0d", i, baseline,
             latency);
    if (latency > worst) worst = latency;
    if (during[i].outcome.ms_ran && during[i].complete_cycle < soft_read.complete_cycle) preempting++;
    expect_that(latency <= baseline + IterationCycles + LoadCycles + 16, $sformatf(
                "hard read %0d waits at most one iteration and one load behind the soft decode", i));
    if (baseline + IterationCycles + LoadCycles + 16 <= 1000)
      expect_that(latency <= 1000, $sformatf("hard read %0d streams within 1,000 cycles", i));
  end
  $display("tb soft_preempt: %0d hard min-sum decodes inside the soft decode, worst latency %0d",
           preempting, worst);
  expect_that(preempting > 0, "a hard min-sum decode runs while the soft decode is in progress");
  expect_that(soft_read.done && soft_read.status == StatusOk && soft_read.tier == TierSoft2,
              "the soft decode resumes and finishes with the predicted codeword");
endtask

task automatic test_soft_iter_limit();
  int unsigned value;
  soft_only_ladder();
  configure(RegIterLimits, 32'h0003_0205);
  read_jitter = 100;
  retry_low = 10;
  retry_high = 10;
  ber_choices = '{1.3e-2};
  run_traffic(6, 3);
  drain();
  $display("tb soft_iter_limit: %s", sb.summary());
  expect_that(sb.attempts[AttemptDecodeFail] > 0, "soft decodes run out of iterations");
  if (EnableStats)
    for (int i = 6; i <= 20; i++) begin
      apb_read(RegStats + 4 * (StatsIterations + i), value);
      expect_that(value == 0, $sformatf("no min-sum decode reports %0d iterations", i));
    end
  field_clamps();
endtask

// field values out of range, used clamped
task automatic field_clamps();
  tvn_tb_request noisy;
  tvn_tb_request swept;
  int decoded;

  configure(RegIterLimits, 32'h003F_3F00);
  configure(RegBfConfig, 0);
  configure(RegRetryEntries, 32'hFFF_FFF0);
  configure(RegSweepConfig, 32'h0020_0401);

  // hard decodes of one pass and one iteration
  ber_choices = '{1.0e-3, 2.0e-3};
  retry_low = 0;
  retry_high = 0;
  decoded = sb.completions[StatusOk];
  run_traffic(8, 4);
  drain();
  expect_that(sb.completions[StatusOk] > decoded, "some hard reads decode at the clamped limits");

  // eight table entries, then no tier fits
  noisy = make_request(free_tag(), CellsNormal, 3.0e-2, 0.0, 10, 16'hFFFF, 1);
  send(noisy);
  wait_done(noisy);
  expect_that(noisy.status == StatusUncorrectable && noisy.reads_used == 9, $sformatf(
              "a noisy page ends uncorrectable after 8 table retries (status %0d, %0d reads)",
              noisy.status, noisy.reads_used));

  // two sweep steps a page level
  swept = clean_request(free_tag(), 2 * 2 + 1, 16'hFFFF, 0);
  add_rule(swept, TierHard, 0, 0, 1);
  send(swept);
  wait_done(swept);
  if (EnableTracker)
    expect_that(swept.status == StatusOk && swept.tier == TierValley && swept.reads_used == 6,
                $sformatf("a valley search of two steps a level (status %0d tier %0d, %0d reads)",
                          swept.status, swept.tier, swept.reads_used));
  clear_rules();
endtask

// back-to-back hard reads while a soft decode finishes, with budgets that leave no room for
// waiting on an output buffer; three at a time, because at Z = 64 the bit-flipping decoder
// takes about 250 cycles a codeword and a deeper queue would time out on its own
task automatic test_soft_backpressure();
  tvn_tb_request soft_read;
  soft_only_ladder();
  soft_read = soft2_request(0, 1.3e-2, 3);
  send(soft_read);
  wait_soft_merged(soft_read, TierSoft2);
  mix_clean = 50;
  retry_low = 0;
  retry_high = 0;
  budget_low = budget_for_fire(4000);
  budget_high = budget_low;
  read_time = 20;
  run_traffic(40, 3);
  drain();
  $display("tb soft_backpressure: soft read %s, completion at %0d", soft_read.name(),
           soft_read.complete_cycle);
  foreach (sb.all[i])
  if (sb.all[i].reads.size() > 0)
    $display("tb soft_backpressure: %s status %0d, accepted %0d, command %0d, burst end %0d, first beat %0d, completion %0d",
             sb.all[i].name(), sb.all[i].status, sb.all[i].accept_cycle,
             sb.all[i].reads[0].present_cycle, sb.all[i].reads[0].last_cycle,
             sb.all[i].first_beat_cycle, sb.all[i].complete_cycle);
  expect_that(sb.completions[StatusTimeout] == 0, "no hard read times out behind the soft decode");
  expect_that(sb.completions[StatusOk] >= 40, "every hard read completes OK");
endtask

task automatic reset_now();
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(6);
  clear_channel();
  cmd_beats.delete();
  cmd_requests.delete();
  forced_errors.delete();
  clear_rules();
  expect_that(rule_request.size() == 0 && rules_in_step() && forced_errors.size() == 0 &&
              unknown_bursts.size() == 0 && unknown_errors.size() == 0 && outstanding.size() == 0 &&
              presented_read == null && !burst_active, $sformatf(
              "no fault rule, forced error, unknown burst or read is left at the channel after reset (%s, %0d forced errors, %0d unknown bursts, %0d unknown errors, %0d reads, %0d on offer, burst %0d)",
              rule_sizes(),
              forced_errors.size(),
              unknown_bursts.size(),
              unknown_errors.size(),
              outstanding.size(),
              presented_read != null,
              burst_active
              ));
  sb.on_reset();
  cfg.reset();
endtask

// release reset with a read command and a statistics read waiting on the ports
task automatic release_with_access(tvn_tb_request fresh);
  send(fresh);
  @(posedge clk);
  rst_n <= 1'b1;
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= 13'(RegStats + 4 * StatsStatus);
  @(posedge clk);
  expect_that(pready, "PREADY is high in the first cycle after reset");
  penable <= 1'b1;
  @(posedge clk);
  expect_that(fresh.accept_cycle == release_cycle, "a command waiting at reset is taken at once");
  while (!pready) @(posedge clk);
  expect_that(prdata == 0, "statistics read zero after reset");
  psel <= 1'b0;
  penable <= 1'b0;
endtask

task automatic test_soft_reset();
  tvn_tb_request request;
  tvn_tb_request fresh;

  // mid soft read, one soft burst half sent
  soft_only_ladder();
  request = soft2_request(1, Soft2Ber, 3);
  send(request);
  pause_tier = TierSoft2;
  pause_at_beat = BurstBeats / 2;
  for (int waited = 0; waited < 20000 && !burst_paused; waited++) @(posedge clk);
  expect_that(burst_paused, "a soft burst is in flight when reset asserts");
  // faults queued behind the paused burst
  forced_errors.push_back(1);
  unknown_bursts.push_back(31);
  unknown_errors.push_back(2);
  reset_now();
  pause_at_beat = -1;
  pause_tier = -1;
  fresh = make_request(2, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, -1, 7);
  release_with_access(fresh);
  wait_done(fresh);
  expect_that(fresh.status == StatusOk, "the first request after reset completes OK");
  expect_idle("reset in a soft read");

  // mid soft decode
  soft_only_ladder();
  request = soft2_request(3, 1.3e-2, 3);
  send(request);
  wait_soft_merged(request, TierSoft2);
  wait_cycles(300);
  expect_that(!request.done, "the soft decode runs when reset asserts");
  reset_now();
  fresh = make_request(4, CellsClean);
  release_with_access(fresh);
  wait_done(fresh);
  soft_only_ladder();
  request = soft2_request(5, Soft2Ber, 3);
  send(request);
  wait_done(request, 400000);
  expect_that(fresh.status == StatusOk && request.status == StatusOk && request.tier == TierSoft2,
              "soft and hard reads work after reset");
  expect_idle("reset in a soft decode");

  // a rule of a read held at reset, then a rule added after it
  request = make_request(6, CellsClean);
  add_rule(request, TierHard, 0, HeldReadDelay);
  send(request);
  for (int waited = 0; waited < 20000 && outstanding.size() == 0; waited++) @(posedge clk);
  expect_that(outstanding.size() == 1, "a held hard read is at the channel when reset asserts");
  reset_now();
  fresh = make_request(7, CellsClean);
  add_rule(fresh, TierHard, 0, 0, 1);
  release_with_access(fresh);
  wait_done(fresh, 20000);
  expect_that(fresh.status == StatusOk && fresh.tier == TierRetry && fresh.reads_used == 2 &&
              fresh.reads.size() == 2, $sformatf(
              "a request with a fault rule on its hard read completes OK at its first table retry (%s)",
              sb.history(
                  fresh
              )));
  if (fresh.reads.size() == 2)
    expect_that(fresh.reads[0].fault && !fresh.reads[1].fault &&
                fresh.reads[0].ready_cycle - fresh.reads[0].issue_cycle == read_time, $sformatf(
                "the rule added after reset faults the hard read with no delay (%s)", sb.history(
                fresh)));
  clear_rules();
  expect_idle("a rule added after reset");
endtask

// a counter write lands around the cycle its counter is incremented; a completion taken in
// the write's access cycle or later survives the clear
task automatic clear_race(int offset, output int unsigned value, output int unsigned expected);
  tvn_tb_request request;
  longint start;
  int word;
  word = StatsStatus + StatusOk;
  cpl_ready_rate = 0;
  request = make_request(20, CellsClean);
  send(request);
  while (!(cpl_tvalid && int'(cpl_tdata[4:0]) == request.tag)) @(posedge clk);
  start = cycle + 8;
  cpl_ready_at = start + offset;
  while (cycle < start - 2) @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= 13'(RegStats + 4 * word);
  pwdata <= 32'hFFFF_FFFF;
  @(posedge clk);
  penable <= 1'b1;
  do @(posedge clk); while (!pready);
  psel <= 1'b0;
  penable <= 1'b0;
  wait_done(request);
  cpl_ready_rate = 100;
  apb_read(RegStats + 4 * word, value);
  expected = EnableStats && cpl_take_cycle >= apb_write_cycle ? 1 : 0;
  sb.stats_low[word]  = value;
  sb.stats_high[word] = value;
  $display("tb stats: completion taken %0d cycles after the clear's access, OK counter %0d, expected %0d",
           cpl_take_cycle - apb_write_cycle, value, expected);
endtask

task automatic test_stats();
  int unsigned value;
  int unsigned expected;
  bit [1:0] seen;
  mix_clean = 20;
  mix_erased = 5;
  ber_choices = '{1.0e-3, 4.0e-3, Soft2Ber, Soft3Ber};
  retry_low = 0;
  retry_high = 20;
  out_ready_rate = 80;
  read_jitter = 300;
  run_traffic(40, 10);
  drain();
  check_stats();
  $display("tb stats: %s", sb.summary());

  // unlisted words ignore writes
  for (int word = 0; word < StatsWords; word++)
    if (!sb.stats_listed(word)) apb_write(RegStats + 4 * word, 32'hFFFF_FFFF);
  check_stats();

  // clear against a completion, one cycle apart each time
  seen = 0;
  for (int offset = -4; offset <= 4; offset++) begin
    clear_race(offset, value, expected);
    expect_that(value == expected, $sformatf(
                "OK counter reads %0d after a clear %0d cycles from a completion, expected %0d",
                value, offset, expected));
    seen[expected] = 1;
  end
  if (EnableStats) expect_that(seen == 2'b11, "the clear sweep has completions on both sides");
  check_stats();
endtask

task automatic test_random_soft();
  mix_clean = 15;
  mix_erased = 3;
  ber_choices = '{1.0e-3, 3.0e-3, Soft2Ber, Soft3Ber};
  retention = 36.0;
  retention_rate = 15;
  retry_low = 0;
  retry_high = 63;
  budget_low = 600;
  budget_high = 16'hFFFF;
  small_budget_rate = 8;
  cancel_permille = 1;
  out_ready_rate = 70;
  cpl_ready_rate = 70;
  fcmd_ready_rate = 80;
  fdata_gap_rate = 10;
  read_jitter = 800;
  fault_rate = 2;
  short_rate = 1;
  long_rate = 1;
  sb.counts_exact = 0;
  run_traffic(80, 16);
endtask

// soft decodes keep the min-sum core busy while hard reads stream at 1e-3
task automatic test_latency();
  int count;
  int soft_count;
  int tag;
  longint samples[$];
  longint p999;
  tvn_tb_request soft_read;
  if (!$value$plusargs("count=%d", count)) count = 10000;
  soft_only_ladder();
  sb.release_memory = 1;
  read_time = 1000;
  read_jitter = 1000;
  soft_count = 0;
  soft_read = null;
  write_background_start();
  while (sb.tier_ok[TierHard] < count) begin
    @(posedge clk);
    if ((soft_read == null || soft_read.done) && cmd_beats.size() == 0) begin
      tag = free_tag();
      if (tag >= 0) begin
        soft_read = make_request(tag, CellsNormal, 1.3e-2, 0.0, 3);
        send(soft_read);
        soft_count++;
      end
    end
    if (sb.busy.size() + cmd_beats.size() < 24) begin
      tag = free_tag();
      if (tag >= 0) send(make_request(tag, CellsNormal, 1.0e-3, 0.0, 0));
    end
  end
  drain(200000000);
  write_background_stop();
  foreach (sb.all[i])
  if (sb.all[i].status == StatusOk && sb.all[i].tier == TierHard)
    samples.push_back(sb.all[i].first_beat_cycle - sb.all[i].reads[0].last_cycle);
  samples.sort();
  p999 = samples.size() > 0 ? samples[(samples.size()*999)/1000] : -1;
  $display("tb latency: %0d hard codewords at raw BER 1e-3 beside %0d soft requests at 1.3e-2",
           samples.size(), soft_count);
  $display("tb latency: (one at a time), %0d soft decodes, median %0d, 99.9th percentile %0d cycles",
           sb.soft_decodes, samples.size() > 0 ? samples[samples.size()/2] : -1, p999);
  expect_that(samples.size() >= count, $sformatf("at least %0d samples", count));
  expect_that(samples.size() > 0 && p999 <= 1000, "99.9th percentile within 1,000 cycles");
endtask

// a soft header passed over by a hard one takes the next free output buffer
task automatic test_soft_priority();
  tvn_tb_request blocker;
  tvn_tb_request queued;
  tvn_tb_request passed;
  tvn_tb_request behind;
  tvn_tb_request soft_read;
  tvn_tb_attempt probe;
  soft_only_ladder();

  // both output buffers held by a stalled stream and the codeword ready behind it
  out_ready_rate = 0;
  blocker = make_request(1, CellsClean);
  send(blocker);
  while (!out_tvalid) @(posedge clk);
  queued = make_request(2, CellsClean);
  send(queued);

  // soft read and two clean reads waiting for a buffer
  soft_read = soft2_request(0, Soft2Ber, 3);
  probe = soft2_probe(soft_read);
  send(soft_read);

  // Wait for each clean read before the next is sent, so that the bypass source
  // presents them in this order.
  passed = make_request(3, CellsClean);
  send(passed);
  wait_read_returned(passed);
  behind = make_request(4, CellsClean);
  send(behind);
  wait_read_returned(behind);

  // soft decode ends with its header waiting beside the first bypass header
  wait_soft_merged(soft_read, TierSoft2);
  wait_cycles(LoadCycles + (probe.ms_iterations + 4) * IterationCycles);
  expect_that(blocker.beats == 0 && !queued.done && !passed.done && !behind.done && !soft_read.done,
              "nothing streams while the output port is stalled");

  out_ready_rate = 100;
  drain();
  $display("tb soft_priority: %0d soft iterations in the model, first beats at %0d %0d %0d %0d %0d",
           probe.ms_iterations, blocker.first_beat_cycle, queued.first_beat_cycle,
           passed.first_beat_cycle, soft_read.first_beat_cycle, behind.first_beat_cycle);
  expect_that(blocker.status == StatusOk && queued.status == StatusOk &&
              passed.status == StatusOk && behind.status == StatusOk,
              "every clean read completes OK");
  expect_that(soft_read.status == StatusOk && soft_read.tier == TierSoft2,
              "the soft read recovers in the 2-bit soft tier");
  expect_that(queued.first_beat_cycle < passed.first_beat_cycle &&
              passed.first_beat_cycle < soft_read.first_beat_cycle,
              "the first bypass codeword takes the buffer freed by the stalled stream");
  expect_that(soft_read.first_beat_cycle < behind.first_beat_cycle,
              "the passed-over soft codeword streams ahead of the next bypass codeword");
endtask
