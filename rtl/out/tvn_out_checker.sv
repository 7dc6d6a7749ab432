module tvn_out_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    // output stream
    input logic                   out_tvalid,
    input logic                   out_tready,
    input logic [StreamWidth-1:0] out_tdata,
    input logic [   TagWidth-1:0] out_tid,
    input logic                   out_tlast,

    // crc result
    input logic crc_valid,
    input logic crc_ready,
    input tag_t crc_tag,
    input gen_t crc_gen,
    input logic crc_pass,
    input peer_mark_t crc_peer,

    // commit
    input logic                      req_valid,
    input logic                      req_ready,
    input tag_t                      req_tag,
    input gen_t                      req_gen,
    input logic [CorrCountWidth-1:0] req_corrected,
    input logic [     IterWidth-1:0] req_iterations,
    input logic                      rsp_valid,
    input logic                      rsp_grant,
    input logic                      done_valid,
    input tag_t                      done_tag,

    // accumulate port
    input logic accumulate_valid,
    input tag_t accumulate_tag,
    input gen_t accumulate_gen,
    input rebuild_slot_t accumulate_slot,
    input member_t accumulate_member,
    input logic accumulate_last,

    // events
    input logic miscorrection,
    input logic rebuild_crc,

    // sources
    input logic [3:0] header_valid,
    input logic [3:0] header_ready,
    input source_header_t header[4],
    input logic [3:0] source_last,
    input logic [1:0] write_source,
    input logic write_buffer,
    input logic column_take,
    input logic column_last,
    input logic [Z-1:0] keystream,

    // buffer traffic
    input logic admit,
    input logic [1:0] admit_source,
    input logic admit_buffer,
    input logic crc_done,
    input logic crc_buffer,
    input logic verdict_report,
    input logic verdict_pass,
    input logic stream_buffer,
    input logic transfer_start,
    input logic candidate,
    input logic row_write,
    input logic column_buffer,
    input logic read_issue
);

  localparam int unsigned Beats = tvn_code_pkg::InfoCols * Z / StreamWidth;
  localparam int unsigned BeatCountWidth = $clog2(Beats + 1);
  localparam int unsigned SourceRebuilt = 3;
  localparam int unsigned TransferLatency = 3;
  localparam int unsigned VerdictSlots = 2;

  typedef struct packed {
    tag_t tag;
    gen_t gen;
    peer_mark_t peer;
  } owner_t;

  // reference state
  logic outstanding;
  logic granted;
  logic [BeatCountWidth-1:0] beat_count;
  logic last_taken;
  logic [OutBufCount-1:0] clean;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      granted <= 1'b0;
      beat_count <= '0;
      last_taken <= 1'b0;
      clean <= '0;
    end else begin
      if (rsp_valid) begin
        outstanding <= 1'b0;
      end else if (req_valid && req_ready) begin
        outstanding <= 1'b1;
      end

      if (rsp_valid && rsp_grant) begin
        granted <= 1'b1;
        beat_count <= '0;
      end else if (out_tvalid && out_tready) begin
        beat_count <= beat_count + 1'b1;
        if (out_tlast) begin
          granted <= 1'b0;
        end
      end

      last_taken <= out_tvalid && out_tready && out_tlast;

      for (int b = 0; b < OutBufCount; b++) begin
        if (admit && admit_buffer == 1'(b)) begin
          clean[b] <= 1'b0;
        end else if (crc_done && crc_buffer == 1'(b)) begin
          clean[b] <= verdict_report && verdict_pass;
        end
      end
    end
  end

  // admitted header of each buffer
  owner_t owner[OutBufCount];
  logic [OutBufCount-1:0] plain;

  always_ff @(posedge clk) begin
    if (admit) begin
      owner[admit_buffer] <= '{
          tag: header[admit_source].tag,
          gen: header[admit_source].gen,
          peer: header[admit_source].peer
      };
      plain[admit_buffer] <= header[admit_source].plain;
    end
  end

  logic crc_plain;

  assign crc_plain = plain[crc_buffer];

  // verdicts in order
  owner_t verdict_expected[VerdictSlots];
  logic verdict_head;
  logic [1:0] verdict_count;
  logic crc_fire;

  assign crc_fire = crc_valid && crc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_head  <= 1'b0;
      verdict_count <= '0;
    end else begin
      if (crc_fire) begin
        verdict_head <= !verdict_head;
      end
      verdict_count <= verdict_count + 2'(verdict_report) - 2'(crc_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_report) begin
      verdict_expected[verdict_head^(verdict_count==2'd1)] <= owner[crc_buffer];
    end
  end

  // transfer in flight, its owner delayed to the first beat because the next transfer can
  // start before the last beat of this one
  owner_t start_owner[TransferLatency];
  logic [BeatCountWidth-1:0] transfer_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      transfer_beats <= '0;
    end else if (accumulate_valid) begin
      transfer_beats <= accumulate_last ? '0 : transfer_beats + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    start_owner[0] <= owner[candidate];
    for (int i = 1; i < TransferLatency; i++) begin
      start_owner[i] <= start_owner[i-1];
    end
  end

  // output stream
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid && !out_tready |=> out_tvalid && $stable(
      out_tdata
  ) && $stable(
      out_tid
  ) && $stable(
      out_tlast
  ));

  a_beat_granted :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> granted);

  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid |-> out_tlast == (beat_count == BeatCountWidth'(Beats - 1)));

  a_stream_clean :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> clean[stream_buffer]);

  // crc result
  a_crc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    crc_valid && !crc_ready |=> crc_valid && $stable(
      crc_tag
  ) && $stable(
      crc_gen
  ) && $stable(
      crc_pass
  ));

  // commit
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_tag
  ) && $stable(
      req_gen
  ) && $stable(
      req_corrected
  ) && $stable(
      req_iterations
  ));

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !outstanding && !granted);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> last_taken);

  a_done_tag :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_tag == $past(out_tid));

  a_crc_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    crc_valid |-> verdict_count != '0 && crc_tag == verdict_expected[verdict_head].tag &&
        crc_gen == verdict_expected[verdict_head].gen &&
        crc_peer == verdict_expected[verdict_head].peer);

  a_miscorrection_event :
  assert property (@(posedge clk) disable iff (!rst_n) miscorrection == $past(
      verdict_report && !verdict_pass && !crc_plain
  ));

  a_rebuild_crc_event :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_crc == $past(
      verdict_report && !verdict_pass && crc_plain
  ));

  // accumulate transfer
  a_transfer_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer_start |-> !req_valid && !outstanding && !granted);

  a_transfer_clean_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer_start |-> clean[candidate] && owner[candidate].peer.valid);

  a_transfer_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      transfer_start, TransferLatency
  ) == (accumulate_valid && transfer_beats == '0));

  a_transfer_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    accumulate_valid && !accumulate_last |=> accumulate_valid);

  a_transfer_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    accumulate_valid |-> accumulate_last == (transfer_beats == BeatCountWidth'(Beats - 1)));

  a_transfer_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    accumulate_valid && transfer_beats == '0 |->
        accumulate_tag == start_owner[TransferLatency-1].tag &&
        accumulate_gen == start_owner[TransferLatency-1].gen &&
        accumulate_slot == start_owner[TransferLatency-1].peer.slot &&
        accumulate_member == start_owner[TransferLatency-1].peer.member);

  a_transfer_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    accumulate_valid && transfer_beats != '0 |-> $stable(
      {accumulate_tag, accumulate_gen, accumulate_slot, accumulate_member}
  ));

  a_transfer_alone :
  assert property (@(posedge clk) disable iff (!rst_n) accumulate_valid |-> !out_tvalid);

  a_peer_never_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> !owner[stream_buffer].peer.valid);

  // plain source
  a_plain_rebuilt_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_valid[SourceRebuilt] |-> header[SourceRebuilt].plain &&
        !header[SourceRebuilt].peer.valid);

  for (genvar s = 0; s < SourceRebuilt; s++) begin : g_decoder_source
    a_decoder_not_plain :
    assert property (@(posedge clk) disable iff (!rst_n) header_valid[s] |-> !header[s].plain);
  end

  a_plain_unscrambled :
  assert property (@(posedge clk) disable iff (!rst_n)
    column_take && plain[write_buffer] |-> keystream == '0);

  // sources
  a_one_header :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(header_ready & header_valid));

  a_source_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    column_take |-> source_last[write_source] == column_last);

  // single-port buffers
  a_buffer_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_write && read_issue |-> column_buffer != stream_buffer);

endmodule
