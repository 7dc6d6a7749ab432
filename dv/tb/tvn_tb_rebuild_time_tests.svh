// rebuild time against the member count, reported and not held to a target

localparam int TimeReadTime = 2000;

// The slot take seen at the rbd_reserve handshake is the start of a rebuild. The ladder is
// the lost member's single read, because a retry budget of 0 skips every later tier.
task automatic test_rebuild_time();
  int counts[4] = '{2, 8, 16, 32};
  tvn_tb_stripe stripes[$];
  int lost[$];
  tvn_tb_request request;
  longint take;
  longint last_burst;
  longint ladder;
  longint from_take;
  longint total;
  longint estimate;
  int members;

  meet_rebuild_begin(32'h401);
  read_time = TimeReadTime;

  // every stripe written and described first
  foreach (counts[i]) begin
    tvn_tb_stripe stripe;
    int lost_member;
    meet_stripe(i, counts[i], stripe, lost_member);
    stripes.push_back(stripe);
    lost.push_back(lost_member);
  end
  meet_quiet("the stripes are written");

  // one rebuild at a time on an idle block
  foreach (stripes[i]) begin
    members = stripes[i].count;
    expect_that(sb.busy.size() == 0 && outstanding.size() == 0 && !burst_active, $sformatf(
                "no traffic before the rebuild of %0d members", members));
    rebuild_once(stripes[i], lost[i], 0, $sformatf("%0d members", members), request);
    expect_that(request.beats == OutBeats && same_bits(request.data, stripes[i].info(lost[i])),
                $sformatf("%0d members: the rebuilt data is the word written to member %0d",
                          members, lost[i]));
    expect_that(request.reads.size() == 1 && request.peer_reads.size() == members - 1 &&
                request.reads_used == members, $sformatf(
                "%0d members: %0d own and %0d peer reads, reads_used %0d, expected 1, %0d and %0d",
                members, request.reads.size(), request.peer_reads.size(), request.reads_used,
                members - 1, members));
    expect_that(transfers_of(request) == members - 1, $sformatf(
                "%0d members: %0d accumulate transfers, expected %0d", members,
                transfers_of(request), members - 1));

    take = slot_take_of(request);
    expect_that(take >= request.accept_cycle && take <= request.complete_cycle, $sformatf(
                "%0d members: a slot take between acceptance in cycle %0d and completion in cycle %0d (%0d)",
                members, request.accept_cycle, request.complete_cycle, take));
    last_burst = -1;
    foreach (request.peer_reads[r])
    if (request.peer_reads[r].last_cycle > last_burst)
      last_burst = request.peer_reads[r].last_cycle;
    ladder = take - request.accept_cycle;
    from_take = request.complete_cycle - take;
    total = request.complete_cycle - request.accept_cycle;
    estimate = 2 * TimeReadTime + (members - 1) * BurstBeats;
    $display("%s", $sformatf(
             {"tb rebuild_time: M %0d, lost member %0d, ladder %0d, first peer read %0d and last peer ",
              "burst end %0d after the take, rebuild %0d from the slot take, %0d from acceptance, ",
              "estimate 2 T + %0d x %0d = %0d cycles"},
             members, lost[i], ladder, first_peer_read(request) - take, last_burst - take,
             from_take, total, members - 1, BurstBeats, estimate));

    meet_quiet($sformatf("after the rebuild of %0d members", members));
  end
  rebuild_expect_counts(4, 4, 0, 0, 0, "four rebuilds");
  clear_page_faults();
endtask

`TVN_TB_NAMED_TEST(rebuild_time)
