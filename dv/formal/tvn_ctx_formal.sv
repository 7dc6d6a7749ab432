module tvn_ctx_formal
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 64
) (
    input logic clk,
    input logic rst_n,
    input tag_t watched,

    input logic cmd_tvalid,
    input logic [127:0] cmd_tdata,
    input logic cpl_tready,

    input logic start_ready,
    input logic outcome_valid,
    input tag_t outcome_tag,
    input gen_t outcome_gen,
    input status_e outcome_status,
    input tier_e outcome_tier,
    input logic outcome_rebuild_failed,

    input logic alloc_valid,
    input tag_t alloc_tag,
    input gen_t alloc_gen,
    input read_kind_e alloc_kind,
    input tier_e alloc_tier,
    input read_aux_t alloc_aux,
    input logic discard_valid,
    input read_id_t discard_id,
    input logic discard_request_valid,
    input tag_t discard_tag,
    input gen_t discard_gen,
    input read_id_t lookup_id,
    input logic free_valid,
    input read_id_t free_id,

    input logic commit_valid,
    input tag_t commit_tag,
    input gen_t commit_gen,
    input logic [CorrCountWidth-1:0] commit_corrected,
    input logic [IterWidth-1:0] commit_iterations,
    input logic done_valid,
    input tag_t done_tag,

    input logic [TagCount-1:0] busy_seq,
    input logic [TagCount-1:0] busy_syn,
    input logic [TagCount-1:0] busy_sched,
    input logic [TagCount-1:0] busy_ms,
    input logic [TagCount-1:0] busy_out,
    input logic [TagCount-1:0] busy_asm,
    input logic [TagCount-1:0] busy_trk,
    input logic [TagCount-1:0] busy_rbd,
    input config_t cfg
);

  // cycle budget as the interface specification states it
  localparam int unsigned Guard = 64 * Z / StreamWidth + 64;
  localparam int unsigned TimerWidth = CycleBudgetWidth + BudgetUnitLog2 + 1;
  localparam int unsigned BudgetUnit = 1 << BudgetUnitLog2;
  localparam int unsigned TimeWidth = CycleBudgetWidth + BudgetUnitLog2;

  // context states of tvn_ctx, whose enum Yosys cannot reach through the hierarchy
  localparam logic [1:0] StateCommitted = 2'd2;
  localparam logic [1:0] StateCompleting = 2'd3;

  logic cmd_tready;
  logic cpl_tvalid;
  logic [63:0] cpl_tdata;

  tvn_start_if start ();
  tvn_outcome_if outcome ();
  tvn_read_alloc_if read_alloc ();
  tvn_read_lookup_if read_lookup ();
  tvn_commit_if commit ();
  tvn_committed_if committed ();
  tvn_kill_if kill_seq ();
  tvn_kill_if kill_syn ();
  tvn_kill_if kill_sched ();
  tvn_kill_if kill_ms ();
  tvn_kill_if kill_out ();
  tvn_kill_if kill_asm ();
  tvn_kill_if kill_trk ();
  tvn_kill_if kill_rbd ();
  tvn_accept_if accepted ();
  tvn_config_if config_bus ();
  tvn_event_if events ();
  tvn_stats_if stats ();

  tvn_ctx #(
      .Z(Z)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .cpl_tvalid(cpl_tvalid),
      .cpl_tready(cpl_tready),
      .cpl_tdata(cpl_tdata),
      .start(start),
      .outcome(outcome),
      .read_alloc(read_alloc),
      .read_lookup(read_lookup),
      .commit(commit),
      .committed(committed),
      .kill_seq(kill_seq),
      .kill_syn(kill_syn),
      .kill_sched(kill_sched),
      .kill_ms(kill_ms),
      .kill_out(kill_out),
      .kill_asm(kill_asm),
      .kill_trk(kill_trk),
      .kill_rbd(kill_rbd),
      .accept(accepted),
      .config_bus(config_bus),
      .events(events),
      .stats(stats)
  );

  // environment side of each interface
  assign start.ready = start_ready;

  assign outcome.valid = outcome_valid;
  assign outcome.tag = outcome_tag;
  assign outcome.gen = outcome_gen;
  assign outcome.status = outcome_status;
  assign outcome.tier = outcome_tier;
  assign outcome.rebuild_failed = outcome_rebuild_failed;

  assign read_alloc.valid = alloc_valid;
  assign read_alloc.tag = alloc_tag;
  assign read_alloc.gen = alloc_gen;
  assign read_alloc.kind = alloc_kind;
  assign read_alloc.tier = alloc_tier;
  assign read_alloc.aux = alloc_aux;
  assign read_alloc.discard_valid = discard_valid;
  assign read_alloc.discard_id = discard_id;
  assign read_alloc.discard_request_valid = discard_request_valid;
  assign read_alloc.discard_tag = discard_tag;
  assign read_alloc.discard_gen = discard_gen;
  assign read_lookup.id = lookup_id;
  assign read_lookup.free_valid = free_valid;
  assign read_lookup.free_id = free_id;

  assign commit.req_valid = commit_valid;
  assign commit.req_tag = commit_tag;
  assign commit.req_gen = commit_gen;
  assign commit.req_corrected = commit_corrected;
  assign commit.req_iterations = commit_iterations;
  assign commit.done_valid = done_valid;
  assign commit.done_tag = done_tag;

  assign kill_seq.busy = busy_seq;
  assign kill_syn.busy = busy_syn;
  assign kill_sched.busy = busy_sched;
  assign kill_ms.busy = busy_ms;
  assign kill_out.busy = busy_out;
  assign kill_asm.busy = busy_asm;
  assign kill_trk.busy = busy_trk;
  assign kill_rbd.busy = busy_rbd;
  assign config_bus.cfg = cfg;

  command_t command;
  completion_t beat;
  logic cmd_take;
  logic cpl_take;
  logic read_command;
  logic cancel_command;
  logic [TimerWidth-1:0] budget;
  logic at_once;

  logic started = 1'b1;
  tag_t watched_q;
  logic outstanding;
  gen_t generation;
  logic closed;
  logic granted;
  logic done_seen;
  logic [TimerWidth-1:0] remaining;
  logic may_ok;
  logic may_cancel;
  logic may_timeout;
  logic may_uncorrectable;
  logic may_erased;
  logic late_timeout;
  logic failed_outcome;
  logic fail_counted;

  logic accept;
  logic ends_grant;
  logic ends_cancel;
  logic ends_timeout;
  logic ends_outcome;
  logic ends_any;
  logic counts_fail;
  logic outcome_watched;
  logic outcome_failed_taken;
  logic expect_fail;

  logic pending;
  tag_t pending_tag;
  gen_t pending_gen;
  logic pending_eligible;
  logic pending_contested;

  logic [TagWidth:0] queued;
  logic in_completion;
  logic grant_answer;
  logic [TimeWidth-1:0] time_left;
  logic accepted_last;
  stripe_t accepted_stripe;

  assign command = command_t'(cmd_tdata);
  assign beat = completion_t'(cpl_tdata);
  assign cmd_take = cmd_tvalid && cmd_tready;
  assign cpl_take = cpl_tvalid && cpl_tready;
  assign read_command = command.opcode == OpRead && command.page_type != PageReserved;
  assign cancel_command = command.opcode == OpCancel;
  assign budget = TimerWidth'(command.cycle_budget + 1'b1) << BudgetUnitLog2;
  assign at_once = budget <= TimerWidth'(Guard);

  // Only the solver sees the initial value of started. It forces a reset in
  // the first cycle, and rst_n stays free after that. The watched tag is any
  // tag, held for the whole trace.
  always_ff @(posedge clk) begin
    started   <= 1'b0;
    watched_q <= watched;
  end

  always_comb begin
    if (started) assume (!rst_n);
    if (!started) assume (watched == watched_q);
    if (outcome_valid)
      assume (outcome_status == StatusUncorrectable || outcome_status == StatusErased);
    if (outcome_valid && outcome_rebuild_failed)
      assume (outcome_status == StatusUncorrectable && outcome_tier == TierFail);
  end

  // terminal events of the watched request in this cycle
  assign accept = cmd_take && read_command && command.tag == watched && !outstanding;
  assign ends_grant = commit.req_valid && commit.req_ready && commit_tag == watched &&
      commit_gen == generation;
  assign ends_cancel = cmd_take && cancel_command && command.tag == watched;
  assign ends_timeout = remaining == '0;
  assign ends_outcome = outcome.valid && outcome.ready && outcome_tag == watched &&
      outcome_gen == generation;
  assign ends_any = outstanding && !closed &&
      (ends_grant || ends_cancel || ends_timeout || ends_outcome);
  assign counts_fail = ends_any && ends_outcome && outcome_rebuild_failed && !ends_grant;

  // reference request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      generation <= '0;
      closed <= 1'b0;
      granted <= 1'b0;
      done_seen <= 1'b0;
      remaining <= '1;
      may_ok <= 1'b0;
      may_cancel <= 1'b0;
      may_timeout <= 1'b0;
      may_uncorrectable <= 1'b0;
      may_erased <= 1'b0;
      late_timeout <= 1'b0;
      failed_outcome <= 1'b0;
      fail_counted <= 1'b0;
    end else begin
      if (remaining != '0 && remaining != '1) remaining <= remaining - 1'b1;

      if (accept) begin
        outstanding <= 1'b1;
        generation <= generation + 1'b1;
        granted <= 1'b0;
        done_seen <= 1'b0;
        closed <= at_once;
        remaining <= at_once ? '1 : budget - TimerWidth'(Guard) - 1'b1;
        may_ok <= 1'b0;
        may_cancel <= 1'b0;
        may_timeout <= at_once;
        may_uncorrectable <= 1'b0;
        may_erased <= 1'b0;
        late_timeout <= 1'b0;
        failed_outcome <= 1'b0;
        fail_counted <= 1'b0;
      end else if (cpl_take && beat.tag == watched) begin
        outstanding <= 1'b0;
        remaining   <= '1;
      end else if (ends_any) begin
        closed <= 1'b1;
        remaining <= '1;
        may_ok <= ends_grant;
        may_cancel <= ends_cancel;
        may_timeout <= ends_timeout;
        may_uncorrectable <= ends_outcome && outcome_status == StatusUncorrectable;
        may_erased <= ends_outcome && outcome_status == StatusErased;
        late_timeout <= ends_timeout;
        failed_outcome <= ends_outcome && outcome_rebuild_failed;
        fail_counted <= counts_fail;
      end

      if (commit.rsp_valid && commit.rsp_grant && pending_tag == watched) granted <= 1'b1;
      if (commit.done_valid && commit.done_tag == watched && outstanding && closed && may_ok)
        done_seen <= 1'b1;
    end
  end

  // the rebuild unit hears of every acceptance a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_last <= 1'b0;
    end else begin
      accepted_last <= accept;
    end
    accepted_stripe <= command.stripe_index;
  end

  always_comb begin
    if (rst_n && !started) begin
      if (accepted_last) begin
        accept_reported :
        assert (accepted.valid && accepted.tag == watched &&
            accepted.stripe_index == accepted_stripe);
      end
      if (accepted.valid && accepted.tag == watched) begin
        accept_only_after_acceptance : assert (accepted_last);
      end
    end
  end

  // failed rebuilds are counted the cycle after their outcome ends the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome_watched <= 1'b0;
      outcome_failed_taken <= 1'b0;
    end else begin
      outcome_watched <= outcome.valid && outcome.ready && outcome_tag == watched;
      outcome_failed_taken <= outcome.valid && outcome.ready && outcome_rebuild_failed;
    end
    expect_fail <= counts_fail;
  end

  always_comb begin
    if (rst_n && !started) begin
      if (outcome_watched) begin
        rebuild_fail_watched : assert (events.events.rebuild_fail == expect_fail);
      end
      rebuild_fail_after_outcome : assert (!events.events.rebuild_fail || outcome_failed_taken);
    end
  end

  // grant requests waiting for their answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= commit.req_valid && commit.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    pending_tag <= commit_tag;
    pending_gen <= commit_gen;
    pending_eligible <= outstanding && !closed && commit_tag == watched && commit_gen == generation;
    pending_contested <= ends_cancel || ends_timeout || ends_outcome;
  end

  // one completion per accepted read
  always_comb begin
    if (rst_n) begin
      accept_only_idle :
      assert (!(cmd_take && read_command && command.tag == watched) ||
          u_ctx.accept_read == !outstanding);
      busy_until_completion : assert (u_ctx.tag_busy[watched] == outstanding);
      completion_only_outstanding : assert (!(cpl_take && beat.tag == watched) || outstanding);
      completion_after_end : assert (!(cpl_take && beat.tag == watched) || closed);
    end else begin
      closed_in_reset : assert (!cmd_tready && !cpl_tvalid);
    end
  end

  // completion status against the events that ended the request
  always_comb begin
    if (rst_n && cpl_take && beat.tag == watched) begin
      ok_only_when_granted : assert ((beat.status == StatusOk) == granted);
      ok_after_last_beat : assert (beat.status != StatusOk || done_seen);
      status_from_first_event :
      assert (beat.status == StatusOk ||
          (beat.status == StatusCancelled && may_cancel) ||
          (beat.status == StatusTimeout && may_timeout) ||
          (beat.status == StatusUncorrectable && may_uncorrectable) ||
          (beat.status == StatusErased && may_erased));
      rebuild_fail_with_completion :
      assert (fail_counted == (beat.status == StatusUncorrectable && failed_outcome));
    end
  end

  // commit grant only to the active request of the same generation
  always_comb begin
    if (rst_n) begin
      every_request_answered : assert (commit.rsp_valid == pending);
      if (pending && pending_tag == watched && commit.rsp_valid) begin
        grant_only_active : assert (!commit.rsp_grant || pending_eligible);
        grant_once : assert (!commit.rsp_grant || !granted);
        refusal_only_when_ended :
        assert (commit.rsp_grant || !pending_eligible || pending_contested);
      end
    end
  end

  // the sequencer hears of every grant in the cycle of its answer, and of nothing else
  always_comb begin
    if (rst_n) begin
      committed_with_grant : assert (committed.valid == (commit.rsp_valid && commit.rsp_grant));
      if (committed.valid) begin
        committed_names_request :
        assert (committed.tag == pending_tag && committed.gen == pending_gen);
      end
    end else begin
      committed_closed_in_reset : assert (!committed.valid);
    end
  end

  // start and kill name the request of the watched tag
  always_comb begin
    if (rst_n && start.valid && start.req.tag == watched) begin
      start_current : assert (outstanding && start.req.gen == generation);
    end
    if (rst_n && kill_seq.valid && kill_seq.tag == watched) begin
      kill_current :
      assert (outstanding && closed && kill_seq.gen == generation && (may_cancel || may_timeout));
    end
  end

  // Induction invariants. The watched context, the completion queue and the
  // start, kill and commit registers are tied to the reference request, because
  // the induction step otherwise starts from states that no reset reaches.
  always_comb begin
    queued = '0;
    for (int i = 0; i < TagCount; i++) begin
      if (TagWidth'(TagWidth'(i) - u_ctx.u_queue.head) < u_ctx.u_queue.count &&
          u_ctx.u_queue.entries[i] == watched) begin
        queued = queued + 1'b1;
      end
    end
  end

  assign in_completion = u_ctx.cpl_valid_q && u_ctx.cpl_beat_q.tag == watched;
  assign grant_answer = pending && u_ctx.rsp_grant_q && pending_tag == watched;
  assign time_left = u_ctx.contexts[watched].deadline - u_ctx.now;

  // time base and queue pointers
  always_comb begin
    if (!started) begin
      time_base : assert (u_ctx.accept_base == u_ctx.now + TimeWidth'(BudgetUnit - Guard));
      queue_count_bound : assert (u_ctx.u_queue.count <= TagCount);
      queue_tail :
      assert (u_ctx.u_queue.tail == TagWidth'(u_ctx.u_queue.head + u_ctx.u_queue.count));
      response_valid : assert (u_ctx.rsp_valid_q == pending);
    end
  end

  // watched context against the reference request
  always_comb begin
    if (!started) begin
      busy_when_outstanding : assert (u_ctx.tag_busy[watched] == outstanding);
      context_generation : assert (u_ctx.contexts[watched].gen == generation);
      active_when_open : assert (u_ctx.tag_active[watched] == (outstanding && !closed));
      deadline_left : assert (remaining == (outstanding && !closed ? {1'b0, time_left} : '1));
      start_only_active :
      assert (!u_ctx.contexts[watched].start_pending || u_ctx.tag_active[watched]);
      finish_only_completing :
      assert (!u_ctx.contexts[watched].finish_pending ||
          u_ctx.contexts[watched].state == StateCompleting);
      open_without_cause :
      assert (!outstanding || closed ||
          !(may_ok || may_cancel || may_timeout || may_uncorrectable || may_erased || done_seen));
      failed_outcome_uncorrectable : assert (!failed_outcome || may_uncorrectable);
      fail_counted_without_grant : assert (fail_counted == (failed_outcome && !may_ok));
      committed_after_grant :
      assert (!(outstanding && closed) ||
          may_ok == (u_ctx.contexts[watched].state == StateCommitted ||
          u_ctx.contexts[watched].status == StatusOk));
      granted_after_answer : assert (!outstanding || granted == (may_ok && !grant_answer));
      answer_while_committed :
      assert (!grant_answer || u_ctx.contexts[watched].state == StateCommitted);
      answer_matches_reference :
      assert (!(pending && pending_tag == watched) || u_ctx.rsp_grant_q == pending_eligible);
    end
  end

  // status of a completing context against the first events
  always_comb begin
    if (!started && u_ctx.contexts[watched].state == StateCompleting) begin
      completing_status :
      assert ((u_ctx.contexts[watched].status == StatusOk && may_ok && done_seen) ||
          (u_ctx.contexts[watched].status == StatusCancelled && may_cancel) ||
          (u_ctx.contexts[watched].status == StatusTimeout && may_timeout) ||
          (u_ctx.contexts[watched].status == StatusUncorrectable && may_uncorrectable) ||
          (u_ctx.contexts[watched].status == StatusErased && may_erased));
      completing_outcome_first :
      assert (!may_uncorrectable || may_ok ||
          u_ctx.contexts[watched].status == StatusUncorrectable);
      completing_fail_counted :
      assert (fail_counted ==
          (u_ctx.contexts[watched].status == StatusUncorrectable && failed_outcome));
    end
  end

  // one place at a time on the way out
  always_comb begin
    if (!started) begin
      queued_once :
      assert (queued + (TagWidth + 1)'(in_completion) ==
          (TagWidth + 1)'(u_ctx.contexts[watched].state == StateCompleting &&
          !u_ctx.contexts[watched].finish_pending));
      if (in_completion) begin
        completion_status : assert (u_ctx.cpl_beat_q.status == u_ctx.contexts[watched].status);
      end
      if (u_ctx.kill_valid_q && u_ctx.kill_tag_q == watched) begin
        kill_registered :
        assert (u_ctx.contexts[watched].state == StateCompleting &&
            u_ctx.kill_gen_q == generation &&
            (u_ctx.contexts[watched].status == StatusTimeout ||
            u_ctx.contexts[watched].status == StatusCancelled));
      end
      if (u_ctx.start_valid_q && u_ctx.start_tag_q == watched) begin
        start_registered :
        assert (outstanding && u_ctx.start_gen_q == generation &&
            !u_ctx.contexts[watched].start_pending &&
            !(u_ctx.contexts[watched].state == StateCompleting &&
            !u_ctx.contexts[watched].finish_pending));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (cpl_take && beat.tag == watched && beat.status == StatusOk);
      cover (cpl_take && beat.tag == watched && beat.status == StatusCancelled);
      cover (cpl_take && beat.tag == watched && beat.status == StatusTimeout && late_timeout);
      cover (cpl_take && beat.tag == watched && beat.status == StatusUncorrectable && fail_counted);
      cover (committed.valid && committed.tag == watched && committed.gen == generation);
    end
  end

endmodule
