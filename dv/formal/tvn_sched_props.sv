module tvn_sched_props
  import tvn_pkg::*;
#(
    parameter int unsigned StateWidth = 3,
    parameter int unsigned SkidCountWidth = 2,
    localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols),
    localparam int unsigned InfoColWidth = $clog2(tvn_code_pkg::InfoCols)
) (
    input logic clk,
    input logic rst_n,

    input logic alloc_valid,
    input logic alloc_ready,
    input hard_buf_t alloc_buf,
    input logic write_valid,
    input hard_buf_t write_buf,
    input logic syndrome_valid,
    input hard_buf_t syndrome_buf,
    input logic free_valid,
    input hard_buf_t free_buf,
    input logic job_valid,
    input logic job_ready,
    input job_t job,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic map_ready,
    input logic data_ready,

    input logic [HardBufCount-1:0] is_free,
    input logic [HardBufCount-1:0] held,
    input logic [HardBufCount-1:0] free_event,
    input logic [HardBufCount-1:0][StateWidth-1:0] state,
    input logic [StateWidth-1:0] code_loading,
    input logic [StateWidth-1:0] code_bypassing,
    input logic load_busy,
    input logic load_streaming,
    input logic soft_idle,
    input hard_buf_t load_buf,
    input logic bypass_busy,
    input logic bypass_streaming,
    input hard_buf_t bypass_buf,

    input logic load_issuing,
    input logic [ColWidth-1:0] load_read_col,
    input logic load_in_flight,
    input logic [ColWidth-1:0] load_out_col,
    input logic [SkidCountWidth-1:0] load_skid_count,
    input logic bypass_issuing,
    input logic [InfoColWidth-1:0] bypass_read_col,
    input logic bypass_in_flight,
    input logic [InfoColWidth-1:0] bypass_out_col,
    input logic [SkidCountWidth-1:0] bypass_skid_count
);

  localparam int unsigned Buffers = HardBufCount;

  // ready cycles that a load or bypass stream may take, three beyond one per column
  localparam int unsigned LoadBound = tvn_code_pkg::BaseCols + 3;
  localparam int unsigned BypassBound = tvn_code_pkg::InfoCols + 3;
  localparam int unsigned BoundWidth = $clog2(LoadBound + 2);
  localparam int unsigned CountWidth = ColWidth + 1;

  logic alloc_fire;
  logic job_fire;
  logic job_queues;
  logic [Buffers-1:0] source_release;
  logic [Buffers-1:0] owned_by_source;
  logic [Buffers-1:0] owned_by_sched;
  logic [Buffers-1:0] owned;
  logic [Buffers-1:0] loading;
  logic [Buffers-1:0] bypassing;
  logic [BoundWidth-1:0] load_ready_cycles;
  logic [BoundWidth-1:0] bypass_ready_cycles;
  logic [CountWidth-1:0] load_issued;
  logic [CountWidth-1:0] bypass_issued;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign job_fire = job_valid && job_ready;
  assign job_queues = (job.op == JobHard || job.op == JobBypass) &&
      !(kill_valid && job.tag == kill_tag && job.gen == kill_gen);
  assign owned = owned_by_source | owned_by_sched;

  for (genvar b = 0; b < Buffers; b++) begin : g_class
    assign loading[b] = state[b] == code_loading;
    assign bypassing[b] = state[b] == code_bypassing;
    assign source_release[b] = (free_valid && free_buf == hard_buf_t'(b)) ||
        (job_fire && job.hard_buf == hard_buf_t'(b));
  end

  // syndrome unit and sequencer touch only the buffers they hold
  always_comb begin
    if (rst_n) begin
      assume (!write_valid || owned_by_source[write_buf]);
      assume (!syndrome_valid || owned_by_source[syndrome_buf]);
      assume (!free_valid || owned_by_source[free_buf]);
      assume (!job_valid || owned_by_source[job.hard_buf]);
      assume (!job_valid || job.op != JobSoft);
      assume (!(free_valid && job_valid && free_buf == job.hard_buf));
    end
  end

  // reference ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_by_source <= '0;
      owned_by_sched  <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (alloc_fire && alloc_buf == hard_buf_t'(b)) begin
          owned_by_source[b] <= 1'b1;
        end else if (free_valid && free_buf == hard_buf_t'(b)) begin
          owned_by_source[b] <= 1'b0;
        end else if (job_fire && job.hard_buf == hard_buf_t'(b)) begin
          owned_by_source[b] <= 1'b0;
          owned_by_sched[b]  <= job_queues;
        end else if (owned_by_sched[b] && free_event[b]) begin
          owned_by_sched[b] <= 1'b0;
        end
      end
    end
  end

  // exclusive ownership
  always_comb begin
    if (rst_n) begin
      one_owner : assert ((owned_by_source & owned_by_sched) == '0);
      never_allocated_twice : assert (!alloc_fire || !owned[alloc_buf]);
      never_freed_while_free : assert ((free_event & ~owned) == '0);
      source_buffer_kept : assert ((free_event & owned_by_source & ~source_release) == '0);
      free_matches_owners : assert (is_free == ~owned);
      held_matches_source : assert (held == owned_by_source);
      alloc_ready_while_free : assert (alloc_ready == (owned != '1));
    end else begin
      closed_in_reset : assert (!alloc_ready && !job_ready);
    end
  end

  // nothing lost, every scheduler buffer has an engine that frees it
  always_comb begin
    if (rst_n) begin
      one_loading : assert ($countones(loading) <= 1);
      one_bypassing : assert ($countones(bypassing) <= 1);
      loading_has_engine : assert (loading == '0 || (load_busy && loading[load_buf]));
      bypassing_has_engine : assert (bypassing == '0 || (bypass_busy && bypassing[bypass_buf]));
      load_engine_has_buffer : assert (!load_busy || loading != '0);
      no_soft_work : assert (soft_idle);
      bypass_engine_has_buffer : assert (!bypass_busy || bypassing != '0);
    end
  end

  // reachability of the paths above
  always_comb begin
    if (rst_n) begin
      cover (owned == '1);
      cover (loading != '0);
      cover ((free_event & bypassing) != '0);
      cover ((free_event & owned_by_sched & ~loading & ~bypassing) != '0);
    end
  end

  // stream progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_ready_cycles   <= '0;
      bypass_ready_cycles <= '0;
    end else begin
      if (!load_streaming) load_ready_cycles <= '0;
      else if (map_ready && load_ready_cycles != '1) load_ready_cycles <= load_ready_cycles + 1'b1;

      if (!bypass_streaming) bypass_ready_cycles <= '0;
      else if (data_ready && bypass_ready_cycles != '1) begin
        bypass_ready_cycles <= bypass_ready_cycles + 1'b1;
      end
    end
  end

  // column accounting of both readers
  assign load_issued = load_issuing ? CountWidth'(load_read_col) : CountWidth'(tvn_code_pkg::BaseCols);
  assign bypass_issued = bypass_issuing ? CountWidth'(bypass_read_col) :
      CountWidth'(tvn_code_pkg::InfoCols);

  always_comb begin
    if (rst_n && !load_streaming) begin
      load_reader_idle : assert (!load_issuing && !load_in_flight && load_skid_count == '0);
    end
    if (rst_n && !bypass_streaming) begin
      bypass_reader_idle : assert (!bypass_issuing && !bypass_in_flight && bypass_skid_count == '0);
    end
    if (rst_n && load_streaming) begin
      load_column_in_range :
      assert (!load_issuing || load_read_col < ColWidth'(tvn_code_pkg::BaseCols));
      load_output_in_range : assert (load_out_col < ColWidth'(tvn_code_pkg::BaseCols));
      load_columns_accounted :
      assert (load_issued == CountWidth'(load_out_col) +
          CountWidth'(load_skid_count) + CountWidth'(load_in_flight));
      load_ready_cycles_used : assert (load_ready_cycles <= BoundWidth'(load_out_col) + 2'd2);
    end
    if (rst_n && bypass_streaming) begin
      bypass_column_in_range :
      assert (!bypass_issuing ||
          CountWidth'(bypass_read_col) < CountWidth'(tvn_code_pkg::InfoCols));
      bypass_columns_accounted :
      assert (bypass_issued == CountWidth'(bypass_out_col) +
          CountWidth'(bypass_skid_count) + CountWidth'(bypass_in_flight));
      bypass_ready_cycles_used : assert (bypass_ready_cycles <= BoundWidth'(bypass_out_col) + 2'd2);
    end
  end

  always_comb begin
    if (rst_n) begin
      load_within_bound : assert (load_ready_cycles <= BoundWidth'(LoadBound));
      bypass_within_bound : assert (bypass_ready_cycles <= BoundWidth'(BypassBound));
    end
  end

endmodule
