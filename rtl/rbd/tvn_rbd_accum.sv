module tvn_rbd_accum
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic                            beat_valid,
    input tag_t                            beat_tag,
    input gen_t                            beat_gen,
    input rebuild_slot_t                   beat_slot,
    input member_t                         beat_member,
    input logic          [StreamWidth-1:0] beat_data,
    input logic                            beat_last,

    input logic [RebuildSlotCount-1:0] grant,
    input logic [RebuildSlotCount-1:0] running,
    input logic [RebuildSlotCount-1:0] kill_hit,
    input tag_t owner_tag[RebuildSlotCount],
    input gen_t owner_gen[RebuildSlotCount],
    input logic [RebuildSlotCount-1:0][MembersMax-1:0] member_issued,
    output logic [RebuildSlotCount-1:0] filling,
    output logic [RebuildSlotCount-1:0] accepting,
    output logic done_valid,
    output rebuild_slot_t done_slot,
    output member_t done_member,

    input  logic [RebuildSlotCount-1:0] offer,
    input  logic [RebuildSlotCount-1:0] even,
    output logic [RebuildSlotCount-1:0] header_taken,
    output logic [RebuildSlotCount-1:0] stream_done,

    output logic header_valid,
    input logic header_ready,
    output source_header_t header,
    output logic data_valid,
    input logic data_ready,
    output logic [Z-1:0] data,
    output logic data_last
);

  localparam int unsigned InfoColumns = tvn_code_pkg::InfoCols;
  localparam int unsigned ColumnWidth = $clog2(InfoColumns);
  localparam int unsigned Beats = InfoColumns * Z / StreamWidth;
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned RowBits = Z > StreamWidth ? Z : StreamWidth;
  localparam int unsigned RowBeats = RowBits / StreamWidth;
  localparam int unsigned ColumnsPerRow = RowBits / Z;
  localparam logic [BeatWidth-1:0] LastBeat = BeatWidth'(Beats - 1);
  localparam logic [ColumnWidth-1:0] LastColumn = ColumnWidth'(InfoColumns - 1);

  // CRC of K - 32 zero user bits, as the encoder stores it. The loop runs in
  // chunks of one beat, because Verilator stops a single constant loop after
  // 16,384 passes.
  function automatic logic [CrcWidth-1:0] zero_word_crc(input int unsigned bits);
    logic [CrcWidth-1:0] crc = CrcInit;
    for (int unsigned row = 0; row < bits; row += StreamWidth) begin
      for (
          int unsigned bit_index = row;
          bit_index < bits && bit_index < row + StreamWidth;
          bit_index++
      ) begin
        crc = {crc[CrcWidth-2:0], 1'b0} ^ (crc[CrcWidth-1] ? CrcPoly : '0);
      end
    end
    return ~crc;
  endfunction

  // information bit K - 32 + i holds CRC bit 31 - i
  function automatic logic [StreamWidth-1:0] correction_beat(input logic [CrcWidth-1:0] crc);
    logic [StreamWidth-1:0] beat = '0;
    for (int i = 0; i < CrcWidth; i++) begin
      beat[StreamWidth-CrcWidth+i] = crc[CrcWidth-1-i];
    end
    return beat;
  endfunction

  localparam logic [StreamWidth-1:0] Correction = correction_beat(
      zero_word_crc(InfoColumns * Z - CrcWidth)
  );

  if (Z < 8 || Z > 512 || (Z & (Z - 1)) != 0) begin : g_bad_z
    $error("tvn_rbd_accum needs a power-of-two Z from 8 to 512, got %0d", Z);
  end

  // input register
  logic in_valid;
  tag_t in_tag;
  gen_t in_gen;
  rebuild_slot_t in_slot;
  member_t in_member;
  logic [StreamWidth-1:0] in_data;
  logic in_last;
  logic [BeatWidth-1:0] in_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      in_tag <= beat_tag;
      in_gen <= beat_gen;
      in_slot <= beat_slot;
      in_member <= beat_member;
      in_data <= beat_data;
      in_last <= beat_last;
    end
  end

  // beat position of every transfer on the port, taken into a slot or not
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= '0;
    end else if (in_valid) begin
      in_beat <= in_last ? '0 : in_beat + 1'b1;
    end
  end

  // stage 1, accept and read
  logic in_first;
  logic accept;
  logic taking;
  rebuild_slot_t take_slot;
  logic take_plain;
  logic take;
  rebuild_slot_t beat_target;
  logic beat_plain;
  logic [RebuildSlotCount-1:0] first_taken;

  assign in_first = in_beat == '0;
  assign accept = in_valid && in_first && running[in_slot] && !kill_hit[in_slot] &&
      owner_tag[in_slot] == in_tag && owner_gen[in_slot] == in_gen &&
      member_issued[in_slot][in_member];
  assign take = accept || (in_valid && !in_first && taking);
  assign beat_target = in_first ? in_slot : take_slot;
  assign beat_plain = in_first ? !first_taken[in_slot] : take_plain;

  for (genvar s = 0; s < RebuildSlotCount; s++) begin : g_accepting
    assign accepting[s] = accept && in_slot == rebuild_slot_t'(s);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taking <= 1'b0;
    end else if (in_valid) begin
      taking <= in_first ? accept && !in_last : taking && !in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      take_slot  <= in_slot;
      take_plain <= !first_taken[in_slot];
    end
  end

  // the first word of a rebuild is written as it comes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_taken <= '0;
    end else begin
      for (int s = 0; s < RebuildSlotCount; s++) begin
        if (grant[s]) begin
          first_taken[s] <= 1'b0;
        end else if (accepting[s]) begin
          first_taken[s] <= 1'b1;
        end
      end
    end
  end

  // stage 2, xor and write back
  logic write_valid;
  rebuild_slot_t write_slot;
  logic [BeatWidth-1:0] write_addr;
  logic [StreamWidth-1:0] write_beat;
  logic write_last;
  logic write_plain;
  member_t write_member;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      write_slot   <= beat_target;
      write_addr   <= in_beat;
      write_beat   <= in_data;
      write_last   <= in_last;
      write_plain  <= beat_plain;
      write_member <= in_member;
    end
  end

  assign done_valid  = write_valid && write_last;
  assign done_slot   = write_slot;
  assign done_member = write_member;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= '0;
    end else begin
      for (int s = 0; s < RebuildSlotCount; s++) begin
        if (accepting[s]) begin
          filling[s] <= 1'b1;
        end else if (done_valid && done_slot == rebuild_slot_t'(s)) begin
          filling[s] <= 1'b0;
        end
      end
    end
  end

  // readout of the rebuilt word
  typedef enum logic [1:0] {
    ReadoutIdle,
    ReadoutHeader,
    ReadoutStream
  } readout_state_e;

  readout_state_e readout;
  rebuild_slot_t stream_slot;
  logic [BeatWidth:0] read_beat;
  logic [ColumnWidth-1:0] column;
  logic read_issue;
  logic column_take;
  logic column_final;
  logic [StreamWidth-1:0] stream_read_data;
  logic [StreamWidth-1:0] stream_fix;

  assign header_valid = readout == ReadoutHeader && offer[stream_slot];
  assign header.tag = owner_tag[stream_slot];
  assign header.gen = owner_gen[stream_slot];
  assign header.soft_job = 1'b0;
  assign header.plain = 1'b1;
  assign header.seed = '0;
  assign header.iterations = '0;
  assign header.peer = '0;

  assign column_take = data_valid && data_ready;
  assign column_final = column_take && column == LastColumn;
  assign data_last = column == LastColumn;

  always_comb begin
    header_taken = '0;
    stream_done = '0;
    header_taken[stream_slot] = header_valid && header_ready;
    stream_done[stream_slot] = column_final;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      readout <= ReadoutIdle;
      stream_slot <= '0;
    end else begin
      unique case (readout)
        ReadoutIdle: begin
          if (|offer) begin
            readout <= ReadoutHeader;
            stream_slot <= offer[0] ? rebuild_slot_t'(0) : rebuild_slot_t'(1);
          end
        end
        ReadoutHeader: begin
          if (header_valid && header_ready) readout <= ReadoutStream;
          else if (!offer[stream_slot]) readout <= ReadoutIdle;
        end
        ReadoutStream: begin
          if (column_final) readout <= ReadoutIdle;
        end
        default: readout <= ReadoutIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beat <= '0;
      column <= '0;
    end else if (readout != ReadoutStream) begin
      read_beat <= '0;
      column <= '0;
    end else begin
      if (read_issue) begin
        read_beat <= read_beat + 1'b1;
      end
      if (column_take) begin
        column <= column + 1'b1;
      end
    end
  end

  // the correction goes into the last 32 bits of an even count of peers
  logic fix_pending;

  always_ff @(posedge clk) begin
    if (read_issue) begin
      fix_pending <= read_beat == (BeatWidth + 1)'(LastBeat) && even[stream_slot];
    end
  end

  assign stream_fix = fix_pending ? Correction : '0;

  if (RowBeats == 1) begin : g_narrow
    // At Z up to 128 the held RAM output is the row, so the next read waits
    // for the last column of the row to be taken.
    localparam int unsigned PositionWidth = ColumnsPerRow > 1 ? $clog2(ColumnsPerRow) : 1;

    logic row_valid;
    logic row_last;
    logic [PositionWidth-1:0] position;
    logic [StreamWidth-1:0] row;

    if (ColumnsPerRow > 1) begin : g_position
      assign position = column[PositionWidth-1:0];
    end else begin : g_single
      assign position = '0;
    end

    assign row_last = column_take && position == PositionWidth'(ColumnsPerRow - 1);
    assign read_issue = readout == ReadoutStream && read_beat != (BeatWidth + 1)'(Beats) &&
        (!row_valid || row_last);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_valid <= 1'b0;
      end else begin
        row_valid <= read_issue || (row_valid && !row_last);
      end
    end

    assign row = stream_read_data ^ stream_fix;
    assign data = row[position*Z+:Z];
    assign data_valid = readout == ReadoutStream && row_valid;
  end else begin : g_wide
    // At Z above 128 the first beats of a column gather in a row register,
    // and the last read of a column waits until the column register frees.
    localparam int unsigned PositionWidth = $clog2(RowBeats);

    logic [PositionWidth-1:0] position;
    logic [PositionWidth-1:0] arrive_position;
    logic arriving;
    logic [(RowBeats-1)*StreamWidth-1:0] gather;
    logic [Z-1:0] column_data;
    logic column_valid;

    assign position = read_beat[PositionWidth-1:0];
    assign read_issue = readout == ReadoutStream && read_beat != (BeatWidth + 1)'(Beats) &&
        (position != PositionWidth'(RowBeats - 1) || !column_valid || column_take);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        arriving <= 1'b0;
      end else begin
        arriving <= read_issue;
      end
    end

    always_ff @(posedge clk) begin
      if (read_issue) begin
        arrive_position <= position;
      end
    end

    always_ff @(posedge clk) begin
      if (arriving && arrive_position != PositionWidth'(RowBeats - 1)) begin
        gather[arrive_position*StreamWidth+:StreamWidth] <= stream_read_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        column_valid <= 1'b0;
      end else if (arriving && arrive_position == PositionWidth'(RowBeats - 1)) begin
        column_valid <= 1'b1;
      end else if (column_take) begin
        column_valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (arriving && arrive_position == PositionWidth'(RowBeats - 1)) begin
        column_data <= {stream_read_data ^ stream_fix, gather};
      end
    end

    assign data = column_data;
    assign data_valid = readout == ReadoutStream && column_valid;
  end

  // accumulators, one per slot
  logic [StreamWidth-1:0] read_data[RebuildSlotCount];

  for (genvar s = 0; s < RebuildSlotCount; s++) begin : g_slot
    logic stream_read;
    logic accumulate_read;
    logic write_here;

    assign accumulate_read = take && beat_target == rebuild_slot_t'(s);
    assign stream_read = read_issue && stream_slot == rebuild_slot_t'(s);
    assign write_here = write_valid && write_slot == rebuild_slot_t'(s);

    // macros at every Z, because at Z = 64 the two accumulators alone would
    // be 8,192 flops
    tvn_ram_1r1w #(
        .Width(StreamWidth),
        .Depth(Beats),
        .ForceMacro(1'b1)
    ) u_accumulator (
        .clk(clk),
        .read_en(accumulate_read || stream_read),
        .read_addr(accumulate_read ? in_beat : BeatWidth'(read_beat)),
        .read_data(read_data[s]),
        .write_en(write_here),
        .write_addr(write_addr),
        .write_data(write_plain ? write_beat : write_beat ^ read_data[s])
    );
  end

  assign stream_read_data = read_data[stream_slot];

endmodule
