// rebuilds meeting kills, resets, other rebuilds and host traffic

localparam int RebuildSlots = 2;

// A release follows a kill by at most max(K/128, 64) + 8 cycles, and a granted request
// presents its first data beat within four cycles of the context manager's grant (Interface
// specification, Parity rebuild and Cycle budget). The release is checked only after kills
// that found no rebuilt word moving into the output unit, whose 64 columns are the only term
// above K/128, so its bound is K/128 + 8. The first beat is timed from the grant response,
// which the output unit sees a cycle after the grant, so its bound is three.
localparam int RebuildReleaseBound = OutBeats + 8;
localparam int GrantBeatBound = 3;

// peer reads held at the channel keep their request's slot in use
localparam int SlotHoldDelay = 6000;

// At Z = 64 a clean peer word moved about 97 cycles after its burst ended, and a failed
// attempt reached req_fail about 35 cycles after its burst, so the sweep of the last burst
// covers the transfer from either side.
localparam int FailDelayFirst = 24;
localparam int FailDelayLast = 168;
localparam int FailDelayStep = 6;

typedef struct {
  int tag;
  int gen;
  int slot;
  longint cycle;
  bit moving;
  bit rebuilt;
} rebuild_event_t;

typedef struct {
  int tag;
  int gen;
  int slot;
  longint first;
  longint last;
  int beats;
} rebuild_transfer_t;

// where a kill met its request's slot
typedef struct {
  int tag;
  int gen;
  longint cycle;
  longint after_take;
  bit fail_offered;
  bit header_offered;
  bit header_waiting;
  bit rebuilt_moving;
} kill_place_t;

// probe log
bit rebuild_watch;
bit grant_strict;
rebuild_event_t rebuild_takes[$];
rebuild_event_t rebuild_releases[$];
rebuild_event_t rebuild_kills[$];
rebuild_event_t rebuild_fails[$];
rebuild_event_t rebuilt_takes[$];
rebuild_transfer_t rebuild_transfers[$];
kill_place_t kill_places[$];
rebuild_event_t slot_owner[RebuildSlots];
bit slot_held[RebuildSlots];
bit slot_busy_before[RebuildSlots];
bit transfer_open;
rebuild_transfer_t transfer_now;
bit rebuilt_open;
int rebuilt_waiting;
int rebuilt_waiting_tag;
int rebuilt_tag;
int rebuilt_gen;
bit commit_asked;
int commit_tag;
bit grant_open;
int grant_tag;
longint grant_cycle;
bit grant_beat_seen;
bit grant_ready_held;
longint last_transfer_beat = -1000000;
longint last_stream_done = -1000000;

// figures for the log
int grant_count;
int grant_checked;
int grant_late;
longint grant_longest;
int grant_after_transfer;
int transfer_after_stream;
int transfer_overlap;
int start_beside_peer;
int sweep_beside_peer;

// kill that ended an owner, against the release bound
function automatic void slot_release(int slot, longint now);
  rebuild_event_t freed;
  freed = slot_owner[slot];
  freed.cycle = now;
  slot_held[slot] = 0;
  rebuild_releases.push_back(freed);
  for (int i = rebuild_kills.size() - 1; i >= 0; i--)
  if (rebuild_kills[i].tag == freed.tag && rebuild_kills[i].gen == freed.gen &&
      rebuild_kills[i].cycle >= slot_owner[slot].cycle) begin
    if (!rebuild_kills[i].rebuilt && now - rebuild_kills[i].cycle > RebuildReleaseBound) begin
      sb.error($sformatf(
               "slot %0d of tag %0d released in cycle %0d, %0d cycles after its kill, bound %0d",
               slot, freed.tag, now, now - rebuild_kills[i].cycle, RebuildReleaseBound));
    end
    break;
  end
endfunction

`ifndef TVN_GLS
// the slot state a kill meets, as the rebuild unit's ports show it
function automatic void place_kill(rebuild_event_t kill, longint now);
  kill_place_t place;
  place = '{kill.tag, kill.gen, now, -1, 0, 0, 0, kill.rebuilt};
  for (int i = rebuild_takes.size() - 1; i >= 0 && place.after_take < 0; i--)
  if (rebuild_takes[i].tag == kill.tag && rebuild_takes[i].gen == kill.gen)
    place.after_take = now - rebuild_takes[i].cycle;
  place.fail_offered = dut.peer.req_valid && dut.peer.req_fail &&
      int'(dut.peer.req_tag) == kill.tag && int'(dut.peer.req_gen) == kill.gen;
  place.header_offered = dut.rebuilt.header_valid && int'(dut.rebuilt.header.tag) == kill.tag &&
      int'(dut.rebuilt.header.gen) == kill.gen;
  place.header_waiting = place.header_offered && rebuilt_waiting > 2 && !out_tready;
  kill_places.push_back(place);
endfunction

// Sampled on the falling edge, so every value is the one the next rising edge takes, and
// each event is logged with the number of that edge.
always @(negedge clk)
  if (!rst_n) begin
    transfer_open = 0;
    rebuilt_open = 0;
    rebuilt_waiting = 0;
    commit_asked = 0;
    grant_open = 0;
    for (int s = 0; s < RebuildSlots; s++) begin
      slot_held[s] = 0;
      slot_busy_before[s] = 0;
    end
  end else if (rebuild_watch) begin
    longint now;
    rebuild_event_t mark;
    bit moving;
    now = cycle + 1;

    // accumulate transfers: one beat a cycle, OutBeats beats, one owner
    moving = dut.accumulate.valid;
    if (moving) begin
      if (!transfer_open) begin
        transfer_now = '{int'(dut.accumulate.tag), int'(dut.accumulate.gen),
                         int'(dut.accumulate.slot), now, -1, 0};
        transfer_open = 1;
        if (now - last_stream_done <= GrantBeatBound + 1) transfer_after_stream++;
      end else if (transfer_now.tag != int'(dut.accumulate.tag) ||
                   transfer_now.gen != int'(dut.accumulate.gen) ||
                   transfer_now.slot != int'(dut.accumulate.slot)) begin
        sb.error($sformatf("accumulate transfer of tag %0d changed its owner in cycle %0d",
                           transfer_now.tag, now));
      end
      transfer_now.beats++;
      last_transfer_beat = now;

      // A commit request may come with the last beat, because the stream stage is free from
      // the next cycle. Seen at Z = 512 only.
      if ((grant_open && !dut.commit.done_valid) ||
          ((commit_asked || dut.commit.req_valid) && !dut.accumulate.last)) begin
        transfer_overlap++;
        if (transfer_overlap <= 4)
          sb.error($sformatf(
                   {"accumulate beat %0d of tag %0d in cycle %0d beside a host word (request %0d, ",
                    "answer pending %0d, grant of tag %0d in cycle %0d open %0d)"},
                   transfer_now.beats, transfer_now.tag, now, dut.commit.req_valid, commit_asked,
                   grant_tag, grant_cycle, grant_open));
      end
      if (dut.accumulate.last) begin
        transfer_now.last = now;
        if (transfer_now.beats != OutBeats) begin
          sb.error($sformatf("accumulate transfer of tag %0d ended after %0d beats, expected %0d",
                             transfer_now.tag, transfer_now.beats, OutBeats));
        end
        rebuild_transfers.push_back(transfer_now);
        transfer_open = 0;
      end
    end else if (transfer_open) begin
      sb.error($sformatf("accumulate transfer of tag %0d stopped after %0d beats in cycle %0d",
                         transfer_now.tag, transfer_now.beats, now));
      transfer_open = 0;
    end

    // rebuilt word moving into the output unit
    if (dut.rebuilt.header_valid && dut.rebuilt.header_ready) begin
      rebuilt_open = 1;
      rebuilt_tag = int'(dut.rebuilt.header.tag);
      rebuilt_gen = int'(dut.rebuilt.header.gen);
      rebuilt_takes.push_back('{rebuilt_tag, rebuilt_gen, -1, now, 0, 1});
    end
    if (dut.rebuilt.header_valid && !dut.rebuilt.header_ready) begin
      rebuilt_waiting++;
      rebuilt_waiting_tag = int'(dut.rebuilt.header.tag);
    end else rebuilt_waiting = 0;
    if (dut.rebuilt.data_valid && dut.rebuilt.data_ready && dut.rebuilt.data_last)
      rebuilt_open = 0;

    // kills and failed rebuilds, and whether a transfer of the request was moving
    if (dut.kill_rbd.valid) begin
      mark = '{int'(dut.kill_rbd.tag), int'(dut.kill_rbd.gen), -1, now,
               moving && int'(dut.accumulate.tag) == int'(dut.kill_rbd.tag) &&
                   int'(dut.accumulate.gen) == int'(dut.kill_rbd.gen),
               rebuilt_open && rebuilt_tag == int'(dut.kill_rbd.tag) &&
                   rebuilt_gen == int'(dut.kill_rbd.gen)};
      rebuild_kills.push_back(mark);
      place_kill(mark, now);
    end
    if (dut.peer.req_valid && dut.peer.req_ready && dut.peer.req_fail) begin
      mark = '{int'(dut.peer.req_tag), int'(dut.peer.req_gen), int'(dut.peer.req_slot), now,
               moving && int'(dut.accumulate.tag) == int'(dut.peer.req_tag) &&
                   int'(dut.accumulate.gen) == int'(dut.peer.req_gen), 0};
      rebuild_fails.push_back(mark);
    end

    // releases: never with beats of the owner's transfer still to come
    for (int s = 0; s < RebuildSlots; s++) begin
      if (slot_busy_before[s] && !dut.rbd_regs.slot_busy[s] && slot_held[s]) begin
        if (moving && !dut.accumulate.last && int'(dut.accumulate.slot) == s &&
            int'(dut.accumulate.tag) == slot_owner[s].tag &&
            int'(dut.accumulate.gen) == slot_owner[s].gen) begin
          sb.error($sformatf("slot %0d of tag %0d released in cycle %0d inside a transfer into it",
                             s, slot_owner[s].tag, now));
        end
        slot_release(s, now);
      end
      slot_busy_before[s] = dut.rbd_regs.slot_busy[s];
    end

    // takes, a take of a slot still held being its release in the same cycle
    if (dut.rbd_reserve.valid && dut.rbd_reserve.ready) begin
      mark = '{int'(dut.rbd_reserve.tag), int'(dut.rbd_reserve.gen), int'(dut.rbd_reserve.grant),
               now, 0, 0};
      if (slot_held[mark.slot]) slot_release(mark.slot, now);
      rebuild_takes.push_back(mark);
      slot_owner[mark.slot] = mark;
      slot_held[mark.slot] = 1;
    end

    // commit requests and grants
    if (dut.commit.req_valid && dut.commit.req_ready) begin
      commit_asked = 1;
      commit_tag = int'(dut.commit.req_tag);
    end
    if (dut.commit.rsp_valid) begin
      if (dut.commit.rsp_grant) begin
        grant_open = 1;
        grant_tag = commit_tag;
        grant_cycle = now;
        grant_beat_seen = 0;
        grant_ready_held = 1;
        grant_count++;
        if (now - last_transfer_beat <= 2 * OutBeats) grant_after_transfer++;
      end
      commit_asked = 0;
    end
    // the bound is checked where out_tready stayed high from the grant to the first beat
    if (grant_open && !grant_beat_seen && out_tvalid && int'(out_tid) == grant_tag) begin
      grant_beat_seen = 1;
      if (now - grant_cycle > grant_longest) grant_longest = now - grant_cycle;
      if (grant_strict && grant_ready_held) grant_checked++;
      if (grant_strict && grant_ready_held && now - grant_cycle > GrantBeatBound) begin
        grant_late++;
        if (grant_late <= 4)
          sb.error($sformatf("first beat of tag %0d %0d cycles after its grant in cycle %0d",
                             grant_tag, now - grant_cycle, grant_cycle));
      end
    end
    if (grant_open && !grant_beat_seen && !out_tready) grant_ready_held = 0;
    if (dut.commit.done_valid) begin
      grant_open = 0;
      last_stream_done = now;
    end

    // peer read requests beside the events that have a wait bound
    if (dut.peer.req_valid && dut.start.valid) start_beside_peer++;
    if (dut.peer.req_valid && dut.sweep.result_valid) sweep_beside_peer++;
  end
`endif

function automatic longint slot_take_of(tvn_tb_request request);
  foreach (rebuild_takes[i])
  if (rebuild_takes[i].tag == request.tag && rebuild_takes[i].cycle >= request.accept_cycle)
    return rebuild_takes[i].cycle;
  return -1;
endfunction

function automatic longint slot_release_of(tvn_tb_request request);
  foreach (rebuild_releases[i])
  if (rebuild_releases[i].tag == request.tag && rebuild_releases[i].cycle >= request.accept_cycle)
    return rebuild_releases[i].cycle;
  return -1;
endfunction

function automatic int kill_of(tvn_tb_request request);
  foreach (rebuild_kills[i])
  if (rebuild_kills[i].tag == request.tag && rebuild_kills[i].cycle >= request.accept_cycle)
    return i;
  return -1;
endfunction

function automatic int fail_of(tvn_tb_request request);
  foreach (rebuild_fails[i])
  if (rebuild_fails[i].tag == request.tag && rebuild_fails[i].cycle >= request.accept_cycle)
    return i;
  return -1;
endfunction

function automatic int transfers_of(tvn_tb_request request);
  int count;
  count = 0;
  foreach (rebuild_transfers[i])
  if (rebuild_transfers[i].tag == request.tag &&
      rebuild_transfers[i].first >= request.accept_cycle &&
      (!request.done || rebuild_transfers[i].first <= request.complete_cycle))
    count++;
  return count;
endfunction

function automatic longint first_peer_read(tvn_tb_request request);
  return request.peer_reads.size() > 0 ? request.peer_reads[0].present_cycle : -1;
endfunction

// stimulus helpers

task automatic meet_rebuild_begin(int unsigned config_value = 32'h401);
  read_jitter = 0;
  rebuild_watch = 1;
  configure(RegRebuildConfig, config_value);
endtask

// clean members, the lost one faulting on every read of its page
task automatic meet_stripe(int descriptor, int count, output tvn_tb_stripe stripe,
                           output int lost, input int page_type = -1);
  stripe = stripe_plan(descriptor, count, 8, page_type);
  foreach (stripe.cells[m]) stripe.cells[m] = CellsClean;
  stripe_write(stripe);
  stripe_program(stripe);
  lost = int'(rng.below(count));
  stripe_lose(stripe, lost);
endtask

// the members in order, the lost one left out
function automatic void meet_peers(tvn_tb_stripe stripe, int lost, output int peers[$]);
  peers.delete();
  for (int m = 0; m < stripe.count; m++) if (m != lost) peers.push_back(m);
endfunction

task automatic wait_peer_read(tvn_tb_request request, int limit = 100000);
  for (int waited = 0; waited < limit && request.peer_reads.size() == 0 && !request.done; waited++)
    @(posedge clk);
  expect_that(request.peer_reads.size() > 0, $sformatf("%s sends a peer read", request.name()));
endtask

// the request's own reads have ended, so its ladder is over
task automatic wait_ladder_end(tvn_tb_request request, int limit = 100000);
  for (int waited = 0; waited < limit && !request.done &&
       !(request.reads.size() > 0 && request.reads[$].last_cycle >= 0); waited++)
    @(posedge clk);
  wait_cycles(100);
endtask

task automatic wait_transfer_of(tvn_tb_request request, int limit, output bit seen);
  seen = 0;
  for (int waited = 0; waited < limit && !seen && !request.done; waited++) begin
    @(posedge clk);
    seen = transfer_open && transfer_now.tag == request.tag;
  end
endtask

function automatic tvn_tb_read peer_waiting(tvn_tb_request request, int member, int index);
  foreach (outstanding[i])
  if (outstanding[i].request == request && outstanding[i].peer != null &&
      outstanding[i].peer.member == member && outstanding[i].tier_index == index)
    return outstanding[i];
  return null;
endfunction

task automatic wait_peer_waiting(tvn_tb_request request, int member, int index,
                                 output tvn_tb_read read);
  read = null;
  for (int waited = 0; waited < 100000 && read == null && !request.done; waited++) begin
    @(posedge clk);
    read = peer_waiting(request, member, index);
  end
  expect_that(read != null, $sformatf("%s has read %0d of member %0d at the channel",
                                      request.name(), index, member));
endtask

task automatic meet_quiet(string what);
  rebuild_quiet();
  meet_expect_reg(RegRebuildStatus, 0, what);
endtask

// the read that follows a kill on the same tag is a whole rebuild
task automatic meet_reread(tvn_tb_stripe stripe, int lost, int tag, string what);
  tvn_tb_request request;
  request = rebuild_request(stripe, lost, tag);
  send(request);
  wait_done(request, 2000000);
  rebuild_expect(request, StatusOk, RebuildTier, what);
endtask

// slots

task automatic test_rebuild_slots();
  tvn_tb_stripe stripes[4];
  int lost[4];
  int peers[$];
  tvn_tb_request first;
  tvn_tb_request second;
  tvn_tb_request third;
  tvn_tb_request waiting;
  tvn_tb_request holder;
  tvn_tb_request failing;
  tvn_tb_read held;
  tvn_tb_read retry;
  int unsigned status;
  int moving_fails;
  int fails_moving;
  int rounds;

  meet_rebuild_begin();
  for (int d = 0; d < 4; d++) meet_stripe(d, 4, stripes[d], lost[d]);

  // two slots held, a third request and one that times out waiting for a slot
  first = rebuild_request(stripes[0], lost[0]);
  add_rule(first, RebuildTier, 0, SlotHoldDelay / 2);
  second = rebuild_request(stripes[1], lost[1]);
  add_rule(second, RebuildTier, 0, SlotHoldDelay);
  send(first);
  send(second);
  wait_peer_read(first);
  wait_peer_read(second);
  apb_read(RegRebuildStatus, status);
  expect_that(status == 3, $sformatf("REBUILD_STATUS 0x%0h with two rebuilds, expected 0x3", status));
  third = rebuild_request(stripes[2], lost[2]);
  waiting = rebuild_request(stripes[3], lost[3], -1, 0, budget_for_fire(1500));
  send(third);
  send(waiting);
  wait_ladder_end(third);
  wait_ladder_end(waiting);
  expect_that(!third.done && third.peer_reads.size() == 0 && slot_take_of(third) < 0,
              "the third request waits for a slot without a peer read");
  wait_done(waiting);
  rebuild_expect(waiting, StatusTimeout, waiting.tier, "a request timed out waiting for a slot");
  expect_that(waiting.tier <= TierSoft3 && waiting.peer_reads.size() == 0, $sformatf(
              "a request timed out waiting for a slot reports tier %0d with no peer read",
              waiting.tier));
  wait_done(first, 2000000);
  wait_done(third, 2000000);
  wait_done(second, 2000000);
  rebuild_expect(first, StatusOk, RebuildTier, "the first of two rebuilds");
  rebuild_expect(second, StatusOk, RebuildTier, "the second of two rebuilds");
  rebuild_expect(third, StatusOk, RebuildTier, "a rebuild that waited for a slot");
  expect_that(slot_release_of(first) >= 0 && first_peer_read(third) > slot_release_of(first) &&
              first_peer_read(third) < slot_release_of(second), $sformatf(
              "the waiting rebuild reads its first peer in cycle %0d, after the first slot is released in cycle %0d and before the second in cycle %0d",
              first_peer_read(third), slot_release_of(first), slot_release_of(second)));
  meet_quiet("three rebuilds and a timeout");
  rebuild_expect_counts(3, 3, 0, 0, 0, "three rebuilds and a timeout");

  // A failure decided while another peer's word moves into the slot, with a request waiting
  // for that slot. One peer retry: the victim's first read faults, and its retry is a
  // one-beat burst released a swept number of cycles after the burst of the peer before it.
  configure(RegRebuildConfig, 32'h101);
  short_beats = 1;
  moving_fails = 0;
  fails_moving = 0;
  rounds = 0;
  meet_peers(stripes[3], lost[3], peers);
  for (int delay = FailDelayFirst; delay <= FailDelayLast; delay += FailDelayStep) begin
    holder = rebuild_request(stripes[1], lost[1]);
    add_rule(holder, RebuildTier, 0, SlotHoldDelay);
    send(holder);
    wait_peer_read(holder);
    failing = rebuild_request(stripes[3], lost[3]);
    fault_page(stripes[3].die[peers[2]], stripes[3].page_addr(peers[2]), stripes[3].cw_index, 1);
    add_rule(failing, RebuildTier, 1, 0, 0, 0, 1);
    send(failing);
    wait_peer_waiting(failing, peers[1], 0, held);
    if (held != null) held.ready_cycle = cycle + HeldReadDelay;
    wait_peer_waiting(failing, peers[2], 1, retry);
    if (retry != null) retry.ready_cycle = cycle + HeldReadDelay;
    waiting = rebuild_request(stripes[2], lost[2]);
    send(waiting);
    wait_ladder_end(waiting);
    if (held != null) held.ready_cycle = cycle;
    for (int waited = 0; waited < 100000 && held != null && held.last_cycle < 0; waited++)
      @(posedge clk);
    if (retry != null) retry.ready_cycle = cycle + delay;
    wait_done(failing, 2000000);
    wait_done(waiting, 2000000);
    hold_release(holder);
    wait_done(holder, 2000000);
    rebuild_expect(failing, StatusUncorrectable, UncorrectableTier,
                   $sformatf("a peer out of reads %0d cycles after a word", delay));
    rebuild_expect(waiting, StatusOk, RebuildTier, "a rebuild that waited for a failing slot");
    rebuild_expect(holder, StatusOk, RebuildTier, "a rebuild that held the other slot");
    expect_that(slot_release_of(failing) >= 0 && first_peer_read(waiting) > slot_release_of(failing),
                $sformatf("the waiting rebuild reads its first peer in cycle %0d, after the failed slot is released in cycle %0d",
                          first_peer_read(waiting), slot_release_of(failing)));
    if (retry != null && retry_in_transfer(failing, retry)) moving_fails++;
    if (fail_of(failing) >= 0 && rebuild_fails[fail_of(failing)].moving) fails_moving++;
    rounds++;
    clear_page_faults();
    stripe_lose(stripes[0], lost[0]);
    stripe_lose(stripes[1], lost[1]);
    stripe_lose(stripes[2], lost[2]);
    stripe_lose(stripes[3], lost[3]);
    prune_rules();
  end
  $display("tb rebuild_slots: %0d failures, %0d of them with the last burst inside a transfer, %0d with req_fail inside one",
           rounds, moving_fails, fails_moving);
  expect_that(fails_moving > 0 && moving_fails > 0,
              "a rebuild fails while one of its peer words moves into the slot");
  short_beats = 0;
  meet_quiet("failed rebuilds beside transfers");
  rebuild_expect_irq(0, "rebuilds in both slots");
endtask

// the burst that ends a rebuild ended while one of the request's words moved
function automatic bit retry_in_transfer(tvn_tb_request request, tvn_tb_read read);
  foreach (rebuild_transfers[i])
  if (rebuild_transfers[i].tag == request.tag && rebuild_transfers[i].first >= request.accept_cycle &&
      read.last_cycle >= rebuild_transfers[i].first && read.last_cycle <= rebuild_transfers[i].last)
    return 1;
  return 0;
endfunction

// peer reads of a holder come back at once
task automatic hold_release(tvn_tb_request request);
  foreach (outstanding[i]) if (outstanding[i].request == request) outstanding[i].ready_cycle = cycle;
endtask

// kills

// The watchdog fires at a multiple of 64 cycles, so the peer reads are delayed until the
// first accumulate transfer of the request straddles the cycle it fires in. A first run
// with a large budget gives the cycle of that transfer.
task automatic meet_timeout_in_transfer(tvn_tb_stripe stripe, int lost, int tag,
                                        output bit moving);
  tvn_tb_request probe;
  tvn_tb_request request;
  longint offset;
  longint fire;
  int code;
  int extra;
  int index;
  probe = rebuild_request(stripe, lost, tag);
  send(probe);
  wait_done(probe, 2000000);
  rebuild_expect(probe, StatusOk, RebuildTier, "a rebuild that times the transfers");
  offset = -1;
  foreach (rebuild_transfers[i])
  if (offset < 0 && rebuild_transfers[i].tag == tag && rebuild_transfers[i].first > probe.accept_cycle)
    offset = rebuild_transfers[i].first - probe.accept_cycle;
  expect_that(offset > 0, "the timing run moves a peer word");
  code = budget_for_fire(offset + OutBeats / 2);
  fire = cfg.fire_delay(code);
  extra = int'(fire - offset - OutBeats / 2);
  moving = 0;
  for (int attempt = 0; attempt < 6 && !moving; attempt++) begin
    wait_cycles(64);
    request = rebuild_request(stripe, lost, tag, 0, code);
    if (extra > 0) add_rule(request, RebuildTier, 0, extra);
    send(request);
    wait_done(request, 2000000);
    index = kill_of(request);
    moving = index >= 0 && rebuild_kills[index].moving;
    if (moving)
      $display("tb %s: timeout %0d cycles after acceptance, peers delayed %0d cycles, inside a transfer",
               test_name, fire, extra);
    else
      $display("tb %s: timeout %0d cycles after acceptance, peers delayed %0d cycles, outside a transfer",
               test_name, fire, extra);
    expect_that(request.status == StatusTimeout, $sformatf(
                "%s times out (status %0d)", request.name(), request.status));
    // the transfer of this run, or the one it would have had, against the watchdog
    if (!moving) begin
      longint start;
      start = -1;
      foreach (rebuild_transfers[i])
      if (start < 0 && rebuild_transfers[i].tag == tag &&
          rebuild_transfers[i].first > request.accept_cycle)
        start = rebuild_transfers[i].first - request.accept_cycle;
      if (start < 0) start = offset + extra;
      extra += int'(fire - start) - OutBeats / 2;
      if (extra < 0) extra = 0;
    end
    prune_rules();
  end
endtask

// kills swept across the places of a slot

typedef enum int {
  PlaceEntry,
  PlaceFail,
  PlaceRebuilt,
  PlaceWaiting,
  PlaceKinds
} kill_place_e;

typedef enum int {
  AnchorTake,
  AnchorFail,
  AnchorRebuilt
} kill_anchor_e;

// A kill up to this many cycles after the slot take meets the slot still reading its
// descriptor.
localparam int EntryCycles = 3;

// Sweep windows in cycles from the anchor, and the places each must meet. A cancel takes
// four cycles from its send to the kill pulse at Z = 64.
localparam int EntryFirst = -5;
localparam int EntryLast = 0;
localparam int StaleFirst = -3;
localparam int StaleLast = 0;
localparam int ErasedFirst = -6;
localparam int ErasedLast = -2;
localparam int RebuiltFirst = -7;
localparam int RebuiltLast = -3;
localparam int WaitingRounds = 3;
localparam int EntryHitsMin = 2;
localparam int FailHitsMin = 2;
localparam int RebuiltHitsMin = 2;
localparam int WaitingHitsMin = 2;
localparam int WaitingKillDelay = 16;
localparam int WaitingSettle = 40;

// Cancels of the separate test land one to six cycles after req_fail is taken.
localparam int FailTakenFirst = -3;
localparam int FailTakenLast = 2;
localparam int StaleTakenFirst = -3;
localparam int StaleTakenLast = 1;

// a cancel that lost to the failure has been counted by then
localparam int FailCountDelay = 8;

function automatic int kill_place_of(tvn_tb_request request);
  foreach (kill_places[i])
  if (kill_places[i].tag == request.tag && kill_places[i].cycle >= request.accept_cycle &&
      (!request.done || kill_places[i].cycle <= request.complete_cycle))
    return i;
  return -1;
endfunction

function automatic bit kill_placed(kill_place_t place, kill_place_e kind);
  case (kind)
    PlaceEntry: return place.after_take >= 1 && place.after_take <= EntryCycles;
    PlaceFail: return place.fail_offered;
    PlaceRebuilt: return place.header_offered || place.rebuilt_moving;
    default: return place.header_waiting;
  endcase
endfunction

function automatic int take_index_of(tvn_tb_request request);
  foreach (rebuild_takes[i])
  if (rebuild_takes[i].tag == request.tag && rebuild_takes[i].cycle >= request.accept_cycle &&
      (!request.done || rebuild_takes[i].cycle <= request.complete_cycle))
    return i;
  return -1;
endfunction

function automatic longint release_of_take(int index);
  foreach (rebuild_releases[i])
  if (rebuild_releases[i].tag == rebuild_takes[index].tag &&
      rebuild_releases[i].gen == rebuild_takes[index].gen &&
      rebuild_releases[i].cycle >= rebuild_takes[index].cycle)
    return rebuild_releases[i].cycle;
  return -1;
endfunction

function automatic longint rebuilt_take_of(tvn_tb_request request);
  foreach (rebuilt_takes[i])
  if (rebuilt_takes[i].tag == request.tag && rebuilt_takes[i].cycle >= request.accept_cycle)
    return rebuilt_takes[i].cycle;
  return -1;
endfunction

function automatic longint anchor_of(tvn_tb_request request, kill_anchor_e anchor);
  longint at;
  case (anchor)
    AnchorTake: at = slot_take_of(request);
    AnchorFail: at = fail_of(request) >= 0 ? rebuild_fails[fail_of(request)].cycle : -1;
    default: at = rebuilt_take_of(request);
  endcase
  return at < 0 ? -1 : at - request.accept_cycle;
endfunction

// a rewrite of the member count after acceptance moves the write count off the sample
task automatic kill_victim_start(tvn_tb_stripe stripe, int lost, int tag, bit stale,
                                 output tvn_tb_request victim);
  victim = rebuild_request(stripe, lost, tag);
  send(victim);
  wait_accepted(victim);
  if (stale) stripe_write_members(stripe.descriptor, stripe.count);
endtask

// A kill pulse means that the cancel took effect before any commit. Without one the
// request ends as the run without a cancel did.
task automatic kill_expect(tvn_tb_request victim, int status, int tier, string what);
  int place;
  place = kill_place_of(victim);
  if (place >= 0)
    expect_that(victim.done && victim.status == StatusCancelled && victim.beats == 0, $sformatf(
                "%s: %s killed in cycle %0d completes cancelled with no data (status %0d, %0d beats)",
                what, victim.name(), kill_places[place].cycle, victim.status, victim.beats));
  else rebuild_expect(victim, status, tier, what);
endtask

// The next read on the tag is sent at once and must wait for the victim's slot to be
// released. A clean page stands in for a rebuild where only the tag's release is checked.
task automatic kill_reread(tvn_tb_stripe stripe, int lost, tvn_tb_request victim, bit rebuild,
                           string what);
  tvn_tb_request again;
  int take;
  longint released;
  take = take_index_of(victim);
  if (rebuild) again = rebuild_request(stripe, lost, victim.tag);
  else again = make_request(victim.tag, CellsClean, 1.0e-3, 0.0, 0);
  send(again);
  wait_done(again, 2000000);
  if (rebuild) rebuild_expect(again, StatusOk, RebuildTier, {what, ", then a rebuild on the tag"});
  else
    expect_that(again.status == StatusOk && again.beats == OutBeats, $sformatf(
                "%s, then %s completes OK (status %0d, %0d beats)", what, again.name(),
                again.status, again.beats));
  if (take < 0) return;
  released = release_of_take(take);
  expect_that(released >= 0 && again.reads.size() > 0 && again.reads[0].present_cycle > released,
              $sformatf("%s: the slot taken in cycle %0d is released in cycle %0d, before the next read of tag %0d in cycle %0d",
                        what, rebuild_takes[take].cycle, released, victim.tag,
                        again.reads.size() > 0 ? again.reads[0].present_cycle : -1));
endtask

// A run without a cancel gives the anchor, the cycle from acceptance at which the slot
// reaches the place. Cancels are then sent across a window of offsets from it, so the place
// is met whatever the cancel takes to reach the units.
task automatic kill_sweep(tvn_tb_stripe stripe, int lost, int tag, bit stale,
                          kill_anchor_e anchor, int first, int last, int status,
                          int tier, tvn_tb_stripe good, int good_lost, string what,
                          ref int hits[PlaceKinds]);
  tvn_tb_request victim;
  longint at;
  int place;
  int unsigned failed_before;
  int unsigned failed_after;
  kill_victim_start(stripe, lost, tag, stale, victim);
  wait_done(victim, 2000000);
  rebuild_expect(victim, status, tier, {what, ": the run without a cancel"});
  at = anchor_of(victim, anchor);
  expect_that(at > 0, $sformatf("%s: the run without a cancel reaches the anchor", what));
  for (int offset = first; offset <= last && at > 0; offset++) begin
    apb_read(RegRebuildCounters + 4 * CountRebuildFail, failed_before);
    kill_victim_start(stripe, lost, tag, stale, victim);
    expect_that(cycle < victim.accept_cycle + at + offset, $sformatf(
                "%s: the cancel %0d cycles from the anchor is sent in time", what, offset));
    while (cycle < victim.accept_cycle + at + offset) @(posedge clk);
    send_beat(cancel_command(tag));
    wait_done(victim, 2000000);
    kill_expect(victim, status, tier, $sformatf("%s, cancel %0d cycles from the anchor", what,
                                                offset));
    wait_cycles(FailCountDelay);
    apb_read(RegRebuildCounters + 4 * CountRebuildFail, failed_after);
    expect_that(failed_after - failed_before == (victim.status == StatusUncorrectable), $sformatf(
                "%s, cancel %0d cycles from the anchor: REBUILD_FAIL_COUNT moves by %0d for a completion of status %0d",
                what, offset, failed_after - failed_before, victim.status));
    place = kill_place_of(victim);
    if (place >= 0)
      for (int kind = 0; kind < PlaceKinds; kind++)
      if (kill_placed(kill_places[place], kill_place_e'(kind))) hits[kind]++;
    kill_reread(good, good_lost, victim, offset == last, what);
  end
endtask

// The rebuilt header of a two-member stripe is made to wait for an output buffer. With
// out_tready low, a host word is granted and stalls in one buffer, the peer word waits in the
// other for the stream to end, and a second host word waits for a buffer. Once out_tready is
// high again for the first host's beats, the second host word takes its buffer while the peer
// word is moved, so the rebuilt header finds both buffers held.
task automatic kill_waiting_header(tvn_tb_stripe stripe, int lost, int tag, int delay,
                                   ref int hits[PlaceKinds]);
  tvn_tb_request victim;
  tvn_tb_request host[2];
  tvn_tb_read peer;
  tvn_tb_read own[2];
  int place;
  bit waiting;

  victim = rebuild_request(stripe, lost, tag);
  add_rule(victim, RebuildTier, 0, HeldReadDelay);
  send(victim);
  foreach (host[i]) begin
    host[i] = make_request(free_tag(), CellsClean, 1.0e-3, 0.0, 0);
    add_rule(host[i], TierHard, 0, HeldReadDelay);
    send(host[i]);
  end
  peer = null;
  for (int waited = 0; waited < 100000 && !victim.done && peer == null; waited++) begin
    @(posedge clk);
    peer = waiting_read(victim, RebuildTier, 0);
  end
  foreach (own[i]) own[i] = waiting_read(host[i], TierHard, 0);
  expect_that(peer != null && own[0] != null && own[1] != null,
              "the peer read and both host reads are held at the channel");

  out_ready_rate = 0;
  if (own[0] != null) own[0].ready_cycle = cycle;
  for (int waited = 0; waited < 5000 && !(out_tvalid && int'(out_tid) == host[0].tag); waited++)
    @(posedge clk);
  if (peer != null) peer.ready_cycle = cycle;
  for (int waited = 0; waited < 5000 && peer != null && peer.last_cycle < 0; waited++)
    @(posedge clk);
  if (own[1] != null) own[1].ready_cycle = cycle;
  for (int waited = 0; waited < 5000 && own[1] != null && own[1].last_cycle < 0; waited++)
    @(posedge clk);
  wait_cycles(WaitingSettle);

  out_ready_rate = 100;
  for (int waited = 0; waited < 5000 && host[0].beats < OutBeats; waited++) @(posedge clk);
  out_ready_rate = 0;
  waiting = 0;
  for (int waited = 0; waited < 2000 && !waiting && !victim.done; waited++) begin
    @(posedge clk);
    waiting = rebuilt_waiting > 2 && rebuilt_waiting_tag == tag;
  end
  wait_cycles(delay);
  send_beat(cancel_command(tag));
  wait_cycles(WaitingKillDelay);
  out_ready_rate = 100;
  wait_done(victim);
  foreach (host[i]) begin
    wait_done(host[i]);
    expect_that(host[i].status == StatusOk && host[i].beats == OutBeats, $sformatf(
                "%s beside a waiting rebuilt header completes OK (status %0d, %0d beats)",
                host[i].name(), host[i].status, host[i].beats));
  end
  kill_expect(victim, StatusOk, RebuildTier, $sformatf(
              "a cancel %0d cycles into a rebuilt header held by backpressure (header seen waiting %0d)",
              delay, waiting));
  place = kill_place_of(victim);
  if (place >= 0 && kill_placed(kill_places[place], PlaceWaiting)) hits[PlaceWaiting]++;
  kill_reread(stripe, lost, victim, 1, "a cancel of a rebuilt header held by backpressure");
  prune_rules();
endtask

task automatic test_rebuild_kill();
  tvn_tb_stripe stripes[4];
  int lost[4];
  tvn_tb_request victim;
  tvn_tb_request holder;
  tvn_tb_request waiting;
  tvn_tb_request again;
  tvn_tb_request other;
  bit seen;
  bit moving;
  int index;
  int tag;
  int cancels_moving;
  longint released;
  tvn_tb_stripe pair;
  tvn_tb_stripe erased;
  int pair_lost;
  int erased_lost;
  int hits[PlaceKinds];
  int entry_hits;

  meet_rebuild_begin();
  for (int d = 0; d < 4; d++) meet_stripe(4 + d, 4, stripes[d], lost[d]);
  tag = 5;

  // cancel and timeout while peer reads are outstanding
  victim = rebuild_request(stripes[0], lost[0], tag);
  add_rule(victim, RebuildTier, 0, 1500);
  send(victim);
  wait_peer_read(victim);
  wait_cycles(200);
  send_beat(cancel_command(tag));
  wait_done(victim);
  rebuild_expect(victim, StatusCancelled, RebuildTier, "a cancel during a rebuild");
  meet_reread(stripes[0], lost[0], tag, "a read after a cancel during a rebuild");
  victim = rebuild_request(stripes[0], lost[0], tag, 0, budget_for_fire(1200));
  add_rule(victim, RebuildTier, 0, 3000);
  send(victim);
  wait_done(victim);
  rebuild_expect(victim, StatusTimeout, RebuildTier, "a timeout during a rebuild");
  meet_reread(stripes[0], lost[0], tag, "a read after a timeout during a rebuild");
  meet_quiet("kills during rebuilds");

  // cancels inside a transfer, with both slots in use and a rebuild waiting for one
  cancels_moving = 0;
  for (int round = 0; round < 4; round++) begin
    holder = rebuild_request(stripes[1], lost[1]);
    add_rule(holder, RebuildTier, 0, SlotHoldDelay);
    send(holder);
    wait_peer_read(holder);
    victim = rebuild_request(stripes[0], lost[0], tag);
    send(victim);
    wait_peer_read(victim);
    waiting = rebuild_request(stripes[2], lost[2]);
    send(waiting);
    wait_transfer_of(victim, 100000, seen);
    if (round > 0) wait_cycles(round * OutBeats / 8);
    send_beat(cancel_command(tag));
    wait_done(victim);
    index = kill_of(victim);
    if (index >= 0 && rebuild_kills[index].moving) cancels_moving++;
    wait_done(waiting, 2000000);
    hold_release(holder);
    wait_done(holder, 2000000);
    expect_that(seen && victim.status == StatusCancelled, $sformatf(
                "a cancel sent at a transfer completes cancelled (transfer %0d, status %0d)", seen,
                victim.status));
    rebuild_expect(waiting, StatusOk, RebuildTier, "a rebuild that took the slot of a cancel");
    rebuild_expect(holder, StatusOk, RebuildTier, "a rebuild that held the other slot");
    released = slot_release_of(victim);
    expect_that(released >= 0 && first_peer_read(waiting) > released, $sformatf(
                "the waiting rebuild reads its first peer in cycle %0d, after the cancelled slot is released in cycle %0d",
                first_peer_read(waiting), released));
    meet_reread(stripes[0], lost[0], tag, "a read after a cancel inside a transfer");
    prune_rules();
  end
  $display("tb rebuild_kill: %0d of 4 cancels took effect inside a transfer", cancels_moving);
  expect_that(cancels_moving == 4, $sformatf(
              "cancels take effect inside an accumulate transfer (%0d of 4)", cancels_moving));
  meet_quiet("cancels inside transfers");

  // a timeout inside a transfer
  meet_timeout_in_transfer(stripes[0], lost[0], tag, moving);
  expect_that(moving, "a watchdog fires inside an accumulate transfer");
  meet_reread(stripes[0], lost[0], tag, "a read after a timeout inside a transfer");
  meet_quiet("a timeout inside a transfer");

  // A cancel as the first peer read is presented, then two reads of the tag cancelled as
  // soon as they are taken and a third that runs, beside a rebuild of another tag.
  victim = rebuild_request(stripes[0], lost[0], tag);
  send(victim);
  wait_peer_read(victim);
  send_beat(cancel_command(tag));
  other = rebuild_request(stripes[3], lost[3]);
  send(other);
  wait_done(victim);
  for (int i = 0; i < 2; i++) begin
    again = rebuild_request(stripes[0], lost[0], tag);
    send(again);
    wait_accepted(again);
    send_beat(cancel_command(tag));
    wait_done(again);
    expect_that(again.status == StatusCancelled, $sformatf(
                "%s cancelled at once completes cancelled (status %0d)", again.name(),
                again.status));
  end
  meet_reread(stripes[0], lost[0], tag, "a read after reads cancelled at once");
  wait_done(other, 2000000);
  rebuild_expect(other, StatusOk, RebuildTier, "a rebuild beside the cancelled reads");

  // the tag reused while the cancelled request's peer reads are still at the channel
  victim = rebuild_request(stripes[0], lost[0], tag);
  add_rule(victim, RebuildTier, 0, 2000);
  send(victim);
  wait_peer_read(victim);
  wait_cycles(100);
  send_beat(cancel_command(tag));
  wait_done(victim);
  again = rebuild_request(stripes[0], lost[0], tag);
  send(again);
  wait_done(again, 2000000);
  rebuild_expect(again, StatusOk, RebuildTier, "a read on the tag of a cancelled rebuild");
  released = slot_release_of(victim);
  expect_that(released >= 0 && again.reads.size() > 0 && again.reads[0].present_cycle > released,
              $sformatf("the new request's first read in cycle %0d follows the release of the old slot in cycle %0d",
                        again.reads.size() > 0 ? again.reads[0].present_cycle : -1, released));
  meet_quiet("kills and tag reuse");
  expect_that(victim.peer_reads.size() > 0 && victim.peer_reads[0].last_cycle > again.accept_cycle,
              $sformatf("a peer burst of the cancelled request ends in cycle %0d, after the tag is taken again in cycle %0d",
                        victim.peer_reads.size() > 0 ? victim.peer_reads[0].last_cycle : -1,
                        again.accept_cycle));
  prune_rules();

  // cancels swept across the slot take, a failure on offer and the rebuilt word
  meet_stripe(8, 2, pair, pair_lost);
  meet_stripe(9, 2, erased, erased_lost);
  stripe_erase(erased, 1 - erased_lost);
  foreach (hits[kind]) hits[kind] = 0;
  kill_sweep(pair, pair_lost, tag, 0, AnchorTake, EntryFirst, EntryLast, StatusOk, RebuildTier,
             pair, pair_lost, "a cancel at the slot take", hits);
  entry_hits = hits[PlaceEntry];
  kill_sweep(pair, pair_lost, tag, 1, AnchorTake, StaleFirst, StaleLast, StatusUncorrectable,
             UncorrectableTier, pair, pair_lost, "a cancel at a stripe mismatch at entry", hits);
  kill_sweep(erased, erased_lost, tag, 0, AnchorFail, ErasedFirst, ErasedLast,
             StatusUncorrectable, UncorrectableTier, pair, pair_lost,
             "a cancel at an erased peer", hits);
  kill_sweep(pair, pair_lost, tag, 0, AnchorRebuilt, RebuiltFirst, RebuiltLast, StatusOk,
             RebuildTier, pair, pair_lost, "a cancel at the rebuilt word", hits);
  for (int round = 0; round < WaitingRounds; round++)
    kill_waiting_header(pair, pair_lost, tag, round * 5, hits);
  $display("tb rebuild_kill: swept cancels met the slot take %0d times, a failure on offer %0d, the rebuilt word %0d, a header held by backpressure %0d",
           entry_hits, hits[PlaceFail], hits[PlaceRebuilt], hits[PlaceWaiting]);
  expect_that(entry_hits >= EntryHitsMin, $sformatf(
              "cancels meet a slot in its first %0d cycles (%0d, at least %0d)", EntryCycles,
              entry_hits, EntryHitsMin));
  expect_that(hits[PlaceFail] >= FailHitsMin, $sformatf(
              "cancels meet a failure on offer (%0d, at least %0d)", hits[PlaceFail], FailHitsMin));
  expect_that(hits[PlaceRebuilt] >= RebuiltHitsMin, $sformatf(
              "cancels meet the rebuilt word on its way to the output unit (%0d, at least %0d)",
              hits[PlaceRebuilt], RebuiltHitsMin));
  expect_that(hits[PlaceWaiting] >= WaitingHitsMin, $sformatf(
              "cancels meet a rebuilt header held by backpressure (%0d, at least %0d)",
              hits[PlaceWaiting], WaitingHitsMin));
  clear_page_faults();
  meet_quiet("swept cancels");
  rebuild_check_counters();
endtask

// A cancel that takes effect just after the sequencer has taken req_fail completes
// cancelled, so the failed rebuild must not be counted (Interface specification, Parity
// rebuild and Registers).
task automatic test_rebuild_fail_kill();
  tvn_tb_stripe pair;
  tvn_tb_stripe erased;
  int pair_lost;
  int erased_lost;
  int hits[PlaceKinds];

  meet_rebuild_begin();
  meet_stripe(8, 2, pair, pair_lost);
  meet_stripe(9, 2, erased, erased_lost);
  stripe_erase(erased, 1 - erased_lost);
  foreach (hits[kind]) hits[kind] = 0;
  kill_sweep(erased, erased_lost, 5, 0, AnchorFail, FailTakenFirst, FailTakenLast,
             StatusUncorrectable, UncorrectableTier, pair, pair_lost,
             "a cancel after an erased peer", hits);
  kill_sweep(pair, pair_lost, 5, 1, AnchorFail, StaleTakenFirst, StaleTakenLast,
             StatusUncorrectable, UncorrectableTier, pair, pair_lost,
             "a cancel after a stripe mismatch at entry", hits);
  clear_page_faults();
  meet_quiet("cancels after failed rebuilds");
  rebuild_check_counters();
endtask

// reset

task automatic meet_reset_rebuild(tvn_tb_stripe stripe, int lost, bit in_transfer, string what);
  tvn_tb_request victim;
  tvn_tb_request first;
  tvn_tb_request request;
  int unsigned value;
  bit slave_error;
  bit ready;
  bit seen;

  victim = rebuild_request(stripe, lost);
  if (!in_transfer) add_rule(victim, RebuildTier, 0, 2000);
  send(victim);
  wait_peer_read(victim);
  seen = 0;
  if (in_transfer) wait_transfer_of(victim, 100000, seen);
  else wait_cycles(300);
  expect_that(!in_transfer || seen, $sformatf("%s: a transfer is moving at the reset", what));

  // a read of the lost member in the first cycle after reset finds ENABLE at 0
  first = rebuild_request(stripe, lost, victim.tag);
  meet_reset(3, first, 0, RegRebuildStatus, 0, value, slave_error, ready);
  expect_that(ready && value == 0 && !slave_error, $sformatf(
              "%s: REBUILD_STATUS 0x%0h in the first access after reset", what, value));
  expect_that(first.accept_cycle == release_cycle, $sformatf(
              "%s: a read waiting at reset is taken in the first cycle", what));
  wait_done(first);
  rebuild_expect(first, StatusUncorrectable, UncorrectableTier,
                 {what, ": a read after reset with REBUILD_CONFIG at its reset value"});
  expect_that(first.peer_reads.size() == 0, $sformatf("%s: no peer read after reset", what));
  meet_expect_reg(RegRebuildConfig, 32'h400, {what, ": REBUILD_CONFIG"});
  meet_expect_reg(RegRebuildPageBits, 0, {what, ": REBUILD_PAGE_BITS"});
  for (int d = 0; d < StripeCount; d++)
    meet_expect_reg(RegStripeMembers + 4 * d, 0, {what, ": STRIPE_MEMBERS"});
  meet_expect_reg(RegStripeMember + 'h80 * stripe.descriptor, stripe.member_word(0),
                  {what, ": a member word"});

  // the descriptor is invalid until it is written again
  rebuild_quiet();
  configure(RegRebuildConfig, 32'h401);
  configure(RegIrqEnable, 32'h300);
  stripe_lose(stripe, lost);
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  rebuild_mismatch_expect(request, 1, 0, {what, ": a descriptor cleared by reset"});
  configure(RegIrqEnable, 0);
  stripe_program(stripe);
  meet_reread(stripe, lost, victim.tag, {what, ": a rebuild once the descriptor is written"});
  rebuild_clear_counters();
  meet_quiet(what);
endtask

task automatic test_rebuild_reset();
  tvn_tb_stripe stripe;
  int lost;
  meet_rebuild_begin();
  meet_stripe(8, 5, stripe, lost);
  meet_reset_rebuild(stripe, lost, 0, "reset during a rebuild");
  meet_reset_rebuild(stripe, lost, 1, "reset during a transfer");
  meet_reset_rebuild(stripe, lost, 1, "a second reset during a transfer");
  clear_page_faults();
endtask

// grants beside rebuilds

localparam int GrantRebuildTags = 4;
localparam int GrantReads = 240;
localparam int GrantRebuilds = 16;
localparam int GrantPauseLength = 300;
localparam int GrantPauseGap = 200;
localparam int GrantMeetMin = 10;
localparam real GrantPeerBer[3] = '{1.0e-3, 2.5e-3, 3.5e-3};
localparam real GrantHostBer[3] = '{1.0e-3, 2.5e-3, 3.5e-3};

// Rebuilds on the last tags, one running per stripe, until driver_stop is set. Peer reads
// below short_attempts are one-beat bursts that fail at once, and with full_peers every
// other peer read is a whole burst whatever the channel knobs say.
int driver_sent;
bit driver_stop;

task automatic meet_rebuild_driver(tvn_tb_stripe stripes[$], int lost[$], int first_tag,
                                   int total, bit full_peers, int short_attempts = 0);
  tvn_tb_request running[$];
  tvn_tb_request request;
  driver_sent = 0;
  for (int i = 0; i < stripes.size(); i++) running.push_back(null);
  while (!driver_stop && driver_sent < total) begin
    @(posedge clk);
    foreach (running[i]) begin
      if (driver_sent >= total || driver_stop) break;
      if (running[i] != null && !running[i].done) continue;
      if (!tag_free(first_tag + i)) continue;
      request = rebuild_request(stripes[i], lost[i], first_tag + i);
      for (int e = 0; e <= 8; e++)
      if (e < short_attempts) add_rule(request, RebuildTier, e, 0, 0, 0, 1);
      else if (full_peers) add_rule(request, RebuildTier, e, 0, 0, 0, BurstBeats);
      running[i] = request;
      send(request);
      driver_sent++;
    end
  end
endtask

// a request on the rebuild tags has a peer read at the channel
function automatic bit peers_out(int first_tag);
  foreach (sb.busy[tag])
  if (tag >= first_tag && sb.busy[tag].peer_reads.size() > 0 &&
      sb.busy[tag].peer_reads[$].last_cycle < 0)
    return 1;
  return 0;
endfunction

task automatic test_rebuild_grant();
  tvn_tb_stripe stripes[$];
  int lost[$];
  tvn_tb_stripe stripe;
  int lost_member;
  int issued;
  int tag;
  int rebuilt;
  longint pause_end;
  tvn_tb_request request;

  // noisy members decode for a while, so that peer words and host words come out of
  // step with the bursts
  meet_rebuild_begin();
  for (int d = 0; d < GrantRebuildTags; d++) begin
    stripe = stripe_plan(d, 6 + d);
    foreach (stripe.raw_ber[m]) stripe.raw_ber[m] = GrantPeerBer[m % $size(GrantPeerBer)];
    stripe_write(stripe);
    stripe_program(stripe);
    lost_member = int'(rng.below(stripe.count));
    stripe_lose(stripe, lost_member);
    stripes.push_back(stripe);
    lost.push_back(lost_member);
  end
  grant_strict = 1;
  read_time = 300;
  read_jitter = 300;
  driver_stop = 0;
  fork
    meet_rebuild_driver(stripes, lost, 32 - GrantRebuildTags, GrantRebuilds, 0);
  join_none

  // Ordinary reads on the other tags. The output port pauses inside a granted stream while
  // a rebuild has peer reads out, so that peer words wait behind the host word.
  issued = 0;
  pause_end = 0;
  while (issued < GrantReads || driver_sent < GrantRebuilds) begin
    @(posedge clk);
    if (out_ready_rate == 0 && cycle >= pause_end) out_ready_rate = 100;
    if (out_ready_rate == 100 && grant_open && cycle >= pause_end + GrantPauseGap &&
        peers_out(32 - GrantRebuildTags)) begin
      out_ready_rate = 0;
      pause_end = cycle + GrantPauseLength;
    end
    if (issued >= GrantReads || sb.busy.size() + cmd_beats.size() >= 12) continue;
    tag = int'(rng.below(32 - GrantRebuildTags));
    if (!tag_free(tag)) continue;
    request = make_request(tag, rng.below(3) == 0 ? CellsClean : CellsNormal,
                           GrantHostBer[rng.below($size(GrantHostBer))], 0.0, 2);
    send(request);
    issued++;
  end
  drain(2000000);
  driver_stop = 1;
  grant_strict = 0;

  rebuilt = 0;
  foreach (sb.all[i]) if (sb.all[i].status == StatusOk && sb.all[i].tier == RebuildTier) rebuilt++;
  $display("tb rebuild_grant: %0d grants, %0d checked with out_tready high, %0d within %0d cycles after a peer transfer beat",
           grant_count, grant_checked, grant_after_transfer, 2 * OutBeats);
  $display("tb rebuild_grant: %0d transfers began as a host stream ended", transfer_after_stream);
  $display("tb rebuild_grant: longest wait from grant to first beat %0d cycles, %0d over %0d",
           grant_longest, grant_late, GrantBeatBound);
  $display("tb rebuild_grant: %0d transfers, %0d rebuilt requests, %0d accumulate beats beside a commit",
           rebuild_transfers.size(), rebuilt, transfer_overlap);
  expect_that(grant_late == 0 && transfer_overlap == 0,
              "every grant response streams within three cycles and no peer word moves beside a commit");
  expect_that(rebuilt == GrantRebuilds, $sformatf("every rebuild completes OK (%0d of %0d)",
                                                  rebuilt, GrantRebuilds));
  expect_that(grant_checked >= GrantReads / 2 && transfer_after_stream >= GrantMeetMin, $sformatf(
              "at least %0d grants checked and %0d transfers held until a host stream ended (%0d and %0d)",
              GrantReads / 2, GrantMeetMin, grant_checked, transfer_after_stream));
  foreach (sb.all[i])
    expect_that(sb.all[i].status != StatusTimeout, $sformatf(
                "%s completes within its budget of %0d cycles (%s)", sb.all[i].name(),
                cfg.budget_cycles(sb.all[i].budget_code), sb.history(sb.all[i])));
endtask

// order of the members

task automatic test_rebuild_order();
  tvn_tb_stripe stripe;
  tvn_tb_request request;
  int peers[$];
  int lost;
  meet_rebuild_begin();
  configure(RegRebuildConfig, 32'h201);

  // the lost member last and the first peer slow: the word waits for its retry
  stripe = stripe_plan(9, 5);
  foreach (stripe.cells[m]) stripe.cells[m] = CellsClean;
  stripe_write(stripe);
  stripe_program(stripe);
  lost = stripe.count - 1;
  stripe_lose(stripe, lost);
  meet_peers(stripe, lost, peers);
  fault_page(stripe.die[peers[0]], stripe.page_addr(peers[0]), stripe.cw_index, 1);
  request = rebuild_request(stripe, lost);
  add_rule(request, RebuildTier, 1, 1500);
  send(request);
  wait_done(request, 2000000);
  rebuild_expect(request, StatusOk, RebuildTier, "the lost member last, the first peer retried");
  expect_that(peer_reads_of(request, peers[0]) == 2 && transfers_of(request) == peers.size(),
              $sformatf("member %0d read twice and %0d words moved, expected %0d",
                        peers[0], transfers_of(request), peers.size()));
  clear_page_faults();

  // the lost member listed again as the last member: a mismatch once it is looked at
  rebuild_clear_counters();
  stripe_lose(stripe, 1);
  stripe_write_member(stripe.descriptor, stripe.count - 1, stripe.member_word(1));
  configure(RegIrqEnable, 32'h100);
  request = rebuild_request(stripe, 1);
  send(request);
  wait_done(request, 2000000);
  rebuild_mismatch_expect(request, 1, 1, "the lost member listed again last");
  configure(RegIrqEnable, 0);
  clear_page_faults();
  meet_quiet("members out of order");
endtask

// random traffic

localparam int RandomRebuildStripes = 6;
localparam int RandomRequests = 260;
localparam int RandomRebuildMin = 10;
// one cancel in this many cycles, on a busy tag
localparam int RandomCancelSpan = 2000;

task automatic test_random_rebuild();
  tvn_tb_stripe stripes[RandomRebuildStripes];
  int lost[RandomRebuildStripes];
  tvn_tb_request running[RandomRebuildStripes];
  tvn_tb_request request;
  int issued;
  int rebuilds;
  int tags[$];
  int tag;
  int pick;

  meet_rebuild_begin(32'h201);
  for (int d = 0; d < RandomRebuildStripes; d++) begin
    stripes[d] = stripe_plan(10 + d, 3 + d);
    foreach (stripes[d].cells[m]) begin
      stripes[d].cells[m] = d % 2 == 0 ? CellsClean : CellsNormal;
      stripes[d].raw_ber[m] = 5.0e-4;
    end
    stripe_write(stripes[d]);
    stripe_program(stripes[d]);
    lost[d] = int'(rng.below(stripes[d].count));
    stripe_lose(stripes[d], lost[d]);
    running[d] = null;
  end

  mix_clean = 20;
  mix_erased = 5;
  ber_choices = '{5.0e-4, 1.0e-3, 2.0e-3};
  retry_low = 0;
  retry_high = 6;
  budget_low = 400;
  budget_high = 16'hFFFF;
  small_budget_rate = 5;
  out_ready_rate = 80;
  cpl_ready_rate = 80;
  fcmd_ready_rate = 85;
  fdata_gap_rate = 5;
  read_jitter = 300;
  fault_rate = 1;
  short_rate = 1;
  sb.counts_exact = 0;
  write_background_start();

  issued = 0;
  rebuilds = 0;
  while (issued < RandomRequests) begin
    @(posedge clk);
    if (sb.busy.size() + cmd_beats.size() < 20) begin
      tag = free_tag();
      pick = -1;
      for (int d = 0; d < RandomRebuildStripes; d++)
      if (running[d] == null || running[d].done) pick = d;
      if (tag >= 0 && pick >= 0 && rng.below(3) == 0) begin
        running[pick] = rebuild_request(stripes[pick], lost[pick], tag, int'(rng.below(3)),
                                        int'(rng.range(300, 16'hFFFF)));
        send(running[pick]);
        rebuilds++;
        issued++;
      end else if (tag >= 0) begin
        send(random_request(tag));
        issued++;
      end
    end
    if (rng.below(RandomCancelSpan) == 0 && sb.busy.size() > 0) begin
      tags.delete();
      foreach (sb.busy[t]) tags.push_back(t);
      send_beat(cancel_command(tags[rng.below(tags.size())]));
    end
  end
  drain(4000000);
  write_background_stop();
  $display("tb random_rebuild: %0d requests, %0d of them with a lost member, %0d transfers",
           issued, rebuilds, rebuild_transfers.size());
  expect_that(sb.rebuilds_ok >= RandomRebuildMin && rebuild_transfers.size() >= 4 * RandomRebuildMin,
              $sformatf("at least %0d rebuilds complete OK beside random traffic (%0d, %0d transfers)",
                        RandomRebuildMin, sb.rebuilds_ok, rebuild_transfers.size()));
  clear_page_faults();
endtask

// start and sweep waits beside rebuilds

localparam int WaitRebuildTags = 2;
localparam int WaitRebuilds = 24;
localparam int WaitPeerMin = 20;
localparam int SweepRebuildMembers = 9;

// Page type 1 has eight table entries under the retry entries of tb_sweep_wait, so with
// PEER_RETRIES 8 a peer fails its first eight reads on one-beat bursts and passes at the
// ninth, which keeps peer read requests coming.
localparam int SweepRebuildPageType = 1;
localparam int SweepShortAttempts = 8;
localparam int SweepPeerMin = 4;
localparam int SweepCloseLength = 64;

task automatic meet_wait_stripes(int first_descriptor, int count, int page_type,
                                 output tvn_tb_stripe stripes[$], output int lost[$]);
  tvn_tb_stripe stripe;
  int lost_member;
  for (int d = 0; d < WaitRebuildTags; d++) begin
    meet_stripe(first_descriptor + d, count, stripe, lost_member, page_type);
    stripes.push_back(stripe);
    lost.push_back(lost_member);
  end
endtask

task automatic test_start_wait_rebuild();
  tvn_tb_stripe stripes[$];
  int lost[$];
  int fresh;
  int count;
  int rebuilt;

  meet_rebuild_begin(32'h401);
  meet_wait_stripes(0, 5, -1, stripes, lost);
  read_time = StartWaitReadTime;
  short_rate = 100;
  short_beats = 1;
  configure(RegRetryEntries, StartWaitEntries);
  fcmd_ready_rate = 0;
  start_watch = 1;
  driver_stop = 0;
  fork
    meet_rebuild_driver(stripes, lost, 32 - WaitRebuildTags, WaitRebuilds, 1);
  join_none

  // the waves of tb_start_wait, the last tags kept for the rebuilds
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
    fcmd_ready_rate = 100;
    repeat (wave % StartWaitSpread) @(posedge clk);
    count = 0;
    for (int tag = StartWaitRetryTags; tag < 32 - WaitRebuildTags && count < StartWaitFresh; tag++)
    if (tag_free(tag)) begin
      send(start_wait_whole(tag, 0));
      fresh++;
      count++;
    end
    repeat (StartWaitOpen) @(posedge clk);
    fcmd_ready_rate = 0;
  end
  fcmd_ready_rate = 100;
  driver_stop = 1;
  drain(2000000);
  start_watch = 0;

  rebuilt = 0;
  foreach (sb.all[i]) if (sb.all[i].status == StatusOk && sb.all[i].tier == RebuildTier) rebuilt++;
  $display("tb start_wait_rebuild: %0d starts, %0d fresh requests, %0d rebuilds sent, %0d rebuilt",
           start_count, fresh, driver_sent, rebuilt);
  $display("tb start_wait_rebuild: longest start wait with queue room %0d cycles, bound %0d, %0d over it",
           start_room_wait_longest, StartWaitBound, start_over_bound);
  $display("tb start_wait_rebuild: %0d start cycles beside a peer read request, %0d held starts",
           start_beside_peer, start_held);
  expect_that(start_over_bound == 0 && start_late_after_hold == 0, $sformatf(
              "every start is granted within %0d cycles beside rebuilds (longest %0d)",
              StartWaitBound, start_room_wait_longest));
  expect_that(start_count == sb.all.size(), $sformatf(
              "a start for every request (%0d starts, %0d requests)", start_count, sb.all.size()));
  expect_that(rebuilt == driver_sent && driver_sent >= WaitRebuilds / 2, $sformatf(
              "the rebuilds beside the waves complete OK (%0d of %0d)", rebuilt, driver_sent));
  expect_that(start_beside_peer >= WaitPeerMin, $sformatf(
              "at least %0d start cycles meet a peer read request (%0d)", WaitPeerMin,
              start_beside_peer));
  foreach (sb.all[i])
    expect_that(sb.all[i].status != StatusTimeout, $sformatf("%s does not time out",
                                                             sb.all[i].name()));
  clear_rules();
endtask

task automatic test_sweep_wait_rebuild();
  tvn_tb_stripe stripes[$];
  int lost[$];
  int valley_sent;
  int fresh_sent;
  int delay;
  int rebuilt;
  tvn_tb_read batch_read;
  tvn_tb_read last_sweep;
  tvn_tb_read closed_sweep;
  longint close_end;

  meet_rebuild_begin(32'h801);
  meet_wait_stripes(2, SweepRebuildMembers, SweepRebuildPageType, stripes, lost);
  read_time = 8;
  read_jitter = 24;
  configure(RegRetryEntries, SweepWaitEntries);
  configure(RegSweepConfig, SweepWaitConfig);
  start_watch = 1;
  sweep_watch = 1;
  driver_stop = 0;
  fork
    meet_rebuild_driver(stripes, lost, 32 - WaitRebuildTags, WaitRebuilds, 0, SweepShortAttempts);
  join_none

  // The traffic of tb_sweep_wait, the last tags kept for the rebuilds. The flash command
  // port closes when the last sweep burst of a valley search ends, so that peer read
  // requests back up while its sweep result is offered.
  valley_sent = 0;
  fresh_sent = 0;
  batch_read = null;
  last_sweep = null;
  closed_sweep = null;
  close_end = 0;
  while (valley_sent < SweepWaitValleyRequests) begin
    @(posedge clk);
    if (last_sweep != null && last_sweep.last_cycle >= 0 && last_sweep != closed_sweep) begin
      closed_sweep = last_sweep;
      close_end = cycle + SweepCloseLength;
    end
    fcmd_ready_rate = cycle < close_end ? 0 : 100;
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
      for (int tag = SweepWaitRetryTags; tag < 32 - WaitRebuildTags; tag++)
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
      break;
    end
    if (cycle % 1024 == 0) prune_rules();
  end
  driver_stop = 1;
  fcmd_ready_rate = 100;
  drain(2000000);
  start_watch = 0;
  sweep_watch = 0;

  rebuilt = 0;
  foreach (sb.all[i]) if (sb.all[i].status == StatusOk && sb.all[i].tier == RebuildTier) rebuilt++;
  $display("tb sweep_wait_rebuild: %0d sweep results, %0d starts, %0d fresh reads, %0d rebuilds sent, %0d rebuilt",
           sweep_count, start_count, fresh_sent, driver_sent, rebuilt);
  $display("tb sweep_wait_rebuild: longest sweep result wait with queue room %0d cycles, bound %0d, %0d over it",
           sweep_room_wait_longest, SweepResultWaitBound, sweep_over_bound);
  $display("tb sweep_wait_rebuild: longest start wait with queue room %0d cycles, bound %0d, %0d over it",
           start_room_wait_longest, StartWaitBound, start_over_bound);
  $display("tb sweep_wait_rebuild: %0d sweep result cycles and %0d start cycles beside a peer read request",
           sweep_beside_peer, start_beside_peer);
  expect_that(sweep_over_bound == 0 && start_over_bound == 0, $sformatf(
              "sweep results within %0d cycles and starts within %0d beside rebuilds (%0d and %0d)",
              SweepResultWaitBound, StartWaitBound, sweep_room_wait_longest,
              start_room_wait_longest));
  expect_that(sweep_count == valley_sent && sb.tier_ok[TierValley] == valley_sent, $sformatf(
              "one sweep result and an OK completion for each valley request (%0d, %0d, %0d)",
              sweep_count, sb.tier_ok[TierValley], valley_sent));
  expect_that(rebuilt == driver_sent && driver_sent >= WaitRebuilds / 2, $sformatf(
              "the rebuilds beside the valley searches complete OK (%0d of %0d)", rebuilt, driver_sent));
  expect_that(sweep_beside_peer >= SweepPeerMin && start_beside_peer >= WaitPeerMin, $sformatf(
              "at least %0d sweep result cycles and %0d start cycles meet a peer read request (%0d and %0d)",
              SweepPeerMin, WaitPeerMin, sweep_beside_peer, start_beside_peer));
  foreach (sb.all[i])
    expect_that(sb.all[i].status != StatusTimeout, $sformatf("%s does not time out",
                                                             sb.all[i].name()));
  clear_rules();
endtask

// hard-path latency beside rebuilds, reported and not held to a target

task automatic test_rebuild_latency();
  tvn_tb_stripe stripes[$];
  int lost[$];
  int count;
  int tag;
  longint samples[$];
  longint beside[$];
  longint p999;

  if (!$value$plusargs("count=%d", count)) count = 300;
  meet_rebuild_begin(32'h401);
  for (int d = 0; d < 2; d++) begin
    tvn_tb_stripe stripe;
    int lost_member;
    meet_stripe(d, 8, stripe, lost_member);
    stripes.push_back(stripe);
    lost.push_back(lost_member);
  end
  sb.release_memory = 1;
  read_time = 1000;
  read_jitter = 1000;
  driver_stop = 0;
  write_background_start();
  fork
    meet_rebuild_driver(stripes, lost, 30, 1000000, 0);
  join_none
  while (sb.tier_ok[TierHard] < count) begin
    @(posedge clk);
    if (sb.busy.size() + cmd_beats.size() < 24) begin
      tag = free_tag();
      if (tag >= 0 && tag < 30) send(make_request(tag, CellsNormal, 1.0e-3, 0.0, 0));
    end
  end
  driver_stop = 1;
  drain(200000000);
  write_background_stop();

  // a sample is beside a rebuild when a peer word moved between its burst and its first beat
  foreach (sb.all[i])
  if (sb.all[i].status == StatusOk && sb.all[i].tier == TierHard) begin
    longint from;
    longint to;
    from = sb.all[i].reads[0].last_cycle;
    to = sb.all[i].first_beat_cycle;
    samples.push_back(to - from);
    foreach (rebuild_transfers[t])
    if (rebuild_transfers[t].last >= from && rebuild_transfers[t].first <= to) begin
      beside.push_back(to - from);
      break;
    end
  end
  samples.sort();
  beside.sort();
  p999 = samples.size() > 0 ? samples[(samples.size()*999)/1000] : -1;
  $display("tb rebuild_latency: %0d hard codewords at raw BER 1e-3 beside %0d rebuilds, %0d transfers",
           samples.size(), sb.rebuilds_ok, rebuild_transfers.size());
  $display("tb rebuild_latency: median %0d, 99.9th percentile %0d, longest %0d cycles",
           samples.size() > 0 ? samples[samples.size()/2] : -1, p999,
           samples.size() > 0 ? samples[$] : -1);
  $display("tb rebuild_latency: %0d samples met a peer transfer, median %0d, longest %0d cycles",
           beside.size(), beside.size() > 0 ? beside[beside.size()/2] : -1,
           beside.size() > 0 ? beside[$] : -1);
  expect_that(samples.size() >= count, $sformatf("at least %0d samples", count));
  expect_that(sb.rebuilds_ok > 0 && beside.size() > 0,
              "rebuilds complete and their transfers meet hard codewords");
endtask

`TVN_TB_NAMED_TEST(rebuild_slots)
`TVN_TB_NAMED_TEST(rebuild_kill)
`TVN_TB_NAMED_TEST(rebuild_fail_kill)
`TVN_TB_NAMED_TEST(rebuild_reset)
`TVN_TB_NAMED_TEST(rebuild_grant)
`TVN_TB_NAMED_TEST(rebuild_order)
`TVN_TB_NAMED_TEST(random_rebuild)
`TVN_TB_NAMED_TEST(start_wait_rebuild)
`TVN_TB_NAMED_TEST(sweep_wait_rebuild)
`TVN_TB_NAMED_TEST(rebuild_latency)
