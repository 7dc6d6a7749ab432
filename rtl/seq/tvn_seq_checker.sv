module tvn_seq_checker
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter int unsigned JobDepth = 4,
    parameter bit EnableTracker = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic start_valid,
    input logic start_ready,
    input tag_t start_tag,
    input gen_t start_gen,
    input logic [RetryBudgetWidth-1:0] start_retry_budget,

    input logic outcome_valid,
    input logic outcome_ready,
    input tag_t outcome_tag,
    input gen_t outcome_gen,
    input status_e outcome_status,
    input tier_e outcome_tier,
    input logic outcome_rebuild_failed,

    input logic alloc_valid,
    input logic alloc_ready,
    input tag_t alloc_tag,
    input gen_t alloc_gen,
    input read_kind_e alloc_kind,
    input tier_e alloc_tier,
    input read_aux_t alloc_aux,
    input read_id_t alloc_read_id,
    input logic discard_valid,
    input read_id_t discard_id,
    input logic discard_request_valid,
    input tag_t discard_tag,
    input gen_t discard_gen,

    input logic read_done_valid,
    input logic read_done_ready,
    input tag_t read_done_tag,
    input gen_t read_done_gen,
    input read_id_t read_done_read_id,
    input read_kind_e read_done_kind,
    input read_result_e read_done_result,

    input logic soft_reserve_valid,
    input logic soft_reserve_ready,
    input tag_t soft_reserve_tag,
    input gen_t soft_reserve_gen,
    input soft_buf_t soft_reserve_grant,
    input logic soft_release_valid,
    input soft_buf_t soft_release_buf,
    input tag_t soft_release_tag,
    input gen_t soft_release_gen,

    input logic sweep_reserve_valid,
    input logic sweep_reserve_ready,
    input tag_t sweep_reserve_tag,
    input gen_t sweep_reserve_gen,
    input logic [PageTypeWidth-1:0] sweep_reserve_page_type,
    input page_offsets_t sweep_reserve_centre,
    input sweep_slot_t sweep_reserve_grant,
    input logic sweep_result_valid,
    input logic sweep_result_ready,
    input tag_t sweep_result_tag,
    input gen_t sweep_result_gen,
    input logic sweep_release_valid,
    input tag_t sweep_release_tag,
    input gen_t sweep_release_gen,

    input logic rebuild_reserve_valid,
    input logic rebuild_reserve_ready,
    input tag_t rebuild_reserve_tag,
    input gen_t rebuild_reserve_gen,
    input logic [DieWidth-1:0] rebuild_reserve_die,
    input logic [PageAddrWidth-1:0] rebuild_reserve_page_addr,
    input logic [PageTypeWidth-1:0] rebuild_reserve_page_type,
    input stripe_t rebuild_reserve_stripe_index,
    input rebuild_slot_t rebuild_reserve_grant,

    input logic peer_req_valid,
    input logic peer_req_ready,
    input logic peer_req_fail,
    input tag_t peer_req_tag,
    input gen_t peer_req_gen,
    input logic [RetryEntryWidth-1:0] peer_req_attempt,
    input logic peer_outcome_valid,
    input tag_t peer_outcome_tag,
    input gen_t peer_outcome_gen,
    input rebuild_slot_t peer_outcome_slot,

    input logic  history_write_valid,
    input logic  history_write_request,
    input tier_e history_write_tier,
    input logic  history_load_free,
    input logic  history_fire,
    input tag_t  history_fire_tag,
    input gen_t  history_fire_gen,

    input logic committed_valid,
    input tag_t committed_tag,
    input gen_t committed_gen,

    input logic job_valid,
    input logic job_ready,
    input job_t job,

    input logic decode_valid,
    input logic decode_ready,
    input tag_t decode_tag,
    input gen_t decode_gen,
    input logic decode_soft_job,
    input logic decode_success,

    input logic crc_valid,
    input logic crc_ready,
    input tag_t crc_tag,
    input gen_t crc_gen,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic [TagCount-1:0] busy,

    input logic fcmd_valid,
    input logic fcmd_ready,
    input flash_cmd_t fcmd,

    input logic fcmd_push_valid,
    input logic fcmd_push_ready,
    input logic outcome_push_valid,
    input logic outcome_push_ready,
    input logic job_push_valid,
    input logic [$clog2(JobDepth+1)-1:0] job_count,

    input logic record_write,
    input logic offsets_write_valid,
    input logic queue_room,

    input logic peer_load,
    input rebuild_slot_t peer_load_slot,
    input logic [RebuildSlotCount-1:0] peer_pending,
    input logic plan_valid,
    input tag_t plan_tag,
    input logic pick_select,
    input tag_t pick_tag
);

  localparam int unsigned ReadCountWidth = RetryBudgetWidth + 1;
  localparam int unsigned InFlightCountWidth = $clog2(ReadIdCount + 1);
  localparam int unsigned WaitCountWidth = $clog2(SweepResultWaitBound + 1);

  logic start_fire;
  logic alloc_fire;
  logic read_done_fire;
  logic decode_fire;
  logic crc_fire;
  logic outcome_fire;
  logic soft_reserve_fire;
  logic sweep_reserve_fire;
  logic sweep_result_fire;
  logic rebuild_reserve_fire;
  logic alloc_peer;

  gen_t current_gen[TagCount];
  logic [TagCount-1:0] active;
  logic [TagCount-1:0] step_open;
  logic [TagCount-1:0] outcome_sent;
  logic [RetryBudgetWidth-1:0] budget[TagCount];
  logic [ReadCountWidth-1:0] reads[TagCount];
  logic [TagCount-1:0] soft_held;
  soft_buf_t soft_unit[TagCount];
  logic [TagCount-1:0] sweep_held;
  sweep_slot_t sweep_unit[TagCount];
  logic [TagCount-1:0] rebuild_held;
  rebuild_slot_t rebuild_unit[TagCount];
  logic [TagCount-1:0] dead;
  gen_t dead_gen[TagCount];
  logic [TagCount-1:0] committed_seen;

  logic [ReadIdCount-1:0] id_open;
  tag_t id_tag[ReadIdCount];
  gen_t id_gen[ReadIdCount];
  logic [InFlightCountWidth-1:0] alloc_in_flight;

  logic alloc_current;
  logic outcome_current;
  logic alloc_killed;
  logic alloc_discarded;
  logic offsets_outside_levels;

  logic [WaitCountWidth-1:0] start_waited;
  logic [WaitCountWidth-1:0] sweep_result_waited;
  logic start_room_lost;
  logic sweep_result_room_lost;

  function automatic logic killed(input tag_t tag, input gen_t gen);
    return kill_valid && kill_tag == tag && kill_gen == gen;
  endfunction

  assign start_fire = start_valid && start_ready;
  assign alloc_fire = alloc_valid && alloc_ready;
  assign read_done_fire = read_done_valid && read_done_ready;
  assign decode_fire = decode_valid && decode_ready;
  assign crc_fire = crc_valid && crc_ready;
  assign outcome_fire = outcome_valid && outcome_ready;
  assign soft_reserve_fire = soft_reserve_valid && soft_reserve_ready;
  assign sweep_reserve_fire = sweep_reserve_valid && sweep_reserve_ready;
  assign sweep_result_fire = sweep_result_valid && sweep_result_ready;
  assign rebuild_reserve_fire = rebuild_reserve_valid && rebuild_reserve_ready;
  assign alloc_peer = alloc_kind == ReadKindHard && alloc_tier == TierRebuild;

  assign alloc_current = active[alloc_tag] && current_gen[alloc_tag] == alloc_gen;
  assign outcome_current = current_gen[outcome_tag] == outcome_gen;
  assign alloc_killed = killed(alloc_tag, alloc_gen);
  assign alloc_discarded = discard_request_valid && discard_tag == alloc_tag &&
      discard_gen == alloc_gen;

  // request tracking per tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      step_open <= '0;
      outcome_sent <= '0;
      soft_held <= '0;
      sweep_held <= '0;
      rebuild_held <= '0;
    end else begin
      // peer reads are not paid from the retry budget and run side by side
      if (alloc_fire && alloc_current && !alloc_peer) begin
        if (alloc_kind == ReadKindHard) begin
          step_open[alloc_tag] <= 1'b1;
        end
        reads[alloc_tag] <= reads[alloc_tag] + 1'b1;
      end

      if (read_done_fire && current_gen[read_done_tag] == read_done_gen &&
          read_done_kind == ReadKindHard && read_done_result != ReadClean &&
          read_done_result != ReadErrors) begin
        step_open[read_done_tag] <= 1'b0;
      end
      if (decode_fire && current_gen[decode_tag] == decode_gen && !decode_success) begin
        step_open[decode_tag] <= 1'b0;
      end
      if (crc_fire && current_gen[crc_tag] == crc_gen) begin
        step_open[crc_tag] <= 1'b0;
      end

      if (outcome_fire && outcome_current) begin
        outcome_sent[outcome_tag] <= 1'b1;
      end

      // soft buffer and sweep slot held by the ladder, a grant after a release of the cycle
      if (job_valid && job_ready && job.op == JobSoft) begin
        soft_held[job.tag] <= 1'b0;
      end
      if (soft_release_valid && soft_unit[soft_release_tag] == soft_release_buf) begin
        soft_held[soft_release_tag] <= 1'b0;
      end
      if (sweep_result_fire && current_gen[sweep_result_tag] == sweep_result_gen) begin
        sweep_held[sweep_result_tag] <= 1'b0;
      end
      if (sweep_release_valid) begin
        sweep_held[sweep_release_tag] <= 1'b0;
      end
      if (discard_request_valid && current_gen[discard_tag] == discard_gen) begin
        soft_held[discard_tag]  <= 1'b0;
        sweep_held[discard_tag] <= 1'b0;
      end
      if (soft_reserve_fire) begin
        soft_held[soft_reserve_tag] <= 1'b1;
        soft_unit[soft_reserve_tag] <= soft_reserve_grant;
      end
      if (sweep_reserve_fire) begin
        sweep_held[sweep_reserve_tag] <= 1'b1;
        sweep_unit[sweep_reserve_tag] <= sweep_reserve_grant;
      end
      if (rebuild_reserve_fire) begin
        rebuild_held[rebuild_reserve_tag] <= 1'b1;
        rebuild_unit[rebuild_reserve_tag] <= rebuild_reserve_grant;
      end

      if (kill_valid && current_gen[kill_tag] == kill_gen) begin
        active[kill_tag] <= 1'b0;
        step_open[kill_tag] <= 1'b0;
        soft_held[kill_tag] <= 1'b0;
        sweep_held[kill_tag] <= 1'b0;
        rebuild_held[kill_tag] <= 1'b0;
      end

      if (start_fire) begin
        rebuild_held[start_tag] <= 1'b0;
        active[start_tag] <= 1'b1;
        step_open[start_tag] <= 1'b0;
        outcome_sent[start_tag] <= 1'b0;
        current_gen[start_tag] <= start_gen;
        budget[start_tag] <= start_retry_budget;
        reads[start_tag] <= '0;
      end
    end
  end

  // generation of each tag killed since its last start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead <= '0;
    end else begin
      if (kill_valid) begin
        dead[kill_tag] <= 1'b1;
        dead_gen[kill_tag] <= kill_gen;
      end
      if (start_fire) begin
        dead[start_tag] <= 1'b0;
      end
    end
  end

  // output grant of the current generation of each tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_seen <= '0;
    end else begin
      if (committed_valid && current_gen[committed_tag] == committed_gen) begin
        committed_seen[committed_tag] <= 1'b1;
      end
      if (start_fire) begin
        committed_seen[start_tag] <= 1'b0;
      end
    end
  end

  // reads outstanding per read ID, from allocation to the burst's end or its discard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_open <= '0;
    end else begin
      for (int unsigned id = 0; id < ReadIdCount; id++) begin
        if (discard_request_valid && id_tag[id] == discard_tag && id_gen[id] == discard_gen) begin
          id_open[id] <= 1'b0;
        end
        if (kill_valid && id_tag[id] == kill_tag && id_gen[id] == kill_gen) begin
          id_open[id] <= 1'b0;
        end
      end
      if (read_done_fire) begin
        id_open[read_done_read_id] <= 1'b0;
      end
      if (discard_valid) begin
        id_open[discard_id] <= 1'b0;
      end
      if (alloc_fire) begin
        id_open[alloc_read_id] <= 1'b1;
        id_tag[alloc_read_id]  <= alloc_tag;
        id_gen[alloc_read_id]  <= alloc_gen;
      end
    end
  end

  always_comb begin
    alloc_in_flight = '0;
    for (int unsigned id = 0; id < ReadIdCount; id++) begin
      if (id_open[id] && id_tag[id] == alloc_tag && id_gen[id] == alloc_gen) begin
        alloc_in_flight = alloc_in_flight + 1'b1;
      end
    end
  end

  // cycles a start or sweep result has waited on offer, and whether the queues lost room meanwhile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_waited <= '0;
      sweep_result_waited <= '0;
      start_room_lost <= 1'b0;
      sweep_result_room_lost <= 1'b0;
    end else begin
      if (!start_valid || start_ready) begin
        start_waited <= '0;
        start_room_lost <= 1'b0;
      end else begin
        if (start_waited != '1) begin
          start_waited <= start_waited + 1'b1;
        end
        if (!queue_room) begin
          start_room_lost <= 1'b1;
        end
      end
      if (!sweep_result_valid || sweep_result_ready) begin
        sweep_result_waited <= '0;
        sweep_result_room_lost <= 1'b0;
      end else begin
        if (sweep_result_waited != '1) begin
          sweep_result_waited <= sweep_result_waited + 1'b1;
        end
        if (!queue_room) begin
          sweep_result_room_lost <= 1'b1;
        end
      end
    end
  end

  // no level outside the page type is moved
  always_comb begin
    offsets_outside_levels = 1'b0;
    for (int unsigned level = 1; level <= ReadLevels; level++) begin
      logic used;
      used = 1'b0;
      for (int unsigned page_level = 0; page_level < PageLevelsMax; page_level++) begin
        if (32'(fcmd.page_type) < PageTypeCount &&
            PageLevel[fcmd.page_type][page_level] == 4'(level)) begin
          used = 1'b1;
        end
      end
      if (!used && fcmd.offsets[level-1] != '0) begin
        offsets_outside_levels = 1'b1;
      end
    end
  end

  // closed in reset
  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !start_ready && !read_done_ready && !decode_ready &&
      !crc_ready && !outcome_valid && !alloc_valid && !discard_valid && !job_valid && !fcmd_valid &&
      !discard_request_valid && !soft_reserve_valid && !soft_release_valid &&
      !sweep_reserve_valid && !sweep_result_ready && !sweep_release_valid && !history_write_valid &&
      !rebuild_reserve_valid && !peer_req_ready && !peer_outcome_valid);

  // handshakes hold
  outcome_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && !outcome_ready |=> outcome_valid &&
      $stable(
      {outcome_tag, outcome_gen, outcome_status, outcome_tier, outcome_rebuild_failed}
  ));

  // a job of a killed request is rewritten or dropped after its kill cycle
  job_held_unless_killed :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready && !killed(
      job.tag, job.gen
  ) |=> job_valid && $stable(
      job
  ));

  fcmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fcmd_valid && !fcmd_ready |=> fcmd_valid && $stable(
      fcmd
  ));

  // a held read request is withdrawn only by its kill or by the discard of its tier
  alloc_held_unless_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready && !alloc_killed |=> (alloc_valid && $stable(
      {alloc_tag, alloc_gen, alloc_kind, alloc_tier, alloc_aux}
  )) || (discard_request_valid && discard_tag == $past(
      alloc_tag
  ) && discard_gen == $past(
      alloc_gen
  )));

  soft_reserve_held_unless_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_reserve_valid && !soft_reserve_ready && !killed(
      soft_reserve_tag, soft_reserve_gen
  ) |=> soft_reserve_valid && $stable(
      {soft_reserve_tag, soft_reserve_gen}
  ));

  sweep_reserve_held_unless_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_reserve_valid && !sweep_reserve_ready && !killed(
      sweep_reserve_tag, sweep_reserve_gen
  ) |=> sweep_reserve_valid && $stable(
      {sweep_reserve_tag, sweep_reserve_gen, sweep_reserve_page_type, sweep_reserve_centre}
  ));

  rebuild_reserve_held_unless_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_reserve_valid && !rebuild_reserve_ready && !killed(
      rebuild_reserve_tag, rebuild_reserve_gen
  ) |=> rebuild_reserve_valid && $stable(
      {
        rebuild_reserve_tag,
        rebuild_reserve_gen,
        rebuild_reserve_die,
        rebuild_reserve_page_addr,
        rebuild_reserve_page_type,
        rebuild_reserve_stripe_index
      }
  ));

  // The grant of a slot reaches the context before any peer request of the slot, because the
  // rebuild unit asks for the first one no earlier than the cycle after the grant.
  peer_request_after_slot_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_reserve_fire && peer_req_valid |-> !(peer_req_tag == rebuild_reserve_tag &&
      peer_req_gen == rebuild_reserve_gen));

  peer_attempt_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_req_valid && !peer_req_fail |-> peer_req_attempt <= RetryEntryWidth'(RetryEntriesMax));

  // a pending peer read is never overwritten
  peer_load_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) peer_load |-> !peer_pending[peer_load_slot]);

  peer_outcome_of_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_outcome_valid |-> rebuild_held[peer_outcome_tag] &&
      current_gen[peer_outcome_tag] == peer_outcome_gen &&
      rebuild_unit[peer_outcome_tag] == peer_outcome_slot);

  // a failed rebuild ends its request uncorrectable at tier 6
  rebuild_failed_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && outcome_rebuild_failed |-> outcome_status == StatusUncorrectable &&
      outcome_tier == TierFail);

  // A live request that held a rebuild slot can only end uncorrectable through its rebuild.
  rebuild_failed_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_fire && outcome_current && active[outcome_tag] &&
      outcome_status == StatusUncorrectable |-> outcome_rebuild_failed == rebuild_held[outcome_tag]);

  // only a request whose own read decoded at tiers 1 to 4 writes the history
  history_from_own_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_write_request |-> history_write_tier >= TierRetry &&
      history_write_tier <= TierSoft3);

  // no history write for a request whose output has not been granted, or that was killed
  history_only_when_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_fire |-> committed_seen[history_fire_tag] &&
      current_gen[history_fire_tag] == history_fire_gen &&
      !(dead[history_fire_tag] && dead_gen[history_fire_tag] == history_fire_gen));

  history_owed_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) history_write_request |-> history_load_free);

  // the context manager grants only a started request that was not ended, and never kills it after
  committed_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed_valid |-> active[committed_tag] && current_gen[committed_tag] == committed_gen &&
      !(dead[committed_tag] && dead_gen[committed_tag] == committed_gen));

  no_kill_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid && current_gen[kill_tag] == kill_gen |-> !committed_seen[kill_tag]);

  // queues never refuse a push
  fcmd_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) fcmd_push_valid |-> fcmd_push_ready);

  outcome_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_push_valid |-> outcome_push_ready);

  job_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push_valid |-> job_count < ($clog2(
      JobDepth + 1
  ))'(JobDepth));

  // the arbiter keeps stage 2 off the record write port in the cycle of an offsets write
  one_record_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(record_write && offsets_write_valid));

  // record writers are granted within their wait bounds while the queues have room
  start_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && queue_room && !start_room_lost &&
      start_waited >= WaitCountWidth'(StartWaitBound) |-> start_ready);

  if (EnableTracker) begin : g_sweep_result_wait
    sweep_result_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_result_valid && queue_room && !sweep_result_room_lost &&
        sweep_result_waited >= WaitCountWidth'(SweepResultWaitBound) |-> sweep_result_ready);
  end

  // ladder bounds
  reads_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && !alloc_peer |-> alloc_current && ReadCountWidth'(reads[alloc_tag]) <=
      ReadCountWidth'(budget[alloc_tag]));

  reads_in_flight_capped :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> alloc_in_flight < InFlightCountWidth'(ReadsInFlightMax));

  one_hard_step_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_current && alloc_kind == ReadKindHard && !alloc_peer |-> !step_open[
      alloc_tag
  ]);

  one_outcome_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_fire && outcome_current |-> !outcome_sent[outcome_tag] && !step_open[outcome_tag]);

  // reads of each tier
  read_kind_fits_tier :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> (alloc_kind == ReadKindHard && alloc_tier <= TierValley) || alloc_peer ||
      (alloc_kind == ReadKindSweep && alloc_tier == TierValley) ||
      (alloc_kind == ReadKindSoft && (alloc_tier == TierSoft2 || alloc_tier == TierSoft3) &&
      alloc_aux.level == PageLevelWidth'(alloc_tier == TierSoft3)));

  soft_read_into_held_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_current && alloc_kind == ReadKindSoft |-> soft_held[alloc_tag] &&
      soft_unit[alloc_tag] == alloc_aux.unit)
  else
    $error(
        "tag %0d soft read into buffer %0d, held %0d buffer %0d",
        alloc_tag,
        alloc_aux.unit,
        soft_held[alloc_tag],
        soft_unit[alloc_tag]
    );

  peer_read_into_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_current && alloc_peer |-> rebuild_held[alloc_tag] &&
      SoftBufWidth'(rebuild_unit[alloc_tag]) == alloc_aux.unit);

  sweep_read_into_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_current && alloc_kind == ReadKindSweep |-> sweep_held[alloc_tag] &&
      sweep_unit[alloc_tag] == sweep_slot_t'(alloc_aux.unit));

  // the tier is stopped a cycle before its discard request, so no read of it is granted after
  no_read_in_discard_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_request_valid |-> !(alloc_valid && alloc_discarded));

  no_read_after_discard_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_request_valid |=> !(alloc_valid && alloc_tag == $past(
      discard_tag
  ) && alloc_gen == $past(
      discard_gen
  )));

  one_reservation_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_reserve_fire |-> !soft_held[soft_reserve_tag] && !sweep_held[soft_reserve_tag]);

  one_rebuild_slot_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_reserve_fire |-> !rebuild_held[rebuild_reserve_tag] &&
      !soft_held[rebuild_reserve_tag] && !sweep_held[rebuild_reserve_tag]);

  // after its kill cycle a request only gets its hard buffers back
  no_job_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && dead[job.tag] && dead_gen[job.tag] == job.gen |-> job.op == JobRelease);

  soft_job_from_held_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_ready && job.op == JobSoft && active[job.tag] &&
      current_gen[job.tag] == job.gen |-> soft_held[job.tag] && soft_unit[job.tag] == job.soft_buf &&
      (job.depth == DepthSoft2 || job.depth == DepthSoft3));

  if (!EnableTracker) begin : g_no_tracker
    no_tracker_traffic :
    assert property (@(posedge clk) disable iff (!rst_n)
        !sweep_reserve_valid && !sweep_release_valid && !history_write_valid &&
        !(alloc_valid && alloc_tier == TierValley));
  end

  offsets_on_page_levels :
  assert property (@(posedge clk) disable iff (!rst_n) fcmd_valid |-> !offsets_outside_levels);

  outcome_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid |-> (outcome_status == StatusUncorrectable && outcome_tier == TierFail) ||
      (outcome_status == StatusErased && outcome_tier <= TierValley));

  // busy covers held work
  start_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !busy[start_tag]);

  busy_while_allocating :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> busy[alloc_tag]);

  busy_while_reserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_reserve_valid |-> busy[soft_reserve_tag]);

  busy_while_sweep_reserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_reserve_valid |-> busy[sweep_reserve_tag]);

  busy_while_rebuild_reserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_reserve_valid |-> busy[rebuild_reserve_tag]);

  busy_while_job_offered :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> busy[job.tag]);

  for (genvar tag = 0; tag < TagCount; tag++) begin : g_busy
    busy_while_step_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[tag] && step_open[tag] |-> busy[tag]);
  end

  // the plan file is never written and read at one address in one cycle
  plan_write_apart_from_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(plan_valid && pick_select && plan_tag == pick_tag));

endmodule
