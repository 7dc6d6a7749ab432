module tvn_ctx_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_tvalid,
    input logic cmd_tready,
    input logic [127:0] cmd_tdata,
    input logic cpl_tvalid,
    input logic cpl_tready,
    input logic [63:0] cpl_tdata,
    input logic accept_read,
    input logic [TagCount-1:0] tag_busy,
    input logic [TagCount-1:0] tag_active,
    input gen_t [TagCount-1:0] tag_gen,
    input logic outcome_valid,
    input logic outcome_ready,
    input tag_t outcome_tag,
    input gen_t outcome_gen,
    input status_e outcome_status,
    input logic outcome_rebuild_failed,
    input logic commit_req_valid,
    input logic commit_req_ready,
    input tag_t commit_req_tag,
    input gen_t commit_req_gen,
    input logic commit_rsp_valid,
    input logic commit_rsp_grant,
    input logic commit_done_valid,
    input tag_t commit_done_tag,
    input logic start_valid,
    input logic start_ready,
    input tag_t start_tag,
    input gen_t start_gen,
    input request_t start_req,
    input logic [TagCount-1:0] unit_busy,
    input logic [TagCount-1:0] rebuild_busy,
    input logic accept_valid,
    input tag_t accept_tag,
    input stripe_t accept_stripe,
    input events_t events,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic queue_push_valid,
    input logic queue_push_ready,
    input logic queue_pop,
    input logic [$clog2(TagCount+1)-1:0] queue_count,
    input logic stats_valid,
    input logic [DieWidth-1:0] stats_die,
    input status_e stats_status,
    input tier_e stats_tier
);

  localparam int unsigned QueueCountWidth = $clog2(TagCount + 1);

  // cycle budget, B = 64 (C + 1) and G = K / 128 + 64
  localparam int unsigned Guard = 64 * Z / StreamWidth + 64;
  localparam int unsigned TimerWidth = CycleBudgetWidth + BudgetUnitLog2 + 1;

  typedef logic [TimerWidth-1:0] timer_t;

  // only the fields that decide acceptance and the completion tag are checked
  /* verilator lint_off UNUSEDSIGNAL */
  command_t command;
  completion_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_take;
  logic cpl_take;
  logic read_command;
  logic [TagCount-1:0] outstanding;
  logic commit_waiting;
  logic [1:0] commit_age;
  logic commit_eligible;
  logic commit_pending;
  tag_t answered_tag;
  logic [TagCount-1:0] granted;
  logic [TagCount-1:0] done_seen;
  logic start_held;
  logic [TagCount-1:0] unit_busy_q;
  logic [TagCount-1:0] rebuild_busy_q;
  logic expect_accept;
  tag_t expect_accept_tag;
  stripe_t expect_accept_stripe;
  logic expect_rebuild_done;
  logic expect_rebuild_fail;

  // terminal events per tag, as the first one to end the request left them
  timer_t budget;
  logic at_once;
  timer_t remaining[TagCount];
  gen_t generation[TagCount];
  logic [DieWidth-1:0] request_die[TagCount];
  logic [TagCount-1:0] closed;
  logic [TagCount-1:0] ends_grant;
  logic [TagCount-1:0] ends_cancel;
  logic [TagCount-1:0] ends_timeout;
  logic [TagCount-1:0] ends_outcome;
  logic [TagCount-1:0] ends_any;
  logic [TagCount-1:0] may_cancel;
  logic [TagCount-1:0] may_timeout;
  logic [TagCount-1:0] may_outcome;
  status_e outcome_status_seen[TagCount];
  logic [TagCount-1:0] outcome_failed_seen;
  logic [TagCount-1:0] fail_counted;
  logic [TagCount-1:0] counts_fail;
  logic commit_fresh;
  logic commit_contested;
  logic status_allowed;
  logic expect_stats;
  logic [DieWidth-1:0] expect_die;
  status_e expect_status;
  tier_e expect_tier;

  assign command = command_t'(cmd_tdata);
  assign beat = completion_t'(cpl_tdata);
  assign cmd_take = cmd_tvalid && cmd_tready;
  assign cpl_take = cpl_tvalid && cpl_tready;
  assign read_command = command.opcode == OpRead && command.page_type != PageReserved;
  assign budget = TimerWidth'(command.cycle_budget + 1'b1) << BudgetUnitLog2;
  assign at_once = budget <= TimerWidth'(Guard);

  for (genvar i = 0; i < TagCount; i++) begin : g_ends
    assign ends_grant[i] = commit_req_valid && commit_req_ready && commit_req_tag == tag_t'(i)
        && commit_req_gen == generation[i];
    assign ends_cancel[i] = cmd_take && command.opcode == OpCancel && command.tag == tag_t'(i);
    assign ends_timeout[i] = remaining[i] == '0;
    assign ends_outcome[i] = outcome_valid && outcome_ready && outcome_tag == tag_t'(i)
        && outcome_gen == generation[i];
    assign ends_any[i] = outstanding[i] && !closed[i]
        && (ends_grant[i] || ends_cancel[i] || ends_timeout[i] || ends_outcome[i]);
    // an outcome goes ahead of a timeout or cancel of its cycle, but not of a grant
    assign counts_fail[i] = ends_any[i] && ends_outcome[i] && outcome_rebuild_failed
        && !ends_grant[i];
  end

  assign status_allowed = beat.status == StatusOk
      || (beat.status == StatusCancelled && may_cancel[beat.tag])
      || (beat.status == StatusTimeout && may_timeout[beat.tag])
      || (may_outcome[beat.tag] && beat.status == outcome_status_seen[beat.tag]);

  // reference timers and terminal events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= '0;
      may_cancel <= '0;
      may_timeout <= '0;
      may_outcome <= '0;
      fail_counted <= '0;
      for (int i = 0; i < TagCount; i++) begin
        remaining[i]  <= '1;
        generation[i] <= '0;
      end
    end else begin
      for (int i = 0; i < TagCount; i++) begin
        if (remaining[i] != '0 && remaining[i] != '1) begin
          remaining[i] <= remaining[i] - 1'b1;
        end
        if (accept_read && command.tag == tag_t'(i)) begin
          generation[i] <= generation[i] + 1'b1;
          closed[i] <= at_once;
          remaining[i] <= at_once ? '1 : budget - TimerWidth'(Guard) - 1'b1;
          may_cancel[i] <= 1'b0;
          may_timeout[i] <= at_once;
          may_outcome[i] <= 1'b0;
          fail_counted[i] <= 1'b0;
        end else if (cpl_take && beat.tag == tag_t'(i)) begin
          remaining[i] <= '1;
        end else if (ends_any[i]) begin
          closed[i] <= 1'b1;
          remaining[i] <= '1;
          may_cancel[i] <= ends_cancel[i];
          may_timeout[i] <= ends_timeout[i];
          may_outcome[i] <= ends_outcome[i];
          outcome_status_seen[i] <= outcome_status;
          outcome_failed_seen[i] <= ends_outcome[i] && outcome_rebuild_failed;
          fail_counted[i] <= counts_fail[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TagCount; i++) begin
      if (accept_read && command.tag == tag_t'(i)) begin
        request_die[i] <= command.die;
      end
    end
  end

  // statistics event expected the cycle after a completion is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_stats <= 1'b0;
    end else begin
      expect_stats <= cpl_take;
    end
    expect_die <= request_die[beat.tag];
    expect_status <= status_e'(beat.status);
    expect_tier <= tier_e'(beat.tier);
  end

  // accepted reads toward the rebuild unit, and rebuilt completions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_accept <= 1'b0;
      expect_rebuild_done <= 1'b0;
      expect_rebuild_fail <= 1'b0;
    end else begin
      expect_accept <= cmd_take && read_command && !outstanding[command.tag];
      expect_rebuild_done <= cpl_take && beat.status == StatusOk && beat.tier == TierRebuild;
      expect_rebuild_fail <= |counts_fail;
    end
    expect_accept_tag <= command.tag;
    expect_accept_stripe <= command.stripe_index;
  end

  // reference state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      commit_waiting <= 1'b0;
      commit_age <= '0;
      commit_eligible <= 1'b0;
      commit_fresh <= 1'b0;
      commit_contested <= 1'b0;
      commit_pending <= 1'b0;
      granted <= '0;
      done_seen <= '0;
      start_held <= 1'b0;
      unit_busy_q <= '0;
      rebuild_busy_q <= '0;
    end else begin
      for (int i = 0; i < TagCount; i++) begin
        if (accept_read && command.tag == tag_t'(i)) begin
          outstanding[i] <= 1'b1;
        end else if (cpl_take && beat.tag == tag_t'(i)) begin
          outstanding[i] <= 1'b0;
        end
      end
      if (commit_req_valid && commit_req_ready) begin
        commit_waiting <= 1'b1;
        commit_age <= '0;
        commit_eligible <= tag_active[commit_req_tag] && tag_gen[commit_req_tag] == commit_req_gen;
        commit_fresh <= outstanding[commit_req_tag] && !closed[commit_req_tag]
            && commit_req_gen == generation[commit_req_tag];
        commit_contested <= ends_cancel[commit_req_tag] || ends_timeout[commit_req_tag]
            || ends_outcome[commit_req_tag];
      end else if (commit_rsp_valid) begin
        commit_waiting <= 1'b0;
      end else if (commit_waiting && commit_age != 2'd3) begin
        commit_age <= commit_age + 1'b1;
      end
      commit_pending <= commit_req_valid && commit_req_ready;
      start_held <= start_valid && !start_ready;
      unit_busy_q <= unit_busy;
      rebuild_busy_q <= rebuild_busy;

      for (int i = 0; i < TagCount; i++) begin
        if (accept_read && command.tag == tag_t'(i)) begin
          granted[i]   <= 1'b0;
          done_seen[i] <= 1'b0;
        end
        if (commit_rsp_valid && commit_rsp_grant && answered_tag == tag_t'(i)) begin
          granted[i] <= 1'b1;
        end
        if (commit_done_valid && commit_done_tag == tag_t'(i) && granted[i]) begin
          done_seen[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_req_valid && commit_req_ready) begin
      answered_tag <= commit_req_tag;
    end
  end

  // ports closed in reset
  reset_closes_ports :
  assert property (@(posedge clk) !rst_n |-> !cmd_tready && !cpl_tvalid);

  // completion stream
  cpl_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_tvalid && !cpl_tready |=> cpl_tvalid && $stable(
      cpl_tdata
  ));

  cpl_only_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> outstanding[beat.tag]);

  // one completion per accepted read
  accept_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_read == (cmd_take && read_command && !outstanding[command.tag]));

  busy_matches_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) tag_busy == outstanding);

  // completion status
  ok_only_when_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take |-> (beat.status == StatusOk) == granted[beat.tag]);

  ok_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take && beat.status == StatusOk |-> done_seen[beat.tag]);

  completion_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> closed[beat.tag]);

  status_from_first_event :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> status_allowed);

  // completion queue
  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push_valid |-> queue_push_ready);

  queue_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QueueCountWidth'(TagCount));

  queue_never_underflows :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0);

  // commit grant
  commit_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_waiting && commit_age >= 2'd1 && !commit_rsp_valid));

  every_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n) commit_rsp_valid == commit_pending);

  commit_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) commit_rsp_valid |-> commit_waiting);

  commit_grant_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_rsp_valid && commit_rsp_grant |-> commit_eligible);

  grant_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_rsp_valid && commit_rsp_grant |-> !granted[answered_tag]);

  refusal_only_when_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_rsp_valid && !commit_rsp_grant && commit_fresh |-> commit_contested);

  // ladder start and kill
  start_current_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> tag_busy[start_tag] && start_gen == tag_gen[start_tag]);

  start_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start_tag
  ));

  // the request fields come from a macro, whose read data must hold too
  start_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=> $stable(
      start_req
  ));

  start_units_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_held |-> !unit_busy_q[start_tag]);

  start_rebuild_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_held |-> !rebuild_busy_q[start_tag]);

  kill_finished_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid |-> tag_busy[kill_tag] && !tag_active[kill_tag] && tag_gen[kill_tag] == kill_gen);

  kill_after_cancel_or_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid |-> outstanding[kill_tag] && closed[kill_tag]
      && generation[kill_tag] == kill_gen && (may_cancel[kill_tag] || may_timeout[kill_tag]));

  // completion statistics
  stats_follow_completion :
  assert property (@(posedge clk) disable iff (!rst_n) stats_valid == expect_stats);

  stats_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_valid |-> stats_die == expect_die && stats_status == expect_status
      && stats_tier == expect_tier);

  // completion tier
  tier_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_tvalid |-> beat.tier <= TierFail);

  uncorrectable_at_last_tier :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_tvalid && beat.status == StatusUncorrectable |-> beat.tier == TierFail);

  // rebuild unit
  accept_follows_command :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid == expect_accept);

  accept_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_valid |-> accept_tag == expect_accept_tag && accept_stripe == expect_accept_stripe);

  rebuild_done_follows_completion :
  assert property (@(posedge clk) disable iff (!rst_n) events.rebuild_done == expect_rebuild_done);

  rebuild_fail_follows_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) events.rebuild_fail == expect_rebuild_fail);

  // a counted failure is exactly a rebuild that completes uncorrectable
  rebuild_fail_counted_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take |-> fail_counted[beat.tag] == (beat.status == StatusUncorrectable
      && may_outcome[beat.tag] && outcome_failed_seen[beat.tag]));

  rebuild_events_elsewhere :
  assert property (@(posedge clk) disable iff (!rst_n)
      !events.rebuild_start && !events.stripe_mismatch && !events.rebuild_crc);

endmodule
