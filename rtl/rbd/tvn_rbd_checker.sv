module tvn_rbd_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic reserve_valid,
    input logic reserve_ready,
    input tag_t reserve_tag,
    input gen_t reserve_gen,
    input rebuild_slot_t reserve_grant,

    input logic req_valid,
    input logic req_ready,
    input logic req_fail,
    input tag_t req_tag,
    input gen_t req_gen,
    input rebuild_slot_t req_slot,
    input member_t req_member,
    input logic [DieWidth-1:0] req_die,
    input logic [PageAddrWidth-1:0] req_page_addr,
    input logic [RetryEntryWidth-1:0] req_attempt,

    input logic accumulate_valid,
    input tag_t accumulate_tag,
    input gen_t accumulate_gen,
    input rebuild_slot_t accumulate_slot,
    input logic accumulate_last,

    input logic header_valid,
    input logic header_ready,
    input source_header_t header,
    input logic data_valid,
    input logic data_ready,
    input logic [Z-1:0] data,
    input logic data_last,
    input logic [CorrCountWidth-1:0] corrected,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic [TagCount-1:0] busy,
    input logic [StripeCount-1:0] stripe_busy,
    input logic [RebuildSlotCount-1:0] slot_busy,
    input events_t events,
    input config_t cfg,
    input logic idle,

    input logic [RebuildSlotCount-1:0] grant,
    input logic [RebuildSlotCount-1:0] owned,
    input logic [RebuildSlotCount-1:0] offer,
    input logic [RebuildSlotCount-1:0] kill_hit,
    input logic [RebuildSlotCount-1:0] filling,
    input logic [RebuildSlotCount-1:0] accepting,
    input logic [RebuildSlotCount-1:0][TagWidth-1:0] owner_tag,
    input logic [RebuildSlotCount-1:0][GenWidth-1:0] owner_gen,
    input logic [RebuildSlotCount-1:0][StripeWidth-1:0] stripe,
    input logic [RebuildSlotCount-1:0][MembersMax-1:0] member_issued,
    input logic [RebuildSlotCount-1:0][2:0] state,
    input logic [RebuildSlotCount-1:0][$clog2(ReadsInFlightMax + 1)-1:0] outstanding,
    input logic [RebuildSlotCount-1:0][MemberCountWidth-1:0] accumulated,
    input logic [RebuildSlotCount-1:0][MemberCountWidth-1:0] members,
    input logic [RebuildSlotCount-1:0][1:0] lost_count,
    input logic [RebuildSlotCount-1:0] walk_done,
    input logic [RebuildSlotCount-1:0][RetryEntryWidth-1:0] attempt_last,
    input logic [RebuildSlotCount-1:0] fail_taken,
    input logic [RebuildSlotCount-1:0] header_taken,
    input logic [RebuildSlotCount-1:0] stream_done,
    input logic done_valid,
    input rebuild_slot_t done_slot,
    input member_t done_member,
    input rebuild_slot_t stream_slot,
    input logic [RebuildSlotCount-1:0] accumulate_read,
    input logic [RebuildSlotCount-1:0] stream_read,
    input logic [RebuildSlotCount-1:0] write_here,
    input logic [$clog2(tvn_code_pkg::InfoCols * Z / StreamWidth)-1:0] accumulate_read_addr,
    input logic [$clog2(tvn_code_pkg::InfoCols * Z / StreamWidth)-1:0] write_addr
);

  localparam int unsigned Beats = tvn_code_pkg::InfoCols * Z / StreamWidth;
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned ColumnWidth = $clog2(tvn_code_pkg::InfoCols);
  localparam int unsigned OutstandingWidth = $clog2(ReadsInFlightMax + 1);

  // codes of the slot states of tvn_rbd_slot, in the order of its enumeration
  localparam logic [2:0] SlotFree = 3'd0;
  localparam logic [2:0] SlotEntry = 3'd1;
  localparam logic [2:0] SlotRun = 3'd2;
  localparam logic [2:0] SlotFail = 3'd3;
  localparam logic [2:0] SlotOffer = 3'd4;
  localparam logic [2:0] SlotStream = 3'd5;
  localparam logic [2:0] SlotDrain = 3'd6;
  localparam logic [2:0] SlotRelease = 3'd7;

  logic [TagCount-1:0] expected_busy;
  logic [StripeCount-1:0] expected_stripe_busy;
  logic [RebuildSlotCount-1:0] reserve_same_tag;
  logic [RebuildSlotCount-1:0] release_cause;
  logic [RebuildSlotCount-1:0] issued_counts_agree;
  logic [RebuildSlotCount-1:0] owned_before;
  logic [RebuildSlotCount-1:0] releasing;
  logic [RebuildSlotCount-1:0][1:0] grants_seen;
  logic [RebuildSlotCount-1:0][1:0] releases_seen;
  logic [RebuildSlotCount-1:0][1:0] grants_open;
  logic [RebuildSlotCount-1:0] owner_beat;
  logic [RebuildSlotCount-1:0] transfer_open;
  logic request_killed;
  logic request_owner;
  logic request_member_issued;
  logic [2:0] request_state;
  logic [RetryEntryWidth-1:0] request_attempt_last;
  logic done_issued;
  logic [2:0] done_state;
  logic [BeatWidth-1:0] port_beat;
  logic [ColumnWidth-1:0] column_count;
  logic header_killed;
  logic [2:0] stream_state;

  always_comb begin
    expected_busy = '0;
    expected_stripe_busy = '0;
    for (int s = 0; s < RebuildSlotCount; s++) begin
      if (owned[s]) begin
        expected_busy[owner_tag[s]] = 1'b1;
        expected_stripe_busy[stripe[s]] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < RebuildSlotCount; s++) begin : g_flat
    assign reserve_same_tag[s] = owned[s] && owner_tag[s] == reserve_tag;
    assign release_cause[s] = kill_hit[s] || (state[s] == SlotFail && fail_taken[s]) ||
        stream_done[s] || state[s] == SlotDrain || state[s] == SlotRelease;
    assign owner_beat[s] = accumulate_valid && accumulate_slot == rebuild_slot_t'(s) &&
        accumulate_tag == owner_tag[s] && accumulate_gen == owner_gen[s];
    assign issued_counts_agree[s] = 32'(outstanding[s]) == $countones(member_issued[s]);
  end

  // grants less releases of every slot, counted apart from the slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_before  <= '0;
      grants_seen   <= '0;
      releases_seen <= '0;
    end else begin
      owned_before <= owned;
      for (int s = 0; s < RebuildSlotCount; s++) begin
        grants_seen[s]   <= grants_seen[s] + 2'(grant[s]);
        releases_seen[s] <= releases_seen[s] + 2'(releasing[s]);
      end
    end
  end

  for (genvar s = 0; s < RebuildSlotCount; s++) begin : g_count
    assign releasing[s]   = owned_before[s] && !owned[s];
    assign grants_open[s] = grants_seen[s] - releases_seen[s] - 2'(releasing[s]);
  end

  assign request_killed = kill_valid && kill_tag == req_tag && kill_gen == req_gen;
  assign request_owner = owned[req_slot] && owner_tag[req_slot] == req_tag &&
      owner_gen[req_slot] == req_gen;
  assign request_member_issued = member_issued[req_slot][req_member];
  assign request_state = state[req_slot];
  assign request_attempt_last = attempt_last[req_slot];
  assign done_issued = member_issued[done_slot][done_member];
  assign done_state = state[done_slot];
  assign header_killed = kill_valid && kill_tag == header.tag && kill_gen == header.gen;
  assign stream_state = state[stream_slot];

  // transfers that began into a slot held by their own request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      transfer_open <= '0;
    end else begin
      for (int s = 0; s < RebuildSlotCount; s++) begin
        transfer_open[s] <= (transfer_open[s] || (owned[s] && owner_beat[s])) &&
            !(accumulate_valid && accumulate_last);
      end
    end
  end

  // beats of the accumulate port and columns of the rebuilt word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_beat <= '0;
      column_count <= '0;
    end else begin
      if (accumulate_valid) port_beat <= accumulate_last ? '0 : port_beat + 1'b1;
      if (data_valid && data_ready) column_count <= column_count + 1'b1;
    end
  end

  // reserve
  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reserve_ready);

  ready_while_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_ready == (owned != '1 && !(kill_valid && kill_tag == reserve_tag &&
      kill_gen == reserve_gen)));

  grant_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_ready |-> !owned[reserve_grant]);

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant
  ) && (grant == '0) == !(reserve_valid && reserve_ready));

  // The context manager lets a tag start again only once it is not busy here.
  reserve_tag_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid && reserve_ready |-> reserve_same_tag == '0);

  for (genvar s = 0; s < RebuildSlotCount; s++) begin : g_slot
    grant_takes_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[s] |=> owned[s] && state[s] == SlotEntry && owner_tag[s] == $past(
        reserve_tag
    ) && owner_gen[s] == $past(
        reserve_gen
    ));

    owned_only_by_grant :
    assert property (@(posedge clk) disable iff (!rst_n) !owned[s] && !grant[s] |=> !owned[s]);

    owner_held :
    assert property (@(posedge clk) disable iff (!rst_n) owned[s] |=> !owned[s] || ($stable(
        owner_tag[s]
    ) && $stable(
        owner_gen[s]
    ) && $stable(
        stripe[s]
    )));

    release_has_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[s] && !release_cause[s] |=> owned[s]);

    released_once_per_grant :
    assert property (@(posedge clk) disable iff (!rst_n) grants_open[s] == 2'(owned[s]));

    // the output unit may still send a transfer that it started before the kill
    kill_drains :
    assert property (@(posedge clk) disable iff (!rst_n)
        kill_hit[s] && (state[s] == SlotRun || state[s] == SlotFail) |=>
        owned[s] && state[s] == SlotDrain ##1 state[s] == SlotRelease);

    kill_releases :
    assert property (@(posedge clk) disable iff (!rst_n)
        kill_hit[s] && (state[s] == SlotEntry || state[s] == SlotOffer) |=>
        state[s] == SlotRelease);

    release_outside_transfer :
    assert property (@(posedge clk) disable iff (!rst_n) filling[s] || accepting[s] |-> owned[s]);

    // A first beat in the release cycle holds the slot as well.
    release_outside_port_transfer :
    assert property (@(posedge clk) disable iff (!rst_n)
        transfer_open[s] || (owned_before[s] && owner_beat[s]) |-> owned[s]);

    released_in_release_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned_before[s] && !owned[s] |-> state[s] == SlotRelease);

    filling_while_collecting :
    assert property (@(posedge clk) disable iff (!rst_n)
        filling[s] |-> state[s] == SlotRun || state[s] == SlotFail || state[s] == SlotDrain ||
        state[s] == SlotRelease);

    write_while_filling :
    assert property (@(posedge clk) disable iff (!rst_n) write_here[s] |-> filling[s]);

    // a transfer can start in the cycle the one before it is written back
    accept_while_running :
    assert property (@(posedge clk) disable iff (!rst_n) accepting[s] |-> state[s] == SlotRun &&
        !kill_hit[s] && (!filling[s] || (done_valid && done_slot == rebuild_slot_t'(s))));

    outstanding_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[s] <= OutstandingWidth'(ReadsInFlightMax));

    outstanding_counts_issued :
    assert property (@(posedge clk) disable iff (!rst_n) issued_counts_agree[s]);

    offer_after_every_peer :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[s] == SlotOffer || state[s] == SlotStream |-> walk_done[s] &&
        lost_count[s] == 2'd1 && accumulated[s] == members[s] - 1'b1 &&
        member_issued[s] == '0 && !filling[s]);

    members_valid_after_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[s] == SlotRun |-> members[s] >= MemberCountWidth'(MembersMin) &&
        members[s] <= MemberCountWidth'(MembersMax));

    accumulated_within_members :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[s] == SlotRun |-> accumulated[s] < members[s]);

    // accumulator port use
    one_reader :
    assert property (@(posedge clk) disable iff (!rst_n) !(accumulate_read[s] && stream_read[s]));

    read_beside_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        accumulate_read[s] && write_here[s] |-> accumulate_read_addr != write_addr);

    stream_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[s] == SlotStream |-> !accumulate_read[s] && !write_here[s]);
  end

  // peer requests
  request_of_owner :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> request_owner);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> (req_valid && $stable(
      {req_fail, req_tag, req_gen, req_slot, req_member, req_die, req_page_addr, req_attempt}
  )) || $past(
      request_killed
  ));

  // a killed request leaves before busy can fall and free its tag
  request_dropped_at_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && request_killed |=> !(req_valid && req_tag == $past(
      req_tag
  ) && req_gen == $past(
      req_gen
  )));

  fail_from_failed_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_fail |-> request_state == SlotFail);

  read_of_issued_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_fail && (request_state == SlotRun) |-> request_member_issued &&
      req_attempt <= request_attempt_last);

  // accumulate transfers
  last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      accumulate_valid |-> accumulate_last == (port_beat == BeatWidth'(Beats - 1)));

  done_of_issued_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_state == SlotRun |-> done_issued);

  // rebuilt word
  header_from_offer :
  assert property (@(posedge clk) disable iff (!rst_n) header_valid |-> offer[stream_slot] &&
      header.tag == owner_tag[stream_slot] && header.gen == owner_gen[stream_slot] &&
      header.plain && !header.soft_job && header.seed == '0 && header.iterations == '0 &&
      header.peer == '0);

  header_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid && !header_ready |=> (header_valid && $stable(
      header
  )) || $past(
      header_killed
  ));

  header_before_data :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_valid && data_valid));

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && !data_ready |=> data_valid && $stable(
      {data, data_last}
  ));

  data_while_streaming :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> stream_state == SlotStream);

  last_on_final_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid |-> data_last == (column_count == ColumnWidth'(tvn_code_pkg::InfoCols - 1)));

  no_corrected_bits :
  assert property (@(posedge clk) disable iff (!rst_n) corrected == '0);

  stream_starts_at_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid && header_ready |-> column_count == '0);

  // status
  busy_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) busy == expected_busy);

  stripe_busy_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_busy == expected_stripe_busy);

  slot_busy_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slot_busy == owned);

  // the rebuild reads its configuration only while the block is busy
  busy_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) owned != '0 |-> !idle);

  config_held_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) owned != '0 && $past(
      owned != '0
  ) |-> $stable(
      {cfg.peer_retries, cfg.retry_entries}
  ));

  // events
  start_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) events.rebuild_start == $past(grant != '0));

  only_own_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      {events.rebuild_done, events.rebuild_fail, events.rebuild_crc, events.busy_tag,
       events.bad_opcode, events.idle_cancel, events.unknown_id, events.bad_length,
       events.read_fault, events.miscorrection, events.timeout} == '0);

endmodule
