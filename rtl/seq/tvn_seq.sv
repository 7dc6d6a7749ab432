module tvn_seq
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // the ladder does not depend on the circulant size, the parameter keeps unit lists alike
    parameter int unsigned Z = 512,
    // verilator lint_on UNUSEDPARAM
    parameter bit EnableTracker = 1'b1
) (
    input logic clk,
    input logic rst_n,

    tvn_start_if.seq start,
    tvn_outcome_if.seq outcome,
    tvn_read_alloc_if.seq read_alloc,
    tvn_read_done_if.seq read_done,
    tvn_job_if.seq job,
    tvn_decode_result_if.seq decode_result,
    tvn_crc_result_if.seq crc_result,
    tvn_soft_reserve_if.seq soft_reserve,
    tvn_sweep_if.seq sweep,
    tvn_rbd_reserve_if.seq rbd_reserve,
    tvn_peer_if.seq peer,
    tvn_history_if.seq history,
    tvn_committed_if.seq committed,
    tvn_kill_if.unit kill,
    tvn_config_if.unit config_bus,
    tvn_table_if.unit retry_table,

    output logic fcmd_valid,
    input logic fcmd_ready,
    output flash_cmd_t fcmd
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned OutcomeDepth = 4;
  localparam int unsigned FcmdDepth = 4;
  localparam int unsigned QueueCountWidth = 3;
  localparam int unsigned SoftReleaseDelay = 8;
  localparam int unsigned OwedDepth = 2;

  context_t contexts[TagCount];
  page_offsets_t lookup_page;
  logic offsets_valid;
  logic offsets_retry;
  page_offsets_t offsets_page;

  logic record_write;
  record_t next_record;
  logic offsets_write_valid;
  tag_t offsets_write_tag;
  logic [PageTypeWidth-1:0] sweep_page_type;
  page_offsets_t sweep_centre;
  logic record_claimed;
  logic record_hold;
  logic issue_record_read;
  tag_t issue_record_tag;
  record_t stage2_record;
  record_t issue_record;

  logic kill_valid;
  logic [TagCount-1:0] kill_mask;

  logic queue_room;
  logic grant_valid;
  event_t granted_event;

  logic stage1_valid;
  event_t stage1_event;
  logic stage1_killed;

  logic stage2_valid;
  event_t stage2_event;
  context_t stage2_context;
  logic stage2_killed;

  logic stage2_dead;
  logic stage2_current;
  logic [SweepStepWidth-1:0] sweep_steps;
  logic [BudgetWidth-1:0] budget_left;
  logic tier_failed;
  logic context_write;
  context_t next_context;
  logic job_push;
  job_t job_entry;
  logic outcome_push;
  outcome_t outcome_entry;

  logic plan_load;
  issue_plan_t plan_entry;
  logic answer;
  logic soft_want;
  logic sweep_want;
  logic rebuild_want;
  logic peer_load;
  logic peer_outcome;
  logic peer_erased;
  logic soft_release;
  logic sweep_release;
  logic history_write;
  page_offsets_t history_offsets;
  soft_buf_t release_unit;

  logic plan_valid;
  tag_t plan_tag;
  issue_plan_t plan;
  logic plan_start;
  logic [BudgetWidth-1:0] plan_budget;
  logic [DieWidth-1:0] plan_die;
  logic [PageTypeWidth-1:0] plan_page_type;
  logic answer_valid;
  tag_t answer_tag;
  logic soft_want_valid;
  logic sweep_want_valid;
  logic rebuild_want_valid;
  tag_t want_tag;
  logic discard_request_valid;
  tag_t discard_request_tag;
  gen_t discard_request_gen;

  tag_t form_tag;
  logic [ApbDataWidth-1:0] form_word;
  logic [PageTypeWidth-1:0] lookup_page_type;
  logic [EntryIndexWidth-1:0] lookup_entry;
  logic [TagCount-1:0] issue_busy;
  logic [TagCount-1:0] soft_busy;
  logic [TagCount-1:0] sweep_busy;
  logic [TagCount-1:0] rebuild_busy;
  logic [TagCount-1:0] history_busy;
  logic [$clog2(OwedDepth+1)-1:0] crc_in_flight;
  logic crc_room;

  tag_t soft_pick_tag;
  logic soft_grant_valid;
  logic soft_grant_ready;
  tag_t soft_grant_tag;
  gen_t soft_grant_gen;
  soft_buf_t soft_grant_unit;

  tag_t sweep_pick_tag;
  logic sweep_grant_valid;
  logic sweep_grant_ready;
  tag_t sweep_grant_tag;
  gen_t sweep_grant_gen;
  sweep_slot_t sweep_grant_unit;

  tag_t rebuild_pick_tag;
  logic rebuild_grant_valid;
  logic rebuild_grant_ready;
  tag_t rebuild_grant_tag;
  gen_t rebuild_grant_gen;
  rebuild_slot_t rebuild_grant_unit;

  logic [RebuildSlotCount-1:0] peer_pending;
  logic [RebuildSlotCount-1:0] peer_room;
  peer_read_t peer_load_read;
  logic peer_outcome_valid;

  // verilator lint_off UNUSEDSIGNAL
  // every queue has room reserved before a push, and the bound checker confirms it
  logic fcmd_push_valid;
  logic fcmd_push_ready;
  logic outcome_push_ready;
  // the rebuild unit frees its slots itself
  logic rebuild_release_valid;
  rebuild_slot_t rebuild_release_unit;
  tag_t rebuild_release_tag;
  gen_t rebuild_release_gen;
  // verilator lint_on UNUSEDSIGNAL
  logic [QueueCountWidth-1:0] job_count;
  logic [QueueCountWidth-1:0] outcome_count;
  logic [QueueCountWidth-1:0] events_in_flight;
  outcome_t outcome_head;
  logic [TagCount-1:0] job_busy;

  function automatic logic kill_hits(input tag_t tag, input gen_t gen);
    return kill_valid && kill.tag == tag && kill.gen == gen;
  endfunction

  // kill of the current generation
  assign kill_valid = rst_n && kill.valid;

  always_comb begin
    kill_mask = '0;
    if (kill_valid && contexts[kill.tag].state != CtxIdle && contexts[kill.tag].gen == kill.gen) begin
      kill_mask[kill.tag] = 1'b1;
    end
  end

  // arbitration
  // Room is reserved in the job and outcome queues for every event in flight, so the
  // pipeline itself never stalls.
  assign events_in_flight = QueueCountWidth'(stage1_valid) + QueueCountWidth'(stage2_valid);
  assign queue_room = job_count + events_in_flight < QueueCountWidth'(JobDepth) &&
      outcome_count + events_in_flight < QueueCountWidth'(OutcomeDepth);

  // one pending peer read a slot, counting those in stage 1 and 2
  always_comb begin
    for (int unsigned slot = 0; slot < RebuildSlotCount; slot++) begin
      peer_room[slot] = !peer_pending[slot] &&
          !(stage1_valid && stage1_event.kind == EventPeerRead &&
            stage1_event.peer.slot == RebuildSlotWidth'(slot)) &&
          !(stage2_valid && stage2_event.kind == EventPeerRead &&
            stage2_event.peer.slot == RebuildSlotWidth'(slot));
    end
  end

  tvn_seq_arbiter #(
      .EnableTracker(EnableTracker)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .read_done(read_done),
      .decode_result(decode_result),
      .crc_result(crc_result),
      .soft_grant_valid(soft_grant_valid),
      .soft_grant_ready(soft_grant_ready),
      .soft_grant_tag(soft_grant_tag),
      .soft_grant_gen(soft_grant_gen),
      .soft_grant_unit(soft_grant_unit),
      .sweep_grant_valid(sweep_grant_valid),
      .sweep_grant_ready(sweep_grant_ready),
      .sweep_grant_tag(sweep_grant_tag),
      .sweep_grant_gen(sweep_grant_gen),
      .sweep_grant_unit(sweep_grant_unit),
      .sweep_result_valid(sweep.result_valid),
      .sweep_result_ready(sweep.result_ready),
      .sweep_result_tag(sweep.result_tag),
      .sweep_result_gen(sweep.result_gen),
      .sweep_result_slot(sweep.result_slot),
      .sweep_result_offsets(sweep.result_offsets),
      .rebuild_grant_valid(rebuild_grant_valid),
      .rebuild_grant_ready(rebuild_grant_ready),
      .rebuild_grant_tag(rebuild_grant_tag),
      .rebuild_grant_gen(rebuild_grant_gen),
      .rebuild_grant_unit(rebuild_grant_unit),
      .peer_valid(peer.req_valid),
      .peer_ready(peer.req_ready),
      .peer_fail(peer.req_fail),
      .peer_tag(peer.req_tag),
      .peer_gen(peer.req_gen),
      .peer_slot(peer.req_slot),
      .peer_member(peer.req_member),
      .peer_die(peer.req_die),
      .peer_page_addr(peer.req_page_addr),
      .peer_attempt(peer.req_attempt),
      .peer_room(peer_room),
      .crc_room(!EnableTracker || crc_room),
      .queue_room(queue_room),
      .stage1_valid(stage1_valid),
      .stage1_tag(stage1_event.tag),
      .record_claimed(record_claimed),
      .record_hold(record_hold),
      .grant_valid(grant_valid),
      .grant_event(granted_event)
  );

  // stage 1, context read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      stage1_event  <= granted_event;
      stage1_killed <= kill_hits(granted_event.tag, granted_event.gen);
    end
  end

  // The rebuild unit answers the member of a peer read done in stage 2.
  assign peer.lookup_slot   = stage1_event.peer.slot;
  assign peer.lookup_member = stage1_event.peer.member;

  // stage 2, decision and write-back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_event   <= stage1_event;
      stage2_context <= contexts[stage1_event.tag];
      stage2_killed  <= stage1_killed || kill_hits(stage1_event.tag, stage1_event.gen);
    end
  end

  assign stage2_dead = stage2_killed || kill_hits(stage2_event.tag, stage2_event.gen);
  assign stage2_current = !stage2_dead && stage2_context.state != CtxIdle &&
      stage2_context.gen == stage2_event.gen;

  tvn_seq_ladder #(
      .EnableTracker(EnableTracker)
  ) u_ladder (
      .stage2_valid(stage2_valid),
      .stage2_event(stage2_event),
      .stage2_context(stage2_context),
      .stage2_record(stage2_record),
      .stage2_dead(stage2_dead),
      .stage2_current(stage2_current),
      .cfg(config_bus.cfg),
      .budget_left(budget_left),
      .sweep_steps(sweep_steps),
      .lookup_die(peer.lookup_die),
      .lookup_page_addr(peer.lookup_page_addr),
      .context_write(context_write),
      .next_context(next_context),
      .record_write(record_write),
      .next_record(next_record),
      .job_push(job_push),
      .job_entry(job_entry),
      .outcome_push(outcome_push),
      .outcome_entry(outcome_entry),
      .plan_load(plan_load),
      .plan_entry(plan_entry),
      .answer(answer),
      .soft_want(soft_want),
      .sweep_want(sweep_want),
      .rebuild_want(rebuild_want),
      .peer_load(peer_load),
      .peer_read(peer_load_read),
      .peer_outcome(peer_outcome),
      .peer_erased(peer_erased),
      .soft_release(soft_release),
      .sweep_release(sweep_release),
      .tier_failed(tier_failed),
      .history_write(history_write),
      .history_offsets(history_offsets)
  );

  // context table
  // A kill takes priority over a write-back to the same tag. The write-back of an event of
  // the killed generation is already suppressed, so the priority never drops live work.
  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      if (!rst_n) begin
        contexts[tag].state <= CtxIdle;
      end else if (kill_mask[tag]) begin
        contexts[tag].state <= CtxIdle;
      end else if (context_write && stage2_event.tag == TagWidth'(tag)) begin
        contexts[tag] <= next_context;
      end
    end
  end

  // ladder requests toward the issue path, the reservations and the other units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
      answer_valid <= 1'b0;
      soft_want_valid <= 1'b0;
      sweep_want_valid <= 1'b0;
      rebuild_want_valid <= 1'b0;
      discard_request_valid <= 1'b0;
      peer_outcome_valid <= 1'b0;
    end else begin
      plan_valid <= plan_load;
      answer_valid <= answer;
      soft_want_valid <= soft_want && !stage2_dead;
      sweep_want_valid <= sweep_want && !stage2_dead;
      rebuild_want_valid <= rebuild_want && !stage2_dead;
      discard_request_valid <= tier_failed;
      peer_outcome_valid <= peer_outcome;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      plan_tag <= stage2_event.tag;
      plan <= plan_entry;
      plan_start <= stage2_event.kind == EventStart;
      plan_budget <= BudgetWidth'(stage2_event.req.retry_budget) + 1'b1;
      plan_die <= stage2_event.req.die;
      plan_page_type <= stage2_event.req.page_type;
      answer_tag <= stage2_event.tag;
      want_tag <= stage2_event.tag;
      discard_request_tag <= stage2_event.tag;
      discard_request_gen <= stage2_event.gen;
      peer.outcome_tag <= stage2_event.tag;
      peer.outcome_gen <= stage2_event.gen;
      peer.outcome_slot <= stage2_event.peer.slot;
      peer.outcome_member <= stage2_event.peer.member;
      peer.outcome_erased <= peer_erased;
    end
  end

  assign peer.outcome_valid = rst_n && peer_outcome_valid;

  // buffer or slot of a failed tier or of a grant that met its kill
  assign release_unit = stage2_event.kind == EventSoftGrant ||
      stage2_event.kind == EventSweepGrant ? stage2_event.unit : stage2_context.unit;

  // the tier names the reservation, so that a late burst of a failed tier is
  // never merged into the buffer of the next one
  assign soft_reserve.tier = contexts[soft_reserve.tag].tier;

  // history writes held until the output grant
  assign crc_in_flight = ($clog2(OwedDepth+1))'(stage1_valid && stage1_event.kind == EventCrc &&
      stage1_event.pass && !stage1_event.peer.valid) + ($clog2(OwedDepth+1))'(stage2_valid &&
      stage2_event.kind == EventCrc && stage2_event.pass && !stage2_event.peer.valid);

  tvn_seq_history #(
      .Depth(OwedDepth)
  ) u_history (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(stage2_valid && history_write),
      .load_tag(stage2_event.tag),
      .load_gen(stage2_event.gen),
      .load_die(stage2_record.die),
      .load_page_type(stage2_record.page_type),
      .load_offsets(history_offsets),
      .start_valid(stage2_valid && stage2_event.kind == EventStart),
      .start_tag(stage2_event.tag),
      .committed(committed),
      .kill_valid(kill_valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .reserved(crc_in_flight),
      .room(crc_room),
      .write_valid(history.write_valid),
      .write_die(history.write_die),
      .write_page_type(history.write_page_type),
      .write_offsets(history.write_offsets),
      .busy(history_busy)
  );

  // retry table
  // read at the grant, so that the word reaches the forming stage
  tvn_seq_retry_table u_retry_table (
      .clk(clk),
      .rst_n(rst_n),
      .retry_table(retry_table),
      .lookup_read(issue_record_read),
      .lookup_index(RetryIndexWidth'({lookup_page_type, lookup_entry})),
      .lookup_word(form_word)
  );

  // history lookup for tier 0 reads and the first read of a peer
  assign lookup_page = EnableTracker ? gather_offsets(
      issue_record.page_type, history.lookup_offsets
  ) : '0;

  // record file
  tvn_seq_records #(
      .EnableTracker(EnableTracker)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .stage2_write(record_write),
      .stage2_tag(stage2_event.tag),
      .stage2_next(next_record),
      .offsets_valid(offsets_valid),
      .offsets_retry(offsets_retry),
      .offsets_tag(form_tag),
      .offsets_page(offsets_page),
      .offsets_write_valid(offsets_write_valid),
      .offsets_write_tag(offsets_write_tag),
      .stage1_valid(stage1_valid),
      .stage1_tag(stage1_event.tag),
      .stage2_record(stage2_record),
      .issue_read(issue_record_read),
      .issue_tag(issue_record_tag),
      .issue_record(issue_record),
      .sweep_tag(sweep.reserve_valid ? sweep.reserve_tag : sweep_pick_tag),
      .sweep_page_type(sweep_page_type),
      .sweep_centre(sweep_centre),
      .rebuild_tag(rbd_reserve.valid ? rbd_reserve.tag : rebuild_pick_tag),
      .rebuild_die(rbd_reserve.die),
      .rebuild_page_type(rbd_reserve.page_type),
      .rebuild_page_addr(rbd_reserve.page_addr),
      .rebuild_stripe_index(rbd_reserve.stripe_index)
  );

  // read issue
  tvn_seq_issue #(
      .FcmdDepth(FcmdDepth)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .plan_valid(plan_valid),
      .plan_tag(plan_tag),
      .plan(plan),
      .plan_start(plan_start),
      .plan_budget(plan_budget),
      .plan_die(plan_die),
      .plan_page_type(plan_page_type),
      .answer_valid(answer_valid),
      .answer_tag(answer_tag),
      .peer_load(peer_load),
      .peer_load_slot(stage2_event.peer.slot),
      .peer_load_read(peer_load_read),
      .peer_pending(peer_pending),
      .stop_valid(tier_failed),
      .stop_tag(stage2_event.tag),
      .kill_valid(kill_valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .kill_mask(kill_mask),
      .budget_tag(stage2_event.tag),
      .budget_left(budget_left),
      .discard_request_valid(discard_request_valid),
      .discard_request_tag(discard_request_tag),
      .discard_request_gen(discard_request_gen),
      .sweep_steps(sweep_steps),
      .sweep_step(config_bus.cfg.sweep_step),
      .soft2_step(config_bus.cfg.soft2_step),
      .soft3_step(config_bus.cfg.soft3_step),
      .record_hold(record_hold),
      .read_alloc(read_alloc),
      .record_claimed(record_claimed),
      .lookup_die(history.lookup_die),
      .lookup_page_type(lookup_page_type),
      .lookup_entry(lookup_entry),
      .lookup_page(lookup_page),
      .record_read(issue_record_read),
      .record_tag(issue_record_tag),
      .form_tag(form_tag),
      .form_valley_valid(contexts[form_tag].valley_valid),
      .form_record(issue_record),
      .form_word(form_word),
      .offsets_valid(offsets_valid),
      .offsets_retry(offsets_retry),
      .offsets_page(offsets_page),
      .fcmd_push_valid(fcmd_push_valid),
      .fcmd_push_ready(fcmd_push_ready),
      .fcmd_valid(fcmd_valid),
      .fcmd_ready(fcmd_ready),
      .fcmd(fcmd),
      .busy(issue_busy)
  );

  // soft buffer reservation
  // The release trails the discard request of its tier by SoftReleaseDelay cycles. A burst
  // whose first beat was routed before the discard mark landed has by then written a beat
  // into the buffer, so the assembler holds the release until that burst's last beat.
  tvn_seq_reserve #(
      .UnitWidth(SoftBufWidth),
      .ReleaseStages(SoftReleaseDelay + 1)
  ) u_soft_reserve (
      .clk(clk),
      .rst_n(rst_n),
      .want_valid(soft_want_valid),
      .want_tag(want_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .kill_mask(kill_mask),
      .pick_tag(soft_pick_tag),
      .pick_gen(contexts[soft_pick_tag].gen),
      .request_offered(soft_reserve.valid),
      .request_ready(soft_reserve.ready),
      .request_tag(soft_reserve.tag),
      .request_gen(soft_reserve.gen),
      .request_grant(soft_reserve.grant),
      .grant_valid(soft_grant_valid),
      .grant_ready(soft_grant_ready),
      .grant_tag(soft_grant_tag),
      .grant_gen(soft_grant_gen),
      .grant_unit(soft_grant_unit),
      .release_request(soft_release),
      .release_request_unit(release_unit),
      .release_request_tag(stage2_event.tag),
      .release_request_gen(stage2_event.gen),
      .release_valid(soft_reserve.release_valid),
      .release_unit(soft_reserve.release_buf),
      .release_tag(soft_reserve.release_tag),
      .release_gen(soft_reserve.release_gen),
      .busy(soft_busy)
  );

  // sweep slot reservation
  if (EnableTracker) begin : g_sweep
    tvn_seq_reserve #(
        .UnitWidth(SweepSlotWidth)
    ) u_sweep_reserve (
        .clk(clk),
        .rst_n(rst_n),
        .want_valid(sweep_want_valid),
        .want_tag(want_tag),
        .kill_valid(kill_valid),
        .kill_tag(kill.tag),
        .kill_gen(kill.gen),
        .kill_mask(kill_mask),
        .pick_tag(sweep_pick_tag),
        .pick_gen(contexts[sweep_pick_tag].gen),
        .request_offered(sweep.reserve_valid),
        .request_ready(sweep.reserve_ready),
        .request_tag(sweep.reserve_tag),
        .request_gen(sweep.reserve_gen),
        .request_grant(sweep.reserve_grant),
        .grant_valid(sweep_grant_valid),
        .grant_ready(sweep_grant_ready),
        .grant_tag(sweep_grant_tag),
        .grant_gen(sweep_grant_gen),
        .grant_unit(sweep_grant_unit),
        .release_request(sweep_release),
        .release_request_unit(SweepSlotWidth'(release_unit)),
        .release_request_tag(stage2_event.tag),
        .release_request_gen(stage2_event.gen),
        .release_valid(sweep.release_valid),
        .release_unit(sweep.release_slot),
        .release_tag(sweep.release_tag),
        .release_gen(sweep.release_gen),
        .busy(sweep_busy)
    );

    assign sweep.reserve_page_type = sweep_page_type;
    assign sweep.reserve_centre = sweep_centre;
  end else begin : g_no_sweep
    // verilator lint_off UNUSEDSIGNAL
    logic unused_sweep;
    assign unused_sweep = ^{
      sweep_pick_tag, sweep_grant_ready, sweep_page_type, sweep_centre, sweep_release
    };
    // verilator lint_on UNUSEDSIGNAL
    assign sweep_pick_tag = '0;
    assign sweep.reserve_valid = 1'b0;
    assign sweep.reserve_tag = '0;
    assign sweep.reserve_gen = '0;
    assign sweep.reserve_page_type = '0;
    assign sweep.reserve_centre = '0;
    assign sweep_grant_valid = 1'b0;
    assign sweep_grant_tag = '0;
    assign sweep_grant_gen = '0;
    assign sweep_grant_unit = '0;
    assign sweep.release_valid = 1'b0;
    assign sweep.release_slot = '0;
    assign sweep.release_tag = '0;
    assign sweep.release_gen = '0;
    assign sweep_busy = '0;
  end

  // rebuild slot reservation
  // The rebuild unit frees its slot itself, on a failed rebuild, the rebuilt word or a kill.
  tvn_seq_reserve #(
      .UnitWidth(RebuildSlotWidth),
      .ReleaseStages(0)
  ) u_rebuild_reserve (
      .clk(clk),
      .rst_n(rst_n),
      .want_valid(rebuild_want_valid),
      .want_tag(want_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .kill_mask(kill_mask),
      .pick_tag(rebuild_pick_tag),
      .pick_gen(contexts[rebuild_pick_tag].gen),
      .request_offered(rbd_reserve.valid),
      .request_ready(rbd_reserve.ready),
      .request_tag(rbd_reserve.tag),
      .request_gen(rbd_reserve.gen),
      .request_grant(rbd_reserve.grant),
      .grant_valid(rebuild_grant_valid),
      .grant_ready(rebuild_grant_ready),
      .grant_tag(rebuild_grant_tag),
      .grant_gen(rebuild_grant_gen),
      .grant_unit(rebuild_grant_unit),
      .release_request(1'b0),
      .release_request_unit('0),
      .release_request_tag('0),
      .release_request_gen('0),
      .release_valid(rebuild_release_valid),
      .release_unit(rebuild_release_unit),
      .release_tag(rebuild_release_tag),
      .release_gen(rebuild_release_gen),
      .busy(rebuild_busy)
  );

  // jobs toward the scheduler
  tvn_seq_job_queue #(
      .Depth(JobDepth)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_job(job_entry),
      .kill_valid(kill_valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .pop_valid(job.valid),
      .pop_ready(job.ready),
      .pop_job(job.job),
      .count(job_count),
      .busy(job_busy)
  );

  // outcomes toward the context manager
  tvn_fifo #(
      .Width($bits(outcome_t)),
      .Depth(OutcomeDepth)
  ) u_outcome_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(outcome_push),
      .push_ready(outcome_push_ready),
      .push_data(outcome_entry),
      .pop_valid(outcome.valid),
      .pop_ready(outcome.ready),
      .pop_data(outcome_head),
      .count(outcome_count)
  );

  assign outcome.tag = outcome_head.tag;
  assign outcome.gen = outcome_head.gen;
  assign outcome.status = outcome_head.status;
  assign outcome.tier = outcome_head.tier;
  assign outcome.rebuild_failed = outcome_head.rebuild_failed;

  // tags with work held here
  always_comb begin
    kill.busy = job_busy | issue_busy | soft_busy | sweep_busy | rebuild_busy | history_busy;
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      if (contexts[tag].state != CtxIdle) begin
        kill.busy[tag] = 1'b1;
      end
    end
    if (stage1_valid) begin
      kill.busy[stage1_event.tag] = 1'b1;
    end
    if (stage2_valid) begin
      kill.busy[stage2_event.tag] = 1'b1;
    end
    if (plan_valid) begin
      kill.busy[plan_tag] = 1'b1;
    end
    if (offsets_write_valid) begin
      kill.busy[offsets_write_tag] = 1'b1;
    end
    if (soft_want_valid || sweep_want_valid || rebuild_want_valid) begin
      kill.busy[want_tag] = 1'b1;
    end
    if (peer_outcome_valid) begin
      kill.busy[peer.outcome_tag] = 1'b1;
    end
  end

endmodule
