module tvn_enc_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic                   wr_tvalid,
    input logic                   wr_tready,
    input logic [StreamWidth-1:0] wr_tdata,
    input logic                   wr_tlast,

    input logic                        prog_tvalid,
    input logic                        prog_tready,
    input logic [     StreamWidth-1:0] prog_tdata,
    input logic                        prog_tlast,
    input logic [ProgramUserWidth-1:0] prog_tuser,

    input logic                            wcpl_tvalid,
    input logic                            wcpl_tready,
    input logic [WriteCompletionWidth-1:0] wcpl_tdata,

    input logic                       report_sent,
    input logic                       report_length_error,
    input logic                       report_idle,
    input logic [WriteQueueWidth-1:0] report_waiting,

    input logic [WriteQueueWidth-1:0] outstanding,
    input logic                       completion_push,
    input logic                       completion_room,
    input logic                       header_step,
    input logic                       data_step,
    input logic                       fill,
    input logic                       intake_header,
    input logic                       group_valid,
    input logic                       engine_free
);

  localparam int unsigned InfoBeats = tvn_code_pkg::InfoCols * Z / StreamWidth;
  localparam int unsigned CodeBeats = tvn_code_pkg::BaseCols * Z / StreamWidth;
  localparam int unsigned BeatCountWidth = $clog2(CodeBeats + 2);
  localparam int unsigned PacketCountWidth = 8;

  typedef enum logic [1:0] {
    RefHeader,
    RefData,
    RefDrop
  } ref_phase_e;

  logic wr_fire;
  logic prog_fire;
  logic wcpl_fire;
  logic wr_header;
  logic wr_data;
  logic prog_header;
  logic prog_end;
  logic prog_abort;
  ref_phase_e phase;
  logic [BeatCountWidth-1:0] data_count;
  logic [BeatCountWidth-1:0] prog_beat;
  logic [WriteQueueWidth:0] packets_open;
  logic [PacketCountWidth-1:0] headers_taken;
  logic [PacketCountWidth-1:0] packets_sent;
  logic length_error_now;
  logic length_known_now;
  write_header_t header_seen;
  write_header_t header_expected;
  logic [StreamWidth-1:0] header_queue[$];
  logic length_queue[$];
  logic [WriteCompletionWidth-1:0] completion_queue[$];
  write_completion_t completion_expected;

  assign wr_fire = wr_tvalid && wr_tready;
  assign prog_fire = prog_tvalid && prog_tready;
  assign wcpl_fire = wcpl_tvalid && wcpl_tready;
  assign wr_header = wr_fire && phase == RefHeader;
  assign wr_data = wr_fire && phase == RefData;
  assign prog_header = prog_fire && prog_beat == '0;
  assign prog_end = prog_fire && prog_beat == BeatCountWidth'(CodeBeats);
  assign prog_abort = prog_tuser[ProgramUserAbort];

  // reference write packet framing
  assign length_known_now = wr_fire && (phase == RefHeader ? wr_tlast
      : phase == RefData && (wr_tlast || data_count == BeatCountWidth'(InfoBeats - 1)));
  assign length_error_now = phase == RefHeader
      || (data_count == BeatCountWidth'(InfoBeats - 1)) != wr_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= RefHeader;
      data_count <= '0;
    end else if (wr_fire) begin
      unique case (phase)
        RefHeader: begin
          phase <= wr_tlast ? RefHeader : RefData;
          data_count <= '0;
        end
        RefData: begin
          if (wr_tlast) begin
            phase <= RefHeader;
          end else if (data_count == BeatCountWidth'(InfoBeats - 1)) begin
            phase <= RefDrop;
          end
          data_count <= data_count + 1'b1;
        end
        default: if (wr_tlast) phase <= RefHeader;
      endcase
    end
  end

  // header field view, every bit outside the fields zero on the program port
  always_comb begin
    header_seen = write_header_t'(header_queue.size() > 0 ? header_queue[0] : '0);
    header_expected = '0;
    header_expected.tag = header_seen.tag;
    header_expected.die = header_seen.die;
    header_expected.page_type = header_seen.page_type;
    header_expected.page_addr = header_seen.page_addr;
    header_expected.cw_index = header_seen.cw_index;
    completion_expected = '0;
    completion_expected.tag = header_seen.tag;
    completion_expected.status = prog_abort ? WriteLengthError : WriteSent;
  end

  // expected headers, lengths and completions in write packet order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_queue.delete();
      length_queue.delete();
      completion_queue.delete();
      prog_beat <= '0;
    end else begin
      if (wr_header) header_queue.push_back(wr_tdata);
      if (length_known_now) length_queue.push_back(length_error_now);
      if (prog_end) begin
        void'(header_queue.pop_front());
        if (length_queue.size() > 0) void'(length_queue.pop_front());
        completion_queue.push_back(completion_expected);
      end
      if (wcpl_fire && completion_queue.size() > 0) void'(completion_queue.pop_front());
      if (prog_fire) prog_beat <= prog_end ? '0 : prog_beat + 1'b1;
    end
  end

  // packets with header taken and completion not yet taken, and packet counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packets_open  <= '0;
      headers_taken <= '0;
      packets_sent  <= '0;
    end else begin
      packets_open <= packets_open + (WriteQueueWidth + 1)'(wr_header)
          - (WriteQueueWidth + 1)'(wcpl_fire);
      headers_taken <= headers_taken + PacketCountWidth'(wr_header);
      packets_sent <= packets_sent + PacketCountWidth'(prog_end);
    end
  end

  // reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !wr_tready && !prog_tvalid && !wcpl_tvalid);

  // stream rules, the write data port checks its source
  wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_tvalid && !wr_tready |=> wr_tvalid && $stable(
      wr_tdata
  ) && $stable(
      wr_tlast
  ));

  prog_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_tvalid && !prog_tready |=> prog_tvalid && $stable(
      prog_tdata
  ) && $stable(
      prog_tlast
  ) && $stable(
      prog_tuser
  ));

  wcpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wcpl_tvalid && !wcpl_tready |=> wcpl_tvalid && $stable(
      wcpl_tdata
  ));

  // program packet framing
  prog_start_on_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_fire |-> prog_tuser[ProgramUserStart] == (prog_beat == '0));

  prog_last_on_codeword_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_fire |-> prog_tlast == (prog_beat == BeatCountWidth'(CodeBeats)));

  prog_abort_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n) prog_fire && prog_abort |-> prog_tlast);

  prog_header_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_header |-> header_queue.size() > 0 && prog_tdata == header_expected);

  prog_abort_matches_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_end |-> length_queue.size() > 0 && prog_abort == length_queue[0]);

  // no data beat of a packet before the previous program packet has left
  data_after_previous_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data |-> packets_sent == headers_taken - 1'b1);

  // completions, one per packet, in order, queued at the last program beat
  wcpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wcpl_tvalid |-> completion_queue.size() > 0 && wcpl_tdata == completion_queue[0]);

  completion_at_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) completion_push == prog_end);

  completion_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) completion_push |-> completion_room);

  completion_shown_next :
  assert property (@(posedge clk) disable iff (!rst_n) prog_end |=> wcpl_tvalid);

  waiting_tracks_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(report_waiting) == completion_queue.size());

  sent_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_end && !prog_abort |=> report_sent && !report_length_error);

  length_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_end && prog_abort |=> report_length_error && !report_sent);

  no_pulse_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prog_end |=> !report_sent && !report_length_error);

  // outstanding packets
  header_below_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_header |-> packets_open < (WriteQueueWidth + 1)'(WriteQueueDepth));

  open_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      packets_open <= (WriteQueueWidth + 1)'(WriteQueueDepth));

  outstanding_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (WriteQueueWidth + 1)'(outstanding) == packets_open);

  idle_when_all_completed :
  assert property (@(posedge clk) disable iff (!rst_n) report_idle == (packets_open == '0));

  // the intake beat kind agrees with the emitter
  header_step_takes_header :
  assert property (@(posedge clk) disable iff (!rst_n) header_step |-> intake_header);

  // a group never overwrites one the block engine still holds
  group_when_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n) group_valid |-> engine_free);

  data_step_takes_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_step && !fill |-> !intake_header);

endmodule
