module tvn_asm
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    tvn_soft_reserve_if.assembler reserve,
    tvn_soft_write_if.assembler write,
    tvn_soft_read_if.assembler read,
    tvn_kill_if.unit kill
);

  localparam int unsigned Buffers = SoftBufCount;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned ColWidth = $clog2(Cols);
  localparam int unsigned BeatCount = Cols * Z / StreamWidth;
  localparam int unsigned BeatWidth = $clog2(BeatCount);
  localparam int unsigned CountMax = (1 << SoftCountWidth) - 1;
  localparam int unsigned WordWidth = StreamWidth * SoftCountWidth;
  localparam int unsigned ColumnBits = Z * SoftCountWidth;

  // a column spans Banks beats at Z >= 128, or a part of one beat below
  localparam int unsigned Banks = Z >= StreamWidth ? Z / StreamWidth : 1;
  localparam int unsigned BankShift = $clog2(Banks);
  localparam int unsigned BankWidth = Banks > 1 ? BankShift : 1;
  localparam int unsigned BankDepth = BeatCount / Banks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned Parts = Z >= StreamWidth ? 1 : StreamWidth / Z;
  localparam int unsigned PartShift = $clog2(Parts);
  localparam int unsigned PartWidth = Parts > 1 ? PartShift : 1;

  typedef logic [StreamWidth-1:0][SoftCountWidth-1:0] word_t;
  typedef logic [BeatWidth-1:0] beat_t;

  if (Z < 2 || (Z & (Z - 1)) != 0) begin : g_bad_size
    $error("circulant size %0d is not a power of two", Z);
  end

  logic [Buffers-1:0] owned;
  tag_t owner_tag[Buffers];
  gen_t owner_gen[Buffers];
  tier_e owner_tier[Buffers];
  logic [Buffers-1:0] write_match;
  logic [Buffers-1:0] burst_open;
  logic [Buffers-1:0] release_pending;
  logic [Buffers-1:0][BeatCount-1:0] written;

  logic [Buffers-1:0] release_hit;
  logic [Buffers-1:0] burst_last;
  logic [Buffers-1:0] burst_start;
  logic [Buffers-1:0] free_now;
  logic grant_fire;
  logic reserve_killed;
  soft_buf_t grant_buf;
  logic [Buffers-1:0] cleared;

  logic take;
  logic write_owned;

  logic fetch_valid;
  soft_buf_t fetch_buf;
  beat_t fetch_beat;
  logic [StreamWidth-1:0] fetch_data;
  logic fetch_written;
  logic [BankWidth-1:0] fetch_bank;
  logic [BankAddrWidth-1:0] fetch_addr;

  logic merge_valid;
  soft_buf_t merge_buf;
  beat_t merge_beat;
  logic [StreamWidth-1:0] merge_data;
  logic merge_written;
  logic [BankWidth-1:0] merge_bank;
  word_t merge_memory;
  word_t merge_old;
  word_t merge_new;
  logic forward_store;
  logic forward_retired;

  logic store_valid;
  soft_buf_t store_buf;
  beat_t store_beat;
  word_t store_word;
  logic [BankWidth-1:0] store_bank;
  logic [BankAddrWidth-1:0] store_addr;

  logic retired_valid;
  soft_buf_t retired_buf;
  beat_t retired_beat;
  word_t retired_word;

  logic request_fire;
  logic [BankAddrWidth-1:0] request_addr;
  logic [Banks-1:0] request_written;
  logic column_valid;
  soft_buf_t column_buf;
  logic [Banks-1:0] column_written;
  logic [ColumnBits-1:0] column_cells;
  logic response_valid;
  logic [ColumnBits-1:0] response_cells;

  logic [WordWidth-1:0] bank_data[Buffers][Banks];

  // ownership
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      release_hit[b] = owned[b] && (
          (read.release_valid && read.release_buf == soft_buf_t'(b)
           && read.release_tag == owner_tag[b] && read.release_gen == owner_gen[b])
          || (reserve.release_valid && reserve.release_buf == soft_buf_t'(b)
           && reserve.release_tag == owner_tag[b] && reserve.release_gen == owner_gen[b])
          || (kill.valid && kill.tag == owner_tag[b] && kill.gen == owner_gen[b]));
      write_match[b] = owned[b] && write.buffer == soft_buf_t'(b) && write.tag == owner_tag[b]
          && write.gen == owner_gen[b] && write.tier == owner_tier[b];
      burst_last[b] = write_match[b] && write.last;
      burst_start[b] = write_match[b] && write.valid && !write.last;
      free_now[b] = (release_hit[b] || release_pending[b])
          && (burst_last[b] || !(burst_open[b] || burst_start[b]));
    end
  end

  // lowest free buffer first
  always_comb begin
    grant_buf = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (!owned[b]) begin
        grant_buf = soft_buf_t'(b);
      end
    end
  end

  // A reservation in the cycle of its own kill is refused, because the kill
  // would find no owner and the buffer would stay held.
  assign reserve_killed = kill.valid && kill.tag == reserve.tag && kill.gen == reserve.gen;
  assign reserve.ready = !(&owned) && !reserve_killed;
  assign reserve.grant = grant_buf;
  assign grant_fire = reserve.valid && reserve.ready;

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      cleared[b] = grant_fire && grant_buf == soft_buf_t'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      burst_open <= '0;
      release_pending <= '0;
      for (int b = 0; b < Buffers; b++) begin
        owner_tag[b] <= '0;
        owner_gen[b] <= '0;
        owner_tier[b] <= TierHard;
      end
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (cleared[b]) begin
          owned[b] <= 1'b1;
          owner_tag[b] <= reserve.tag;
          owner_gen[b] <= reserve.gen;
          owner_tier[b] <= reserve.tier;
          release_pending[b] <= 1'b0;
        end else if (free_now[b]) begin
          owned[b] <= 1'b0;
          release_pending[b] <= 1'b0;
        end else if (release_hit[b]) begin
          release_pending[b] <= 1'b1;
        end

        if (burst_last[b]) begin
          burst_open[b] <= 1'b0;
        end else if (burst_start[b]) begin
          burst_open[b] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    kill.busy = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (owned[b]) begin
        kill.busy[owner_tag[b]] = 1'b1;
      end
    end
  end

  // beat intake, only from bursts of the reservation that owns the buffer
  assign write_owned = write_match[write.buffer];
  assign take = write.valid && write_owned && write.beat < beat_t'(BeatCount);

  // a word never written since the grant reads as zero counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (cleared[b]) begin
          written[b] <= '0;
        end else if (take && write.buffer == soft_buf_t'(b)) begin
          written[b][write.beat] <= 1'b1;
        end
      end
    end
  end

  // The last beat of a released burst can still be in the fetch stage when its
  // buffer is granted again. It is dropped there, because the new owner's first
  // beat would otherwise take its counts from the retired register. Older beats
  // of that burst have left the pipeline by then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid   <= 1'b0;
      merge_valid   <= 1'b0;
      store_valid   <= 1'b0;
      retired_valid <= 1'b0;
    end else begin
      fetch_valid   <= take;
      merge_valid   <= fetch_valid && !cleared[fetch_buf];
      store_valid   <= merge_valid;
      retired_valid <= store_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      fetch_buf <= write.buffer;
      fetch_beat <= write.beat;
      fetch_data <= write.data;
      fetch_written <= written[write.buffer][write.beat];
    end

    if (fetch_valid) begin
      merge_buf <= fetch_buf;
      merge_beat <= fetch_beat;
      merge_data <= fetch_data;
      merge_written <= fetch_written;
      merge_bank <= fetch_bank;
    end

    if (merge_valid) begin
      store_buf  <= merge_buf;
      store_beat <= merge_beat;
      store_word <= merge_new;
      store_bank <= merge_bank;
      store_addr <= BankAddrWidth'(merge_beat >> BankShift);
    end

    if (store_valid) begin
      retired_buf  <= store_buf;
      retired_beat <= store_beat;
      retired_word <= store_word;
    end
  end

  assign fetch_bank = BankWidth'(fetch_beat & beat_t'(Banks - 1));
  assign fetch_addr = BankAddrWidth'(fetch_beat >> BankShift);

  // merge
  assign merge_memory = merge_written ? word_t'(bank_data[merge_buf][merge_bank]) : '0;

  // The memory read of this beat missed the writes of the two beats ahead of
  // it, so their counts are taken from the store and retired registers.
  assign forward_store = store_valid && store_buf == merge_buf && store_beat == merge_beat;
  assign forward_retired = retired_valid && retired_buf == merge_buf && retired_beat == merge_beat;

  always_comb begin
    if (forward_store) begin
      merge_old = store_word;
    end else if (forward_retired) begin
      merge_old = retired_word;
    end else begin
      merge_old = merge_memory;
    end
  end

  always_comb begin
    for (int i = 0; i < StreamWidth; i++) begin
      if (merge_data[i] && merge_old[i] != SoftCountWidth'(CountMax)) begin
        merge_new[i] = merge_old[i] + 1'b1;
      end else begin
        merge_new[i] = merge_old[i];
      end
    end
  end

  // A column read waits while a beat of its buffer is in the pipeline, so
  // that it returns every beat taken before the request.
  assign read.req_ready = !(fetch_valid && fetch_buf == read.req_buf)
      && !(merge_valid && merge_buf == read.req_buf)
      && !(store_valid && store_buf == read.req_buf);
  assign request_fire = read.req_valid && read.req_ready;
  assign request_addr = BankAddrWidth'(read.req_col >> PartShift);

  if (Parts > 1) begin : g_part_columns
    assign request_written = written[read.req_buf][request_addr];
  end else begin : g_whole_columns
    assign request_written = written[read.req_buf][(beat_t'(request_addr)<<BankShift)+:Banks];
  end

  // storage, one bank per beat lane of a column
  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    for (genvar k = 0; k < Banks; k++) begin : g_bank
      logic merge_read;
      logic column_read;

      assign merge_read = fetch_valid && fetch_buf == soft_buf_t'(b) && fetch_bank == BankWidth'(k);
      assign column_read = request_fire && read.req_buf == soft_buf_t'(b);

      tvn_ram_1r1w #(
          .Width(WordWidth),
          .Depth(BankDepth)
      ) u_bank (
          .clk(clk),
          .read_en(merge_read || column_read),
          .read_addr(merge_read ? fetch_addr : request_addr),
          .read_data(bank_data[b][k]),
          .write_en(store_valid && store_buf == soft_buf_t'(b) && store_bank == BankWidth'(k)),
          .write_addr(store_addr),
          .write_data(store_word)
      );
    end
  end

  // column response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_valid   <= 1'b0;
      response_valid <= 1'b0;
    end else begin
      column_valid   <= request_fire;
      response_valid <= column_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      column_buf <= read.req_buf;
      column_written <= request_written;
    end

    if (column_valid) begin
      response_cells <= column_cells;
    end
  end

  if (Parts > 1) begin : g_part_response
    logic [PartWidth-1:0] column_part;
    logic [WordWidth-1:0] column_word;

    always_ff @(posedge clk) begin
      if (request_fire) begin
        column_part <= PartWidth'(read.req_col & ColWidth'(Parts - 1));
      end
    end

    assign column_word  = column_written[0] ? bank_data[column_buf][0] : '0;
    assign column_cells = column_word[column_part*ColumnBits+:ColumnBits];
  end else begin : g_whole_response
    for (genvar k = 0; k < Banks; k++) begin : g_bank
      assign column_cells[k*WordWidth+:WordWidth] =
          column_written[k] ? bank_data[column_buf][k] : '0;
    end
  end

  assign read.rsp_valid = response_valid;
  assign read.rsp_cells = response_cells;

endmodule
