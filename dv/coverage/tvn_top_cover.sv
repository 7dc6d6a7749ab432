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
    input logic                    hard_waiting,

    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic                    pready,
    input logic                    pslverr,

    input logic reserve_valid,
    input logic reserve_ready,
    input tag_t reserve_tag,
    input gen_t reserve_gen,

    input logic peer_req_valid,
    input logic peer_req_ready,
    input logic peer_req_fail,
    input tag_t peer_req_tag,
    input gen_t peer_req_gen,
    input logic peer_outcome_valid,
    input tag_t peer_outcome_tag,
    input gen_t peer_outcome_gen,
    input logic peer_outcome_erased,

    input logic accumulate_valid,
    input tag_t accumulate_tag,
    input gen_t accumulate_gen,
    input logic accumulate_last,

    input logic           rebuilt_header_valid,
    input logic           rebuilt_header_ready,
    input source_header_t rebuilt_header,
    input logic           rebuilt_data_valid,
    input logic           rebuilt_data_ready,
    input logic           rebuilt_data_last,

    input logic                        rbd_kill_valid,
    input tag_t                        rbd_kill_tag,
    input gen_t                        rbd_kill_gen,
    input logic [RebuildSlotCount-1:0] slot_busy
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
  reset_pulse_in_min_sum :
  cover property (@(posedge clk) rst_n && ms_busy != '0 ##1 !rst_n ##1 rst_n);

  // backpressure
  fcmd_backpressure :
  cover property (@(posedge clk) rst_n && fcmd_valid && !fcmd_ready);
  out_backpressure :
  cover property (@(posedge clk) rst_n && out_tvalid && !out_tready);
  cpl_backpressure :
  cover property (@(posedge clk) rst_n && cpl_tvalid && !cpl_tready);

  // rebuild progress per tag, closed by the completion
  logic reserve_take;
  logic descriptor_write;
  logic [TagCount-1:0] in_rebuild;
  gen_t rebuild_gen[TagCount];
  logic [TagCount-1:0] peer_sent;
  logic [TagCount-1:0] peer_erased;
  logic [TagCount-1:0] peer_failed;
  logic [TagCount-1:0] rebuild_failed;
  logic [TagCount-1:0] mismatch_seen;
  logic [TagCount-1:0] mismatch_now;
  logic rebuild_fail_done;
  logic req_owned;
  logic outcome_owned;

  assign reserve_take = reserve_valid && reserve_ready;
  assign descriptor_write = psel && penable && pready && pwrite &&
      (paddr[ApbAddrWidth-1:6] == 'h03 || paddr[ApbAddrWidth-1-:2] == 2'b10);
  assign rebuild_fail_done = cpl_take && completion.status == StatusUncorrectable &&
      completion.tier == TierFail && rebuild_failed[completion.tag];
  assign req_owned = in_rebuild[peer_req_tag] && rebuild_gen[peer_req_tag] == peer_req_gen;
  assign outcome_owned = in_rebuild[peer_outcome_tag] &&
      rebuild_gen[peer_outcome_tag] == peer_outcome_gen;

  // A mismatch event carries no slot, so it is counted for every rebuild still open. Two
  // rebuilds that end within a few cycles of each other can then both be seen as mismatches.
  assign mismatch_now = mismatch_seen | ({TagCount{events.stripe_mismatch}} & in_rebuild);

  always_ff @(posedge clk) begin
    if (reserve_take) rebuild_gen[reserve_tag] <= reserve_gen;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_rebuild     <= '0;
      peer_sent      <= '0;
      peer_erased    <= '0;
      peer_failed    <= '0;
      rebuild_failed <= '0;
      mismatch_seen  <= '0;
    end else begin
      mismatch_seen <= mismatch_now;

      if (reserve_take) begin
        in_rebuild[reserve_tag]     <= 1'b1;
        peer_sent[reserve_tag]      <= 1'b0;
        peer_erased[reserve_tag]    <= 1'b0;
        peer_failed[reserve_tag]    <= 1'b0;
        rebuild_failed[reserve_tag] <= 1'b0;
        mismatch_seen[reserve_tag]  <= 1'b0;
      end

      if (peer_req_valid && peer_req_ready && req_owned) begin
        if (peer_req_fail) rebuild_failed[peer_req_tag] <= 1'b1;
        else peer_sent[peer_req_tag] <= 1'b1;
      end
      if (peer_outcome_valid && outcome_owned) begin
        if (peer_outcome_erased) peer_erased[peer_outcome_tag] <= 1'b1;
        else peer_failed[peer_outcome_tag] <= 1'b1;
      end

      if (cpl_take) in_rebuild[completion.tag] <= 1'b0;
    end
  end

  // rebuilt word on its way to the output unit
  logic rebuilt_moving;
  tag_t rebuilt_tag;
  gen_t rebuilt_gen;
  logic rebuilt_kill;
  logic moving_kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebuilt_moving <= 1'b0;
    end else if (rebuilt_header_valid && rebuilt_header_ready) begin
      rebuilt_moving <= 1'b1;
    end else if (rebuilt_data_valid && rebuilt_data_ready && rebuilt_data_last) begin
      rebuilt_moving <= 1'b0;
    end
    if (rebuilt_header_valid && rebuilt_header_ready) begin
      rebuilt_tag <= rebuilt_header.tag;
      rebuilt_gen <= rebuilt_header.gen;
    end
  end

  assign rebuilt_kill = rbd_kill_valid && rebuilt_header_valid &&
      rebuilt_header.tag == rbd_kill_tag && rebuilt_header.gen == rbd_kill_gen;
  assign moving_kill = rbd_kill_valid && rebuilt_moving && rebuilt_tag == rbd_kill_tag &&
      rebuilt_gen == rbd_kill_gen;

  // slot taken in the previous cycle
  logic reserve_take_q;
  tag_t reserve_tag_q;
  gen_t reserve_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reserve_take_q <= 1'b0;
    else reserve_take_q <= reserve_take;
    reserve_tag_q <= reserve_tag;
    reserve_gen_q <= reserve_gen;
  end

  // rebuild outcomes
  rebuild_started :
  cover property (@(posedge clk) reserve_take);
  rebuild_ok :
  cover property (@(posedge clk) cpl_take && completion.status == StatusOk &&
                  completion.tier == TierRebuild);
  rebuild_fail_erased :
  cover property (@(posedge clk) rebuild_fail_done && peer_erased[completion.tag]);
  rebuild_fail_retries :
  cover property (@(posedge clk) rebuild_fail_done && peer_failed[completion.tag] &&
                  !peer_erased[completion.tag] && !mismatch_now[completion.tag]);
  rebuild_fail_mismatch_entry :
  cover property (@(posedge clk) rebuild_fail_done && mismatch_now[completion.tag] &&
                  !peer_sent[completion.tag]);
  rebuild_fail_mismatch_end :
  cover property (@(posedge clk) rebuild_fail_done && mismatch_now[completion.tag] &&
                  peer_sent[completion.tag]);

  // kills inside the rebuild
  cancel_in_rebuild :
  cover property (@(posedge clk) cpl_take && completion.status == StatusCancelled &&
                  completion.tier == TierRebuild);
  timeout_in_rebuild :
  cover property (@(posedge clk) cpl_take && completion.status == StatusTimeout &&
                  completion.tier == TierRebuild);
  kill_in_transfer :
  cover property (@(posedge clk) rbd_kill_valid && accumulate_valid &&
                  accumulate_tag == rbd_kill_tag && accumulate_gen == rbd_kill_gen);
  kill_at_slot_entry :
  cover property (@(posedge clk) rbd_kill_valid && reserve_take_q &&
                  reserve_tag_q == rbd_kill_tag && reserve_gen_q == rbd_kill_gen);
  kill_with_fail_offered :
  cover property (@(posedge clk) rbd_kill_valid && peer_req_valid && peer_req_fail &&
                  peer_req_tag == rbd_kill_tag && peer_req_gen == rbd_kill_gen);
  kill_rebuilt_offered :
  cover property (@(posedge clk) rebuilt_kill);
  kill_rebuilt_moving :
  cover property (@(posedge clk) moving_kill);
  kill_rebuilt_backpressure :
  cover property (@(posedge clk) rebuilt_kill && !rebuilt_header_ready && !out_tready);

  // rebuild slots and ports meeting
  rebuild_slot_wait :
  cover property (@(posedge clk) reserve_valid && !reserve_ready && slot_busy == '1);
  peer_backpressure :
  cover property (@(posedge clk) rst_n && peer_req_valid && !peer_req_ready);
  commit_beside_transfer_end :
  cover property (@(posedge clk) commit_req_valid && accumulate_valid && accumulate_last);
  descriptor_write_refused :
  cover property (@(posedge clk) descriptor_write && pslverr && slot_busy != '0);
  page_bits_write_refused :
  cover property (@(posedge clk) psel && penable && pready && pwrite && pslverr &&
                  paddr == ApbAddrWidth'('h06C) && slot_busy != '0);

endmodule
