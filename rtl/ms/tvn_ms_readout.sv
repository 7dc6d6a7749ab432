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

    // the column read of the next cycle, and the read of this one
    output logic out_en_next,
    output logic [ColumnWidth-1:0] out_col_next,
    output logic out_en,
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
  readout_state_e state_next;
  source_header_t header_q;
  logic [IndexWidth-1:0] issue_index;
  logic [IndexWidth-1:0] index_next;
  logic issuing;
  logic issuing_next;
  logic [ColumnWidth-1:0] out_col;
  logic [2:0] stage_valid_next;
  logic [2:0] in_flight_next;
  logic [FifoCountWidth-1:0] fifo_count_next;
  logic push;
  logic pop;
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
  logic push_valid;
  logic push_ready;
  logic pop_valid;
  logic pop_ready;
  beat_t push_beat;
  beat_t pop_beat;

  // columns 64 to 71 go first, so the count is complete with column 63
  function automatic logic [ColumnWidth-1:0] column_of(input logic [IndexWidth-1:0] index);
    return index < IndexWidth'(Columns - InfoColumns) ?
        ColumnWidth'(index + IndexWidth'(InfoColumns)) :
        ColumnWidth'(index - IndexWidth'(Columns - InfoColumns));
  endfunction

  assign out_col = column_of(issue_index);
  assign out_en  = issuing;

  always_comb begin
    state_next = state;
    index_next = issuing ? issue_index + 1'b1 : issue_index;
    unique case (state)
      ReadoutIdle: begin
        if (start) begin
          state_next = ReadoutHeader;
          index_next = '0;
        end
      end
      ReadoutHeader: begin
        if (withdraw) begin
          state_next = ReadoutFlush;
        end else if (source.header_ready) begin
          state_next = ReadoutStream;
        end
      end
      // once the header is taken the output unit waits for every column, so a kill
      // no longer cuts the stream
      ReadoutStream: begin
        if (source.data_valid && source.data_ready && source.data_last) begin
          state_next = ReadoutIdle;
        end
      end
      ReadoutFlush: begin
        if (stage_valid == '0 && !pop_valid) begin
          state_next = ReadoutIdle;
        end
      end
      default: state_next = ReadoutIdle;
    endcase
  end

  // The column read is registered, so that the store macros see a flop. Its condition
  // is formed from the next state, index, stages and fifo count.
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign stage_valid_next = {stage_valid[1:0], issuing} & {3{state != ReadoutFlush}};
  assign in_flight_next = 3'(stage_valid_next[0]) + 3'(stage_valid_next[1]) +
      3'(stage_valid_next[2]);
  assign fifo_count_next = fifo_count + FifoCountWidth'(push) - FifoCountWidth'(pop);
  assign issuing_next = (state_next == ReadoutHeader || state_next == ReadoutStream) &&
      index_next <= LastIndex &&
      (FifoCountWidth + 1)'(fifo_count_next) + (FifoCountWidth + 1)'(in_flight_next) <
      (FifoCountWidth + 1)'(FifoDepth);
  assign out_en_next = issuing_next;
  assign out_col_next = column_of(index_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ReadoutIdle;
      issue_index <= '0;
      issuing <= 1'b0;
    end else begin
      state <= state_next;
      issue_index <= index_next;
      issuing <= issuing_next;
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
      stage_valid <= stage_valid_next;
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

  assign push_valid = stage_valid[2] && stage_info[2] && state != ReadoutFlush;
  assign push_beat.data = decision_s3;
  assign push_beat.last = stage_last[2];
  assign push_beat.corrected = corrected_next;

  tvn_fifo #(
      .Width($bits(beat_t)),
      .Depth(FifoDepth),
      .BitsPerHeadCopy(BitsPerHeadCopy)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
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
