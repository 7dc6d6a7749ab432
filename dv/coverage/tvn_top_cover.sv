module tvn_top_cover
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic         cmd_tvalid,
    input logic         cmd_tready,
    input logic [127:0] cmd_tdata,

    input logic                   fcmd_valid,
    input logic                   fcmd_ready,
    input logic [ReadIdWidth-1:0] fcmd_read_id,

    input logic                   fdata_tvalid,
    input logic                   fdata_tready,
    input logic [ReadIdWidth-1:0] fdata_tid,
    input logic                   fdata_tlast,
    input logic                   fdata_tuser,

    input logic out_tvalid,
    input logic out_tready,

    input logic                       cpl_tvalid,
    input logic                       cpl_tready,
    input logic [CompletionWidth-1:0] cpl_tdata,

    input logic                   alloc_valid,
    input logic                   alloc_ready,
    input tag_t                   alloc_tag,
    input logic [ReadIdWidth-1:0] alloc_read_id,

    input logic    commit_req_valid,
    input logic    commit_req_ready,
    input tag_t    commit_req_tag,
    input logic    commit_rsp_valid,
    input logic    commit_rsp_grant,
    input logic    kill_valid,
    input tag_t    kill_tag,
    input events_t events,

    input logic [TagCount-1:0] tag_busy,
    input logic [TagCount-1:0] unit_busy,
    input logic [TagCount-1:0] ms_busy,
    input logic [TagCount-1:0] out_busy,
    input logic                reads_allocated,

    input logic [HardBufCount-1:0] hard_buf_free,
    input logic [ OutBufCount-1:0] out_buf_free,
    input logic                    hard_waiting
);

  localparam int unsigned BurstBeats = tvn_code_pkg::BaseCols * Z / StreamWidth;
  localparam int unsigned BeatWidth = $clog2(BurstBeats + 1);

  command_t command;
  completion_t completion;
  logic cmd_take;
  logic cpl_take;
  logic cancel_live;
  logic read_accept;
  logic fcmd_take;
  logic beat_take;
  logic commit_take;

  assign command = command_t'(cmd_tdata);
  assign completion = completion_t'(cpl_tdata);
  assign cmd_take = cmd_tvalid && cmd_tready;
  assign cpl_take = cpl_tvalid && cpl_tready;
  assign cancel_live = cmd_take && command.opcode == OpCancel && tag_busy[command.tag];
  assign read_accept = cmd_take && command.opcode == OpRead && command.page_type != PageReserved &&
      !tag_busy[command.tag];
  assign fcmd_take = fcmd_valid && fcmd_ready;
  assign beat_take = fdata_tvalid && fdata_tready;
  assign commit_take = commit_req_valid && commit_req_ready;

  // request progress per tag
  tag_t read_owner[ReadIdCount];
  logic [ReadIdCount-1:0] in_burst;
  logic [BeatWidth-1:0] beat_count[ReadIdCount];
  logic [TagCount-1:0] read_sent;
  logic [TagCount-1:0] granted;
  logic [TagCount-1:0] mid_burst;
  tag_t grant_tag;

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) read_owner[alloc_read_id] <= alloc_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst  <= '0;
      read_sent <= '0;
      granted   <= '0;
      grant_tag <= '0;
      for (int id = 0; id < ReadIdCount; id++) beat_count[id] <= '0;
    end else begin
      if (beat_take) begin
        in_burst[fdata_tid]   <= !fdata_tlast;
        beat_count[fdata_tid] <= fdata_tlast ? '0 : beat_count[fdata_tid] + 1'b1;
      end

      if (fcmd_take) read_sent[read_owner[fcmd_read_id]] <= 1'b1;
      if (commit_take) grant_tag <= commit_req_tag;
      if (commit_rsp_valid && commit_rsp_grant) granted[grant_tag] <= 1'b1;

      if (read_accept) begin
        read_sent[command.tag] <= 1'b0;
        granted[command.tag]   <= 1'b0;
      end
    end
  end

  always_comb begin
    mid_burst = '0;
    for (int id = 0; id < ReadIdCount; id++) begin
      if (in_burst[id]) mid_burst[read_owner[id]] = 1'b1;
    end
  end

  // previous cycle of the commit and kill race
  logic commit_take_q;
  tag_t commit_tag_q;
  logic kill_valid_q;
  tag_t kill_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_take_q <= 1'b0;
      kill_valid_q  <= 1'b0;
    end else begin
      commit_take_q <= commit_take;
      kill_valid_q  <= kill_valid;
    end
    commit_tag_q <= commit_req_tag;
    kill_tag_q   <= kill_tag;
  end

  // completion status
  status_ok :
  cover property (@(posedge clk) cpl_take && completion.status == StatusOk);
  status_uncorrectable :
  cover property (@(posedge clk) cpl_take && completion.status == StatusUncorrectable);
  status_erased :
  cover property (@(posedge clk) cpl_take && completion.status == StatusErased);
  status_timeout :
  cover property (@(posedge clk) cpl_take && completion.status == StatusTimeout);
  status_cancelled :
  cover property (@(posedge clk) cpl_take && completion.status == StatusCancelled);

  // ladder tiers
  tier_hard :
  cover property (@(posedge clk) cpl_take && completion.tier == TierHard);
  tier_retry :
  cover property (@(posedge clk) cpl_take && completion.tier == TierRetry);
  tier_fail :
  cover property (@(posedge clk) cpl_take && completion.tier == TierFail);
  ok_after_retry :
  cover property (@(posedge clk) cpl_take && completion.status == StatusOk &&
                  completion.tier == TierRetry);
  ok_after_valley :
  cover property (@(posedge clk) cpl_take && completion.status == StatusOk &&
                  completion.tier == TierValley);
  ok_after_soft2 :
  cover property (@(posedge clk) cpl_take && completion.status == StatusOk &&
                  completion.tier == TierSoft2);
  ok_after_soft3 :
  cover property (@(posedge clk) cpl_take && completion.status == StatusOk &&
                  completion.tier == TierSoft3);
  soft_iterations_many :
  cover property (@(posedge clk) cpl_take && completion.status == StatusOk &&
                  completion.tier inside {TierSoft2, TierSoft3} && completion.iterations > 10);

  // kills inside the multi-read tiers
  cancel_in_valley :
  cover property (@(posedge clk) cpl_take && completion.status == StatusCancelled &&
                  completion.tier == TierValley);
  timeout_in_valley :
  cover property (@(posedge clk) cpl_take && completion.status == StatusTimeout &&
                  completion.tier == TierValley);
  cancel_in_soft :
  cover property (@(posedge clk) cpl_take && completion.status == StatusCancelled &&
                  completion.tier inside {TierSoft2, TierSoft3});
  timeout_in_soft :
  cover property (@(posedge clk) cpl_take && completion.status == StatusTimeout &&
                  completion.tier inside {TierSoft2, TierSoft3});

  // cancel stages
  cancel_before_read :
  cover property (@(posedge clk) cancel_live && !read_sent[command.tag]);
  cancel_mid_burst :
  cover property (@(posedge clk) cancel_live && mid_burst[command.tag]);
  cancel_in_decoder :
  cover property (@(posedge clk) cancel_live && ms_busy[command.tag]);
  cancel_awaiting_output :
  cover property (@(posedge clk) cancel_live && out_busy[command.tag] && !granted[command.tag]);

  // races and reuse
  kill_commit_race :
  cover property (@(posedge clk)
      (kill_valid_q && commit_req_valid && commit_req_tag == kill_tag_q) ||
      (commit_take_q && kill_valid && kill_tag == commit_tag_q));
  tag_reuse_unit_busy :
  cover property (@(posedge clk) read_accept && unit_busy[command.tag]);

  // flash errors
  read_fault :
  cover property (@(posedge clk) beat_take && fdata_tuser);
  burst_short :
  cover property (@(posedge clk) beat_take && fdata_tlast &&
                  beat_count[fdata_tid] < BeatWidth'(BurstBeats - 1));
  burst_long :
  cover property (@(posedge clk) beat_take && !fdata_tlast &&
                  beat_count[fdata_tid] == BeatWidth'(BurstBeats - 1));
  unknown_read_id :
  cover property (@(posedge clk) events.unknown_id);
  miscorrection :
  cover property (@(posedge clk) events.miscorrection);

  // buffers full
  hard_buffers_full :
  cover property (@(posedge clk) hard_buf_free == '0 && fdata_tvalid && !fdata_tready);
  output_buffers_full :
  cover property (@(posedge clk) out_buf_free == '0 && hard_waiting);

  // reset in flight
  reset_reads_outstanding :
  cover property (@(posedge clk) rst_n && reads_allocated ##1 !rst_n);

  // backpressure
  fcmd_backpressure :
  cover property (@(posedge clk) rst_n && fcmd_valid && !fcmd_ready);
  out_backpressure :
  cover property (@(posedge clk) rst_n && out_tvalid && !out_tready);
  cpl_backpressure :
  cover property (@(posedge clk) rst_n && cpl_tvalid && !cpl_tready);

endmodule
