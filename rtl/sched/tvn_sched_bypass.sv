module tvn_sched_bypass #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic bypass_pick,
    input tvn_pkg::hard_buf_t bypass_pick_buf,
    input tvn_pkg::tag_t pick_tag,
    input tvn_pkg::gen_t pick_gen,
    input logic [31:0] pick_seed,
    input tvn_pkg::peer_mark_t pick_peer,
    input logic pick_flip,
    input logic pick_set,
    input logic [tvn_pkg::BfPassWidth-1:0] pick_passes,
    input logic [tvn_pkg::CorrCountWidth-1:0] pick_corrected,

    input logic kill_valid,
    input tvn_pkg::tag_t kill_tag,
    input tvn_pkg::gen_t kill_gen,

    output logic bypass_read_en,
    output tvn_pkg::hard_buf_t bypass_buf,
    output logic [$clog2(tvn_code_pkg::InfoCols)-1:0] bypass_read_col,
    input logic [Z-1:0] bypass_read_data,

    tvn_source_if.source bypass,

    output logic bypass_idle,
    output logic bypass_withdraw,
    output logic bypass_last_fire,
    output logic bypass_flip,
    output logic bypass_set,
    output tvn_pkg::tag_t bypass_tag,
    output logic [$clog2(tvn_code_pkg::InfoCols)-1:0] bypass_col
);
  import tvn_pkg::*;

  localparam int unsigned InfoCols = tvn_code_pkg::InfoCols;

  typedef enum logic [1:0] {
    BypassIdle   = 2'd0,
    BypassHeader = 2'd1,
    BypassStream = 2'd2
  } bypass_state_e;

  bypass_state_e bypass_state;
  gen_t bypass_gen;
  logic [31:0] bypass_seed;
  peer_mark_t bypass_peer;
  logic [BfPassWidth-1:0] bypass_passes;
  logic [CorrCountWidth-1:0] bypass_corrected;
  logic bypass_header_fire;
  logic bypass_read_valid;

  // observed only by the formal harness
  // verilator lint_off UNUSEDSIGNAL
  logic bypass_streaming;
  // verilator lint_on UNUSEDSIGNAL

  assign bypass_idle = bypass_state == BypassIdle;
  assign bypass_streaming = bypass_state == BypassStream;

  assign bypass_withdraw = bypass_state == BypassHeader && kill_valid &&
      kill_tag == bypass_tag && kill_gen == bypass_gen;
  assign bypass.header_valid = bypass_state == BypassHeader && !bypass_withdraw;
  assign bypass.header = '{
          tag: bypass_tag,
          gen: bypass_gen,
          soft_job: 1'b0,
          plain: 1'b0,
          seed: bypass_seed,
          iterations: bypass_flip ? IterWidth'(bypass_passes) : '0,
          peer: bypass_peer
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
      bypass_tag <= pick_tag;
      bypass_gen <= pick_gen;
      bypass_seed <= pick_seed;
      bypass_peer <= pick_peer;
      bypass_flip <= pick_flip;
      bypass_set <= pick_set;
      bypass_passes <= pick_passes;
      bypass_corrected <= pick_corrected;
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

endmodule
