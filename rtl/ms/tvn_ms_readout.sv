module tvn_ms_readout
  import tvn_pkg::*;
  import tvn_ms_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input source_header_t start_header,
    input logic withdraw,
    output logic busy,

    output logic out_en,
    output logic [ColumnWidth-1:0] out_col,
    input logic [Z*AppWidth-1:0] app_rdata,
    input logic [Z-1:0] channel_sign,

    tvn_source_if.source source
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupSize = Z / Groups;
  localparam int unsigned GroupCountWidth = $clog2(GroupSize + 1);
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned IndexWidth = $clog2(Columns + 1);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Columns - 1);
  localparam logic [ColumnWidth-1:0] LastInfoColumn = ColumnWidth'(InfoColumns - 1);

  typedef enum logic [1:0] {
    ReadoutIdle   = 2'd0,
    ReadoutHeader = 2'd1,
    ReadoutStream = 2'd2,
    ReadoutFlush  = 2'd3
  } readout_state_e;

  typedef struct packed {
    logic [Z-1:0] data;
    logic last;
    logic [CorrCountWidth-1:0] corrected;
  } beat_t;

  readout_state_e state;
  source_header_t header_q;
  logic [IndexWidth-1:0] issue_index;
  logic issuing;
  logic [2:0] stage_valid;
  logic [2:0] stage_info;
  logic [2:0] stage_last;
  logic [Z-1:0] decision_s2;
  logic [Z-1:0] decision_s3;
  logic [Z-1:0] differs_s2;
  logic [GroupCountWidth-1:0] group_count[Groups];
  logic [CorrCountWidth-1:0] corrected_total;
  logic [CorrCountWidth-1:0] corrected_next;
  logic [Z-1:0] decision_s1;
  logic [FifoCountWidth-1:0] fifo_count;
  logic [2:0] in_flight;
  // credits keep the fifo from filling, so push_ready is left to the fifo checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pop_valid;
  logic pop_ready;
  beat_t push_beat;
  beat_t pop_beat;

  // columns 64 to 71 go first, so the count is complete with column 63
  assign out_col = issue_index < IndexWidth'(Columns - InfoColumns) ?
      ColumnWidth'(issue_index + IndexWidth'(InfoColumns)) :
      ColumnWidth'(issue_index - IndexWidth'(Columns - InfoColumns));

  assign in_flight = 3'(stage_valid[0]) + 3'(stage_valid[1]) + 3'(stage_valid[2]);
  assign issuing = (state == ReadoutHeader || state == ReadoutStream) &&
      issue_index <= LastIndex &&
      (FifoCountWidth + 1)'(fifo_count) + (FifoCountWidth + 1)'(in_flight) <
      (FifoCountWidth + 1)'(FifoDepth);
  assign out_en = issuing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ReadoutIdle;
      issue_index <= '0;
    end else begin
      if (issuing) begin
        issue_index <= issue_index + 1'b1;
      end
      unique case (state)
        ReadoutIdle: begin
          if (start) begin
            state <= ReadoutHeader;
            issue_index <= '0;
          end
        end
        ReadoutHeader: begin
          if (withdraw) begin
            state <= ReadoutFlush;
          end else if (source.header_ready) begin
            state <= ReadoutStream;
          end
        end
        // once the header is taken the output unit waits for every column, so a kill
        // no longer cuts the stream
        ReadoutStream: begin
          if (source.data_valid && source.data_ready && source.data_last) begin
            state <= ReadoutIdle;
          end
        end
        ReadoutFlush: begin
          if (stage_valid == '0 && !pop_valid) begin
            state <= ReadoutIdle;
          end
        end
        default: state <= ReadoutIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ReadoutIdle && start) begin
      header_q <= start_header;
    end
  end

  assign busy = state != ReadoutIdle;

  // decision and count pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[1:0], issuing} & {3{state != ReadoutFlush}};
    end
  end

  always_ff @(posedge clk) begin
    stage_info <= {stage_info[1:0], out_col < ColumnWidth'(InfoColumns)};
    stage_last <= {stage_last[1:0], out_col == LastInfoColumn};
  end

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      decision_s1[i] = app_rdata[i*AppWidth+AppWidth-1];
    end
  end

  always_ff @(posedge clk) begin
    decision_s2 <= decision_s1;
    differs_s2  <= decision_s1 ^ channel_sign;
    decision_s3 <= decision_s2;
    for (int g = 0; g < Groups; g++) begin
      group_count[g] <= GroupCountWidth'($countones(differs_s2[g*GroupSize+:GroupSize]));
    end
  end

  always_comb begin
    corrected_next = corrected_total;
    for (int g = 0; g < Groups; g++) begin
      corrected_next = corrected_next + CorrCountWidth'(group_count[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ReadoutIdle) begin
      corrected_total <= '0;
    end else if (stage_valid[2]) begin
      corrected_total <= corrected_next;
    end
  end

  assign push_beat.data = decision_s3;
  assign push_beat.last = stage_last[2];
  assign push_beat.corrected = corrected_next;

  tvn_fifo #(
      .Width($bits(beat_t)),
      .Depth(FifoDepth)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(stage_valid[2] && stage_info[2] && state != ReadoutFlush),
      .push_ready(push_ready),
      .push_data(push_beat),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_beat),
      .count(fifo_count)
  );

  assign pop_ready = (state == ReadoutStream && source.data_ready) || state == ReadoutFlush;

  // source side
  assign source.header_valid = state == ReadoutHeader;
  assign source.header = header_q;
  assign source.data_valid = state == ReadoutStream && pop_valid;
  assign source.data = pop_beat.data;
  assign source.data_last = pop_beat.last;
  assign source.corrected = pop_beat.corrected;

endmodule
