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

  // job fields kept per buffer
  typedef struct packed {
    tag_t tag;
    gen_t gen;
    logic [PageTypeWidth-1:0] page_type;
    logic [WlGroupWidth-1:0] wl_group;
    logic [31:0] seed;
    logic [IterWidth-1:0] iter_limit;
    peer_mark_t peer;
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
  logic hard_take;
  logic hard_done;
  logic bypass_pick;
  hard_buf_t hard_pick_buf;
  hard_buf_t bypass_pick_buf;
  hard_buf_t flip_pick_buf;

  hard_buf_t load_buf;
  logic load_read_en;
  logic [ColWidth-1:0] load_read_col;
  logic [Z-1:0] load_read_data;
  logic [TagCount-1:0] load_busy;
  logic load_soft;
  soft_buf_t load_soft_buf;

  logic [PassWidth-1:0] pass_cap;

  logic bypass_idle;
  hard_buf_t bypass_buf;
  tag_t bypass_tag;
  logic bypass_withdraw;
  logic bypass_read_en;
  logic [InfoColWidth-1:0] bypass_read_col;
  logic [Z-1:0] bypass_read_data;
  logic bypass_last_fire;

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
  logic flip_report;
  logic flip_result_fire;
  logic flip_report_fire;
  logic [FlipSets-1:0] queued_release;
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
  peer_mark_t result_peer;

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

  assign hard_go = |hard_oldest && !kill_hit[hard_pick_buf] && ms_ctrl.slot_free[0];
  assign hard_waiting = |(hard_queued & ~kill_hit) && ms_ctrl.slot_free[0];
  assign bypass_pick = bypass_idle && |bypass_oldest && !kill_hit[bypass_pick_buf];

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
            else if (hard_take && hard_pick_buf == hard_buf_t'(b)) state[b] <= BufLoading;
          end
          BufBypassQueued: begin
            if (kill_hit[b]) state[b] <= BufFree;
            else if (bypass_pick && bypass_pick_buf == hard_buf_t'(b)) state[b] <= BufBypassing;
          end
          BufLoading: begin
            if (hard_done) state[b] <= BufFree;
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
          iter_limit: job.job.iter_limit,
          peer: job.job.peer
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
        BufLoading: free_event[b] = hard_done;
        BufBypassing: free_event[b] = bypass_withdraw || bypass_last_fire;
        default: free_event[b] = 1'b0;
      endcase
    end
  end

  // codeword and syndrome stores
  tvn_sched_store #(
      .Z(Z)
  ) u_store (
      .clk(clk),
      .write_valid(hard_buf.write_valid),
      .write_buf(hard_buf.write_buf),
      .write_col(hard_buf.write_col),
      .write_data(hard_buf.write_data),
      .syndrome_valid(hard_buf.syndrome_valid),
      .syndrome_buf(hard_buf.syndrome_buf),
      .syndrome_row(hard_buf.syndrome_row),
      .syndrome_data(hard_buf.syndrome_data),
      .load_read_en(load_read_en),
      .load_buf(load_buf),
      .load_read_col(load_read_col),
      .load_read_data(load_read_data),
      .bypass_read_en(bypass_read_en),
      .bypass_buf(bypass_buf),
      .bypass_read_col(bypass_read_col),
      .bypass_flip(bypass_flip),
      .mask_read_data(mask_read_data),
      .bypass_read_data(bypass_read_data),
      .flip_read_en(flip_syndrome_read_en),
      .flip_buf(flip_buf),
      .flip_read_row(flip_syndrome_read_row),
      .flip_read_data(flip_syndrome_read_data)
  );

  // a mask set returns after its readout, or when its queued bypass is killed
  always_comb begin
    queued_release = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (state[b] == BufBypassQueued && kill_hit[b] && flip_ok[b]) begin
        queued_release[flip_set[b]] = 1'b1;
      end
    end
  end

  // bit-flipping pass ahead of the core
  tvn_sched_flip #(
      .Z(Z),
      .EnableBitFlip(EnableBitFlip)
  ) u_flip (
      .clk(clk),
      .rst_n(rst_n),
      .bf_pass_cap(config_bus.cfg.bf_pass_cap),
      .pass_cap(pass_cap),
      .start_valid(flip_pick),
      .start_ready(flip_start_ready),
      .start_buf(flip_pick_buf),
      .start_tag(record[flip_pick_buf].tag),
      .start_gen(record[flip_pick_buf].gen),
      .flip_buf(flip_buf),
      .syndrome_read_en(flip_syndrome_read_en),
      .syndrome_read_row(flip_syndrome_read_row),
      .syndrome_read_data(flip_syndrome_read_data),
      .kill_valid(kill.valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .result_held(result_valid),
      .result_valid(flip_result_valid),
      .result_ready(flip_result_ready),
      .result_tag(flip_result_tag),
      .result_gen(flip_result_gen),
      .result_set(flip_result_set),
      .result_success(flip_result_success),
      .result_killed(flip_result_killed),
      .result_passes(flip_result_passes),
      .result_corrected(flip_result_corrected),
      .result_fire(flip_result_fire),
      .report(flip_report),
      .report_fire(flip_report_fire),
      .bypass_release(bypass_flip && (bypass_withdraw || bypass_last_fire)),
      .queued_release(queued_release),
      .bypass_flip(bypass_flip),
      .bypass_set(bypass_set),
      .bypass_read_en(bypass_read_en),
      .bypass_read_col(bypass_read_col),
      .mask_read_data(mask_read_data),
      .busy(flip_busy),
      .busy_tag(flip_busy_tag)
  );

  // loads toward the min-sum core
  tvn_sched_load #(
      .Z(Z)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .hard_go(hard_go),
      .hard_waiting(hard_waiting),
      .hard_pick_buf(hard_pick_buf),
      .hard_tag(record[hard_pick_buf].tag),
      .hard_gen(record[hard_pick_buf].gen),
      .hard_page_type(record[hard_pick_buf].page_type),
      .hard_wl_group(record[hard_pick_buf].wl_group),
      .hard_seed(record[hard_pick_buf].seed),
      .hard_limit(record[hard_pick_buf].iter_limit),
      .hard_peer(record[hard_pick_buf].peer),
      .hard_take(hard_take),
      .hard_done(hard_done),
      .load_read_en(load_read_en),
      .load_buf(load_buf),
      .load_read_col(load_read_col),
      .load_read_data(load_read_data),
      .soft_push(soft_job_fire && !job_killed),
      .soft_buf(job.job.soft_buf),
      .soft_tag(job.job.tag),
      .soft_gen(job.job.gen),
      .soft_depth(job.job.depth),
      .soft_page_type(job.job.page_type),
      .soft_wl_group(job.job.wl_group),
      .soft_seed(job.job.seed),
      .soft_limit(job.job.iter_limit),
      .kill_valid(kill.valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .soft_slot_free(ms_ctrl.slot_free[1]),
      .start_valid(ms_ctrl.start_valid),
      .start_ready(ms_ctrl.start_ready),
      .start_slot(ms_ctrl.start_slot),
      .start_tag(ms_ctrl.start_tag),
      .start_gen(ms_ctrl.start_gen),
      .start_seed(ms_ctrl.start_seed),
      .start_limit(ms_ctrl.start_limit),
      .start_peer(ms_ctrl.start_peer),
      .map(map),
      .soft_read(soft_read),
      .load_active(load_active),
      .load_streaming(load_streaming),
      .load_soft(load_soft),
      .load_soft_buf(load_soft_buf),
      .soft_queued(soft_queued),
      .busy(load_busy)
  );

  // bypass source
  tvn_sched_bypass #(
      .Z(Z)
  ) u_bypass (
      .clk(clk),
      .rst_n(rst_n),
      .bypass_pick(bypass_pick),
      .bypass_pick_buf(bypass_pick_buf),
      .pick_tag(record[bypass_pick_buf].tag),
      .pick_gen(record[bypass_pick_buf].gen),
      .pick_seed(record[bypass_pick_buf].seed),
      .pick_peer(record[bypass_pick_buf].peer),
      .pick_flip(flip_ok[bypass_pick_buf]),
      .pick_set(flip_set[bypass_pick_buf]),
      .pick_passes(flip_passes[bypass_pick_buf]),
      .pick_corrected(flip_corrected[bypass_pick_buf]),
      .kill_valid(kill.valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .bypass_read_en(bypass_read_en),
      .bypass_buf(bypass_buf),
      .bypass_read_col(bypass_read_col),
      .bypass_read_data(bypass_read_data),
      .bypass(bypass),
      .bypass_idle(bypass_idle),
      .bypass_withdraw(bypass_withdraw),
      .bypass_last_fire(bypass_last_fire),
      .bypass_flip(bypass_flip),
      .bypass_set(bypass_set),
      .bypass_tag(bypass_tag),
      .bypass_col(bypass_col)
  );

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
      result_peer <= record[flip_buf].peer;
    end else if (ms_result_fire) begin
      result_tag <= ms_ctrl.result_tag;
      result_gen <= ms_ctrl.result_gen;
      result_soft <= ms_ctrl.result_slot;
      result_success <= ms_ctrl.result_success;
      result_iterations <= ms_ctrl.result_iterations;
      result_peer <= ms_ctrl.result_peer;
    end
  end

  assign decode_result.valid = result_valid;
  assign decode_result.tag = result_tag;
  assign decode_result.gen = result_gen;
  assign decode_result.soft_job = result_soft;
  assign decode_result.success = result_success;
  assign decode_result.iterations = result_iterations;
  assign decode_result.peer = result_peer;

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
    kill.busy = kill.busy | load_busy;
    if (!bypass_idle) kill.busy[bypass_tag] = 1'b1;
    if (result_valid) kill.busy[result_tag] = 1'b1;
    if (flip_busy) kill.busy[flip_busy_tag] = 1'b1;
  end

endmodule
