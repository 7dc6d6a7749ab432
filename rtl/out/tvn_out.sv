module tvn_out
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    tvn_source_if.sink bypass,
    tvn_source_if.sink ms_hard,
    tvn_source_if.sink ms_soft,
    tvn_source_if.sink rebuilt,

    tvn_commit_if.out commit,
    tvn_crc_result_if.out crc_result,
    tvn_accumulate_if.out accumulate,
    tvn_kill_if.unit kill,
    tvn_event_if.source events,

    output logic                   out_tvalid,
    input  logic                   out_tready,
    output logic [StreamWidth-1:0] out_tdata,
    output logic [   TagWidth-1:0] out_tid,
    output logic                   out_tlast
);

  // buffer geometry
  localparam int unsigned InfoColumns = tvn_code_pkg::InfoCols;
  localparam int unsigned ColumnWidth = $clog2(InfoColumns);
  localparam int unsigned RowBits = Z > StreamWidth ? Z : StreamWidth;
  localparam int unsigned ColumnsPerRow = RowBits / Z;
  localparam int unsigned PackShift = $clog2(ColumnsPerRow);
  localparam int unsigned Rows = InfoColumns / ColumnsPerRow;
  localparam int unsigned RowAddrWidth = $clog2(Rows);

  // sources
  localparam int unsigned SourceCount = 4;
  localparam int unsigned SourceWidth = $clog2(SourceCount);
  localparam int unsigned SourceBypass = 0;
  localparam int unsigned SourceHard = 1;
  localparam int unsigned SourceSoft = 2;
  localparam int unsigned SourceRebuilt = 3;

  // hard sources in turn order
  localparam int unsigned HardCount = 3;
  localparam int unsigned HardWidth = $clog2(HardCount);
  localparam logic [HardCount-1:0][SourceWidth-1:0] HardSources = {
    SourceWidth'(SourceRebuilt), SourceWidth'(SourceHard), SourceWidth'(SourceBypass)
  };

  typedef enum logic [2:0] {
    BufFree,
    BufFill,
    BufReady,
    BufRequest,
    BufStream,
    BufPeerReady,
    BufTransfer
  } buffer_state_e;

  typedef struct packed {
    tag_t tag;
    gen_t gen;
    logic pass;
    peer_mark_t peer;
  } verdict_t;

  // source views
  logic [SourceCount-1:0] header_valid;
  logic [SourceCount-1:0] header_ready;
  source_header_t source_header[SourceCount];
  logic [SourceCount-1:0] data_valid;
  logic [SourceCount-1:0] data_ready;
  logic [Z-1:0] source_data[SourceCount];
  logic [CorrCountWidth-1:0] source_corrected[SourceCount];

  assign header_valid[SourceBypass] = bypass.header_valid;
  assign header_valid[SourceHard] = ms_hard.header_valid;
  assign header_valid[SourceSoft] = ms_soft.header_valid;
  assign header_valid[SourceRebuilt] = rebuilt.header_valid;
  assign source_header[SourceBypass] = bypass.header;
  assign source_header[SourceHard] = ms_hard.header;
  assign source_header[SourceSoft] = ms_soft.header;
  assign source_header[SourceRebuilt] = rebuilt.header;
  assign data_valid[SourceBypass] = bypass.data_valid;
  assign data_valid[SourceHard] = ms_hard.data_valid;
  assign data_valid[SourceSoft] = ms_soft.data_valid;
  assign data_valid[SourceRebuilt] = rebuilt.data_valid;
  assign source_data[SourceBypass] = bypass.data;
  assign source_data[SourceHard] = ms_hard.data;
  assign source_data[SourceSoft] = ms_soft.data;
  assign source_data[SourceRebuilt] = rebuilt.data;
  assign source_corrected[SourceBypass] = bypass.corrected;
  assign source_corrected[SourceHard] = ms_hard.corrected;
  assign source_corrected[SourceSoft] = ms_soft.corrected;
  assign source_corrected[SourceRebuilt] = rebuilt.corrected;

  assign bypass.header_ready = header_ready[SourceBypass];
  assign ms_hard.header_ready = header_ready[SourceHard];
  assign ms_soft.header_ready = header_ready[SourceSoft];
  assign rebuilt.header_ready = header_ready[SourceRebuilt];
  assign bypass.data_ready = data_ready[SourceBypass];
  assign ms_hard.data_ready = data_ready[SourceHard];
  assign ms_soft.data_ready = data_ready[SourceSoft];
  assign rebuilt.data_ready = data_ready[SourceRebuilt];

  // buffer table
  buffer_state_e buffer_state[OutBufCount];
  tag_t buffer_tag[OutBufCount];
  gen_t buffer_gen[OutBufCount];
  logic [IterWidth-1:0] buffer_iterations[OutBufCount];
  logic [CorrCountWidth-1:0] buffer_corrected[OutBufCount];
  logic [OutBufCount-1:0] buffer_plain;
  peer_mark_t buffer_peer[OutBufCount];
  logic [OutBufCount-1:0] buffer_killed;
  logic older_buffer;

  logic [OutBufCount-1:0] buffer_free;
  logic [OutBufCount-1:0] buffer_ready;
  logic [OutBufCount-1:0] buffer_peer_ready;
  logic [OutBufCount-1:0] kill_hit;

  for (genvar b = 0; b < OutBufCount; b++) begin : g_buffer_flags
    assign buffer_free[b] = buffer_state[b] == BufFree;
    assign buffer_ready[b] = buffer_state[b] == BufReady;
    assign buffer_peer_ready[b] = buffer_state[b] == BufPeerReady;
    assign kill_hit[b] = kill.valid && kill.tag == buffer_tag[b] && kill.gen == buffer_gen[b];
  end

  // write engine
  logic writing;
  logic [SourceWidth-1:0] write_source;
  logic write_buffer;
  logic [ColumnWidth-1:0] write_column;
  logic column_take;
  logic column_last;

  // admission
  logic [HardCount-1:0] hard_request;
  logic [HardCount-1:0] hard_after;
  logic [HardCount-1:0] hard_masked;
  logic [HardCount-1:0] hard_candidates;
  logic [HardWidth-1:0] hard_pick;
  logic hard_waiting;
  logic soft_waiting;
  logic soft_priority;
  logic verdict_room;
  logic admit;
  logic admit_soft;
  logic [SourceWidth-1:0] admit_source;
  logic admit_buffer;
  logic admit_plain;

  for (genvar h = 0; h < HardCount; h++) begin : g_hard_request
    assign hard_request[h] = header_valid[HardSources[h]];
  end

  assign hard_waiting = |hard_request;
  assign soft_waiting = header_valid[SourceSoft];
  assign admit_buffer = !buffer_free[0];

  // The hard source after the last one admitted goes first, so none of the three waits
  // behind steady traffic from the others.
  assign hard_masked = hard_request & hard_after;
  assign hard_candidates = |hard_masked ? hard_masked : hard_request;

  always_comb begin
    hard_pick = '0;
    for (int h = HardCount - 1; h >= 0; h--) begin
      if (hard_candidates[h]) hard_pick = HardWidth'(h);
    end
  end

  // Admission pauses in a kill cycle, so a header that is being withdrawn
  // is never taken.
  always_comb begin
    admit = 1'b0;
    admit_soft = 1'b0;
    admit_source = HardSources[hard_pick];
    if (!writing && |buffer_free && verdict_room && !kill.valid) begin
      if (soft_waiting && soft_priority) begin
        admit = 1'b1;
        admit_soft = 1'b1;
      end else if (hard_waiting) begin
        admit = 1'b1;
      end else if (soft_waiting && &buffer_free) begin
        admit = 1'b1;
        admit_soft = 1'b1;
      end
    end

    if (admit_soft) begin
      admit_source = SourceWidth'(SourceSoft);
    end
  end

  assign admit_plain = source_header[admit_source].plain;

  always_comb begin
    header_ready = '0;
    header_ready[admit_source] = admit;
  end

  always_comb begin
    data_ready = '0;
    data_ready[write_source] = writing;
  end

  assign column_take = writing && data_valid[write_source];
  assign column_last = column_take && write_column == ColumnWidth'(InfoColumns - 1);

  // Note that a hard codeword admitted while the soft one waits hands its turn
  // to the soft source, so steady hard traffic cannot starve it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_priority <= 1'b0;
      hard_after <= '1;
    end else begin
      if (admit && admit_soft) begin
        soft_priority <= 1'b0;
      end else if (admit && soft_waiting) begin
        soft_priority <= 1'b1;
      end else if (!soft_waiting) begin
        soft_priority <= 1'b0;
      end

      if (admit && !admit_soft) begin
        for (int h = 0; h < HardCount; h++) begin
          hard_after[h] <= HardWidth'(h) > hard_pick;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= 1'b0;
      write_source <= '0;
      write_buffer <= 1'b0;
      write_column <= '0;
    end else if (admit) begin
      writing <= 1'b1;
      write_source <= admit_source;
      write_buffer <= admit_buffer;
      write_column <= '0;
    end else if (column_take) begin
      write_column <= write_column + 1'b1;
      if (column_last) begin
        writing <= 1'b0;
      end
    end
  end

  // descrambler
  logic [Z-1:0] keystream;
  logic [LfsrWidth-1:0] admit_seed;

  // A plain word loads the all-zero state, which the feedback never leaves, so its
  // columns are written as they arrive.
  assign admit_seed = admit_plain ? '0 : source_header[admit_source].seed;

  tvn_scrambler #(
      .Width(Z)
  ) u_scrambler (
      .clk(clk),
      .load(admit),
      .seed(admit_seed),
      .advance(column_take),
      .keystream(keystream)
  );

  // stage 1, descrambled column
  logic column_valid;
  logic column_first;
  logic column_final;
  logic column_buffer;
  logic [ColumnWidth-1:0] column_index;
  logic [Z-1:0] column_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_valid <= 1'b0;
    end else begin
      column_valid <= column_take;
    end
  end

  always_ff @(posedge clk) begin
    if (column_take) begin
      column_first  <= write_column == '0;
      column_final  <= column_last;
      column_buffer <= write_buffer;
      column_index  <= write_column;
      column_data   <= source_data[write_source] ^ keystream;
    end
  end

  // buffer row packing
  logic row_write;
  logic [RowAddrWidth-1:0] row_addr;
  logic [RowBits-1:0] row_data;

  if (ColumnsPerRow == 1) begin : g_row_wide
    assign row_write = column_valid;
    assign row_addr  = RowAddrWidth'(column_index);
    assign row_data  = column_data;
  end else begin : g_row_packed
    logic [RowBits-Z-1:0] pack_data;
    logic [PackShift-1:0] position;

    assign position  = column_index[PackShift-1:0];
    assign row_write = column_valid && position == PackShift'(ColumnsPerRow - 1);
    assign row_addr  = RowAddrWidth'(column_index >> PackShift);
    assign row_data  = {column_data, pack_data};

    always_ff @(posedge clk) begin
      if (column_valid && position != PackShift'(ColumnsPerRow - 1)) begin
        pack_data[position*Z+:Z] <= column_data;
      end
    end
  end

  // stage 2, data part of the crc update
  logic partial_valid;
  logic partial_first;
  logic partial_final;
  logic partial_buffer;
  logic [CrcWidth-1:0] partial;
  logic [CrcWidth-1:0] partial_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid <= 1'b0;
    end else begin
      partial_valid <= column_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (column_valid) begin
      partial_first <= column_first;
      partial_final <= column_final;
      partial_buffer <= column_buffer;
      partial <= partial_next;
    end
  end

  // stage 3, crc register
  logic [CrcWidth-1:0] crc;
  logic [CrcWidth-1:0] crc_base;
  logic [CrcWidth-1:0] crc_next;
  logic crc_done;
  logic crc_buffer;
  logic [CrcWidth-1:0] crc_state_term;

  assign crc_base = partial_first ? CrcInit : crc;

  // data term for stage 2, state term for stage 3
  tvn_crc_step #(
      .Width(Z)
  ) u_crc_step (
      .state(crc_base),
      .data(column_data),
      .state_term(crc_state_term),
      .data_term(partial_next)
  );

  assign crc_next = crc_state_term ^ partial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_done <= 1'b0;
    end else begin
      crc_done <= partial_valid && partial_final;
    end
  end

  always_ff @(posedge clk) begin
    if (partial_valid) begin
      crc <= crc_next;
      crc_buffer <= partial_buffer;
    end
  end

  // verdict
  logic verdict_pass;
  logic verdict_killed;
  logic verdict_report;
  logic verdict_fail;

  assign verdict_pass   = crc == CrcResidue;
  assign verdict_killed = buffer_killed[crc_buffer] || kill_hit[crc_buffer];
  assign verdict_report = crc_done && !verdict_killed;
  assign verdict_fail   = verdict_report && !verdict_pass;

  // Each admitted codeword reserves a verdict slot, so the queue never
  // overflows while the sequencer holds off a result.
  localparam int unsigned VerdictSlots = 2;
  localparam int unsigned VerdictCountWidth = $clog2(VerdictSlots + 1);

  verdict_t verdict_queue[VerdictSlots];
  logic verdict_head;
  logic [VerdictCountWidth-1:0] verdict_count;
  logic [VerdictCountWidth-1:0] verdict_reserved;
  logic verdict_push;
  logic verdict_pop;
  logic verdict_tail;

  assign verdict_room = verdict_count + verdict_reserved < VerdictCountWidth'(VerdictSlots);
  assign verdict_push = verdict_report;
  assign verdict_pop = crc_result.valid && crc_result.ready;
  assign verdict_tail = verdict_head ^ (verdict_count == VerdictCountWidth'(1));

  assign crc_result.valid = verdict_count != '0;
  assign crc_result.tag = verdict_queue[verdict_head].tag;
  assign crc_result.gen = verdict_queue[verdict_head].gen;
  assign crc_result.pass = verdict_queue[verdict_head].pass;
  assign crc_result.peer = verdict_queue[verdict_head].peer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_head <= 1'b0;
      verdict_count <= '0;
      verdict_reserved <= '0;
    end else begin
      if (verdict_pop) begin
        verdict_head <= !verdict_head;
      end
      verdict_count <= verdict_count + VerdictCountWidth'(verdict_push) - VerdictCountWidth'(verdict_pop);
      verdict_reserved <= verdict_reserved + VerdictCountWidth'(admit) - VerdictCountWidth'(crc_done);
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_push) begin
      verdict_queue[verdict_tail] <= '{
          tag: buffer_tag[crc_buffer],
          gen: buffer_gen[crc_buffer],
          pass: verdict_pass,
          peer: buffer_peer[crc_buffer]
      };
    end
  end

  // crc failure events
  logic miscorrection;
  logic rebuild_crc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miscorrection <= 1'b0;
      rebuild_crc   <= 1'b0;
    end else begin
      miscorrection <= verdict_fail && !buffer_plain[crc_buffer];
      rebuild_crc   <= verdict_fail && buffer_plain[crc_buffer];
    end
  end

  always_comb begin
    events.events = '0;
    events.events.miscorrection = miscorrection;
    events.events.rebuild_crc = rebuild_crc;
  end

  // commit, stream and accumulate transfer
  logic request_start;
  logic transfer_start;
  logic transfer_done;
  logic transfer_done_buffer;
  logic candidate;
  logic response_seen;
  logic response_grant;
  logic stream_end;
  logic read_issue;
  logic stream_buffer;
  logic [RowAddrWidth-1:0] read_row;
  logic [RowBits-1:0] buffer_rdata;

  tvn_out_stream #(
      .Z(Z)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .buffer_ready(buffer_ready),
      .buffer_peer_ready(buffer_peer_ready),
      .older_buffer(older_buffer),
      .kill_hit(kill_hit),
      .buffer_tag(buffer_tag),
      .buffer_gen(buffer_gen),
      .buffer_corrected(buffer_corrected),
      .buffer_iterations(buffer_iterations),
      .buffer_peer(buffer_peer),
      .candidate(candidate),
      .request_start(request_start),
      .transfer_start(transfer_start),
      .transfer_done(transfer_done),
      .transfer_done_buffer(transfer_done_buffer),
      .response_seen(response_seen),
      .response_grant(response_grant),
      .stream_end(stream_end),
      .read_issue(read_issue),
      .stream_buffer(stream_buffer),
      .read_row(read_row),
      .read_data(buffer_rdata),
      .commit(commit),
      .accumulate(accumulate),
      .out_tvalid(out_tvalid),
      .out_tready(out_tready),
      .out_tdata(out_tdata),
      .out_tid(out_tid),
      .out_tlast(out_tlast)
  );

  // buffer memory, one buffer in each half
  tvn_ram_1r1w #(
      .Width(RowBits),
      .Depth(OutBufCount * Rows)
  ) u_buffers (
      .clk(clk),
      .read_en(read_issue),
      .read_addr({stream_buffer, read_row}),
      .read_data(buffer_rdata),
      .write_en(row_write),
      .write_addr({column_buffer, row_addr}),
      .write_data(row_data)
  );

  // buffer states
  for (genvar b = 0; b < OutBufCount; b++) begin : g_buffer_state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        buffer_state[b]  <= BufFree;
        buffer_killed[b] <= 1'b0;
      end else begin
        case (buffer_state[b])
          BufFree: begin
            if (admit && admit_buffer == 1'(b)) begin
              buffer_state[b]  <= BufFill;
              buffer_killed[b] <= 1'b0;
            end
          end
          BufFill: begin
            if (crc_done && crc_buffer == 1'(b)) begin
              if (!verdict_report || !verdict_pass) begin
                buffer_state[b] <= BufFree;
              end else if (buffer_peer[b].valid) begin
                buffer_state[b] <= BufPeerReady;
              end else begin
                buffer_state[b] <= BufReady;
              end
            end else if (kill_hit[b]) begin
              buffer_killed[b] <= 1'b1;
            end
          end
          BufReady: begin
            if (kill_hit[b]) begin
              buffer_state[b] <= BufFree;
            end else if (request_start && candidate == 1'(b)) begin
              buffer_state[b] <= BufRequest;
            end
          end
          BufPeerReady: begin
            if (kill_hit[b]) begin
              buffer_state[b] <= BufFree;
            end else if (transfer_start && candidate == 1'(b)) begin
              buffer_state[b] <= BufTransfer;
            end
          end
          // a transfer that has begun runs to its last beat, kill or not
          BufTransfer: begin
            if (transfer_done && transfer_done_buffer == 1'(b)) begin
              buffer_state[b] <= BufFree;
            end
          end
          BufRequest: begin
            if (response_seen) begin
              buffer_state[b] <= response_grant ? BufStream : BufFree;
            end
          end
          BufStream: begin
            if (stream_end) begin
              buffer_state[b] <= BufFree;
            end
          end
          default: buffer_state[b] <= BufFree;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (admit && admit_buffer == 1'(b)) begin
        buffer_tag[b] <= source_header[admit_source].tag;
        buffer_gen[b] <= source_header[admit_source].gen;
        buffer_iterations[b] <= source_header[admit_source].iterations;
        buffer_plain[b] <= admit_plain;
        buffer_peer[b] <= source_header[admit_source].peer;
      end
      if (column_last && write_buffer == 1'(b)) begin
        buffer_corrected[b] <= source_corrected[write_source];
      end
    end
  end

  // The older of two passed buffers goes to the port first, host word or peer word, which
  // keeps the port in verdict order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_buffer <= 1'b0;
    end else if (crc_done && verdict_report && verdict_pass) begin
      older_buffer <= buffer_ready[!crc_buffer] || buffer_peer_ready[!crc_buffer] ?
          !crc_buffer : crc_buffer;
    end
  end

  // busy tags
  always_comb begin
    kill.busy = '0;
    for (int b = 0; b < OutBufCount; b++) begin
      if (buffer_state[b] != BufFree) begin
        kill.busy[buffer_tag[b]] = 1'b1;
      end
    end
    for (int v = 0; v < VerdictSlots; v++) begin
      if (VerdictCountWidth'(v) < verdict_count) begin
        kill.busy[verdict_queue[1'(v)^verdict_head].tag] = 1'b1;
      end
    end
  end

endmodule
