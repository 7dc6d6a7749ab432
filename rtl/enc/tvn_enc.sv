module tvn_enc
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input  logic                   wr_tvalid,
    output logic                   wr_tready,
    input  logic [StreamWidth-1:0] wr_tdata,
    input  logic                   wr_tlast,

    output logic                        prog_tvalid,
    input  logic                        prog_tready,
    output logic [     StreamWidth-1:0] prog_tdata,
    output logic                        prog_tlast,
    output logic [ProgramUserWidth-1:0] prog_tuser,

    output logic                            wcpl_tvalid,
    input  logic                            wcpl_tready,
    output logic [WriteCompletionWidth-1:0] wcpl_tdata,

    tvn_write_report_if.enc report
);

  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned InfoCols = tvn_code_pkg::InfoCols;
  localparam int unsigned ParityCols = Cols - InfoCols;
  localparam int unsigned BeatWidth = StreamWidth;
  localparam int unsigned InfoBeats = InfoCols * Z / BeatWidth;
  localparam int unsigned CodeBeats = Cols * Z / BeatWidth;
  localparam int unsigned BeatIndexWidth = $clog2(CodeBeats);
  localparam int unsigned CrcDataWidth = BeatWidth - CrcWidth;
  localparam int unsigned ShiftWidth = $clog2(Z);
  localparam int unsigned RowWidth = $clog2(Rows);

  // a group is what one block engine pass takes, one column at Z >= 128 and two at Z = 64
  localparam int unsigned GroupWidth = Z > BeatWidth ? Z : BeatWidth;
  localparam int unsigned GroupCols = GroupWidth / Z;
  localparam int unsigned GroupBeats = GroupWidth / BeatWidth;
  localparam int unsigned GroupBeatsLog2 = $clog2(GroupBeats);
  localparam int unsigned GroupCount = Cols / GroupCols;
  localparam int unsigned GroupIndexWidth = $clog2(GroupCount);
  localparam int unsigned ParityGroups = ParityCols / GroupCols;
  localparam int unsigned ParityGroupWidth = $clog2(ParityGroups + 1);

  // most blocks in one group of information columns, each takes an engine cycle
  function automatic int unsigned group_blocks_max();
    int unsigned blocks;
    int unsigned most = 0;
    for (int group = 0; group < InfoCols / GroupCols; group++) begin
      blocks = 0;
      for (int col = group * GroupCols; col < (group + 1) * GroupCols; col++) begin
        for (int row = 0; row < Rows; row++) begin
          if (tvn_code_pkg::BaseShift[row][col] >= 0) blocks++;
        end
      end
      if (blocks > most) most = blocks;
    end
    return most;
  endfunction

  // At Z = 512 a group takes four beats and at most four engine cycles, so the
  // engine is always free for the next group and its ready is left out of the path.
  localparam bit EngineWait = group_blocks_max() > GroupBeats;

  // parity column 64 sits in rows 0 and 7 with this shift, and in row 3 unshifted
  function automatic int unsigned parity_shift();
    return tvn_code_pkg::BaseShift[0][InfoCols] % Z;
  endfunction

  localparam int unsigned ParityShift = parity_shift();
  localparam int unsigned ParityMiddleRow = 3;

  typedef enum logic [1:0] {
    PhaseHeader,
    PhaseData,
    PhaseDrop
  } write_phase_e;

  typedef enum logic [2:0] {
    EmitHeader,
    EmitData,
    EmitWait,
    EmitSolve,
    EmitParity
  } emit_state_e;

  typedef struct packed {
    logic last;
    logic [ProgramUserWidth-1:0] user;
    logic [BeatWidth-1:0] data;
  } program_beat_t;

  if (Z < 64 || Z > 512 || (Z & (Z - 1)) != 0) begin : g_bad_z
    $error("tvn_enc needs a power-of-two Z from 64 to 512, got %0d", Z);
  end

  // intake
  write_phase_e phase;
  logic [BeatIndexWidth-1:0] data_count;
  logic wr_fire;
  logic intake_load;
  logic intake_room;
  logic intake_take;
  logic intake_valid;
  logic intake_header;
  logic intake_short;
  logic intake_long;
  logic [BeatWidth-1:0] intake_data;
  logic [WriteQueueWidth-1:0] outstanding;
  logic header_room;
  logic tlast_pending;

  // emitter
  emit_state_e state;
  logic fill;
  logic abort;
  logic [BeatIndexWidth-1:0] beat_index;
  logic slot_last;
  logic info_last;
  logic code_last;
  logic header_step;
  logic data_step;
  logic parity_step;
  // reserved header bits are not passed on
  // verilator lint_off UNUSEDSIGNAL
  write_header_t header_in;
  // verilator lint_on UNUSEDSIGNAL
  write_header_t header_out;
  logic [BeatWidth-1:0] user_beat;
  logic [BeatWidth-1:0] info_beat;
  logic [BeatWidth-1:0] code_beat;
  logic [BeatWidth-1:0] parity_beat;

  // crc and scrambler
  logic [CrcWidth-1:0] crc;
  logic [CrcWidth-1:0] crc_state_term;
  logic [CrcWidth-1:0] crc_data_term;
  logic [CrcWidth-1:0] crc_final_state_term;
  logic [CrcWidth-1:0] crc_final_data_term;
  logic [CrcWidth-1:0] crc_value;
  logic [BeatWidth-1:0] keystream;

  // block engine
  logic group_valid;
  logic [GroupWidth-1:0] group_data;
  logic [GroupIndexWidth-1:0] group_index;
  logic engine_free;
  logic engine_end;
  logic [Rows-1:0][Z-1:0] row_sums;
  // the encoder reads the sums from the register only, and keeps no columns
  // verilator lint_off UNUSEDSIGNAL
  logic column_valid;
  logic column_label;
  logic [$clog2(Cols)-1:0] column_col;
  logic [Z-1:0] column_data;
  logic [Rows-1:0][Z-1:0] end_syndrome;
  // verilator lint_on UNUSEDSIGNAL

  // parity solve
  logic [ParityGroupWidth-1:0] parity_group;
  logic [GroupWidth-1:0] parity_cols;
  logic [GroupWidth-1:0] parity_next;
  logic [Z-1:0] parity_first;
  logic [Z-1:0] parity_first_next;

  // program and completion ports
  logic prog_push;
  logic prog_room;
  program_beat_t prog_in;
  program_beat_t prog_out;
  // the push side is steered by prog_room alone
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] prog_count;
  // verilator lint_on UNUSEDSIGNAL
  logic prog_fire;
  // verilator lint_off UNUSEDSIGNAL
  write_header_t prog_header;
  // verilator lint_on UNUSEDSIGNAL
  tag_t completion_tag;
  logic completion_push;
  logic completion_room;
  write_completion_t completion_in;
  logic wcpl_fire;

  // write data port
  assign header_room = outstanding < WriteQueueWidth'(WriteQueueDepth);
  assign intake_room = !intake_valid || intake_take;

  // A data beat waits while the last beat of the previous program packet is still
  // in the program buffer, so that no data beat is taken before that beat is sent.
  always_comb begin
    unique case (phase)
      PhaseHeader: wr_tready = rst_n && intake_room && header_room;
      PhaseData: wr_tready = rst_n && intake_room && !tlast_pending;
      default: wr_tready = rst_n;
    endcase
  end

  assign wr_fire = wr_tvalid && wr_tready;
  assign intake_load = wr_fire && phase != PhaseDrop;

  // packet phase and length check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PhaseHeader;
      data_count <= '0;
    end else if (wr_fire) begin
      unique case (phase)
        PhaseHeader: begin
          phase <= wr_tlast ? PhaseHeader : PhaseData;
          data_count <= '0;
        end
        PhaseData: begin
          if (wr_tlast) begin
            phase <= PhaseHeader;
          end else if (data_count == BeatIndexWidth'(InfoBeats - 1)) begin
            phase <= PhaseDrop;
          end
          data_count <= data_count + 1'b1;
        end
        default: begin
          if (wr_tlast) phase <= PhaseHeader;
        end
      endcase
    end
  end

  // intake register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_valid  <= 1'b0;
      intake_header <= 1'b0;
      intake_short  <= 1'b0;
      intake_long   <= 1'b0;
    end else if (intake_load) begin
      intake_valid <= 1'b1;
      intake_header <= phase == PhaseHeader;
      intake_short <= wr_tlast && (phase == PhaseHeader
          || data_count != BeatIndexWidth'(InfoBeats - 1));
      intake_long <= !wr_tlast && phase == PhaseData
          && data_count == BeatIndexWidth'(InfoBeats - 1);
    end else if (intake_take) begin
      intake_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_load) intake_data <= wr_tdata;
  end

  // packets in flight, header taken and completion not yet taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + WriteQueueWidth'(wr_fire && phase == PhaseHeader)
          - WriteQueueWidth'(wcpl_fire);
    end
  end

  // emitter steps
  assign info_last = beat_index == BeatIndexWidth'(InfoBeats - 1);
  assign code_last = beat_index == BeatIndexWidth'(CodeBeats - 1);

  assign header_step = state == EmitHeader && intake_valid && prog_room;
  assign data_step = state == EmitData && (fill || intake_valid) && prog_room
      && (!EngineWait || !slot_last || engine_free);
  assign parity_step = state == EmitParity && prog_room;
  assign intake_take = header_step || (data_step && !fill);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= EmitHeader;
      fill <= 1'b0;
      abort <= 1'b0;
      beat_index <= '0;
      parity_group <= '0;
    end else begin
      unique case (state)
        EmitHeader: begin
          if (header_step) begin
            state <= EmitData;
            fill <= intake_short;
            abort <= intake_short;
            beat_index <= '0;
            parity_group <= '0;
          end
        end
        EmitData: begin
          if (data_step) begin
            if (!fill && intake_short) fill <= 1'b1;
            if (!fill && (intake_short || intake_long)) abort <= 1'b1;
            if (info_last) state <= EmitWait;
            beat_index <= beat_index + 1'b1;
          end
        end
        EmitWait: begin
          if (engine_end) state <= EmitSolve;
        end
        EmitSolve: begin
          state <= EmitParity;
          parity_group <= ParityGroupWidth'(1);
        end
        default: begin
          if (parity_step) begin
            if (code_last) state <= EmitHeader;
            if (slot_last) parity_group <= parity_group + 1'b1;
            beat_index <= beat_index + 1'b1;
          end
        end
      endcase
    end
  end

  // header beat, fields kept in place and every other bit zero
  assign header_in = write_header_t'(intake_data);

  always_comb begin
    header_out = '0;
    header_out.tag = header_in.tag;
    header_out.die = header_in.die;
    header_out.page_type = header_in.page_type;
    header_out.page_addr = header_in.page_addr;
    header_out.cw_index = header_in.cw_index;
  end

  // crc over the user bits, the last beat stops short of its own crc field
  assign user_beat = fill ? '0 : intake_data;

  tvn_crc_step #(
      .Width(BeatWidth)
  ) u_crc_step (
      .state(crc),
      .data(user_beat),
      .state_term(crc_state_term),
      .data_term(crc_data_term)
  );

  tvn_crc_step #(
      .Width(CrcDataWidth)
  ) u_crc_final (
      .state(crc),
      .data(user_beat[CrcDataWidth-1:0]),
      .state_term(crc_final_state_term),
      .data_term(crc_final_data_term)
  );

  assign crc_value = ~(crc_final_state_term ^ crc_final_data_term);

  always_ff @(posedge clk) begin
    if (header_step) begin
      crc <= CrcInit;
    end else if (data_step) begin
      crc <= crc_state_term ^ crc_data_term;
    end
  end

  // information bit K - 32 + i holds crc bit 31 - i
  always_comb begin
    info_beat = user_beat;
    if (info_last) begin
      for (int i = 0; i < CrcWidth; i++) begin
        info_beat[CrcDataWidth+i] = crc_value[CrcWidth-1-i];
      end
    end
  end

  // scrambled information beat, sent at once and summed by the block engine
  tvn_scrambler #(
      .Width(BeatWidth)
  ) u_scrambler (
      .clk(clk),
      .load(header_step),
      .seed(scrambler_seed(header_in.die, header_in.page_addr, header_in.cw_index)),
      .advance(data_step),
      .keystream(keystream)
  );

  assign code_beat   = info_beat ^ keystream;

  // group assembly, beat position within the group
  assign group_valid = data_step && slot_last;
  assign group_index = GroupIndexWidth'(beat_index >> GroupBeatsLog2);

  if (GroupBeats > 1) begin : g_assemble
    logic [GroupWidth-BeatWidth-1:0] assembly;

    assign slot_last   = &beat_index[GroupBeatsLog2-1:0];
    assign group_data  = {code_beat, assembly};
    assign parity_beat = parity_cols[beat_index[GroupBeatsLog2-1:0]*BeatWidth+:BeatWidth];

    always_ff @(posedge clk) begin
      if (data_step && !slot_last) begin
        assembly[beat_index[GroupBeatsLog2-1:0]*BeatWidth+:BeatWidth] <= code_beat;
      end
    end
  end else begin : g_direct
    assign slot_last   = 1'b1;
    assign group_data  = code_beat;
    assign parity_beat = parity_cols;
  end

  tvn_block_engine #(
      .Z(Z),
      .LabelWidth(1)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .group_valid(group_valid),
      .group_blocks(1'b1),
      .group_end(info_last),
      .group_write(1'b0),
      .group_data(group_data),
      .group_index(group_index),
      .group_label(1'b0),
      .end_hold(1'b0),
      .engine_free(engine_free),
      .column_valid(column_valid),
      .column_label(column_label),
      .column_col(column_col),
      .column_data(column_data),
      .end_valid(engine_end),
      .end_syndrome(end_syndrome),
      .row_sums(row_sums)
  );

  // parity columns of the next group by substitution, lambda_r in row_sums[r]
  function automatic logic [Z-1:0] rotate(input logic [Z-1:0] data,
                                          input logic [ShiftWidth-1:0] amount);
    logic [2*Z-1:0] doubled;
    doubled = {data, data};
    return doubled[{1'b0, amount}+:Z];
  endfunction

  always_comb begin
    logic [Z-1:0] previous;
    logic [Z-1:0] column;
    int unsigned parity_col;
    previous = parity_cols[GroupWidth-Z+:Z];
    parity_first_next = parity_first;
    for (int k = 0; k < GroupCols; k++) begin
      parity_col = int'(parity_group) * GroupCols + k;
      if (parity_col == 0) begin
        column = '0;
        for (int row = 0; row < Rows; row++) column = column ^ row_sums[row];
        parity_first_next = column;
      end else if (parity_col == 1) begin
        column = row_sums[0] ^ rotate(parity_first_next, ShiftWidth'(ParityShift));
      end else begin
        column = row_sums[RowWidth'(parity_col-1)] ^ previous;
        if (parity_col == ParityMiddleRow + 1) column = column ^ parity_first_next;
      end
      parity_next[k*Z+:Z] = column;
      previous = column;
    end
  end

  always_ff @(posedge clk) begin
    if (state == EmitSolve || (parity_step && slot_last)) begin
      parity_cols  <= parity_next;
      parity_first <= parity_first_next;
    end
  end

  // program port, two entries so that no ready reaches back combinationally
  assign prog_push = header_step || data_step || parity_step;

  always_comb begin
    prog_in = '0;
    if (header_step) begin
      prog_in.data = header_out;
      prog_in.user[ProgramUserStart] = 1'b1;
    end else if (data_step) begin
      prog_in.data = code_beat;
    end else begin
      prog_in.data = parity_beat;
      prog_in.last = code_last;
      prog_in.user[ProgramUserAbort] = code_last && abort;
    end
  end

  tvn_fifo #(
      .Width($bits(program_beat_t)),
      .Depth(2)
  ) u_prog_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(prog_push),
      .push_ready(prog_room),
      .push_data(prog_in),
      .pop_valid(prog_tvalid),
      .pop_ready(prog_tready),
      .pop_data(prog_out),
      .count(prog_count)
  );

  assign prog_tdata = prog_out.data;
  assign prog_tlast = prog_out.last;
  assign prog_tuser = prog_out.user;
  assign prog_fire  = prog_tvalid && prog_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlast_pending <= 1'b0;
    end else if (prog_push && prog_in.last) begin
      tlast_pending <= 1'b1;
    end else if (prog_fire && prog_tlast) begin
      tlast_pending <= 1'b0;
    end
  end

  // completion queue, the tag follows the header beat as it leaves
  assign prog_header = write_header_t'(prog_tdata);

  always_ff @(posedge clk) begin
    if (prog_fire && prog_tuser[ProgramUserStart]) begin
      completion_tag <= prog_header.tag;
    end
  end

  assign completion_push = prog_fire && prog_tlast;

  always_comb begin
    completion_in = '0;
    completion_in.tag = completion_tag;
    completion_in.status = prog_tuser[ProgramUserAbort] ? WriteLengthError : WriteSent;
  end

  tvn_fifo #(
      .Width(WriteCompletionWidth),
      .Depth(WriteQueueDepth)
  ) u_completion_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(completion_push),
      .push_ready(completion_room),
      .push_data(completion_in),
      .pop_valid(wcpl_tvalid),
      .pop_ready(wcpl_tready),
      .pop_data(wcpl_tdata),
      .count(report.waiting)
  );

  assign wcpl_fire = wcpl_tvalid && wcpl_tready;

  // report, pulses in the first cycle the completion waits in the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report.sent <= 1'b0;
      report.length_error <= 1'b0;
    end else begin
      report.sent <= completion_push && !prog_tuser[ProgramUserAbort];
      report.length_error <= completion_push && prog_tuser[ProgramUserAbort];
    end
  end

  assign report.idle = outstanding == '0;

endmodule
