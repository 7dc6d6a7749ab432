module tvn_ctx_checker
  import tvn_pkg::*;
(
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
    input logic [TagCount-1:0] unit_busy,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic queue_push_valid,
    input logic queue_push_ready,
    input logic queue_pop,
    input logic [$clog2(TagCount+1)-1:0] queue_count
);

  localparam int unsigned QueueCountWidth = $clog2(TagCount + 1);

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

  assign command = command_t'(cmd_tdata);
  assign beat = completion_t'(cpl_tdata);
  assign cmd_take = cmd_tvalid && cmd_tready;
  assign cpl_take = cpl_tvalid && cpl_tready;
  assign read_command = command.opcode == OpRead && command.page_type != PageReserved;

  // reference state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      commit_waiting <= 1'b0;
      commit_age <= '0;
      commit_eligible <= 1'b0;
      commit_pending <= 1'b0;
      granted <= '0;
      done_seen <= '0;
      start_held <= 1'b0;
      unit_busy_q <= '0;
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
      end else if (commit_rsp_valid) begin
        commit_waiting <= 1'b0;
      end else if (commit_waiting && commit_age != 2'd3) begin
        commit_age <= commit_age + 1'b1;
      end
      commit_pending <= commit_req_valid && commit_req_ready;
      start_held <= start_valid && !start_ready;
      unit_busy_q <= unit_busy;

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

  // ladder start and kill
  start_current_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> tag_busy[start_tag] && start_gen == tag_gen[start_tag]);

  start_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start_tag
  ));

  start_units_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_held |-> !unit_busy_q[start_tag]);

  kill_finished_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid |-> tag_busy[kill_tag] && !tag_active[kill_tag] && tag_gen[kill_tag] == kill_gen);

endmodule
