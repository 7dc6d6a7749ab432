module tvn_rbd
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    tvn_rbd_reserve_if.rbd reserve,
    tvn_peer_if.rbd peer,
    tvn_accumulate_if.rbd accumulate,
    tvn_source_if.source rebuilt,
    tvn_rbd_regs_if.rbd regs,
    tvn_accept_if.rbd accept,
    tvn_kill_if.unit kill,
    tvn_config_if.unit config_bus,
    tvn_event_if.source events
);

  if (RebuildSlotCount != 2) begin : g_bad_slots
    $error("tvn_rbd arbitrates between exactly two rebuild slots");
  end

  // slot views
  logic [RebuildSlotCount-1:0] grant;
  logic [RebuildSlotCount-1:0] owned;
  logic [RebuildSlotCount-1:0] running;
  logic [RebuildSlotCount-1:0] offer;
  logic [RebuildSlotCount-1:0] even;
  logic [RebuildSlotCount-1:0] kill_hit;
  logic [RebuildSlotCount-1:0] mismatch;
  tag_t owner_tag[RebuildSlotCount];
  gen_t owner_gen[RebuildSlotCount];
  stripe_t stripe[RebuildSlotCount];
  logic [RebuildSlotCount-1:0][MembersMax-1:0] member_issued;

  // member fetch
  logic [RebuildSlotCount-1:0] fetch_request;
  logic [StripeWidth+MemberWidth-1:0] fetch_addr[RebuildSlotCount];
  logic [RebuildSlotCount-1:0] fetch_grant;
  logic fetch_valid;
  rebuild_slot_t fetch_slot;
  logic [DieWidth-1:0] fetch_die;
  logic [PageAddrWidth-1:0] fetch_block;
  logic [StripeCount-1:0] descriptor_write;
  logic [RebuildSlotCount-1:0] sample_equal;

  // peer requests
  logic [RebuildSlotCount-1:0] candidate_valid;
  logic [RebuildSlotCount-1:0] candidate_fail;
  member_t candidate_member[RebuildSlotCount];
  logic [DieWidth-1:0] candidate_die[RebuildSlotCount];
  logic [PageAddrWidth-1:0] candidate_page_addr[RebuildSlotCount];
  logic [RetryEntryWidth-1:0] candidate_attempt[RebuildSlotCount];
  logic [RebuildSlotCount-1:0] candidate_load;
  logic [RebuildSlotCount-1:0] fail_taken;

  // answers and lookups
  logic outcome_valid;
  tag_t outcome_tag;
  gen_t outcome_gen;
  rebuild_slot_t outcome_slot;
  member_t outcome_member;
  logic outcome_erased;
  logic [DieWidth-1:0] lookup_die[RebuildSlotCount];
  logic [PageAddrWidth-1:0] lookup_page_addr[RebuildSlotCount];

  // accumulate and readout
  logic [RebuildSlotCount-1:0] filling;
  logic [RebuildSlotCount-1:0] accepting;
  logic done_valid;
  rebuild_slot_t done_slot;
  member_t done_member;
  logic [RebuildSlotCount-1:0] header_taken;
  logic [RebuildSlotCount-1:0] stream_done;

  // reserve, lowest free slot first
  logic reserve_take;
  rebuild_slot_t reserve_grant;

  assign reserve_grant = owned[0] ? rebuild_slot_t'(1) : rebuild_slot_t'(0);

  // A reservation in the cycle of its own kill is refused, because the kill
  // would find no owner and the slot would stay held.
  assign reserve.ready = rst_n && !(&owned) &&
      !(kill.valid && kill.tag == reserve.tag && kill.gen == reserve.gen);
  assign reserve.grant = reserve_grant;
  assign reserve_take = reserve.valid && reserve.ready;

  always_comb begin
    grant = '0;
    grant[reserve_grant] = reserve_take;
  end

  tvn_rbd_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .member_read(regs.member_read),
      .member_write(regs.member_write),
      .member_addr(regs.member_addr),
      .count_write(regs.count_write),
      .count_index(regs.count_index),
      .page_bits_write(regs.page_bits_write),
      .wdata(regs.wdata[DieWidth+PageAddrWidth-1:0]),
      .member_rdata(regs.member_rdata),
      .member_count(regs.member_count),
      .write_count(regs.write_count),
      .page_bits(regs.page_bits),
      .descriptor_write(descriptor_write),
      .accept_valid(accept.valid),
      .accept_tag(accept.tag),
      .accept_stripe(accept.stripe_index),
      .check_tag(owner_tag),
      .check_stripe(stripe),
      .sample_equal(sample_equal),
      .fetch_request(fetch_request),
      .fetch_addr(fetch_addr),
      .fetch_grant(fetch_grant),
      .fetch_valid(fetch_valid),
      .fetch_slot(fetch_slot),
      .fetch_die(fetch_die),
      .fetch_block(fetch_block)
  );

  // bits of a register write above the member word
  // verilator lint_off UNUSEDSIGNAL
  logic unused_wdata;
  assign unused_wdata = ^regs.wdata[ApbDataWidth-1:DieWidth+PageAddrWidth];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < RebuildSlotCount; s++) begin : g_slot
    tvn_rbd_slot u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .grant(grant[s]),
        .grant_tag(reserve.tag),
        .grant_gen(reserve.gen),
        .grant_die(reserve.die),
        .grant_page_addr(reserve.page_addr),
        .grant_page_type(reserve.page_type),
        .grant_stripe(reserve.stripe_index),
        .kill_valid(kill.valid),
        .kill_tag(kill.tag),
        .kill_gen(kill.gen),
        .peer_retries(config_bus.cfg.peer_retries),
        .retry_entries(config_bus.cfg.retry_entries),
        .member_count(regs.member_count),
        .page_bits(regs.page_bits),
        .descriptor_write(descriptor_write),
        .sample_equal(sample_equal[s]),
        .fetch_request(fetch_request[s]),
        .fetch_addr(fetch_addr[s]),
        .fetch_grant(fetch_grant[s]),
        .fetch_valid(fetch_valid && fetch_slot == rebuild_slot_t'(s)),
        .fetch_die(fetch_die),
        .fetch_block(fetch_block),
        .candidate_valid(candidate_valid[s]),
        .candidate_fail(candidate_fail[s]),
        .candidate_member(candidate_member[s]),
        .candidate_die(candidate_die[s]),
        .candidate_page_addr(candidate_page_addr[s]),
        .candidate_attempt(candidate_attempt[s]),
        .candidate_load(candidate_load[s]),
        .fail_taken(fail_taken[s]),
        .outcome_valid(outcome_valid && outcome_slot == rebuild_slot_t'(s)),
        .outcome_tag(outcome_tag),
        .outcome_gen(outcome_gen),
        .outcome_member(outcome_member),
        .outcome_erased(outcome_erased),
        .filling(filling[s]),
        .accepting(accepting[s]),
        .done_valid(done_valid && done_slot == rebuild_slot_t'(s)),
        .done_member(done_member),
        .port_valid(accumulate.valid),
        .port_here(accumulate.slot == rebuild_slot_t'(s)),
        .port_tag(accumulate.tag),
        .port_gen(accumulate.gen),
        .port_last(accumulate.last),
        .header_taken(header_taken[s]),
        .stream_done(stream_done[s]),
        .lookup_member(peer.lookup_member),
        .lookup_die(lookup_die[s]),
        .lookup_page_addr(lookup_page_addr[s]),
        .owned(owned[s]),
        .running(running[s]),
        .offer(offer[s]),
        .even(even[s]),
        .kill_hit(kill_hit[s]),
        .mismatch(mismatch[s]),
        .owner_tag(owner_tag[s]),
        .owner_gen(owner_gen[s]),
        .stripe(stripe[s]),
        .member_issued(member_issued[s])
    );
  end

  // peer request on offer, one for both slots, taken in turn
  logic request_valid;
  logic request_fail;
  rebuild_slot_t request_slot;
  member_t request_member;
  logic [DieWidth-1:0] request_die;
  logic [PageAddrWidth-1:0] request_page_addr;
  logic [RetryEntryWidth-1:0] request_attempt;
  rebuild_slot_t request_last;
  logic request_killed;
  logic request_open;
  rebuild_slot_t request_pick;

  assign request_killed = request_valid && kill.valid && kill.tag == owner_tag[request_slot] &&
      kill.gen == owner_gen[request_slot];
  assign request_open = !request_valid || peer.req_ready || request_killed;

  always_comb begin
    request_pick = candidate_valid[0] ? rebuild_slot_t'(0) : rebuild_slot_t'(1);
    if (&candidate_valid) begin
      request_pick = ~request_last;
    end
  end

  always_comb begin
    candidate_load = '0;
    candidate_load[request_pick] = request_open && |candidate_valid;
  end

  always_comb begin
    fail_taken = '0;
    fail_taken[request_slot] = request_valid && peer.req_ready && request_fail;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      request_last  <= '0;
    end else if (request_open) begin
      request_valid <= |candidate_valid;
      if (|candidate_valid) begin
        request_last <= request_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_open && |candidate_valid) begin
      request_fail <= candidate_fail[request_pick];
      request_slot <= request_pick;
      request_member <= candidate_member[request_pick];
      request_die <= candidate_die[request_pick];
      request_page_addr <= candidate_page_addr[request_pick];
      request_attempt <= candidate_attempt[request_pick];
    end
  end

  assign peer.req_valid = request_valid;
  assign peer.req_fail = request_fail;
  assign peer.req_tag = owner_tag[request_slot];
  assign peer.req_gen = owner_gen[request_slot];
  assign peer.req_slot = request_slot;
  assign peer.req_member = request_member;
  assign peer.req_die = request_die;
  assign peer.req_page_addr = request_page_addr;
  assign peer.req_attempt = request_attempt;

  // peer outcomes, registered before the owner check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome_valid <= 1'b0;
    end else begin
      outcome_valid <= peer.outcome_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (peer.outcome_valid) begin
      outcome_tag <= peer.outcome_tag;
      outcome_gen <= peer.outcome_gen;
      outcome_slot <= peer.outcome_slot;
      outcome_member <= peer.outcome_member;
      outcome_erased <= peer.outcome_erased;
    end
  end

  // member lookup for the peer seed
  always_ff @(posedge clk) begin
    peer.lookup_die <= lookup_die[peer.lookup_slot];
    peer.lookup_page_addr <= lookup_page_addr[peer.lookup_slot];
  end

  tvn_rbd_accum #(
      .Z(Z)
  ) u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(accumulate.valid),
      .beat_tag(accumulate.tag),
      .beat_gen(accumulate.gen),
      .beat_slot(accumulate.slot),
      .beat_member(accumulate.member),
      .beat_data(accumulate.data),
      .beat_last(accumulate.last),
      .grant(grant),
      .running(running),
      .kill_hit(kill_hit),
      .owner_tag(owner_tag),
      .owner_gen(owner_gen),
      .member_issued(member_issued),
      .filling(filling),
      .accepting(accepting),
      .done_valid(done_valid),
      .done_slot(done_slot),
      .done_member(done_member),
      .offer(offer),
      .even(even),
      .header_taken(header_taken),
      .stream_done(stream_done),
      .header_valid(rebuilt.header_valid),
      .header_ready(rebuilt.header_ready),
      .header(rebuilt.header),
      .data_valid(rebuilt.data_valid),
      .data_ready(rebuilt.data_ready),
      .data(rebuilt.data),
      .data_last(rebuilt.data_last)
  );

  assign rebuilt.corrected = '0;

  // status toward the register block and the context manager
  always_comb begin
    regs.stripe_busy = '0;
    kill.busy = '0;
    for (int s = 0; s < RebuildSlotCount; s++) begin
      if (owned[s]) begin
        regs.stripe_busy[stripe[s]] = 1'b1;
        kill.busy[owner_tag[s]] = 1'b1;
      end
    end
  end

  assign regs.slot_busy = owned;

  // Mismatches of both slots can fall in one cycle, so each waits in its own
  // flag and the event carries one a cycle.
  logic [RebuildSlotCount-1:0] mismatch_pending;
  logic [RebuildSlotCount-1:0] mismatch_send;
  logic rebuild_start;

  always_comb begin
    mismatch_send = '0;
    if (mismatch_pending[0]) mismatch_send[0] = 1'b1;
    else mismatch_send[1] = mismatch_pending[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mismatch_pending <= '0;
      rebuild_start <= 1'b0;
    end else begin
      mismatch_pending <= (mismatch_pending & ~mismatch_send) | mismatch;
      rebuild_start <= reserve_take;
    end
  end

  always_comb begin
    events.events = '0;
    events.events.rebuild_start = rebuild_start;
    events.events.stripe_mismatch = |mismatch_send;
  end

endmodule
