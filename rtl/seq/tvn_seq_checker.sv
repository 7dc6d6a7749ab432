module tvn_seq_checker
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter int unsigned JobDepth = 4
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

    input logic alloc_valid,
    input logic alloc_ready,
    input tag_t alloc_tag,
    input gen_t alloc_gen,
    input read_kind_e alloc_kind,
    input tier_e alloc_tier,
    input logic discard_valid,

    input logic read_done_valid,
    input logic read_done_ready,
    input tag_t read_done_tag,
    input gen_t read_done_gen,
    input read_kind_e read_done_kind,
    input read_result_e read_done_result,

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
    input logic [$clog2(JobDepth+1)-1:0] job_count
);

  localparam int unsigned ReadCountWidth = RetryBudgetWidth + 1;

  logic start_fire;
  logic alloc_fire;
  logic read_done_fire;
  logic decode_fire;
  logic crc_fire;
  logic outcome_fire;

  gen_t current_gen[TagCount];
  logic [TagCount-1:0] active;
  logic [TagCount-1:0] step_open;
  logic [TagCount-1:0] outcome_sent;
  logic [RetryBudgetWidth-1:0] budget[TagCount];
  logic [ReadCountWidth-1:0] reads[TagCount];

  logic alloc_current;
  logic outcome_current;
  logic alloc_killed;
  logic offsets_outside_levels;

  assign start_fire = start_valid && start_ready;
  assign alloc_fire = alloc_valid && alloc_ready;
  assign read_done_fire = read_done_valid && read_done_ready;
  assign decode_fire = decode_valid && decode_ready;
  assign crc_fire = crc_valid && crc_ready;
  assign outcome_fire = outcome_valid && outcome_ready;

  assign alloc_current = active[alloc_tag] && current_gen[alloc_tag] == alloc_gen;
  assign outcome_current = current_gen[outcome_tag] == outcome_gen;
  assign alloc_killed = kill_valid && kill_tag == alloc_tag && kill_gen == alloc_gen;

  // request tracking per tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      step_open <= '0;
      outcome_sent <= '0;
    end else begin
      if (alloc_fire && alloc_current) begin
        step_open[alloc_tag] <= 1'b1;
        reads[alloc_tag] <= reads[alloc_tag] + 1'b1;
      end

      if (read_done_fire && current_gen[read_done_tag] == read_done_gen &&
          read_done_result != ReadClean && read_done_result != ReadErrors) begin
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

      if (kill_valid && current_gen[kill_tag] == kill_gen) begin
        active[kill_tag] <= 1'b0;
        step_open[kill_tag] <= 1'b0;
      end

      if (start_fire) begin
        active[start_tag] <= 1'b1;
        step_open[start_tag] <= 1'b0;
        outcome_sent[start_tag] <= 1'b0;
        current_gen[start_tag] <= start_gen;
        budget[start_tag] <= start_retry_budget;
        reads[start_tag] <= '0;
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
      !crc_ready && !outcome_valid && !alloc_valid && !discard_valid && !job_valid && !fcmd_valid);

  // handshakes hold
  outcome_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && !outcome_ready |=> outcome_valid &&
      $stable(
      {outcome_tag, outcome_gen, outcome_status, outcome_tier}
  ));

  job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  fcmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fcmd_valid && !fcmd_ready |=> fcmd_valid && $stable(
      fcmd
  ));

  alloc_held_unless_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready && !alloc_killed |=> alloc_valid &&
      $stable(
      {alloc_tag, alloc_gen, alloc_kind, alloc_tier}
  ));

  // queues never refuse a push
  fcmd_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) fcmd_push_valid |-> fcmd_push_ready);

  outcome_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_push_valid |-> outcome_push_ready);

  job_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push_valid |-> job_count < ($clog2(
      JobDepth + 1
  ))'(JobDepth));

  // ladder bounds
  reads_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> alloc_current && ReadCountWidth'(reads[alloc_tag]) <=
      ReadCountWidth'(budget[alloc_tag]));

  one_step_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_current |-> !step_open[alloc_tag]);

  one_outcome_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_fire && outcome_current |-> !outcome_sent[outcome_tag] && !step_open[outcome_tag]);

  // only what this release builds
  hard_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> alloc_kind == ReadKindHard && (alloc_tier == TierHard ||
      alloc_tier == TierRetry));

  no_soft_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job.op != JobSoft);

  hard_results_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done_valid |-> read_done_kind == ReadKindHard && read_done_result != ReadMerged);

  hard_decodes_only :
  assert property (@(posedge clk) disable iff (!rst_n) decode_valid |-> !decode_soft_job);

  offsets_on_page_levels :
  assert property (@(posedge clk) disable iff (!rst_n) fcmd_valid |-> !offsets_outside_levels);

  outcome_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid |-> (outcome_status == StatusUncorrectable && outcome_tier == TierFail) ||
      (outcome_status == StatusErased && outcome_tier <= TierRetry));

  // busy covers held work
  start_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !busy[start_tag]);

  busy_while_allocating :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> busy[alloc_tag]);

  busy_while_job_offered :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> busy[job.tag]);

  for (genvar tag = 0; tag < TagCount; tag++) begin : g_busy
    busy_while_step_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[tag] && step_open[tag] |-> busy[tag]);
  end

endmodule
