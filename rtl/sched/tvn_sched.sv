module tvn_sched #(
    parameter int unsigned Z = 512,
    parameter bit EnableBitFlip = 1'b0
) (
    input logic clk,
    input logic rst_n,
    tvn_hard_buf_if.sched hard_buf,
    tvn_job_if.sched job,
    tvn_decode_result_if.sched decode_result,
    tvn_map_if.source map,
    tvn_ms_ctrl_if.sched ms_ctrl,
    tvn_source_if.source bypass,
    tvn_soft_read_if.sched soft_read,
    tvn_stats_if.sched stats,
    tvn_config_if.unit config_bus,
    tvn_kill_if.unit kill
);
  import tvn_pkg::*;

  localparam int unsigned Buffers = HardBufCount;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned InfoCols = tvn_code_pkg::InfoCols;
  localparam int unsigned ColWidth = $clog2(Cols);
  localparam int unsigned InfoColWidth = $clog2(InfoCols);
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned FlipSets = 2;
  localparam int unsigned PassWidth = BfPassWidth;
  localparam int unsigned SoftRecordWidth = $bits(
      depth_e
  ) + PageTypeWidth + WlGroupWidth + 32 + IterWidth;

  typedef enum logic [2:0] {
    BufFree = 3'd0,
    BufHeld = 3'd1,
    BufHardQueued = 3'd2,
    BufBypassQueued = 3'd3,
    BufLoading = 3'd4,
    BufBypassing = 3'd5,
    BufFlipQueued = 3'd6,
    BufFlipping = 3'd7
  } buf_state_e;

  typedef enum logic [1:0] {
    LoadIdle   = 2'd0,
    LoadStart  = 2'd1,
    LoadStream = 2'd2
  } load_state_e;

  typedef enum logic [1:0] {
    BypassIdle   = 2'd0,
    BypassHeader = 2'd1,
    BypassStream = 2'd2
  } bypass_state_e;

  // job fields kept per buffer
  typedef struct packed {
    tag_t tag;
    gen_t gen;
    logic [PageTypeWidth-1:0] page_type;
    logic [WlGroupWidth-1:0] wl_group;
    logic [31:0] seed;
    logic [IterWidth-1:0] iter_limit;
  } record_t;

  buf_state_e state[Buffers];
  record_t record[Buffers];
  logic [Buffers-1:0][Buffers-1:0] older;

  logic [Buffers-1:0] is_free;
  logic [Buffers-1:0] hard_queued;
  logic [Buffers-1:0] bypass_queued;
  logic [Buffers-1:0] kill_hit;
  logic [Buffers-1:0] hard_oldest;
  logic [Buffers-1:0] bypass_oldest;
  logic [Buffers-1:0] flip_queued;
  logic [Buffers-1:0] flip_oldest;

  logic alloc_fire;
  logic job_fire;
  logic hard_job_fire;
  logic soft_job_fire;
  logic job_killed;
  logic hard_go;
  logic hard_waiting;
  logic soft_go;
  logic load_pick;
  logic load_pick_soft;
  logic bypass_pick;
  hard_buf_t hard_pick_buf;
  hard_buf_t bypass_pick_buf;
  hard_buf_t flip_pick_buf;

  load_state_e load_state;
  logic load_soft;
  hard_buf_t load_buf;
  soft_buf_t load_soft_buf;
  depth_e load_depth;
  record_t load_record;
  logic load_kill;
  logic load_abort;
  logic load_read_en;
  logic load_read_valid;
  logic [ColWidth-1:0] load_read_col;
  logic [Z-1:0] load_read_data;
  logic load_out_valid;
  logic [Z-1:0] load_data;
  logic [ColWidth-1:0] load_out_col;
  logic load_out_last;
  logic load_last_fire;
  logic start_fire;

  // soft jobs and their column reads from the assembler
  logic soft_pick_valid;
  soft_buf_t soft_pick_buf;
  tag_t soft_pick_tag;
  gen_t soft_pick_gen;
  logic [SoftRecordWidth-1:0] soft_pick_record;
  logic [TagCount-1:0] soft_busy;
  logic soft_out_valid;
  logic [Z*SoftCountWidth-1:0] soft_data;
  logic [ColWidth-1:0] soft_out_col;
  logic soft_out_last;
  logic soft_release_valid;
  soft_buf_t soft_release_buf;
  tag_t soft_release_tag;
  gen_t soft_release_gen;

  logic [PassWidth-1:0] pass_cap;

  bypass_state_e bypass_state;
  hard_buf_t bypass_buf;
  tag_t bypass_tag;
  gen_t bypass_gen;
  logic [31:0] bypass_seed;
  logic bypass_withdraw;
  logic bypass_header_fire;
  logic bypass_read_en;
  logic bypass_read_valid;
  logic [InfoColWidth-1:0] bypass_read_col;
  logic [Z-1:0] bypass_read_data;
  logic bypass_last_fire;

  logic [Z-1:0] buffer_rdata[Buffers];
  logic [Z-1:0] syndrome_rdata[Buffers];

  // bit-flipping decoder
  logic flip_pick;
  hard_buf_t flip_buf;
  logic flip_start_ready;
  logic flip_syndrome_read_en;
  logic [RowWidth-1:0] flip_syndrome_read_row;
  logic [Z-1:0] flip_syndrome_read_data;
  logic flip_result_valid;
  logic flip_result_ready;
  tag_t flip_result_tag;
  gen_t flip_result_gen;
  logic flip_result_set;
  logic flip_result_success;
  logic flip_result_killed;
  logic [PassWidth-1:0] flip_result_passes;
  logic [CorrCountWidth-1:0] flip_result_corrected;
  logic flip_kill_now;
  logic flip_report;
  logic flip_result_fire;
  logic flip_report_fire;
  logic flip_release_valid;
  logic flip_release_set;
  logic [FlipSets-1:0] release_request;
  logic [FlipSets-1:0] release_pending;
  logic mask_read_en;
  logic [Z-1:0] mask_read_data;
  logic flip_busy;
  tag_t flip_busy_tag;

  // decoded codeword kept per buffer for the bypass source
  logic flip_ok[Buffers];
  logic flip_set[Buffers];
  logic [PassWidth-1:0] flip_passes[Buffers];
  logic [CorrCountWidth-1:0] flip_corrected[Buffers];

  logic bypass_flip;
  logic bypass_set;
  logic [PassWidth-1:0] bypass_passes;
  logic [CorrCountWidth-1:0] bypass_corrected;

  // observed only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [Buffers-1:0] held;
  logic [Buffers-1:0] free_event;
  logic load_active;
  logic [InfoColWidth-1:0] bypass_col;
  logic [SoftBufCount-1:0] soft_queued;
  logic [Buffers-1:0] flipping;
  logic load_streaming;
  // verilator lint_on UNUSEDSIGNAL

  logic ms_result_fire;
  logic result_valid;
  tag_t result_tag;
  gen_t result_gen;
  logic result_soft;
  logic result_success;
  logic [IterWidth-1:0] result_iterations;

  // buffer classes
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      is_free[b] = state[b] == BufFree;
      held[b] = state[b] == BufHeld;
      hard_queued[b] = state[b] == BufHardQueued;
      bypass_queued[b] = state[b] == BufBypassQueued;
      flip_queued[b] = state[b] == BufFlipQueued;
      flipping[b] = state[b] == BufFlipping;
      kill_hit[b] = kill.valid && record[b].tag == kill.tag && record[b].gen == kill.gen;
    end
  end

  // allocation, lowest free buffer first
  always_comb begin
    hard_buf.alloc_buf = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (is_free[b]) begin
        hard_buf.alloc_buf = hard_buf_t'(b);
      end
    end
  end

  assign hard_buf.alloc_ready = rst_n && |is_free;
  assign alloc_fire = hard_buf.alloc_valid && hard_buf.alloc_ready;

  // job intake
  assign job.ready = rst_n;
  assign job_fire = job.valid && job.ready;
  assign hard_job_fire = job_fire && job.job.op != JobSoft;
  assign soft_job_fire = job_fire && job.job.op == JobSoft;
  assign job_killed = kill.valid && job.job.tag == kill.tag && job.job.gen == kill.gen;

  // oldest job of each queue
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      hard_oldest[b]   = hard_queued[b];
      bypass_oldest[b] = bypass_queued[b];
      flip_oldest[b]   = flip_queued[b];
      for (int other = 0; other < Buffers; other++) begin
        if (other != b && older[other][b]) begin
          if (hard_queued[other]) hard_oldest[b] = 1'b0;
          if (bypass_queued[other]) bypass_oldest[b] = 1'b0;
          if (flip_queued[other]) flip_oldest[b] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    hard_pick_buf   = '0;
    bypass_pick_buf = '0;
    flip_pick_buf   = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (hard_oldest[b]) hard_pick_buf = hard_buf_t'(b);
      if (bypass_oldest[b]) bypass_pick_buf = hard_buf_t'(b);
      if (flip_oldest[b]) flip_pick_buf = hard_buf_t'(b);
    end
  end

  // A soft load is held back while any live hard job waits for slot H, even in a cycle when
  // the oldest hard job is killed, because a soft load would then block the map port for 72 columns.
  assign hard_go = |hard_oldest && !kill_hit[hard_pick_buf] && ms_ctrl.slot_free[0];
  assign hard_waiting = |(hard_queued & ~kill_hit) && ms_ctrl.slot_free[0];
  assign soft_go = soft_pick_valid && ms_ctrl.slot_free[1] && !hard_waiting;
  assign load_pick = load_state == LoadIdle && (hard_go || soft_go);
  assign load_pick_soft = !hard_go;
  assign bypass_pick = bypass_state == BypassIdle && |bypass_oldest && !kill_hit[bypass_pick_buf];

  // the decoder ignores a kill in its start cycle, so a killed job is never started
  assign flip_pick = |flip_oldest && !kill_hit[flip_pick_buf] && flip_start_ready;

  // buffer ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < Buffers; b++) begin
        state[b] <= BufFree;
      end
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        case (state[b])
          BufFree: begin
            if (alloc_fire && hard_buf.alloc_buf == hard_buf_t'(b)) state[b] <= BufHeld;
          end
          BufHeld: begin
            if (hard_buf.free_valid && hard_buf.free_buf == hard_buf_t'(b)) begin
              state[b] <= BufFree;
            end else if (hard_job_fire && job.job.hard_buf == hard_buf_t'(b)) begin
              case (job.job.op)
                JobRelease: state[b] <= BufFree;
                JobBypass: state[b] <= job_killed ? BufFree : BufBypassQueued;
                JobHard: begin
                  if (job_killed) state[b] <= BufFree;
                  else state[b] <= EnableBitFlip ? BufFlipQueued : BufHardQueued;
                end
                default: state[b] <= BufHeld;
              endcase
            end
          end
          BufHardQueued: begin
            if (kill_hit[b]) state[b] <= BufFree;
            else if (load_pick && !load_pick_soft && hard_pick_buf == hard_buf_t'(b)) begin
              state[b] <= BufLoading;
            end
          end
          BufBypassQueued: begin
            if (kill_hit[b]) state[b] <= BufFree;
            else if (bypass_pick && bypass_pick_buf == hard_buf_t'(b)) state[b] <= BufBypassing;
          end
          BufLoading: begin
            if (load_last_fire || load_abort) state[b] <= BufFree;
          end
          BufBypassing: begin
            if (bypass_withdraw || bypass_last_fire) state[b] <= BufFree;
          end
          BufFlipQueued: begin
            if (kill_hit[b]) state[b] <= BufFree;
            else if (flip_pick && flip_pick_buf == hard_buf_t'(b)) state[b] <= BufFlipping;
          end
          BufFlipping: begin
            if (flip_result_fire && flip_buf == hard_buf_t'(b)) begin
              if (flip_result_killed) state[b] <= BufFree;
              else if (flip_result_success) state[b] <= BufBypassQueued;
              else state[b] <= BufHardQueued;
            end
          end
          default: state[b] <= BufFree;
        endcase
      end
    end
  end

  // queue age, a new job is younger than every other
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else if (hard_job_fire) begin
      for (int other = 0; other < Buffers; other++) begin
        older[job.job.hard_buf][other] <= 1'b0;
        older[other][job.job.hard_buf] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flip_report_fire) begin
      flip_ok[flip_buf] <= 1'b1;
      flip_set[flip_buf] <= flip_result_set;
      flip_passes[flip_buf] <= flip_result_passes;
      flip_corrected[flip_buf] <= flip_result_corrected;
    end
    if (hard_job_fire) begin
      flip_ok[job.job.hard_buf] <= 1'b0;
      record[job.job.hard_buf] <= '{
          tag: job.job.tag,
          gen: job.job.gen,
          page_type: job.job.page_type,
          wl_group: job.job.wl_group,
          seed: job.job.seed,
          iter_limit: job.job.iter_limit
      };
    end
  end

  // frees of this cycle, for the checker
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      free_event[b] = 1'b0;
      case (state[b])
        BufHeld: begin
          free_event[b] = (hard_buf.free_valid && hard_buf.free_buf == hard_buf_t'(b)) ||
              (hard_job_fire && job.job.hard_buf == hard_buf_t'(b) &&
               (job.job.op == JobRelease || ((job.job.op == JobBypass || job.job.op == JobHard) &&
                job_killed)));
        end
        BufHardQueued, BufBypassQueued, BufFlipQueued: free_event[b] = kill_hit[b];
        BufFlipping: begin
          free_event[b] = flip_result_fire && flip_result_killed && flip_buf == hard_buf_t'(b);
        end
        BufLoading: free_event[b] = load_last_fire || load_abort;
        BufBypassing: free_event[b] = bypass_withdraw || bypass_last_fire;
        default: free_event[b] = 1'b0;
      endcase
    end
  end

  // codeword and syndrome stores
  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    logic write_hit;
    logic load_hit;
    logic bypass_hit;
    logic [ColWidth-1:0] addr;
    logic syndrome_hit;
    logic flip_read_hit;

    assign write_hit = hard_buf.write_valid && hard_buf.write_buf == hard_buf_t'(b);
    assign load_hit = load_read_en && load_buf == hard_buf_t'(b);
    assign bypass_hit = bypass_read_en && bypass_buf == hard_buf_t'(b);
    assign addr = write_hit ? hard_buf.write_col : load_hit ? load_read_col :
        ColWidth'(bypass_read_col);

    tvn_ram_sp #(
        .Width(Z),
        .Depth(Cols)
    ) u_codeword (
        .clk(clk),
        .en(write_hit || load_hit || bypass_hit),
        .we(write_hit),
        .addr(addr),
        .wdata(hard_buf.write_data),
        .rdata(buffer_rdata[b])
    );

    assign syndrome_hit  = hard_buf.syndrome_valid && hard_buf.syndrome_buf == hard_buf_t'(b);
    assign flip_read_hit = flip_syndrome_read_en && flip_buf == hard_buf_t'(b);

    tvn_ram_sp #(
        .Width(Z),
        .Depth(Rows)
    ) u_syndrome (
        .clk(clk),
        .en(syndrome_hit || flip_read_hit),
        .we(syndrome_hit),
        .addr(syndrome_hit ? hard_buf.syndrome_row : flip_syndrome_read_row),
        .wdata(hard_buf.syndrome_data),
        .rdata(syndrome_rdata[b])
    );
  end

  assign load_read_data = buffer_rdata[load_buf];
  assign bypass_read_data = bypass_flip ? buffer_rdata[bypass_buf] ^ mask_read_data :
      buffer_rdata[bypass_buf];
  assign flip_syndrome_read_data = syndrome_rdata[flip_buf];

  // bit-flipping pass ahead of the core
  always_ff @(posedge clk) begin
    if (flip_pick) flip_buf <= flip_pick_buf;
  end

  // a kill that meets a waiting result holds it back one cycle, so it returns as killed
  assign flip_kill_now = kill.valid && kill.tag == flip_result_tag && kill.gen == flip_result_gen;
  assign flip_report = flip_result_valid && flip_result_success && !flip_result_killed;
  assign flip_result_ready = rst_n && !flip_kill_now && !(flip_report && result_valid);
  assign flip_result_fire = flip_result_valid && flip_result_ready;
  assign flip_report_fire = flip_result_fire && flip_report;

  // mask sets go back one a cycle
  always_comb begin
    release_request = '0;
    if (bypass_flip && (bypass_withdraw || bypass_last_fire)) begin
      release_request[bypass_set] = 1'b1;
    end
    for (int b = 0; b < Buffers; b++) begin
      if (state[b] == BufBypassQueued && kill_hit[b] && flip_ok[b]) begin
        release_request[flip_set[b]] = 1'b1;
      end
    end
  end

  assign flip_release_valid = |release_pending;
  assign flip_release_set   = !release_pending[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_pending <= '0;
    end else begin
      release_pending <= release_request |
          (release_pending & ~(flip_release_valid ? FlipSets'(1) << flip_release_set : '0));
    end
  end

  assign mask_read_en = bypass_read_en && bypass_flip;

  // pass cap, clamped to 1..8
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_cap <= PassWidth'(BfPassCapMax);
    end else if (config_bus.cfg.bf_pass_cap == '0) begin
      pass_cap <= PassWidth'(1);
    end else if (config_bus.cfg.bf_pass_cap > PassWidth'(BfPassCapMax)) begin
      pass_cap <= PassWidth'(BfPassCapMax);
    end else begin
      pass_cap <= config_bus.cfg.bf_pass_cap;
    end
  end

  if (EnableBitFlip) begin : g_bit_flip
    // verilator lint_off UNUSEDSIGNAL
    logic result_solved;
    hard_buf_t result_buf;
    // verilator lint_on UNUSEDSIGNAL

    tvn_bf #(
        .Z(Z)
    ) u_bf (
        .clk(clk),
        .rst_n(rst_n),
        .start_valid(flip_pick),
        .start_ready(flip_start_ready),
        .start_tag(record[flip_pick_buf].tag),
        .start_gen(record[flip_pick_buf].gen),
        .start_buf(flip_pick_buf),
        .pass_cap(pass_cap),
        .syndrome_read_en(flip_syndrome_read_en),
        .syndrome_read_row(flip_syndrome_read_row),
        .syndrome_read_data(flip_syndrome_read_data),
        .kill_valid(kill.valid),
        .kill_tag(kill.tag),
        .kill_gen(kill.gen),
        .result_valid(flip_result_valid),
        .result_ready(flip_result_ready),
        .result_tag(flip_result_tag),
        .result_gen(flip_result_gen),
        .result_buf(result_buf),
        .result_set(flip_result_set),
        .result_success(flip_result_success),
        .result_killed(flip_result_killed),
        .result_solved(result_solved),
        .result_passes(flip_result_passes),
        .result_corrected(flip_result_corrected),
        .release_valid(flip_release_valid),
        .release_set(flip_release_set),
        .mask_read_en(mask_read_en),
        .mask_read_set(bypass_set),
        .mask_read_col(ColWidth'(bypass_read_col)),
        .mask_read_data(mask_read_data),
        .busy(flip_busy),
        .busy_tag(flip_busy_tag)
    );
  end else begin : g_no_bit_flip
    // verilator lint_off UNUSEDSIGNAL
    logic unused_flip;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_flip = ^{flip_syndrome_read_data, mask_read_en, pass_cap};
    assign flip_start_ready = 1'b0;
    assign flip_syndrome_read_en = 1'b0;
    assign flip_syndrome_read_row = '0;
    assign flip_result_valid = 1'b0;
    assign flip_result_tag = '0;
    assign flip_result_gen = '0;
    assign flip_result_set = 1'b0;
    assign flip_result_success = 1'b0;
    assign flip_result_killed = 1'b0;
    assign flip_result_passes = '0;
    assign flip_result_corrected = '0;
    assign mask_read_data = '0;
    assign flip_busy = 1'b0;
    assign flip_busy_tag = '0;
  end

  // loads: start first, then the 72 columns
  assign load_kill  = kill.valid && kill.tag == load_record.tag && kill.gen == load_record.gen;
  assign load_abort = load_state == LoadStart && load_kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state <= LoadIdle;
    end else begin
      case (load_state)
        LoadIdle: begin
          if (load_pick) load_state <= LoadStart;
        end
        LoadStart: begin
          if (load_abort) load_state <= LoadIdle;
          else if (start_fire) load_state <= LoadStream;
        end
        LoadStream: begin
          if (load_last_fire) load_state <= LoadIdle;
        end
        default: load_state <= LoadIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load_pick) begin
      load_soft <= load_pick_soft;
      if (load_pick_soft) begin
        load_soft_buf <= soft_pick_buf;
        {load_depth, load_record.page_type, load_record.wl_group, load_record.seed,
         load_record.iter_limit} <= soft_pick_record;
        load_record.tag <= soft_pick_tag;
        load_record.gen <= soft_pick_gen;
      end else begin
        load_buf <= hard_pick_buf;
        load_depth <= DepthHard;
        load_record <= record[hard_pick_buf];
      end
    end
  end

  // the start is withdrawn in a kill cycle, so the core never starts a killed job
  assign ms_ctrl.start_valid = load_state == LoadStart && !load_kill;
  assign ms_ctrl.start_slot = load_soft;
  assign ms_ctrl.start_tag = load_record.tag;
  assign ms_ctrl.start_gen = load_record.gen;
  assign ms_ctrl.start_seed = load_record.seed;
  assign ms_ctrl.start_limit = load_record.iter_limit;
  assign start_fire = ms_ctrl.start_valid && ms_ctrl.start_ready;

  // hard columns from the codeword store
  always_ff @(posedge clk) begin
    if (!rst_n) load_read_valid <= 1'b0;
    else load_read_valid <= load_read_en;
  end

  tvn_sched_reader #(
      .Width  (Z),
      .Columns(Cols),
      .Latency(1)
  ) u_load_reader (
      .clk(clk),
      .rst_n(rst_n),
      .start(start_fire && !load_soft),
      .read_en(load_read_en),
      .read_ready(1'b1),
      .read_col(load_read_col),
      .read_valid(load_read_valid),
      .read_data(load_read_data),
      .out_valid(load_out_valid),
      .out_ready(map.ready && !load_soft),
      .out_data(load_data),
      .out_col(load_out_col),
      .out_last(load_out_last)
  );

  // soft columns from the assembler
  tvn_sched_soft_queue #(
      .RecordWidth(SoftRecordWidth)
  ) u_soft_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(soft_job_fire && !job_killed),
      .push_buf(job.job.soft_buf),
      .push_tag(job.job.tag),
      .push_gen(job.job.gen),
      .push_record({
        job.job.depth, job.job.page_type, job.job.wl_group, job.job.seed, job.job.iter_limit
      }),
      .kill_valid(kill.valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .pick_valid(soft_pick_valid),
      .take(load_pick && load_pick_soft),
      .pick_buf(soft_pick_buf),
      .pick_tag(soft_pick_tag),
      .pick_gen(soft_pick_gen),
      .pick_record(soft_pick_record),
      .queued(soft_queued),
      .busy(soft_busy)
  );

  tvn_sched_reader #(
      .Width  (Z * SoftCountWidth),
      .Columns(Cols),
      .Latency(SoftReadLatency)
  ) u_soft_reader (
      .clk(clk),
      .rst_n(rst_n),
      .start(start_fire && load_soft),
      .read_en(soft_read.req_valid),
      .read_ready(soft_read.req_ready),
      .read_col(soft_read.req_col),
      .read_valid(soft_read.rsp_valid),
      .read_data(soft_read.rsp_cells),
      .out_valid(soft_out_valid),
      .out_ready(map.ready && load_soft),
      .out_data(soft_data),
      .out_col(soft_out_col),
      .out_last(soft_out_last)
  );

  assign soft_read.req_buf = load_soft_buf;

  // a killed soft load still releases, and the assembler ignores a release from a stale owner
  always_ff @(posedge clk) begin
    if (!rst_n) soft_release_valid <= 1'b0;
    else soft_release_valid <= load_last_fire && load_soft;
  end

  always_ff @(posedge clk) begin
    if (load_last_fire) begin
      soft_release_buf <= load_soft_buf;
      soft_release_tag <= load_record.tag;
      soft_release_gen <= load_record.gen;
    end
  end

  assign soft_read.release_valid = soft_release_valid;
  assign soft_read.release_buf = soft_release_buf;
  assign soft_read.release_tag = soft_release_tag;
  assign soft_read.release_gen = soft_release_gen;

  // toward the mapper
  assign load_active = load_state != LoadIdle;
  assign load_streaming = load_state == LoadStream;
  assign map.valid = load_soft ? soft_out_valid : load_out_valid;
  assign map.col = load_soft ? soft_out_col : load_out_col;
  assign map.last = load_soft ? soft_out_last : load_out_last;
  assign load_last_fire = map.valid && map.ready && map.last;

  assign map.slot = load_soft;
  assign map.depth = load_depth;
  assign map.page_type = load_record.page_type;
  assign map.wl_group = load_record.wl_group;

  always_comb begin
    map.cells = '0;
    if (load_soft) begin
      map.cells = soft_data;
    end else begin
      for (int lane = 0; lane < Z; lane++) begin
        map.cells[lane*SoftCountWidth] = load_data[lane];
      end
    end
  end

  // bypass source
  assign bypass_withdraw = bypass_state == BypassHeader && kill.valid &&
      kill.tag == bypass_tag && kill.gen == bypass_gen;
  assign bypass.header_valid = bypass_state == BypassHeader && !bypass_withdraw;
  assign bypass.header = '{
          tag: bypass_tag,
          gen: bypass_gen,
          soft_job: 1'b0,
          seed: bypass_seed,
          iterations: bypass_flip ? IterWidth'(bypass_passes) : '0
      };
  assign bypass_header_fire = bypass.header_valid && bypass.header_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_state <= BypassIdle;
    end else begin
      case (bypass_state)
        BypassIdle: begin
          if (bypass_pick) bypass_state <= BypassHeader;
        end
        BypassHeader: begin
          if (bypass_withdraw) bypass_state <= BypassIdle;
          else if (bypass_header_fire) bypass_state <= BypassStream;
        end
        BypassStream: begin
          if (bypass_last_fire) bypass_state <= BypassIdle;
        end
        default: bypass_state <= BypassIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (bypass_pick) begin
      bypass_buf <= bypass_pick_buf;
      bypass_tag <= record[bypass_pick_buf].tag;
      bypass_gen <= record[bypass_pick_buf].gen;
      bypass_seed <= record[bypass_pick_buf].seed;
      bypass_flip <= flip_ok[bypass_pick_buf];
      bypass_set <= flip_set[bypass_pick_buf];
      bypass_passes <= flip_passes[bypass_pick_buf];
      bypass_corrected <= flip_corrected[bypass_pick_buf];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) bypass_read_valid <= 1'b0;
    else bypass_read_valid <= bypass_read_en;
  end

  tvn_sched_reader #(
      .Width  (Z),
      .Columns(InfoCols),
      .Latency(1)
  ) u_bypass_reader (
      .clk(clk),
      .rst_n(rst_n),
      .start(bypass_header_fire),
      .read_en(bypass_read_en),
      .read_ready(1'b1),
      .read_col(bypass_read_col),
      .read_valid(bypass_read_valid),
      .read_data(bypass_read_data),
      .out_valid(bypass.data_valid),
      .out_ready(bypass.data_ready),
      .out_data(bypass.data),
      .out_col(bypass_col),
      .out_last(bypass.data_last)
  );

  assign bypass.corrected = bypass_flip ? bypass_corrected : '0;
  assign bypass_last_fire = bypass.data_valid && bypass.data_ready && bypass.data_last;

  // decode results, registered toward the sequencer
  assign ms_ctrl.result_ready = rst_n && !result_valid && !flip_report;
  assign ms_result_fire = ms_ctrl.result_valid && ms_ctrl.result_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else if (ms_result_fire || flip_report_fire) begin
      result_valid <= 1'b1;
    end else if (decode_result.ready) begin
      result_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flip_report_fire) begin
      result_tag <= flip_result_tag;
      result_gen <= flip_result_gen;
      result_soft <= 1'b0;
      result_success <= 1'b1;
      result_iterations <= IterWidth'(flip_result_passes);
    end else if (ms_result_fire) begin
      result_tag <= ms_ctrl.result_tag;
      result_gen <= ms_ctrl.result_gen;
      result_soft <= ms_ctrl.result_slot;
      result_success <= ms_ctrl.result_success;
      result_iterations <= ms_ctrl.result_iterations;
    end
  end

  assign decode_result.valid = result_valid;
  assign decode_result.tag = result_tag;
  assign decode_result.gen = result_gen;
  assign decode_result.soft_job = result_soft;
  assign decode_result.success = result_success;
  assign decode_result.iterations = result_iterations;

  // statistics events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats.bf_valid <= 1'b0;
      stats.ms_valid <= 1'b0;
    end else begin
      stats.bf_valid <= flip_result_fire && !flip_result_killed;
      stats.ms_valid <= ms_result_fire;
    end
  end

  always_ff @(posedge clk) begin
    stats.bf_passes <= flip_result_passes;
    stats.ms_iterations <= ms_ctrl.result_iterations;
  end

  // tags with work here
  always_comb begin
    kill.busy = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (!is_free[b] && state[b] != BufHeld) kill.busy[record[b].tag] = 1'b1;
    end
    if (load_state != LoadIdle) kill.busy[load_record.tag] = 1'b1;
    if (soft_release_valid) kill.busy[soft_release_tag] = 1'b1;
    kill.busy = kill.busy | soft_busy;
    if (bypass_state != BypassIdle) kill.busy[bypass_tag] = 1'b1;
    if (result_valid) kill.busy[result_tag] = 1'b1;
    if (flip_busy) kill.busy[flip_busy_tag] = 1'b1;
  end

endmodule
