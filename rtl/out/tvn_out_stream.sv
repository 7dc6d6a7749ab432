module tvn_out_stream
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
    localparam int unsigned RowBits = Z > StreamWidth ? Z : StreamWidth,
    localparam int unsigned Rows = tvn_code_pkg::InfoCols * Z / RowBits,
    localparam int unsigned RowAddrWidth = $clog2(Rows)
) (
    input logic clk,
    input logic rst_n,

    input logic [OutBufCount-1:0] buffer_ready,
    input logic [OutBufCount-1:0] buffer_peer_ready,
    input logic older_buffer,
    input logic [OutBufCount-1:0] kill_hit,
    input tag_t buffer_tag[OutBufCount],
    input gen_t buffer_gen[OutBufCount],
    input logic [CorrCountWidth-1:0] buffer_corrected[OutBufCount],
    input logic [IterWidth-1:0] buffer_iterations[OutBufCount],
    input peer_mark_t buffer_peer[OutBufCount],

    output logic candidate,
    output logic request_start,
    output logic transfer_start,
    output logic transfer_done,
    output logic transfer_done_buffer,
    output logic response_seen,
    output logic response_grant,
    output logic stream_end,

    output logic read_issue,
    output logic stream_buffer,
    output logic [RowAddrWidth-1:0] read_row,
    input logic [RowBits-1:0] read_data,

    tvn_commit_if.out commit,
    tvn_accumulate_if.out accumulate,

    output logic                   out_tvalid,
    input  logic                   out_tready,
    output logic [StreamWidth-1:0] out_tdata,
    output logic [   TagWidth-1:0] out_tid,
    output logic                   out_tlast
);

  // beat geometry
  localparam int unsigned BeatsPerRow = RowBits / StreamWidth;
  localparam int unsigned BeatShift = $clog2(BeatsPerRow);
  localparam int unsigned BeatSelectWidth = BeatShift > 0 ? BeatShift : 1;
  localparam int unsigned Beats = tvn_code_pkg::InfoCols * Z / StreamWidth;
  localparam int unsigned BeatCountWidth = $clog2(Beats + 1);

  typedef struct packed {
    logic [StreamWidth-1:0] data;
    logic last;
  } beat_t;

  // stream state
  logic streaming;
  tag_t stream_tag;
  logic [BeatCountWidth-1:0] issue_count;
  logic read_valid;
  logic read_last;
  logic [BeatSelectWidth-1:0] read_select;
  logic read_transfer;
  logic read_buffer;
  logic [StreamWidth-1:0] read_beat;
  logic stream_start;
  logic done_pulse;

  // accumulate transfer
  logic transferring;
  logic beat_valid;
  logic beat_last;
  logic beat_buffer;
  logic [StreamWidth-1:0] beat_data;
  tag_t beat_tag;
  gen_t beat_gen;
  rebuild_slot_t beat_slot;
  member_t beat_member;

  beat_t skid[2];
  logic skid_head;
  logic [1:0] skid_count;
  logic skid_push;
  logic skid_pop;

  // commit request
  logic request_pending;
  logic request_waiting;
  logic port_buffer;
  logic port_free;
  logic [OutBufCount-1:0] buffer_waiting;
  logic candidate_go;

  // The port register is held until the stream or transfer ends, so it names the buffer
  // being read.
  assign stream_buffer = port_buffer;

  // A peer word takes the port only while no host word has a commit request outstanding or
  // granted, and a host word asks for none while a transfer reads the buffer.
  assign port_free = !request_pending && !request_waiting && !streaming && !transferring;
  assign buffer_waiting = buffer_ready | buffer_peer_ready;
  assign candidate = &buffer_waiting ? older_buffer : buffer_waiting[1];
  assign candidate_go = port_free && |buffer_waiting && !kill_hit[candidate];
  assign request_start = candidate_go && !buffer_peer_ready[candidate];
  assign transfer_start = candidate_go && buffer_peer_ready[candidate];
  assign response_seen = commit.rsp_valid && (request_waiting || (request_pending && commit.req_ready));

  assign commit.req_valid = request_pending;
  assign commit.req_tag = buffer_tag[port_buffer];
  assign commit.req_gen = buffer_gen[port_buffer];
  assign commit.req_corrected = buffer_corrected[port_buffer];
  assign commit.req_iterations = buffer_iterations[port_buffer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_pending <= 1'b0;
      request_waiting <= 1'b0;
      port_buffer <= 1'b0;
    end else begin
      if (request_start || transfer_start) begin
        port_buffer <= candidate;
      end
      if (request_start) begin
        request_pending <= 1'b1;
      end else if (request_pending && commit.req_ready) begin
        request_pending <= 1'b0;
        request_waiting <= !commit.rsp_valid;
      end else if (commit.rsp_valid) begin
        request_waiting <= 1'b0;
      end
    end
  end

  assign response_grant = commit.rsp_grant;
  assign stream_start = response_seen && commit.rsp_grant;
  assign skid_pop = out_tvalid && out_tready;
  assign stream_end = skid_pop && out_tlast;
  // a transfer reads one beat every cycle, because the accumulate port has no ready
  assign read_issue = transferring || (streaming && issue_count != BeatCountWidth'(Beats) &&
      (2'(skid_count) + 2'(skid_push) - 2'(skid_pop)) < 2'd2);
  assign skid_push = read_valid && !read_transfer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming <= 1'b0;
      transferring <= 1'b0;
      stream_tag <= '0;
      issue_count <= '0;
      read_valid <= 1'b0;
      skid_head <= 1'b0;
      skid_count <= '0;
      done_pulse <= 1'b0;
    end else begin
      if (stream_start) begin
        streaming   <= 1'b1;
        stream_tag  <= buffer_tag[port_buffer];
        issue_count <= '0;
      end else if (transfer_start) begin
        transferring <= 1'b1;
        issue_count  <= '0;
      end else begin
        if (stream_end) begin
          streaming <= 1'b0;
        end
        if (transferring && issue_count == BeatCountWidth'(Beats - 1)) begin
          transferring <= 1'b0;
        end
        if (read_issue) begin
          issue_count <= issue_count + 1'b1;
        end
      end

      read_valid <= read_issue;

      if (skid_pop) begin
        skid_head <= !skid_head;
      end
      skid_count <= skid_count + 2'(skid_push) - 2'(skid_pop);

      done_pulse <= stream_end;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_last <= issue_count == BeatCountWidth'(Beats - 1);
      read_select <= BeatSelectWidth'(issue_count & BeatCountWidth'(BeatsPerRow - 1));
      read_transfer <= transferring;
      read_buffer <= port_buffer;
    end
  end

  assign read_beat = read_data[read_select*StreamWidth+:StreamWidth];

  always_ff @(posedge clk) begin
    if (skid_push) begin
      skid[skid_head^(skid_count==2'd1)] <= '{data: read_beat, last: read_last};
    end
  end

  // accumulate beats, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= read_valid && read_transfer;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && read_transfer) begin
      beat_data   <= read_beat;
      beat_last   <= read_last;
      beat_buffer <= read_buffer;
      beat_tag    <= buffer_tag[read_buffer];
      beat_gen    <= buffer_gen[read_buffer];
      beat_slot   <= buffer_peer[read_buffer].slot;
      beat_member <= buffer_peer[read_buffer].member;
    end
  end

  assign accumulate.valid = beat_valid;
  assign accumulate.tag = beat_tag;
  assign accumulate.gen = beat_gen;
  assign accumulate.slot = beat_slot;
  assign accumulate.member = beat_member;
  assign accumulate.data = beat_data;
  assign accumulate.last = beat_last;

  assign transfer_done = beat_valid && beat_last;
  assign transfer_done_buffer = beat_buffer;

  assign out_tvalid = rst_n && skid_count != '0;
  assign out_tdata = skid[skid_head].data;
  assign out_tlast = skid[skid_head].last;
  assign out_tid = stream_tag;

  assign commit.done_valid = done_pulse;
  // The stream tag still holds in the done cycle, because the grant of the next stream
  // comes a cycle later at the earliest.
  assign commit.done_tag = stream_tag;

  assign read_row = RowAddrWidth'(issue_count >> BeatShift);

endmodule
