module tvn_sched_load #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic hard_go,
    input logic hard_waiting,
    input tvn_pkg::hard_buf_t hard_pick_buf,
    input tvn_pkg::tag_t hard_tag,
    input tvn_pkg::gen_t hard_gen,
    input logic [tvn_pkg::PageTypeWidth-1:0] hard_page_type,
    input logic [tvn_pkg::WlGroupWidth-1:0] hard_wl_group,
    input logic [31:0] hard_seed,
    input logic [tvn_pkg::IterWidth-1:0] hard_limit,
    input tvn_pkg::peer_mark_t hard_peer,
    output logic hard_take,
    output logic hard_done,

    output logic load_read_en,
    output tvn_pkg::hard_buf_t load_buf,
    output logic [$clog2(tvn_code_pkg::BaseCols)-1:0] load_read_col,
    input logic [Z-1:0] load_read_data,

    input logic soft_push,
    input tvn_pkg::soft_buf_t soft_buf,
    input tvn_pkg::tag_t soft_tag,
    input tvn_pkg::gen_t soft_gen,
    input tvn_pkg::depth_e soft_depth,
    input logic [tvn_pkg::PageTypeWidth-1:0] soft_page_type,
    input logic [tvn_pkg::WlGroupWidth-1:0] soft_wl_group,
    input logic [31:0] soft_seed,
    input logic [tvn_pkg::IterWidth-1:0] soft_limit,

    input logic kill_valid,
    input tvn_pkg::tag_t kill_tag,
    input tvn_pkg::gen_t kill_gen,

    input logic soft_slot_free,
    output logic start_valid,
    input logic start_ready,
    output logic start_slot,
    output tvn_pkg::tag_t start_tag,
    output tvn_pkg::gen_t start_gen,
    output logic [31:0] start_seed,
    output logic [tvn_pkg::IterWidth-1:0] start_limit,
    output tvn_pkg::peer_mark_t start_peer,

    tvn_map_if.source map,
    tvn_soft_read_if.sched soft_read,

    output logic load_active,
    output logic load_streaming,
    output logic load_soft,
    output tvn_pkg::soft_buf_t load_soft_buf,
    output logic [tvn_pkg::SoftBufCount-1:0] soft_queued,
    output logic [tvn_pkg::TagCount-1:0] busy
);
  import tvn_pkg::*;

  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned ColWidth = $clog2(Cols);
  localparam int unsigned SoftRecordWidth = $bits(
      depth_e
  ) + PageTypeWidth + WlGroupWidth + 32 + IterWidth;

  typedef enum logic [1:0] {
    LoadIdle   = 2'd0,
    LoadStart  = 2'd1,
    LoadStream = 2'd2
  } load_state_e;

  typedef struct packed {
    tag_t tag;
    gen_t gen;
    logic [PageTypeWidth-1:0] page_type;
    logic [WlGroupWidth-1:0] wl_group;
    logic [31:0] seed;
    logic [IterWidth-1:0] iter_limit;
    peer_mark_t peer;
  } record_t;

  load_state_e load_state;
  logic soft_go;
  logic load_pick;
  logic load_pick_soft;
  depth_e load_depth;
  record_t load_record;
  logic load_kill;
  logic load_abort;
  logic load_read_valid;
  logic load_out_valid;
  logic [Z-1:0] load_data;
  logic [ColWidth-1:0] load_out_col;
  logic load_out_last;
  logic load_last_fire;
  logic start_fire;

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

  // a soft load is held back while a live hard job waits for slot H, even in a cycle when the
  // oldest hard job is killed, because a soft load would then hold the map port for 72 columns
  assign soft_go = soft_pick_valid && soft_slot_free && !hard_waiting;
  assign load_pick = load_state == LoadIdle && (hard_go || soft_go);
  assign load_pick_soft = !hard_go;
  assign hard_take = load_pick && !load_pick_soft;
  assign hard_done = !load_soft && (load_last_fire || load_abort);

  assign load_kill = kill_valid && kill_tag == load_record.tag && kill_gen == load_record.gen;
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
        load_record.peer <= '0;
      end else begin
        load_buf <= hard_pick_buf;
        load_depth <= DepthHard;
        load_record <= '{
            tag: hard_tag,
            gen: hard_gen,
            page_type: hard_page_type,
            wl_group: hard_wl_group,
            seed: hard_seed,
            iter_limit: hard_limit,
            peer: hard_peer
        };
      end
    end
  end

  // the start is withdrawn in a kill cycle, so the core never starts a killed job
  assign start_valid = load_state == LoadStart && !load_kill;
  assign start_slot  = load_soft;
  assign start_tag   = load_record.tag;
  assign start_gen   = load_record.gen;
  assign start_seed  = load_record.seed;
  assign start_limit = load_record.iter_limit;
  assign start_peer  = load_record.peer;
  assign start_fire  = start_valid && start_ready;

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
      .push(soft_push),
      .push_buf(soft_buf),
      .push_tag(soft_tag),
      .push_gen(soft_gen),
      .push_record({soft_depth, soft_page_type, soft_wl_group, soft_seed, soft_limit}),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_gen(kill_gen),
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

  // tags with work here
  always_comb begin
    busy = soft_busy;
    if (load_state != LoadIdle) busy[load_record.tag] = 1'b1;
    if (soft_release_valid) busy[soft_release_tag] = 1'b1;
  end

endmodule
