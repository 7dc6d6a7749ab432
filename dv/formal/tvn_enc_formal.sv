module tvn_enc_formal
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 64,
    // drives every input, for the cover task only
    parameter bit Cooperative = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic wr_tvalid,
    input logic [StreamWidth-1:0] wr_tdata,
    input logic wr_tlast,

    input logic prog_tready,
    input logic wcpl_tready
);

  localparam int unsigned InfoBeats = tvn_code_pkg::InfoCols * Z / StreamWidth;
  localparam int unsigned CodeBeats = tvn_code_pkg::BaseCols * Z / StreamWidth;
  localparam int unsigned PacketBeats = CodeBeats + 1;
  localparam int unsigned BeatCountWidth = $clog2(PacketBeats);
  localparam logic [BeatCountWidth-1:0] LastBeat = BeatCountWidth'(CodeBeats);
  localparam int unsigned PacketCountWidth = WriteQueueWidth + 1;
  localparam logic [PacketCountWidth-1:0] QueueDepth = PacketCountWidth'(WriteQueueDepth);

  typedef enum logic [1:0] {
    ExpectHeader,
    ExpectData,
    ExpectDrop
  } expect_phase_e;

  // Codes of the phase and emitter state of tvn_enc, in the order of their
  // enumerations there. Read from outside, their names do not elaborate in Yosys.
  localparam logic [1:0] PhaseHeader = 2'd0;
  localparam logic [1:0] PhaseData = 2'd1;
  localparam logic [1:0] PhaseDrop = 2'd2;
  localparam logic [2:0] EmitHeader = 3'd0;
  localparam logic [2:0] EmitData = 3'd1;
  localparam logic [2:0] EmitWait = 3'd2;
  localparam logic [2:0] EmitSolve = 3'd3;
  localparam logic [2:0] EmitParity = 3'd4;

  // the program buffer entry of tvn_enc
  typedef struct packed {
    logic last;
    logic [ProgramUserWidth-1:0] user;
    logic [StreamWidth-1:0] data;
  } program_beat_t;

  logic wr_tready;
  logic prog_tvalid;
  logic [StreamWidth-1:0] prog_tdata;
  logic prog_tlast;
  logic [ProgramUserWidth-1:0] prog_tuser;
  logic wcpl_tvalid;
  logic [WriteCompletionWidth-1:0] wcpl_tdata;

  tvn_write_report_if report ();

  tvn_enc #(
      .Z(Z)
  ) u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(wr_tdata),
      .wr_tlast(wr_tlast),
      .prog_tvalid(prog_tvalid),
      .prog_tready(prog_tready),
      .prog_tdata(prog_tdata),
      .prog_tlast(prog_tlast),
      .prog_tuser(prog_tuser),
      .wcpl_tvalid(wcpl_tvalid),
      .wcpl_tready(wcpl_tready),
      .wcpl_tdata(wcpl_tdata),
      .report(report)
  );

  logic started = 1'b1;

  // Only the solver sees the initial value of started. It forces a reset in
  // the first cycle, and rst_n stays free after that to reset mid-traffic.
  always_ff @(posedge clk) started <= 1'b0;

  always_comb begin
    if (started) assume (!rst_n);
  end

  // source rules of the write data port
  logic wr_waiting;
  logic [StreamWidth-1:0] wr_held_data;
  logic wr_held_last;

  always_ff @(posedge clk) begin
    wr_waiting   <= rst_n && wr_tvalid && !wr_tready;
    wr_held_data <= wr_tdata;
    wr_held_last <= wr_tlast;
  end

  always_comb begin
    if (rst_n && wr_waiting) begin
      assume (wr_tvalid);
      assume (wr_tdata == wr_held_data);
      assume (wr_tlast == wr_held_last);
    end
  end

  // transfers
  logic wr_fire;
  logic wr_header;
  logic wr_data;
  logic prog_fire;
  logic prog_start;
  logic prog_abort;
  logic prog_end;
  logic wcpl_fire;
  write_header_t wr_fields;
  write_header_t prog_fields;

  expect_phase_e phase;
  logic [BeatCountWidth-1:0] data_taken;
  logic [BeatCountWidth-1:0] prog_beat;
  logic [PacketCountWidth-1:0] open_packets;
  logic [PacketCountWidth-1:0] unanswered;
  logic [PacketCountWidth-1:0] in_flight;
  logic first_seen;
  logic first_pending;
  tag_t first_tag;

  assign wr_fire = wr_tvalid && wr_tready;
  assign wr_header = wr_fire && phase == ExpectHeader;
  assign wr_data = wr_fire && phase == ExpectData;
  assign prog_fire = prog_tvalid && prog_tready;
  assign prog_start = prog_tuser[ProgramUserStart];
  assign prog_abort = prog_tuser[ProgramUserAbort];
  assign prog_end = prog_fire && prog_tlast;
  assign wcpl_fire = wcpl_tvalid && wcpl_tready;
  assign wr_fields = write_header_t'(wr_tdata);
  assign prog_fields = write_header_t'(prog_tdata);

  // write packet framing as the specification gives it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= ExpectHeader;
      data_taken <= '0;
    end else if (wr_fire) begin
      unique case (phase)
        ExpectHeader: begin
          phase <= wr_tlast ? ExpectHeader : ExpectData;
          data_taken <= '0;
        end
        ExpectData: begin
          if (wr_tlast) begin
            phase <= ExpectHeader;
          end else if (data_taken == BeatCountWidth'(InfoBeats - 1)) begin
            phase <= ExpectDrop;
          end
          data_taken <= data_taken + 1'b1;
        end
        default: begin
          if (wr_tlast) phase <= ExpectHeader;
        end
      endcase
    end
  end

  // program beat position, packets open and completions owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_beat <= '0;
      open_packets <= '0;
      unanswered <= '0;
    end else begin
      if (prog_fire) prog_beat <= prog_tlast ? '0 : prog_beat + 1'b1;
      open_packets <= open_packets + PacketCountWidth'(wr_header) - PacketCountWidth'(wcpl_fire);
      unanswered   <= unanswered + PacketCountWidth'(prog_end) - PacketCountWidth'(wcpl_fire);
    end
  end

  assign in_flight = open_packets - unanswered;

  // first beat after reset and the first start beat
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen <= 1'b0;
      first_pending <= 1'b1;
    end else begin
      if (wr_fire) first_seen <= 1'b1;
      if (prog_fire && prog_start) first_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire && !first_seen) first_tag <= wr_fields.tag;
  end

  // The deep covers need four packets of about 270 cycles each, which a
  // bounded search over free inputs does not reach in time. The cover task
  // therefore drives every input after the first cycle. This only adds
  // assumptions, so every cover trace is also a trace of the proof. The host
  // sends in turn a whole packet, a header alone and a packet one beat long,
  // and completions are taken once the queue has been full.
  if (Cooperative) begin : g_cooperative
    typedef enum logic [1:0] {
      SendWhole,
      SendHeaderOnly,
      SendLong
    } send_kind_e;

    send_kind_e kind;
    logic queue_filled;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        kind <= SendWhole;
        queue_filled <= 1'b0;
      end else begin
        if (wr_fire && wr_tlast) begin
          unique case (kind)
            SendWhole: kind <= SendHeaderOnly;
            SendHeaderOnly: kind <= SendLong;
            default: kind <= SendWhole;
          endcase
        end
        if (report.waiting == WriteQueueWidth'(WriteQueueDepth)) queue_filled <= 1'b1;
      end
    end

    always_comb begin
      if (!started) begin
        assume (rst_n);
        assume (wr_tvalid);
        unique case (phase)
          ExpectHeader: assume (wr_tlast == (kind == SendHeaderOnly));
          ExpectData:
          assume (wr_tlast == (kind == SendWhole && data_taken == BeatCountWidth'(InfoBeats - 1)));
          default: assume (wr_tlast);
        endcase
        assume (prog_tready);
        assume (wcpl_tready == queue_filled);
      end
    end
  end

  // program packet framing
  always_comb begin
    if (rst_n) begin
      beat_bounded : assert (prog_beat <= LastBeat);
      start_on_first_beat : assert (!prog_fire || prog_start == (prog_beat == '0));
      last_on_final_beat : assert (!prog_fire || prog_tlast == (prog_beat == LastBeat));
      abort_on_last_only : assert (!prog_fire || !prog_abort || prog_tlast);
      beat_of_open_packet : assert (!prog_fire || in_flight != '0);
      ready_after_reset : assert (!in_reset || wr_tready);
      first_header_sent_first :
      assert (!(prog_fire && prog_start && first_pending)
          || (first_seen && prog_fields.tag == first_tag));
    end else begin
      quiet_in_reset : assert (!wr_tready && !prog_tvalid && !wcpl_tvalid);
    end
  end

  // completions and the header limit
  always_comb begin
    if (rst_n) begin
      owed_within_open : assert (unanswered <= open_packets);
      open_within_depth : assert (open_packets <= QueueDepth);
      header_below_depth : assert (!wr_header || open_packets < QueueDepth);
      completion_when_owed : assert (wcpl_tvalid == (unanswered != '0));
      waiting_is_owed : assert (PacketCountWidth'(report.waiting) == unanswered);
      data_after_previous_packet : assert (!wr_data || in_flight == PacketCountWidth'(1));
    end
  end

  // Invariants on the state of tvn_enc, which the induction needs because
  // the properties alone also hold in unreachable states that lead to a
  // failure. Each is asserted, so none narrows the proof.
  logic emit_header;
  logic emit_data;
  logic emit_pause;
  logic emit_parity;
  logic [BeatCountWidth-1:0] push_beat;
  logic [BeatCountWidth:0] buffer_end;
  logic [1:0] buffer_count;
  logic buffer_head;
  logic intake_has_header;
  program_beat_t head_entry;
  program_beat_t next_entry;
  logic [BeatCountWidth-1:0] next_beat;
  write_header_t head_fields;
  write_header_t intake_fields;

  assign emit_header = u_enc.state == EmitHeader;
  assign emit_data = u_enc.state == EmitData;
  assign emit_pause = u_enc.state == EmitWait || u_enc.state == EmitSolve;
  assign emit_parity = u_enc.state == EmitParity;
  assign buffer_count = u_enc.u_prog_buffer.count;
  assign buffer_head = u_enc.u_prog_buffer.head;
  assign head_entry = u_enc.u_prog_buffer.entries[buffer_head];
  assign next_entry = u_enc.u_prog_buffer.entries[!buffer_head];
  assign next_beat = prog_beat == LastBeat ? '0 : prog_beat + 1'b1;
  assign head_fields = write_header_t'(head_entry.data);
  assign intake_fields = write_header_t'(u_enc.intake_data);
  assign intake_has_header = u_enc.intake_valid && u_enc.intake_header;

  // beat the emitter pushes next, and one past the last beat in the buffer
  assign push_beat = emit_header ? '0 : BeatCountWidth'(u_enc.beat_index) + 1'b1;
  assign buffer_end = (BeatCountWidth + 1)'(prog_beat) + (BeatCountWidth + 1)'(buffer_count);

  // the intake tracks the framing above and the packet count
  always_comb begin
    if (rst_n) begin
      phase_known : assert (phase == ExpectHeader || phase == ExpectData || phase == ExpectDrop);
      data_below_info : assert (phase != ExpectData || data_taken < InfoBeats);
      drop_after_info : assert (phase != ExpectDrop || data_taken == InfoBeats);
      phase_agrees :
      assert ((phase == ExpectHeader) == (u_enc.phase == PhaseHeader)
          && (phase == ExpectData) == (u_enc.phase == PhaseData)
          && (phase == ExpectDrop) == (u_enc.phase == PhaseDrop));
      count_agrees : assert (BeatCountWidth'(u_enc.data_count) == data_taken);
      outstanding_agrees : assert (PacketCountWidth'(u_enc.outstanding) == open_packets);
    end
  end

  // The emitter has pushed beats up to push_beat of its packet, and the
  // buffer holds those from prog_beat on, across a packet boundary at most.
  always_comb begin
    if (rst_n) begin
      state_known : assert (emit_header || emit_data || emit_pause || emit_parity);
      data_position : assert (!emit_data || u_enc.beat_index < InfoBeats);
      pause_position : assert (!emit_pause || u_enc.beat_index == InfoBeats);
      parity_position :
      assert (!emit_parity || (u_enc.beat_index >= InfoBeats && u_enc.beat_index < CodeBeats));
      buffer_bounded : assert (buffer_count <= 2'd2);
      buffer_tail : assert (u_enc.u_prog_buffer.tail == (buffer_head ^ buffer_count[0]));
      buffer_span :
      assert (buffer_end == (BeatCountWidth + 1)'(push_beat)
          || buffer_end == (BeatCountWidth + 1)'(push_beat) + PacketBeats);
      last_pending_in_buffer :
      assert (u_enc.tlast_pending
          == (buffer_count != '0 && buffer_end > (BeatCountWidth + 1)'(CodeBeats)));
    end
  end

  // flags of the buffered beats follow their positions
  always_comb begin
    if (rst_n && buffer_count != '0) begin
      head_start : assert (head_entry.user[ProgramUserStart] == (prog_beat == '0));
      head_last : assert (head_entry.last == (prog_beat == LastBeat));
      head_abort : assert (!head_entry.user[ProgramUserAbort] || head_entry.last);
    end
    if (rst_n && buffer_count == 2'd2) begin
      next_start : assert (next_entry.user[ProgramUserStart] == (next_beat == '0));
      next_last : assert (next_entry.last == (next_beat == LastBeat));
      next_abort : assert (!next_entry.user[ProgramUserAbort] || next_entry.last);
    end
  end

  // Every open packet is a header in the intake, the packet in the emitter or
  // a last beat still in the buffer. A data beat in the intake is the last one
  // taken, its length flags match the framing, and the emitter waits for it.
  always_comb begin
    if (rst_n) begin
      flight_accounted :
      assert (in_flight == PacketCountWidth'(u_enc.tlast_pending)
          + PacketCountWidth'(!emit_header) + PacketCountWidth'(intake_has_header));
      intake_data_in_emitter :
      assert (!u_enc.intake_valid || u_enc.intake_header || (emit_data && !u_enc.fill));
      intake_data_position :
      assert (!u_enc.intake_valid || u_enc.intake_header
          || BeatCountWidth'(u_enc.beat_index) + 1'b1 == data_taken);
      emitter_fed : assert (!emit_data || u_enc.fill || u_enc.intake_valid || phase == ExpectData);
      closed_data_flags :
      assert (phase != ExpectHeader || !u_enc.intake_valid
          || u_enc.intake_header || (data_taken == InfoBeats ? !u_enc.intake_short
          : u_enc.intake_short && !u_enc.intake_long));
      dropped_data_flags :
      assert (phase != ExpectDrop || !u_enc.intake_valid
          || (u_enc.intake_long && !u_enc.intake_short));
      header_flags :
      assert (!intake_has_header
          || (!u_enc.intake_long && u_enc.intake_short == (phase == ExpectHeader)));
      header_not_data : assert (!intake_has_header || !emit_data || u_enc.fill);
      open_packet_not_short :
      assert (phase != ExpectData || !u_enc.intake_valid || !u_enc.intake_short);
      header_waits_alone : assert (phase != ExpectData || !intake_has_header || data_taken == '0);
      data_in_emitter :
      assert (phase != ExpectData || intake_has_header
          || (emit_data && !u_enc.fill
          && data_taken == BeatCountWidth'(u_enc.beat_index)
          + BeatCountWidth'(u_enc.intake_valid)));
    end
  end

  // the first header after reset waits in the intake, then at the buffer head
  always_comb begin
    if (rst_n) begin
      nothing_before_first :
      assert (first_seen || (first_pending && phase == ExpectHeader
          && !u_enc.intake_valid && emit_header && buffer_count == '0));
      first_at_head : assert (!first_pending || prog_beat == '0);
      first_in_buffer :
      assert (!first_pending || !first_seen || buffer_count == '0 || head_fields.tag == first_tag);
      first_in_intake :
      assert (!first_pending || !first_seen || buffer_count != '0
          || (emit_header && intake_has_header && intake_fields.tag == first_tag));
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      packet_sent : cover (prog_end && !prog_abort);
      packet_aborted : cover (prog_end && prog_abort);
      completion_taken : cover (wcpl_fire);
      long_packet_ended : cover (wr_fire && wr_tlast && phase == ExpectDrop);
      header_held_at_depth :
      cover (wr_tvalid && !wr_tready && phase == ExpectHeader && open_packets == QueueDepth);
      queue_full : cover (report.waiting == WriteQueueWidth'(WriteQueueDepth));
    end
  end

endmodule
