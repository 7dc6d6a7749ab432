module tvn_sched_checker #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    input logic [tvn_pkg::HardBufCount-1:0] is_free,
    input logic [tvn_pkg::HardBufCount-1:0] free_event,
    input logic alloc_fire,
    input tvn_pkg::hard_buf_t alloc_buf,
    input logic free_valid,
    input tvn_pkg::hard_buf_t free_buf,
    input logic write_valid,
    input tvn_pkg::hard_buf_t write_buf,
    input logic job_valid,
    input logic job_ready,
    input tvn_pkg::job_t job,
    input logic [tvn_pkg::HardBufCount-1:0] held,
    input logic [tvn_pkg::HardBufCount-1:0] hard_queued,
    input logic [tvn_pkg::HardBufCount-1:0] bypass_queued,
    input logic [tvn_pkg::HardBufCount-1:0] flipping,

    input logic load_read_en,
    input tvn_pkg::hard_buf_t load_buf,
    input logic bypass_read_en,
    input tvn_pkg::hard_buf_t bypass_buf,

    input logic map_valid,
    input logic map_ready,
    input logic map_slot,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] map_col,
    input logic map_last,
    input logic [Z*tvn_pkg::SoftCountWidth-1:0] map_cells,
    input logic [1:0] slot_free,
    input logic load_active,
    input logic load_streaming,
    input logic load_soft,
    input tvn_pkg::soft_buf_t load_soft_buf,

    input logic start_valid,
    input logic start_ready,
    input logic start_slot,
    input tvn_pkg::tag_t start_tag,
    input tvn_pkg::gen_t start_gen,
    input tvn_pkg::peer_mark_t start_peer,

    input logic soft_req_valid,
    input logic soft_req_ready,
    input tvn_pkg::soft_buf_t soft_req_buf,
    input logic soft_rsp_valid,
    input logic soft_release_valid,
    input tvn_pkg::soft_buf_t soft_release_buf,
    input tvn_pkg::tag_t soft_release_tag,
    input tvn_pkg::gen_t soft_release_gen,
    input logic [tvn_pkg::SoftBufCount-1:0] soft_queued,

    input logic flip_busy,
    input tvn_pkg::hard_buf_t flip_buf,
    input logic flip_result_valid,
    input logic flip_result_ready,
    input logic flip_result_success,
    input logic flip_result_killed,
    input logic [tvn_pkg::BfPassWidth-1:0] flip_result_passes,
    input logic [tvn_pkg::BfPassWidth-1:0] pass_cap,

    input logic ms_result_valid,
    input logic ms_result_ready,
    input logic result_valid,
    input logic result_ready,
    input tvn_pkg::tag_t result_tag,
    input tvn_pkg::gen_t result_gen,

    input logic stats_bf_valid,
    input logic [tvn_pkg::BfPassWidth-1:0] stats_bf_passes,
    input logic stats_ms_valid,
    input logic [tvn_pkg::IterWidth-1:0] stats_ms_iterations,

    input logic header_valid,
    input logic header_ready,
    input tvn_pkg::source_header_t header,
    input logic data_valid,
    input logic data_ready,
    input logic [Z-1:0] data,
    input logic data_last,
    input logic [$clog2(tvn_code_pkg::InfoCols)-1:0] bypass_col,

    input logic kill_valid,
    input tvn_pkg::tag_t kill_tag,
    input tvn_pkg::gen_t kill_gen
);
  import tvn_pkg::*;

  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);
  localparam logic [ColWidth-1:0] LastCol = ColWidth'(tvn_code_pkg::BaseCols - 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic job_fire;
  logic hard_job_fire;
  logic header_killed;
  logic start_killed;
  logic start_fire;
  logic map_fire;
  logic soft_req_fire;
  logic flip_result_fire;
  logic soft_last_fire;
  logic [TagCount-1:0] killed;
  gen_t killed_gen[TagCount];
  logic [SoftReadLatency-1:0] out_of_reset;
  logic [ColWidth-1:0] expected_col;
  logic release_owed;
  soft_buf_t owed_buf;
  tag_t owed_tag;
  gen_t owed_gen;

  assign job_fire = job_valid && job_ready;
  assign hard_job_fire = job_fire && job.op != JobSoft;
  assign header_killed = kill_valid && kill_tag == header.tag && kill_gen == header.gen;
  assign start_killed = kill_valid && kill_tag == start_tag && kill_gen == start_gen;
  assign start_fire = start_valid && start_ready;
  assign map_fire = map_valid && map_ready;
  assign soft_req_fire = soft_req_valid && soft_req_ready;
  assign flip_result_fire = flip_result_valid && flip_result_ready;
  assign soft_last_fire = map_fire && map_last && map_slot;

  // killed requests, until their tag comes back with a new job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed <= '0;
    end else begin
      if (job_fire) killed[job.tag] <= 1'b0;
      if (kill_valid) begin
        killed[kill_tag]     <= 1'b1;
        killed_gen[kill_tag] <= kill_gen;
      end
    end
  end

  // column order of every load
  always_ff @(posedge clk) begin
    if (!rst_n) expected_col <= '0;
    else if (start_fire) expected_col <= '0;
    else if (map_fire) expected_col <= expected_col + 1'b1;
  end

  // edges since reset, one bit each
  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset <= '0;
    else out_of_reset <= SoftReadLatency'({out_of_reset, 1'b1});
  end

  // soft buffer releases still owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_owed <= 1'b0;
    end else if (start_fire && start_slot) begin
      release_owed <= 1'b1;
      owed_buf <= load_soft_buf;
      owed_tag <= start_tag;
      owed_gen <= start_gen;
    end else if (soft_release_valid) begin
      release_owed <= 1'b0;
    end
  end

  // peer mark of each hard buffer's job
  peer_mark_t job_peer[HardBufCount];

  always_ff @(posedge clk) begin
    if (hard_job_fire) job_peer[job.hard_buf] <= job.peer;
  end

  // buffer ownership
  all_free_when_idle :
  assert property (idle |-> &is_free && !load_active && soft_queued == '0 && !release_owed);

  never_allocated_twice :
  assert property (alloc_fire |-> is_free[alloc_buf]);

  never_freed_twice :
  assert property ((free_event & is_free) == '0);

  release_names_held_buffer :
  assert property (free_valid |-> held[free_buf]);

  job_names_held_buffer :
  assert property (hard_job_fire |-> held[job.hard_buf]);

  write_names_held_buffer :
  assert property (write_valid |-> held[write_buf]);

  soft_job_names_free_entry :
  assert property (job_fire && job.op == JobSoft |-> !soft_queued[job.soft_buf]);

  // one access per buffer and cycle
  one_access_per_buffer :
  assert property (!(load_read_en && bypass_read_en && load_buf == bypass_buf) &&
                   !(write_valid && load_read_en && write_buf == load_buf) &&
                   !(write_valid && bypass_read_en && write_buf == bypass_buf));

  // start before columns
  start_on_free_slot :
  assert property (start_valid |-> slot_free[start_slot] && start_slot == load_soft);

  start_held_unless_killed :
  assert property (start_valid && !start_ready |=> start_valid && $stable(
      {start_slot, start_tag, start_gen}
  ) || start_killed);

  start_peer_of_job :
  assert property (start_valid |-> start_slot ? !start_peer.valid : start_peer == job_peer[load_buf]);

  columns_after_start :
  assert property (map_valid |-> load_streaming && map_slot == load_soft);

  columns_in_order :
  assert property (map_valid |-> map_col == expected_col && map_last == (map_col == LastCol));

  map_held :
  assert property (map_valid && !map_ready |=> map_valid && $stable(
      {map_slot, map_col, map_last, map_cells}
  ));

  // soft column reads
  soft_read_only_while_loading :
  assert property (soft_req_valid |-> load_streaming && load_soft && soft_req_buf == load_soft_buf);

  // A reset can cut short a read that fired in its first cycle, so the compare looks back
  // only over cycles out of reset.
  soft_response_latency :
  assert property (out_of_reset[SoftReadLatency-1] |-> soft_rsp_valid == $past(
      soft_req_fire, SoftReadLatency
  ));

  no_response_after_reset :
  assert property (!out_of_reset[SoftReadLatency-1] |-> !soft_rsp_valid);

  soft_release_once :
  assert property (soft_release_valid |-> release_owed && soft_release_buf == owed_buf &&
                   soft_release_tag == owed_tag && soft_release_gen == owed_gen);

  soft_release_after_load :
  assert property (out_of_reset[0] ? soft_release_valid == $past(
      soft_last_fire
  ) : !soft_release_valid);

  soft_load_owes_nothing :
  assert property (start_fire && start_slot |-> !release_owed || soft_release_valid);

  // bit-flipping decoder
  one_flipping_buffer :
  assert property ($onehot0(
      flipping
  ) && flip_busy == (flipping != '0) && (!flip_busy || flipping[flip_buf]));

  flip_result_hands_on :
  assert property (flip_result_fire |=> !flipping[$past(
      flip_buf
  )] && ($past(
      flip_result_killed
  ) ? is_free[$past(
      flip_buf
  )] : $past(
      flip_result_success
  ) ? bypass_queued[$past(
      flip_buf
  )] : hard_queued[$past(
      flip_buf
  )]));

  flip_passes_within_cap :
  assert property (flip_result_valid && !flip_result_killed |-> flip_result_passes <= pass_cap);

  pass_cap_in_range :
  assert property (pass_cap >= BfPassWidth'(1) && pass_cap <= BfPassWidth'(BfPassCapMax));

  // nothing killed reaches the output unit
  no_killed_header :
  assert property (header_valid |-> !header_killed &&
                   !(killed[header.tag] && killed_gen[header.tag] == header.gen));

  // statistics
  bf_event_per_decode :
  assert property (out_of_reset[0] ? stats_bf_valid == $past(
      flip_result_fire && !flip_result_killed
  ) : !stats_bf_valid);

  bf_event_passes :
  assert property (stats_bf_valid |-> stats_bf_passes == $past(flip_result_passes));

  ms_event_per_result :
  assert property (out_of_reset[0] ? stats_ms_valid == $past(
      ms_result_valid && ms_result_ready
  ) : !stats_ms_valid);

  ms_event_iterations :
  assert property (stats_ms_valid |-> stats_ms_iterations <= IterWidth'(IterCap));

  // handshakes
  load_waits_for_slot :
  assert property ($rose(load_active) |-> $past(slot_free[0] || slot_free[1]));

  result_held :
  assert property (result_valid && !result_ready |=> result_valid && $stable(
      {result_tag, result_gen}
  ));

  header_held_unless_killed :
  assert property (header_valid && !header_ready |=> header_valid && $stable(
      header
  ) || header_killed);

  header_peer_of_job :
  assert property (header_valid |-> !header.plain && header.peer == job_peer[bypass_buf]);

  last_on_final_column :
  assert property (data_valid |-> data_last == (&bypass_col));

  data_held :
  assert property (data_valid && !data_ready |=> data_valid && $stable({data, data_last}));

endmodule
