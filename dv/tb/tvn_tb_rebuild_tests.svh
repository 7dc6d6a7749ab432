// a lost member's raw error rate, far past what the soft tiers decode
localparam real LostBer = 5.0e-2;

// stripes sit in blocks of their own, above the pages of the other tests
int stripe_region = 'hC0_0000;

// channel faults by page

function automatic void fault_page(int die, int page_addr, int cw_index, int reads = -1);
  page_faults[page_key(die, page_addr, cw_index)] = reads;
endfunction

function automatic void clear_page_faults();
  page_faults.delete();
endfunction

// stripes

// Members get distinct dies, and blocks whose bits below P are set at random, because the
// block ignores them.
function automatic tvn_tb_stripe stripe_plan(int descriptor, int count, int page_bits = 8,
                                             int page_type = -1, int cw_index = -1);
  tvn_tb_stripe stripe;
  int dies[$];
  int pick;
  int shift;
  int high;
  stripe = new();
  stripe.descriptor = descriptor;
  stripe.count = count;
  stripe.page_bits = page_bits;
  stripe.page_type = page_type >= 0 ? page_type : int'(rng.below(PageTypeCount));
  stripe.cw_index = cw_index >= 0 ? cw_index : int'(rng.below(4));
  stripe.parity_member = int'(rng.below(count));
  shift = page_bits > 24 ? 24 : page_bits;
  stripe.offset = (stripe_region | int'(rng.below(256))) & stripe.mask();
  for (int d = 0; d < 32; d++) dies.push_back(d);
  for (int m = 0; m < count; m++) begin
    pick = int'(rng.below(dies.size()));
    stripe.die.push_back(dies[pick]);
    dies.delete(pick);
    high = shift >= 24 ? 0 : ((stripe_region >> shift) + m) << shift;
    stripe.block.push_back((high | (int'(rng.next()) & stripe.mask())) & 24'hFF_FFFF);
    stripe.raw_ber.push_back(5.0e-4);
    stripe.retention.push_back(0.0);
    stripe.cells.push_back(CellsNormal);
  end
  stripe_region = (stripe_region + (shift > 12 && shift < 24 ? 32 << shift : 'h1_0000)) &
      24'hFF_FFFF;
  return stripe;
endfunction

// user data then junk where the block places the CRC
function automatic tvn_tb_write stripe_packet(tvn_tb_stripe stripe, int member, bits_t user);
  tvn_tb_write packet;
  bit [127:0] beat;
  packet = new();
  packet.serial = writes.all.size();
  packet.tag = int'(write_rng.below(32));
  packet.die = stripe.die[member];
  packet.page_addr = stripe.page_addr(member);
  packet.cw_index = stripe.cw_index;
  packet.page_type = stripe.page_type;
  packet.kind = WriteRandom;
  packet.raw_ber = stripe.raw_ber[member];
  packet.cells = stripe.cells[member];
  packet.retention = stripe.retention[member];
  packet.header = write_header(packet.tag, packet.die, packet.page_addr, packet.cw_index,
                               packet.page_type);
  for (int b = 0; b < OutBeats; b++) begin
    beat = {write_rng.next(), write_rng.next()};
    for (int i = 0; i < 128; i++) if (128 * b + i < K - 32) beat[i] = user[128*b+i][0];
    packet.beats.push_back(beat);
  end
  writes.prepare(packet);
  writes.all.push_back(packet);
  return packet;
endfunction

// every member through the write port, the parity member holding the XOR of the others
task automatic stripe_write(tvn_tb_stripe stripe);
  bits_t user[$];
  bits_t parity;
  bits_t sum;
  parity = new[K - 32];
  foreach (parity[i]) parity[i] = 0;
  for (int m = 0; m < stripe.count; m++) begin
    bits_t bits;
    bits = new[K - 32];
    if (m != stripe.parity_member)
      foreach (bits[i]) begin
        bits[i] = byte'(write_rng.below(2));
        parity[i] ^= bits[i];
      end
    user.push_back(bits);
  end
  user[stripe.parity_member] = parity;
  stripe.writes.delete();
  for (int m = 0; m < stripe.count; m++) begin
    stripe.writes.push_back(stripe_packet(stripe, m, user[m]));
    write_queue.push_back(stripe.writes[m]);
  end

  foreach (stripe.writes[m]) begin
    wait_write(stripe.writes[m]);
    expect_that(stripe.writes[m].status == 0 && stripe.writes[m].programmed, $sformatf(
                "member %0d of the %s is written and programmed", m, stripe.name()));
  end
  sum = new[K - 32];
  foreach (sum[i]) sum[i] = 0;
  foreach (stripe.writes[m]) foreach (sum[i]) sum[i] ^= stripe.writes[m].info[i];
  expect_that(count_zeros(sum) == K - 32, $sformatf(
              "the user bits of the %s XOR to zero", stripe.name()));
endtask

task automatic page_bits_write(int unsigned value, bit expect_error = 0);
  apb_write(RegRebuildPageBits, value, expect_error);
endtask

task automatic stripe_write_members(int descriptor, int unsigned value, bit expect_error = 0);
  apb_write(RegStripeMembers + 4 * descriptor, value, expect_error);
endtask

task automatic stripe_write_member(int descriptor, int member, int unsigned value,
                                   bit expect_error = 0);
  apb_write(RegStripeMember + 'h80 * descriptor + 4 * member, value, expect_error);
endtask

task automatic stripe_program(tvn_tb_stripe stripe);
  if (cfg.page_bits != stripe.page_bits) page_bits_write(stripe.page_bits);
  for (int m = 0; m < stripe.count; m++)
    stripe_write_member(stripe.descriptor, m, stripe.member_word(m));
  stripe_write_members(stripe.descriptor, stripe.count);
endtask

task automatic stripe_setup(output tvn_tb_stripe stripe, input int descriptor, int count,
                            int page_bits = 8, int page_type = -1, int cw_index = -1);
  stripe = stripe_plan(descriptor, count, page_bits, page_type, cw_index);
  stripe_write(stripe);
  stripe_program(stripe);
endtask

function automatic void stripe_lose(tvn_tb_stripe stripe, int member);
  fault_page(stripe.die[member], stripe.page_addr(member), stripe.cw_index);
endfunction

function automatic void stripe_erase(tvn_tb_stripe stripe, int member);
  void'(flash.write_page(stripe.die[member], stripe.page_addr(member), stripe.cw_index,
                         stripe.page_type, CellsErased, 1.0e-3));
endfunction

function automatic tvn_tb_request rebuild_request(tvn_tb_stripe stripe, int member, int tag = -1,
                                                  int retry_budget = 0,
                                                  int budget_code = 16'hFFFF);
  tvn_tb_request request;
  request = new();
  request.tag = tag >= 0 ? tag : free_tag();
  request.die = stripe.die[member];
  request.page_addr = stripe.page_addr(member);
  request.cw_index = stripe.cw_index;
  request.page_type = stripe.page_type;
  request.wl_group = int'(rng.below(8));
  request.retry_budget = retry_budget;
  request.budget_code = budget_code;
  request.stripe_enable = 1;
  request.stripe_index = stripe.descriptor;
  request.page = flash.exists(request.die, request.page_addr, request.cw_index) ?
      flash.lookup(request.die, request.page_addr, request.cw_index) : null;
  return request;
endfunction

// outstanding peer reads of a failed rebuild keep STATUS.IDLE low until their bursts end,
// and idle registers refuse writes until then
task automatic rebuild_quiet();
  bit idle;
  longint waited;
  drain();
  wait_status_idle(IdleBound, idle, waited);
  expect_that(idle, "STATUS.IDLE once the rebuild traffic has drained");
endtask

// checks of a finished rebuild

task automatic rebuild_expect(tvn_tb_request request, int status, int tier, string what);
  expect_that(request.done && request.status == status && request.tier == tier, $sformatf(
              "%s: %s completes with status %0d tier %0d (status %0d tier %0d, %s)", what,
              request.name(), status, tier, request.status, request.tier, sb.rebuild_history(
              request)));
  expect_that(!request.done || sb.reads_used_ok(request), $sformatf(
              "%s: reads_used %0d, %0d reads were sent", what, request.reads_used,
              sb.total_reads(request)));
endtask

// first reads of every member but the lost one in member order, at its die and the page
// that the stripe's P gives
task automatic rebuild_expect_peers(tvn_tb_request request, tvn_tb_stripe stripe, int lost,
                                    string what);
  int expected[$];
  int seen[$];
  tvn_tb_read read;
  for (int m = 0; m < stripe.count; m++) if (m != lost) expected.push_back(m);
  foreach (request.peer_reads[i]) begin
    read = request.peer_reads[i];
    if (read.tier_index == 0) seen.push_back(read.peer.member);
    expect_that(read.die == stripe.die[read.peer.member] &&
                read.page_addr == stripe.page_addr(read.peer.member) &&
                read.page_type == stripe.page_type && read.cw_index == stripe.cw_index,
                $sformatf("%s: peer read %0d of member %0d at die %0d page 0x%0h type %0d cw %0d",
                          what, read.tier_index, read.peer.member, read.die, read.page_addr,
                          read.page_type, read.cw_index));
  end
  expect_that(seen == expected, $sformatf("%s: first peer reads of members %p, expected %p", what,
                                          seen, expected));
endtask

function automatic int peer_reads_of(tvn_tb_request request, int member);
  int count;
  count = 0;
  foreach (request.peer_reads[i]) if (request.peer_reads[i].peer.member == member) count++;
  return count;
endfunction

task automatic rebuild_check_counters();
  int unsigned value;
  for (int i = 0; i < RebuildCountKinds; i++) begin
    apb_read(RegRebuildCounters + 4 * i, value);
    sb.check_rebuild_count(rebuild_count_e'(i), int'(value));
  end
endtask

task automatic rebuild_clear_counters();
  for (int i = 0; i < RebuildCountKinds; i++) apb_write(RegRebuildCounters + 4 * i, 32'hFFFF_FFFF);
  sb.clear_rebuild_counts();
endtask

// the counters as the test intends them, beside the scoreboard's ranges
task automatic rebuild_expect_counts(int start, int done, int failed, int mismatch, int crc,
                                     string what);
  int unsigned value;
  int expected[RebuildCountKinds];
  rebuild_count_e kind;
  expected = '{start, done, failed, mismatch, crc};
  for (int i = 0; i < RebuildCountKinds; i++) begin
    kind = rebuild_count_e'(i);
    apb_read(RegRebuildCounters + 4 * i, value);
    expect_that(value == expected[i], $sformatf("%s: %s reads %0d, expected %0d", what,
                                                kind.name(), value, expected[i]));
  end
  rebuild_check_counters();
endtask

// completions counted at tier 5 and tier 6 since the last reset
task automatic rebuild_expect_tier_stats(int rebuilt, int failed, string what);
  if (!EnableStats) return;
  meet_expect_reg(RegStats + 4 * (StatsTier + RebuildTier), rebuilt,
                  {what, ": tier 5 completions"});
  meet_expect_reg(RegStats + 4 * (StatsTier + UncorrectableTier), failed,
                  {what, ": tier 6 completions"});
endtask

task automatic rebuild_expect_irq(int unsigned bits, string what);
  int unsigned value;
  apb_read(RegIrqStatus, value);
  expect_that(value[9:8] == bits[9:8], $sformatf(
              "%s: IRQ_STATUS bits 9:8 are %b, expected %b", what, value[9:8], bits[9:8]));
  if (value[9:8] != 0) apb_write(RegIrqStatus, value & 32'h300);
endtask

// Reads a peer needs at its die's zero history, then at the retry entries, or 0 when none
// of them passes. The retention of the page's cells is raised until a retry is needed.
function automatic int peer_reads_needed(tvn_tb_stripe stripe, int member, int retries);
  tvn_tb_request probe;
  tvn_tb_attempt attempt;
  int offsets[ReadLevelCount];
  probe = rebuild_request(stripe, member, 0);
  foreach (offsets[i]) offsets[i] = 0;
  attempt = sb.evaluate(probe, flash.read(probe.page, probe.page_type, offsets), 0, 0);
  if (attempt.success()) return 1;
  for (int e = 0; e < retries; e++) begin
    cfg.retry_offsets(probe.page_type, e, offsets);
    attempt = sb.evaluate(probe, flash.read(probe.page, probe.page_type, offsets), 0, 0);
    if (attempt.success()) return e + 2;
  end
  return 0;
endfunction

function automatic int age_for_retry(tvn_tb_stripe stripe, int member, int retries);
  tvn_tb_page page;
  int needed;
  page = flash.lookup(stripe.die[member], stripe.page_addr(member), stripe.cw_index);
  for (int attempt = 0; attempt < 40; attempt++) begin
    flash.age(page, 20.0 + real'(attempt % 8) * 2.0);
    needed = peer_reads_needed(stripe, member, retries);
    if (needed >= 2) return needed;
  end
  sb.error($sformatf("member %0d of the %s never needs a retry", member, stripe.name()));
  return needed;
endfunction

// the tests

task automatic rebuild_once(tvn_tb_stripe stripe, int lost, int retry_budget, string what,
                            output tvn_tb_request request);
  request = rebuild_request(stripe, lost, -1, retry_budget);
  send(request);
  wait_done(request, 2000000);
  rebuild_expect(request, StatusOk, RebuildTier, what);
  rebuild_expect_peers(request, stripe, lost, what);
endtask

task automatic test_rebuild();
  tvn_tb_stripe stripe;
  tvn_tb_request request;
  int lost;
  int slow;
  int faulted;
  int needed;

  configure(RegRebuildConfig, 32'h401);

  // every peer clean, the lost member faulting on every read
  stripe = stripe_plan(3, 8);
  foreach (stripe.cells[m]) stripe.cells[m] = CellsClean;
  stripe_write(stripe);
  stripe_program(stripe);
  lost = int'(rng.below(stripe.count));
  stripe_lose(stripe, lost);
  rebuild_once(stripe, lost, 0, "clean peers", request);
  expect_that(request.reads_used == 1 + stripe.count - 1, $sformatf(
              "clean peers: reads_used %0d, expected one own read and %0d peer reads",
              request.reads_used, stripe.count - 1));
  expect_that(request.iterations == 0 && request.corrected == 0,
              "clean peers: iterations and corrected are zero");
  rebuild_expect_counts(1, 1, 0, 0, 0, "clean peers");
  meet_expect_reg(RegRebuildStatus, 0, "REBUILD_STATUS after the rebuild");
  clear_page_faults();

  // the lost member noisy past the soft tiers, a peer whose cells moved and one whose
  // first read faults
  stripe = stripe_plan(4, 6);
  lost = int'(rng.below(stripe.count));
  slow = (lost + 1 + int'(rng.below(stripe.count - 1))) % stripe.count;
  faulted = (slow + 1) % stripe.count == lost ? (slow + 2) % stripe.count :
      (slow + 1) % stripe.count;
  stripe.raw_ber[lost] = LostBer;
  stripe.cells[slow] = CellsNormal;
  stripe.raw_ber[slow] = 1.0e-3;
  stripe.cells[faulted] = CellsClean;
  stripe_write(stripe);
  stripe_program(stripe);
  needed = age_for_retry(stripe, slow, cfg.peer_retry_count(stripe.page_type));
  fault_page(stripe.die[faulted], stripe.page_addr(faulted), stripe.cw_index, 1);
  $display("tb rebuild: lost member %0d, member %0d needs %0d reads, member %0d faults once",
           lost, slow, needed, faulted);
  rebuild_once(stripe, lost, 2, "peers with retries", request);
  expect_that(peer_reads_of(request, slow) == needed, $sformatf(
              "member %0d read %0d times, expected %0d", slow, peer_reads_of(request, slow), needed));
  expect_that(peer_reads_of(request, faulted) == 2, $sformatf(
              "member %0d read %0d times after a faulted first read, expected 2", faulted,
              peer_reads_of(request, faulted)));
  expect_that(request.reads.size() == 3, $sformatf(
              "the lost member sent %0d reads of its own, expected 3", request.reads.size()));
  rebuild_expect_counts(2, 2, 0, 0, 0, "peers with retries");
  rebuild_expect_tier_stats(2, 0, "two rebuilds");
  rebuild_expect_irq(0, "two rebuilds");
  clear_page_faults();
endtask

// one and two peers, then 16 and 31, each at a P of its own
task automatic test_rebuild_members();
  int counts[4] = '{2, 3, 17, 32};
  int bits[4] = '{8, 0, 31, 24};
  tvn_tb_stripe stripe;
  tvn_tb_request request;
  int lost;
  configure(RegRebuildConfig, 32'h201);
  foreach (counts[i]) begin
    stripe = stripe_plan(i == 3 ? 15 : i, counts[i], bits[i]);
    if (i == 3) foreach (stripe.cells[m]) stripe.cells[m] = CellsClean;
    stripe_write(stripe);
    stripe_program(stripe);
    lost = int'(rng.below(stripe.count));
    stripe_lose(stripe, lost);
    rebuild_once(stripe, lost, 0, $sformatf("%0d members, P = %0d", counts[i], bits[i]), request);
    $display("tb rebuild_members: %0d members, P %0d, %0d peer reads, completion %0d cycles after acceptance",
             counts[i], bits[i], request.peer_reads.size(),
             request.complete_cycle - request.accept_cycle);
    clear_page_faults();
  end
  rebuild_expect_counts(4, 4, 0, 0, 0, "four stripes");

  // the whole ladder and three faults on every peer take reads_used past its limit
  rebuild_quiet();
  configure(RegRebuildConfig, 32'h801);
  lost = int'(rng.below(stripe.count));
  stripe_lose(stripe, lost);
  for (int m = 0; m < stripe.count; m++)
    if (m != lost) fault_page(stripe.die[m], stripe.page_addr(m), stripe.cw_index, 3);
  rebuild_once(stripe, lost, 63, "own ladder and 124 peer reads", request);
  $display("tb rebuild_members: %0d own and %0d peer reads, reads_used %0d", request.reads.size(),
           request.peer_reads.size(), request.reads_used);
  expect_that(request.reads.size() + request.peer_reads.size() > 127 && request.reads_used == 127,
              $sformatf("reads_used %0d saturates at 127 after %0d reads", request.reads_used,
                        request.reads.size() + request.peer_reads.size()));
  rebuild_expect_counts(5, 5, 0, 0, 0, "five rebuilds");
  clear_page_faults();
endtask

task automatic test_rebuild_erased();
  tvn_tb_stripe stripe;
  tvn_tb_request request;
  int lost;
  int erased;
  configure(RegRebuildConfig, 32'h401);
  stripe_setup(stripe, 6, 5);
  lost = int'(rng.below(stripe.count));
  erased = (lost + 2) % stripe.count;
  stripe_lose(stripe, lost);
  stripe_erase(stripe, erased);
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  rebuild_expect(request, StatusUncorrectable, UncorrectableTier, "an erased peer");
  expect_that(peer_reads_of(request, erased) == 1, $sformatf(
              "the erased member is read once, %0d reads seen", peer_reads_of(request, erased)));
  expect_that(request.beats == 0, "no data after a failed rebuild");
  rebuild_expect_counts(1, 0, 1, 0, 0, "an erased peer");
  rebuild_expect_tier_stats(0, 1, "an erased peer");
  rebuild_expect_irq(0, "an erased peer");
  clear_page_faults();

  // the same stripe rebuilds once the peer holds its data again
  stripe_write(stripe);
  stripe_lose(stripe, lost);
  rebuild_once(stripe, lost, 0, "the rewritten stripe", request);
  rebuild_expect_counts(2, 1, 1, 0, 0, "a rebuild after the rewrite");
  rebuild_expect_tier_stats(1, 1, "a rebuild after the rewrite");
  clear_page_faults();
endtask

// R is the smaller of PEER_RETRIES and RETRY_ENTRIES of the page type
task automatic rebuild_retry_case(tvn_tb_stripe stripe, int lost, int unsigned config_word,
                                  int entries, int faults, string what);
  tvn_tb_request request;
  int failing;
  int retries;
  rebuild_quiet();
  configure(RegRebuildConfig, config_word);
  configure(RegRetryEntries, (32'h4444444 & ~(32'hF << (4 * stripe.page_type))) |
            (entries << (4 * stripe.page_type)));
  retries = cfg.peer_retry_count(stripe.page_type);
  failing = (lost + 1) % stripe.count;
  stripe_lose(stripe, lost);
  fault_page(stripe.die[failing], stripe.page_addr(failing), stripe.cw_index, faults);
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  $display("tb rebuild_retries: %s: R %0d, member %0d faults %0d times, read %0d times", what,
           retries, failing, faults, peer_reads_of(request, failing));
  if (faults < 0 || faults > retries) begin
    rebuild_expect(request, StatusUncorrectable, UncorrectableTier, what);
    expect_that(peer_reads_of(request, failing) == 1 + retries, $sformatf(
                "%s: member %0d read %0d times, expected %0d", what, failing,
                peer_reads_of(request, failing), 1 + retries));
  end else begin
    rebuild_expect(request, StatusOk, RebuildTier, what);
    expect_that(peer_reads_of(request, failing) == 1 + faults, $sformatf(
                "%s: member %0d read %0d times, expected %0d", what, failing,
                peer_reads_of(request, failing), 1 + faults));
  end
  clear_page_faults();
endtask

// clean cells read without error at every retry-table offset, so a peer passes at exactly
// the read after its last fault
task automatic test_rebuild_retries();
  tvn_tb_stripe stripe;
  int lost;
  stripe = stripe_plan(7, 4);
  foreach (stripe.cells[m]) stripe.cells[m] = CellsClean;
  stripe_write(stripe);
  stripe_program(stripe);
  lost = int'(rng.below(stripe.count));
  rebuild_retry_case(stripe, lost, 32'h201, 4, -1, "PEER_RETRIES 2 under 4 entries");
  rebuild_retry_case(stripe, lost, 32'hF01, 1, -1, "PEER_RETRIES 15 over 1 entry");
  rebuild_retry_case(stripe, lost, 32'h001, 4, -1, "no peer retry");
  rebuild_retry_case(stripe, lost, 32'h301, 8, 3, "a pass at the last of 3 retries");
  rebuild_retry_case(stripe, lost, 32'h901, 8, 8, "a pass at the last of 8 retries");
  rebuild_retry_case(stripe, lost, 32'h301, 2, 2, "a pass at the last of 2 entries");
  rebuild_expect_counts(6, 3, 3, 0, 0, "six rebuilds");
  rebuild_expect_tier_stats(3, 3, "six rebuilds");
  rebuild_expect_irq(0, "peers out of retries");
endtask

// a rebuild that ends in a stripe mismatch: uncorrectable, no data, counted, event 8
task automatic rebuild_mismatch_expect(tvn_tb_request request, int mismatches, bit peers_read,
                                       string what);
  rebuild_expect(request, StatusUncorrectable, UncorrectableTier, what);
  expect_that(request.beats == 0, $sformatf("%s: no data", what));
  if (!peers_read)
    expect_that(request.peer_reads.size() == 0, $sformatf(
                "%s: %0d peer reads after a mismatch at entry", what, request.peer_reads.size()));
  rebuild_expect_counts(mismatches, 0, mismatches, mismatches, 0, what);
  expect_that(irq, $sformatf("%s: irq with event 8 enabled", what));
  rebuild_expect_irq(32'h100, what);
endtask

task automatic test_rebuild_mismatch();
  tvn_tb_stripe stripe;
  tvn_tb_request request;
  tvn_tb_page page;
  int lost;
  int other;
  int unsigned value;
  int unsigned other_value;

  configure(RegRebuildConfig, 32'h401);
  configure(RegIrqEnable, 32'h100);
  stripe_setup(stripe, 9, 5);
  lost = int'(rng.below(stripe.count));

  // a page on a die outside the stripe, found at the end with no member lost
  request = rebuild_request(stripe, lost);
  for (int d = 0; d < 32; d++) if (!(d inside {stripe.die})) request.die = d;
  request.page = flash.write_page(request.die, request.page_addr, request.cw_index,
                                  request.page_type, CellsClean, 1.0e-3);
  fault_page(request.die, request.page_addr, request.cw_index);
  send(request);
  wait_done(request);
  rebuild_mismatch_expect(request, 1, 1, "no member lost");
  clear_page_faults();

  // invalid descriptors: one member, then 33
  stripe_lose(stripe, lost);
  stripe_write_members(stripe.descriptor, 1);
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  rebuild_mismatch_expect(request, 2, 0, "one member");
  stripe_write_members(stripe.descriptor, 33);
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  rebuild_mismatch_expect(request, 3, 0, "33 members");
  stripe_write_members(stripe.descriptor, stripe.count);

  // the write count moved after acceptance, by a member word written with its own value
  // and by REBUILD_PAGE_BITS written with its own value, while the own read is held
  request = rebuild_request(stripe, lost);
  add_rule(request, TierHard, 0, 3000);
  send(request);
  wait_accepted(request);
  wait_cycles(50);
  apb_read(RegStripeMembers + 4 * stripe.descriptor, value);
  stripe_write_member(stripe.descriptor, 0, stripe.member_word(0));
  meet_expect_reg(RegStripeMembers + 4 * stripe.descriptor, value + 32'h100,
                  "STRIPE_MEMBERS after a member write");
  wait_done(request);
  rebuild_mismatch_expect(request, 4, 0, "a member word written after acceptance");
  request = rebuild_request(stripe, lost);
  add_rule(request, TierHard, 0, 3000);
  send(request);
  wait_accepted(request);
  wait_cycles(50);
  page_bits_write(stripe.page_bits);
  wait_done(request);
  rebuild_mismatch_expect(request, 5, 0, "REBUILD_PAGE_BITS written after acceptance");

  // the member count written with its own value, then a member word past the count
  request = rebuild_request(stripe, lost);
  add_rule(request, TierHard, 0, 3000);
  send(request);
  wait_accepted(request);
  wait_cycles(50);
  stripe_write_members(stripe.descriptor, stripe.count);
  wait_done(request);
  rebuild_mismatch_expect(request, 6, 0, "STRIPE_MEMBERS written after acceptance");
  request = rebuild_request(stripe, lost);
  add_rule(request, TierHard, 0, 3000);
  send(request);
  wait_accepted(request);
  wait_cycles(50);
  stripe_write_member(stripe.descriptor, StripeMembersMax - 1, 0);
  wait_done(request);
  rebuild_mismatch_expect(request, 7, 0, "a member word past the count written after acceptance");

  // writes to another descriptor after acceptance leave this one's count alone, so the
  // rebuild goes through
  other = (stripe.descriptor + 1) % StripeCount;
  apb_read(RegStripeMembers + 4 * stripe.descriptor, value);
  apb_read(RegStripeMembers + 4 * other, other_value);
  request = rebuild_request(stripe, lost);
  add_rule(request, TierHard, 0, 3000);
  send(request);
  wait_accepted(request);
  wait_cycles(50);
  stripe_write_member(other, 0, stripe.member_word(lost));
  stripe_write_members(other, 0);
  meet_expect_reg(RegStripeMembers + 4 * stripe.descriptor, value,
                  "STRIPE_MEMBERS after writes to another descriptor");
  meet_expect_reg(RegStripeMembers + 4 * other, (other_value & 32'hFFFF_FF00) + 32'h200,
                  "STRIPE_MEMBERS of the descriptor written");
  wait_done(request, 2000000);
  rebuild_expect(request, StatusOk, RebuildTier, "another descriptor written after acceptance");
  rebuild_expect_peers(request, stripe, lost, "another descriptor written after acceptance");
  rebuild_expect_counts(8, 1, 7, 7, 0, "seven mismatches and a rebuild");
  rebuild_expect_tier_stats(1, 7, "seven mismatches and a rebuild");
  rebuild_expect_irq(0, "a rebuild after the mismatches");
  clear_rules();
  rebuild_clear_counters();

  // the lost member listed twice, found once both have been looked at
  stripe_write_member(stripe.descriptor, (lost + 3) % stripe.count, stripe.member_word(lost));
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  rebuild_mismatch_expect(request, 1, 1, "two members lost");
  stripe_write_member(stripe.descriptor, (lost + 3) % stripe.count,
                      stripe.member_word((lost + 3) % stripe.count));
  clear_page_faults();
  configure(RegIrqEnable, 0);
endtask

// a slot in use holds its descriptor and REBUILD_PAGE_BITS
task automatic test_rebuild_registers();
  tvn_tb_stripe stripe;
  tvn_tb_stripe other;
  tvn_tb_request request;
  int unsigned value;
  int unsigned held;
  int unsigned other_value;
  int lost;

  configure(RegRebuildConfig, 32'h401);
  stripe_setup(stripe, 2, 5);
  other = stripe_plan(11, 3);
  stripe_program(other);
  lost = int'(rng.below(stripe.count));
  stripe_lose(stripe, lost);
  meet_expect_reg(RegRebuildStatus, 0, "REBUILD_STATUS before the rebuild");

  // bursts held once the first peer read is out, so the slot stays in use
  request = rebuild_request(stripe, lost);
  send(request);
  for (int waited = 0; waited < 200000 && request.peer_reads.size() == 0 && !request.done;
       waited++)
    @(posedge clk);
  hold_bursts = 1;
  expect_that(request.peer_reads.size() > 0, "the rebuild sends its first peer read");
  apb_read(RegRebuildStatus, value);
  expect_that(value == 1 || value == 2, $sformatf(
              "REBUILD_STATUS 0x%0h with one rebuild in progress", value));
  apb_read(RegStripeMembers + 4 * stripe.descriptor, held);
  apb_read(RegStripeMembers + 4 * other.descriptor, other_value);
  stripe_write_members(stripe.descriptor, stripe.count, 1);
  stripe_write_member(stripe.descriptor, 0, stripe.member_word(0), 1);
  stripe_write_member(stripe.descriptor, 31, 32'h1234_5678, 1);
  page_bits_write(stripe.page_bits, 1);
  page_bits_write(3, 1);
  apb_write(RegRebuildConfig, 32'h401, 1);
  meet_expect_reg(RegStripeMembers + 4 * stripe.descriptor, held,
                  "STRIPE_MEMBERS of the held descriptor after refused writes");
  meet_expect_reg(RegStripeMember + 'h80 * stripe.descriptor, stripe.member_word(0),
                  "a member word of the held descriptor after a refused write");
  meet_expect_reg(RegRebuildPageBits, stripe.page_bits, "REBUILD_PAGE_BITS after refused writes");
  meet_expect_reg(RegStripeMembers + 4 * other.descriptor, other_value,
                  "another descriptor after refused REBUILD_PAGE_BITS writes");
  stripe_write_member(other.descriptor, 1, other.member_word(1));
  stripe_write_members(other.descriptor, other.count);
  meet_expect_reg(RegStripeMembers + 4 * other.descriptor, other_value + 32'h200,
                  "another descriptor written during the rebuild");
  hold_bursts = 0;
  wait_done(request);
  rebuild_expect(request, StatusOk, RebuildTier, "a rebuild that held its descriptor");
  wait_cycles(OutBeats + 8);
  meet_expect_reg(RegRebuildStatus, 0, "REBUILD_STATUS after the rebuild");

  // the descriptor takes writes again
  stripe_write_member(stripe.descriptor, 31, 32'h1234_5678);
  meet_expect_reg(RegStripeMembers + 4 * stripe.descriptor, held + 32'h100,
                  "STRIPE_MEMBERS after a write once the slot is free");
  page_bits_write(7);
  meet_expect_reg(RegStripeMembers + 4 * stripe.descriptor, held + 32'h200,
                  "STRIPE_MEMBERS after a REBUILD_PAGE_BITS write");
  rebuild_expect_counts(1, 1, 0, 0, 0, "one rebuild");
  clear_page_faults();

  // reset clears the counts, the page bits and the write counts, not the member words
  reset_dut();
  meet_expect_reg(RegRebuildPageBits, 0, "REBUILD_PAGE_BITS after reset");
  meet_expect_reg(RegRebuildConfig, 32'h400, "REBUILD_CONFIG after reset");
  for (int d = 0; d < StripeCount; d++)
    meet_expect_reg(RegStripeMembers + 4 * d, 0, "STRIPE_MEMBERS after reset");
  meet_expect_reg(RegStripeMember + 'h80 * stripe.descriptor + 4 * 31, 32'h1234_5678,
                  "a member word after reset");
  meet_expect_reg(RegStripeMember + 'h80 * other.descriptor + 4 * 2, other.member_word(2),
                  "a member word of another descriptor after reset");
  rebuild_expect_counts(0, 0, 0, 0, 0, "after reset");

  // a request for a descriptor no longer valid after the reset
  rebuild_quiet();
  configure(RegRebuildConfig, 32'h401);
  stripe_lose(stripe, lost);
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  rebuild_expect(request, StatusUncorrectable, UncorrectableTier,
                 "a descriptor cleared by reset");
  rebuild_expect_counts(1, 0, 1, 1, 0, "a descriptor cleared by reset");
  rebuild_expect_irq(32'h100, "a descriptor cleared by reset");
  clear_page_faults();
endtask

// a page of the given die and type that fails its hard read and passes at a retry entry
function automatic tvn_tb_request retry_page(int tag, int die, int page_type, output int entry);
  tvn_tb_request request;
  tvn_tb_attempt attempt;
  int offsets[ReadLevelCount];
  entry = -1;
  for (int tries = 0; tries < 60; tries++) begin
    request = make_request(tag, CellsNormal, 1.0e-3, 28.0, 8, 16'hFFFF, page_type, die);
    foreach (offsets[i]) offsets[i] = int'(sb.offset_history[die][$].offsets[i]);
    attempt = sb.evaluate(request, flash.read(request.page, page_type, offsets), 0, 0);
    if (attempt.terminal()) continue;
    for (int e = 0; e < cfg.retry_count(page_type) && entry < 0; e++) begin
      cfg.retry_offsets(page_type, e, offsets);
      attempt = sb.evaluate(request, flash.read(request.page, page_type, offsets), 0, 0);
      if (attempt.success()) entry = e;
      else if (attempt.terminal()) break;
    end
    if (entry >= 0) return request;
  end
  sb.error($sformatf("no page of die %0d recovers in table retry", die));
  return request;
endfunction

// the tier 0 offsets of a clean read of the die, against what the history should hold
task automatic history_probe(int die, int page_type, int expected[ReadLevelCount], string what);
  tvn_tb_request probe;
  probe = make_request(free_tag(), CellsClean, 1.0e-3, 0.0, 0, 16'hFFFF, page_type, die);
  send(probe);
  wait_done(probe);
  expect_that(probe.reads.size() > 0 && probe.reads[0].offsets == expected, $sformatf(
              "%s: tier 0 offsets %s on die %0d, expected %s", what,
              probe.reads.size() > 0 ? sb.offsets_text(probe.reads[0].offsets) : "none", die,
              sb.offsets_text(expected)));
endtask

task automatic test_rebuild_history();
  tvn_tb_stripe stripe;
  tvn_tb_request request;
  tvn_tb_request recovered;
  tvn_tb_read first;
  int lost;
  int slow;
  int other;
  int entry;
  int needed;
  int history[ReadLevelCount];
  int other_history[ReadLevelCount];
  int zero[ReadLevelCount];

  configure(RegRebuildConfig, 32'h401);
  foreach (zero[i]) zero[i] = 0;
  stripe = stripe_plan(13, 5);
  lost = int'(rng.below(stripe.count));
  slow = (lost + 2) % stripe.count;
  other = (lost + 1) % stripe.count;
  stripe.raw_ber[slow] = 1.0e-3;
  stripe.cells[other] = CellsClean;

  // a peer's die with a history of its own, which its first read must use
  recovered = retry_page(free_tag(), stripe.die[other], stripe.page_type, entry);
  send(recovered);
  wait_done(recovered);
  expect_that(recovered.status == StatusOk && recovered.tier == TierRetry, $sformatf(
              "%s recovers in table retry (status %0d tier %0d)", recovered.name(),
              recovered.status, recovered.tier));
  cfg.retry_offsets(stripe.page_type, entry, other_history);
  history_probe(stripe.die[other], stripe.page_type, other_history, "the history of a peer's die");

  // the lost member's die first gets a history from a table-retry success
  recovered = retry_page(free_tag(), stripe.die[lost], stripe.page_type, entry);
  send(recovered);
  wait_done(recovered);
  expect_that(recovered.status == StatusOk && recovered.tier == TierRetry, $sformatf(
              "%s recovers in table retry (status %0d tier %0d)", recovered.name(),
              recovered.status, recovered.tier));
  cfg.retry_offsets(stripe.page_type, entry, history);
  history_probe(stripe.die[lost], stripe.page_type, history, "the history of a retry success");

  // Own reads at the history and one or two retry entries, and a peer passing at a retry
  // entry. The last own read is placed at an entry other than the history's, so that a
  // history write from it would change what the probe below reads.
  stripe_write(stripe);
  stripe_program(stripe);
  needed = age_for_retry(stripe, slow, cfg.peer_retry_count(stripe.page_type));
  stripe_lose(stripe, lost);
  rebuild_once(stripe, lost, entry == 1 ? 1 : 2, "a rebuild over a written history", request);
  expect_that(peer_reads_of(request, slow) == needed, $sformatf(
              "member %0d read %0d times, expected %0d", slow, peer_reads_of(request, slow),
              needed));
  expect_that(request.reads.size() > 0 && request.reads[0].offsets == history,
              "the lost member's first read uses its die's history");
  first = null;
  foreach (request.peer_reads[i])
    if (request.peer_reads[i].peer.member == other && request.peer_reads[i].tier_index == 0)
      first = request.peer_reads[i];
  expect_that(first != null && first.offsets == other_history, $sformatf(
              "the first read of member %0d uses its die's history %s (read at %s)", other,
              sb.offsets_text(other_history), first == null ? "none" : sb.offsets_text(
              first.offsets)));
  clear_page_faults();

  history_probe(stripe.die[other], stripe.page_type, other_history, "after a peer read");
  history_probe(stripe.die[lost], stripe.page_type, history, "after the rebuilt request");
  history_probe(stripe.die[slow], stripe.page_type, zero, "after a peer passed at a retry entry");
endtask

// without ENABLE or without stripe_enable the ladder ends uncorrectable as before
task automatic test_rebuild_disabled();
  tvn_tb_stripe stripe;
  tvn_tb_request request;
  int lost;
  stripe_setup(stripe, 10, 4);
  lost = int'(rng.below(stripe.count));
  stripe_lose(stripe, lost);

  configure(RegRebuildConfig, 32'h400);
  request = rebuild_request(stripe, lost);
  send(request);
  wait_done(request);
  rebuild_expect(request, StatusUncorrectable, UncorrectableTier, "ENABLE 0");
  expect_that(request.peer_reads.size() == 0, "no peer read with ENABLE 0");

  rebuild_quiet();
  configure(RegRebuildConfig, 32'h401);
  request = rebuild_request(stripe, lost);
  request.stripe_enable = 0;
  send(request);
  wait_done(request);
  rebuild_expect(request, StatusUncorrectable, UncorrectableTier, "stripe_enable 0");
  expect_that(request.peer_reads.size() == 0, "no peer read with stripe_enable 0");
  rebuild_expect_counts(0, 0, 0, 0, 0, "no rebuild");

  // the same command with stripe_enable rebuilds
  rebuild_once(stripe, lost, 0, "stripe_enable 1", request);
  rebuild_expect_counts(1, 1, 0, 0, 0, "one rebuild");
  clear_page_faults();
endtask

`TVN_TB_NAMED_TEST(rebuild)
`TVN_TB_NAMED_TEST(rebuild_members)
`TVN_TB_NAMED_TEST(rebuild_erased)
`TVN_TB_NAMED_TEST(rebuild_retries)
`TVN_TB_NAMED_TEST(rebuild_mismatch)
`TVN_TB_NAMED_TEST(rebuild_registers)
`TVN_TB_NAMED_TEST(rebuild_history)
`TVN_TB_NAMED_TEST(rebuild_disabled)
