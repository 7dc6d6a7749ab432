module tvn_ctx
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_tvalid,
    output logic cmd_tready,
    input logic [127:0] cmd_tdata,
    output logic cpl_tvalid,
    input logic cpl_tready,
    output logic [63:0] cpl_tdata,
    tvn_start_if.ctx start,
    tvn_outcome_if.ctx outcome,
    tvn_read_alloc_if.ctx read_alloc,
    tvn_read_lookup_if.ctx read_lookup,
    tvn_commit_if.ctx commit,
    tvn_committed_if.ctx committed,
    tvn_kill_if.ctx kill_seq,
    tvn_kill_if.ctx kill_syn,
    tvn_kill_if.ctx kill_sched,
    tvn_kill_if.ctx kill_ms,
    tvn_kill_if.ctx kill_out,
    tvn_kill_if.ctx kill_asm,
    tvn_kill_if.ctx kill_trk,
    tvn_kill_if.ctx kill_rbd,
    tvn_accept_if.ctx accept,
    tvn_config_if.ctx config_bus,
    tvn_event_if.source events,
    tvn_stats_if.ctx stats
);

  localparam int unsigned Guard = watchdog_guard(Z);
  localparam int unsigned BudgetUnit = 1 << BudgetUnitLog2;
  localparam int unsigned TimeWidth = CycleBudgetWidth + BudgetUnitLog2;
  localparam int unsigned QueueCountWidth = $clog2(TagCount + 1);

  // budget codes below this give B <= G and time out at acceptance
  localparam int unsigned AtOnceCodes = Guard / BudgetUnit;

  typedef logic [TimeWidth-1:0] cycle_t;

  typedef enum logic [1:0] {
    CtxIdle = 2'd0,
    CtxActive = 2'd1,
    CtxCommitted = 2'd2,
    CtxCompleting = 2'd3
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e state;
    gen_t gen;
    status_e status;
    tier_e tier;
    logic [ReadsUsedWidth-1:0] reads_used;
    logic [CorrCountWidth-1:0] corrected;
    logic [IterWidth-1:0] iterations;
    cycle_t deadline;
    logic start_pending;
    logic finish_pending;
  } context_t;

  typedef struct packed {
    logic [PageAddrWidth-1:0] page_addr;
    logic [CwIndexWidth-1:0] cw_index;
    logic [PageTypeWidth-1:0] page_type;
    logic [WlGroupWidth-1:0] wl_group;
    logic [RetryBudgetWidth-1:0] retry_budget;
    logic stripe_enable;
    stripe_t stripe_index;
  } request_fields_t;

  context_t contexts[TagCount];
  context_t contexts_next[TagCount];
  logic [DieWidth-1:0] request_die[TagCount];
  request_fields_t command_fields;
  request_fields_t start_fields;
  request_fields_t stored_fields;
  logic request_write_q;
  tag_t request_write_tag_q;
  request_fields_t request_write_fields_q;
  logic start_forward_q;
  request_fields_t start_forward_fields_q;

  logic [TagCount-1:0] tag_busy;
  logic [TagCount-1:0] tag_active;
  gen_t [TagCount-1:0] tag_gen;

  // free-running time
  cycle_t now;
  cycle_t accept_base;

  // command intake, whose reserved and pad bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  command_t command;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_take;
  logic cmd_is_read;
  logic cmd_is_cancel;
  logic accept_read;
  logic busy_read;
  logic bad_command;
  logic idle_cancel;
  logic at_once;
  cycle_t deadline_new;

  // terminal events
  logic outcome_take;
  logic commit_take;
  logic commit_grant;
  logic alloc_take;
  logic alloc_live;
  logic cpl_take;
  tag_t cpl_tag;

  // finish, start and completion stages
  logic [TagCount-1:0] finish_request;
  logic [TagCount-1:0] finish_grant;
  logic finish_found;
  tag_t finish_index;
  logic finish_advance;
  logic finish_kills;

  logic [TagCount-1:0] unit_busy;
  logic [TagCount-1:0] start_request;
  logic [TagCount-1:0] start_grant;
  logic start_found;
  tag_t start_index;
  logic start_load;
  logic start_valid_q;
  tag_t start_tag_q;
  gen_t start_gen_q;
  logic [DieWidth-1:0] start_die_q;
  request_t start_req_held;

  logic queue_push_ready;
  logic queue_pop_valid;
  logic queue_pop_ready;
  logic queue_pop;
  tag_t queue_pop_tag;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QueueCountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpl_valid_q;
  completion_t cpl_beat_q;
  completion_t cpl_beat_next;
  logic [DieWidth-1:0] cpl_die_q;
  logic stats_valid_q;
  logic [DieWidth-1:0] stats_die_q;
  status_e stats_status_q;
  tier_e stats_tier_q;

  logic kill_valid_q;
  tag_t kill_tag_q;
  gen_t kill_gen_q;
  logic rsp_valid_q;
  logic rsp_grant_q;
  tag_t committed_tag_q;
  gen_t committed_gen_q;
  logic tracker_allocated;
  logic requests_idle;
  logic idle_last_cycle;
  logic accept_valid_q;
  tag_t accept_tag_q;
  stripe_t accept_stripe_q;
  logic rebuild_done;
  logic rebuild_fail;
  events_t events_q;

  for (genvar i = 0; i < TagCount; i++) begin : g_tag
    assign tag_busy[i] = contexts[i].state != CtxIdle;
    assign tag_active[i] = contexts[i].state == CtxActive;
    assign tag_gen[i] = contexts[i].gen;
  end

  // time base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      accept_base <= cycle_t'(BudgetUnit - Guard);
    end else begin
      now <= now + 1'b1;
      accept_base <= accept_base + 1'b1;
    end
  end

  // command decode
  assign command = command_t'(cmd_tdata);
  assign cmd_tready = rst_n;
  assign cmd_take = cmd_tvalid && cmd_tready;
  assign cmd_is_read = command.opcode == OpRead && command.page_type != PageReserved;
  assign cmd_is_cancel = command.opcode == OpCancel;
  assign accept_read = cmd_take && cmd_is_read && !tag_busy[command.tag];
  assign busy_read = cmd_take && cmd_is_read && tag_busy[command.tag];
  assign bad_command = cmd_take && !cmd_is_read && !cmd_is_cancel;
  assign idle_cancel = cmd_take && cmd_is_cancel && !tag_busy[command.tag];
  assign at_once = command.cycle_budget < CycleBudgetWidth'(AtOnceCodes);

  // accept_base runs BudgetUnit - Guard ahead of now, so the deadline B - G
  // after acceptance needs one 16-bit add on the budget code
  assign deadline_new = {
    accept_base[TimeWidth-1:BudgetUnitLog2] + command.cycle_budget, accept_base[BudgetUnitLog2-1:0]
  };

  // inputs from other units
  assign outcome.ready = rst_n;
  assign outcome_take = outcome.valid && outcome.ready;

  assign commit.req_ready = rst_n;
  assign commit_take = commit.req_valid && commit.req_ready;
  assign commit_grant = commit_take && tag_active[commit.req_tag]
      && tag_gen[commit.req_tag] == commit.req_gen;

  assign alloc_live = tag_active[read_alloc.tag] && tag_gen[read_alloc.tag] == read_alloc.gen;

  assign cpl_take = cpl_tvalid && cpl_tready;
  assign cpl_tag = cpl_beat_q.tag;

  // context next state
  // Events that meet an active context in one cycle are taken in the order
  // grant, outcome, timeout, cancel. The grant goes first because its data
  // already waits in an output buffer.
  always_comb begin
    for (int i = 0; i < TagCount; i++) begin
      logic own_command;
      logic own_alloc;
      logic own_outcome;
      logic own_grant;
      logic own_done;
      logic fire;

      own_command = command.tag == tag_t'(i);
      own_alloc = alloc_take && alloc_live && read_alloc.tag == tag_t'(i);
      own_outcome = outcome_take && outcome.tag == tag_t'(i) && outcome.gen == contexts[i].gen;
      own_grant = commit_grant && commit.req_tag == tag_t'(i);
      own_done = commit.done_valid && commit.done_tag == tag_t'(i);
      fire = contexts[i].deadline == now;

      contexts_next[i] = contexts[i];

      // peer reads of a rebuild can take the count past its field
      if (own_alloc) begin
        if (!(&contexts[i].reads_used)) begin
          contexts_next[i].reads_used = contexts[i].reads_used + 1'b1;
        end
        if (read_alloc.tier > contexts[i].tier) begin
          contexts_next[i].tier = read_alloc.tier;
        end
      end

      unique case (contexts[i].state)
        CtxIdle: begin
          if (accept_read && own_command) begin
            contexts_next[i].gen = contexts[i].gen + 1'b1;
            contexts_next[i].tier = TierHard;
            contexts_next[i].reads_used = '0;
            contexts_next[i].corrected = '0;
            contexts_next[i].iterations = '0;
            contexts_next[i].deadline = deadline_new;
            if (at_once) begin
              contexts_next[i].state = CtxCompleting;
              contexts_next[i].status = StatusTimeout;
              contexts_next[i].finish_pending = 1'b1;
            end else begin
              contexts_next[i].state = CtxActive;
              contexts_next[i].start_pending = 1'b1;
            end
          end
        end

        CtxActive: begin
          if (own_grant) begin
            contexts_next[i].state = CtxCommitted;
            contexts_next[i].corrected = commit.req_corrected;
            contexts_next[i].iterations = commit.req_iterations;
            contexts_next[i].start_pending = 1'b0;
          end else if (own_outcome || fire || (cmd_take && cmd_is_cancel && own_command)) begin
            contexts_next[i].state = CtxCompleting;
            contexts_next[i].start_pending = 1'b0;
            contexts_next[i].finish_pending = 1'b1;
            if (own_outcome) begin
              contexts_next[i].status = outcome.status;
              if (outcome.tier > contexts_next[i].tier) begin
                contexts_next[i].tier = outcome.tier;
              end
            end else if (fire) begin
              contexts_next[i].status = StatusTimeout;
            end else begin
              contexts_next[i].status = StatusCancelled;
            end
          end
        end

        CtxCommitted: begin
          if (own_done) begin
            contexts_next[i].state = CtxCompleting;
            contexts_next[i].status = StatusOk;
            contexts_next[i].finish_pending = 1'b1;
          end
        end

        CtxCompleting: begin
          if (cpl_take && cpl_tag == tag_t'(i)) begin
            contexts_next[i].state = CtxIdle;
          end
        end

        default: ;
      endcase

      if (start_load && start_grant[i]) begin
        contexts_next[i].start_pending = 1'b0;
      end
      if (finish_advance && finish_grant[i]) begin
        contexts_next[i].finish_pending = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < TagCount; i++) begin
        contexts[i] <= '0;
      end
    end else begin
      for (int i = 0; i < TagCount; i++) begin
        contexts[i] <= contexts_next[i];
      end
    end
  end

  // request fields, the die apart because the completion reads it too
  always_ff @(posedge clk) begin
    for (int i = 0; i < TagCount; i++) begin
      if (accept_read && command.tag == tag_t'(i)) begin
        request_die[i] <= command.die;
      end
    end
  end

  assign command_fields = '{
          page_addr: command.page_addr,
          cw_index: command.cw_index,
          page_type: command.page_type,
          wl_group: command.wl_group,
          retry_budget: command.retry_budget,
          stripe_enable: command.stripe_enable,
          stripe_index: command.stripe_index
      };

  // The fields are written a cycle after the acceptance, so no command input reaches a macro
  // pin. A start reads the fields of a request accepted at least one cycle before, because
  // start_pending is set only after the acceptance, and a start in the cycle of the late write
  // takes them from the write register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_write_q <= 1'b0;
    end else begin
      request_write_q <= accept_read;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_read) begin
      request_write_tag_q <= command.tag;
      request_write_fields_q <= command_fields;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_forward_q <= 1'b0;
    end else if (start_load) begin
      start_forward_q <= request_write_q && request_write_tag_q == start_index;
    end
  end

  always_ff @(posedge clk) begin
    if (start_load) begin
      start_forward_fields_q <= request_write_fields_q;
    end
  end

  tvn_ram_1r1w #(
      .Width($bits(request_fields_t)),
      .Depth(TagCount),
      .ForceMacro(1'b1)
  ) u_requests (
      .clk(clk),
      .read_en(start_load),
      .read_addr(start_index),
      .read_data(stored_fields),
      .write_en(request_write_q),
      .write_addr(request_write_tag_q),
      .write_data(request_write_fields_q)
  );

  assign start_fields = start_forward_q ? start_forward_fields_q : stored_fields;

  // commit response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_grant_q <= 1'b0;
    end else begin
      rsp_valid_q <= commit_take;
      rsp_grant_q <= commit_grant;
    end
  end

  assign commit.rsp_valid = rsp_valid_q;
  assign commit.rsp_grant = rsp_grant_q;

  // ladder start
  assign unit_busy = kill_seq.busy | kill_syn.busy | kill_sched.busy | kill_ms.busy | kill_out.busy
      | kill_asm.busy | kill_trk.busy | kill_rbd.busy;

  for (genvar i = 0; i < TagCount; i++) begin : g_start_request
    assign start_request[i] = contexts[i].start_pending && !unit_busy[i];
  end

  tvn_ctx_arbiter #(
      .Count(TagCount)
  ) u_start_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(start_request),
      .advance(start_load),
      .found(start_found),
      .grant(start_grant),
      .index(start_index)
  );

  assign start_load = start_found && (!start_valid_q || start.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
    end else if (start_load) begin
      start_valid_q <= 1'b1;
    end else if (start.ready) begin
      start_valid_q <= 1'b0;
    end
  end

  // the macro holds its read data until the next start
  always_ff @(posedge clk) begin
    if (start_load) begin
      start_tag_q <= start_index;
      start_gen_q <= contexts[start_index].gen;
      start_die_q <= request_die[start_index];
    end
  end

  assign start_req_held = '{
          tag: start_tag_q,
          gen: start_gen_q,
          die: start_die_q,
          page_addr: start_fields.page_addr,
          cw_index: start_fields.cw_index,
          page_type: start_fields.page_type,
          wl_group: start_fields.wl_group,
          retry_budget: start_fields.retry_budget,
          stripe_enable: start_fields.stripe_enable,
          stripe_index: start_fields.stripe_index
      };

  assign start.valid = start_valid_q;
  assign start.req = start_req_held;

  // finish: queue the completion and send the kill together
  // A context whose start is still on the start port waits, so that its kill
  // never overtakes the start.
  for (genvar i = 0; i < TagCount; i++) begin : g_finish_request
    assign finish_request[i] = contexts[i].finish_pending
        && !(start_valid_q && start_req_held.tag == tag_t'(i));
  end

  tvn_ctx_arbiter #(
      .Count(TagCount)
  ) u_finish_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(finish_request),
      .advance(finish_advance),
      .found(finish_found),
      .grant(finish_grant),
      .index(finish_index)
  );

  assign finish_advance = finish_found && queue_push_ready;
  assign finish_kills = contexts[finish_index].status == StatusTimeout
      || contexts[finish_index].status == StatusCancelled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_q <= 1'b0;
    end else begin
      kill_valid_q <= finish_advance && finish_kills;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_advance) begin
      kill_tag_q <= finish_index;
      kill_gen_q <= contexts[finish_index].gen;
    end
  end

  assign kill_seq.valid = kill_valid_q;
  assign kill_seq.tag = kill_tag_q;
  assign kill_seq.gen = kill_gen_q;
  assign kill_syn.valid = kill_valid_q;
  assign kill_syn.tag = kill_tag_q;
  assign kill_syn.gen = kill_gen_q;
  assign kill_sched.valid = kill_valid_q;
  assign kill_sched.tag = kill_tag_q;
  assign kill_sched.gen = kill_gen_q;
  assign kill_ms.valid = kill_valid_q;
  assign kill_ms.tag = kill_tag_q;
  assign kill_ms.gen = kill_gen_q;
  assign kill_out.valid = kill_valid_q;
  assign kill_out.tag = kill_tag_q;
  assign kill_out.gen = kill_gen_q;
  assign kill_asm.valid = kill_valid_q;
  assign kill_asm.tag = kill_tag_q;
  assign kill_asm.gen = kill_gen_q;
  assign kill_trk.valid = kill_valid_q;
  assign kill_trk.tag = kill_tag_q;
  assign kill_trk.gen = kill_gen_q;
  assign kill_rbd.valid = kill_valid_q;
  assign kill_rbd.tag = kill_tag_q;
  assign kill_rbd.gen = kill_gen_q;

  // write-count sample of the rebuild unit, a cycle after acceptance
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_valid_q <= 1'b0;
    end else begin
      accept_valid_q <= accept_read;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_read) begin
      accept_tag_q <= command.tag;
      accept_stripe_q <= command.stripe_index;
    end
  end

  assign accept.valid = accept_valid_q;
  assign accept.tag = accept_tag_q;
  assign accept.stripe_index = accept_stripe_q;

  // completion queue, one entry per tag at most
  tvn_fifo #(
      .Width(TagWidth),
      .Depth(TagCount)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(finish_found),
      .push_ready(queue_push_ready),
      .push_data(finish_index),
      .pop_valid(queue_pop_valid),
      .pop_ready(queue_pop_ready),
      .pop_data(queue_pop_tag),
      .count(queue_count)
  );

  assign queue_pop_ready = !cpl_valid_q || cpl_tready;
  assign queue_pop = queue_pop_valid && queue_pop_ready;

  // completion stream
  always_comb begin
    cpl_beat_next = '0;
    cpl_beat_next.tag = queue_pop_tag;
    cpl_beat_next.status = contexts[queue_pop_tag].status;
    cpl_beat_next.tier = contexts[queue_pop_tag].tier;
    cpl_beat_next.iterations = contexts[queue_pop_tag].iterations;
    cpl_beat_next.reads_used = contexts[queue_pop_tag].reads_used;
    cpl_beat_next.corrected = contexts[queue_pop_tag].corrected;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
    end else if (queue_pop) begin
      cpl_valid_q <= 1'b1;
    end else if (cpl_tready) begin
      cpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      cpl_beat_q <= cpl_beat_next;
      cpl_die_q  <= request_die[queue_pop_tag];
    end
  end

  // gate with rst_n to keep the valid low in the first cycle of a reset
  assign cpl_tvalid = cpl_valid_q && rst_n;
  assign cpl_tdata  = cpl_beat_q;

  // completion statistics, one cycle after the beat is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats_valid_q <= 1'b0;
    end else begin
      stats_valid_q <= cpl_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_take) begin
      stats_die_q <= cpl_die_q;
      stats_status_q <= status_e'(cpl_beat_q.status);
      stats_tier_q <= tier_e'(cpl_beat_q.tier);
    end
  end

  assign stats.done_valid = stats_valid_q;
  assign stats.done_die = stats_die_q;
  assign stats.done_status = stats_status_q;
  assign stats.done_tier = stats_tier_q;

  // the sequencer holds a history write until it learns of the grant
  always_ff @(posedge clk) begin
    if (commit_take) begin
      committed_tag_q <= commit.req_tag;
      committed_gen_q <= commit.req_gen;
    end
  end

  assign committed.valid = rst_n && rsp_grant_q;
  assign committed.tag = committed_tag_q;
  assign committed.gen = committed_gen_q;

  // read tracker
  tvn_ctx_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .read_alloc(read_alloc),
      .read_lookup(read_lookup),
      .alloc_live(alloc_live),
      .kill_valid(kill_valid_q),
      .kill_tag(kill_tag_q),
      .kill_gen(kill_gen_q),
      .alloc_take(alloc_take),
      .allocated(tracker_allocated)
  );

  // status toward the registers
  // A killed request can leave work in a unit after its completion, so idle waits for it. The
  // unit term is registered to keep the busy paths off the register block. It misses no work,
  // because a unit becomes busy only for a busy tag or with work held in the cycle before.
  assign requests_idle = !(|tag_busy) && !tracker_allocated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_last_cycle <= 1'b1;
    end else begin
      idle_last_cycle <= requests_idle && !(|unit_busy);
    end
  end

  assign config_bus.idle = idle_last_cycle && requests_idle;

  always_comb begin
    config_bus.busy_count = '0;
    for (int i = 0; i < TagCount; i++) begin
      config_bus.busy_count = config_bus.busy_count + (TagWidth + 1)'(tag_busy[i]);
    end
  end

  // events
  assign rebuild_done = cpl_take && status_e'(cpl_beat_q.status) == StatusOk
      && tier_e'(cpl_beat_q.tier) == TierRebuild;

  // An outcome that meets a grant, or finds the request already ended, is dropped and not
  // counted. It goes ahead of a timeout or cancel of its own cycle.
  assign rebuild_fail = outcome_take && outcome.rebuild_failed && tag_active[outcome.tag]
      && tag_gen[outcome.tag] == outcome.gen && !(commit_grant && commit.req_tag == outcome.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= '0;
      events_q.busy_tag <= busy_read;
      events_q.bad_opcode <= bad_command;
      events_q.idle_cancel <= idle_cancel;
      events_q.timeout <= finish_advance && contexts[finish_index].status == StatusTimeout;
      events_q.rebuild_done <= rebuild_done;
      events_q.rebuild_fail <= rebuild_fail;
    end
  end

  assign events.events = events_q;

endmodule
