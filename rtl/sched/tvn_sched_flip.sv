module tvn_sched_flip #(
    parameter int unsigned Z = 512,
    parameter bit EnableBitFlip = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic [tvn_pkg::BfPassWidth-1:0] bf_pass_cap,
    output logic [tvn_pkg::BfPassWidth-1:0] pass_cap,

    input logic start_valid,
    output logic start_ready,
    input tvn_pkg::hard_buf_t start_buf,
    input tvn_pkg::tag_t start_tag,
    input tvn_pkg::gen_t start_gen,
    output tvn_pkg::hard_buf_t flip_buf,

    output logic syndrome_read_en,
    output logic [$clog2(tvn_code_pkg::BaseRows)-1:0] syndrome_read_row,
    input logic [Z-1:0] syndrome_read_data,

    input logic kill_valid,
    input tvn_pkg::tag_t kill_tag,
    input tvn_pkg::gen_t kill_gen,

    input logic result_held,
    output logic result_valid,
    output logic result_ready,
    output tvn_pkg::tag_t result_tag,
    output tvn_pkg::gen_t result_gen,
    output logic result_set,
    output logic result_success,
    output logic result_killed,
    output logic [tvn_pkg::BfPassWidth-1:0] result_passes,
    output logic [tvn_pkg::CorrCountWidth-1:0] result_corrected,
    output logic result_fire,
    output logic report,
    output logic report_fire,

    input logic bypass_release,
    input logic [1:0] queued_release,
    input logic bypass_flip,
    input logic bypass_set,
    input logic bypass_read_en,
    input logic [$clog2(tvn_code_pkg::InfoCols)-1:0] bypass_read_col,
    output logic [Z-1:0] mask_read_data,

    output logic busy,
    output tvn_pkg::tag_t busy_tag
);
  import tvn_pkg::*;

  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);
  localparam int unsigned FlipSets = 2;
  localparam int unsigned PassWidth = BfPassWidth;

  logic kill_now;
  logic flip_release_valid;
  logic flip_release_set;
  logic [FlipSets-1:0] release_request;
  logic [FlipSets-1:0] release_pending;
  logic mask_read_en;

  always_ff @(posedge clk) begin
    if (start_valid && start_ready) flip_buf <= start_buf;
  end

  // a kill that meets a waiting result holds it back one cycle, so it returns as killed
  assign kill_now = kill_valid && kill_tag == result_tag && kill_gen == result_gen;
  assign report = result_valid && result_success && !result_killed;
  assign result_ready = rst_n && !kill_now && !(report && result_held);
  assign result_fire = result_valid && result_ready;
  assign report_fire = result_fire && report;

  // mask sets go back one a cycle
  always_comb begin
    release_request = queued_release;
    if (bypass_release) release_request[bypass_set] = 1'b1;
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
    end else if (bf_pass_cap == '0) begin
      pass_cap <= PassWidth'(1);
    end else if (bf_pass_cap > PassWidth'(BfPassCapMax)) begin
      pass_cap <= PassWidth'(BfPassCapMax);
    end else begin
      pass_cap <= bf_pass_cap;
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
        .start_valid(start_valid),
        .start_ready(start_ready),
        .start_tag(start_tag),
        .start_gen(start_gen),
        .start_buf(start_buf),
        .pass_cap(pass_cap),
        .syndrome_read_en(syndrome_read_en),
        .syndrome_read_row(syndrome_read_row),
        .syndrome_read_data(syndrome_read_data),
        .kill_valid(kill_valid),
        .kill_tag(kill_tag),
        .kill_gen(kill_gen),
        .result_valid(result_valid),
        .result_ready(result_ready),
        .result_tag(result_tag),
        .result_gen(result_gen),
        .result_buf(result_buf),
        .result_set(result_set),
        .result_success(result_success),
        .result_killed(result_killed),
        .result_solved(result_solved),
        .result_passes(result_passes),
        .result_corrected(result_corrected),
        .release_valid(flip_release_valid),
        .release_set(flip_release_set),
        .mask_read_en(mask_read_en),
        .mask_read_set(bypass_set),
        .mask_read_col(ColWidth'(bypass_read_col)),
        .mask_read_data(mask_read_data),
        .busy(busy),
        .busy_tag(busy_tag)
    );
  end else begin : g_no_bit_flip
    // verilator lint_off UNUSEDSIGNAL
    logic unused_flip;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_flip = ^{
      syndrome_read_data,
      mask_read_en,
      bypass_read_col,
      pass_cap,
      start_tag,
      start_gen,
      flip_release_valid,
      flip_release_set
    };
    assign start_ready = 1'b0;
    assign syndrome_read_en = 1'b0;
    assign syndrome_read_row = '0;
    assign result_valid = 1'b0;
    assign result_tag = '0;
    assign result_gen = '0;
    assign result_set = 1'b0;
    assign result_success = 1'b0;
    assign result_killed = 1'b0;
    assign result_passes = '0;
    assign result_corrected = '0;
    assign mask_read_data = '0;
    assign busy = 1'b0;
    assign busy_tag = '0;
  end

endmodule
