module tvn_seq_arbiter
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter bit EnableTracker = 1'b1
) (
    input logic clk,
    input logic rst_n,

    tvn_start_if.seq start,
    tvn_read_done_if.seq read_done,
    tvn_decode_result_if.seq decode_result,
    tvn_crc_result_if.seq crc_result,

    input logic soft_grant_valid,
    output logic soft_grant_ready,
    input tag_t soft_grant_tag,
    input gen_t soft_grant_gen,
    input soft_buf_t soft_grant_unit,

    input logic sweep_grant_valid,
    output logic sweep_grant_ready,
    input tag_t sweep_grant_tag,
    input gen_t sweep_grant_gen,
    input sweep_slot_t sweep_grant_unit,

    input logic sweep_result_valid,
    output logic sweep_result_ready,
    input tag_t sweep_result_tag,
    input gen_t sweep_result_gen,
    input sweep_slot_t sweep_result_slot,
    input page_offsets_t sweep_result_offsets,

    input logic rebuild_grant_valid,
    output logic rebuild_grant_ready,
    input tag_t rebuild_grant_tag,
    input gen_t rebuild_grant_gen,
    input rebuild_slot_t rebuild_grant_unit,

    input logic peer_valid,
    output logic peer_ready,
    input logic peer_fail,
    input tag_t peer_tag,
    input gen_t peer_gen,
    input rebuild_slot_t peer_slot,
    input member_t peer_member,
    input logic [DieWidth-1:0] peer_die,
    input logic [PageAddrWidth-1:0] peer_page_addr,
    input logic [RetryEntryWidth-1:0] peer_attempt,
    input logic [RebuildSlotCount-1:0] peer_room,
    input logic crc_room,

    input  logic queue_room,
    input  logic stage1_valid,
    input  tag_t stage1_tag,
    input  logic record_claimed,
    output logic record_hold,

    output logic   grant_valid,
    output event_t grant_event
);

  localparam int unsigned SourceCount = 8;
  localparam int unsigned SourceWidth = $clog2(SourceCount);
  localparam int unsigned WaitWidth = $clog2(StartHoldLimit + 1);

  localparam logic [SourceWidth-1:0] SourceStart = 3'd0;
  localparam logic [SourceWidth-1:0] SourceReadDone = 3'd1;
  localparam logic [SourceWidth-1:0] SourceDecode = 3'd2;
  localparam logic [SourceWidth-1:0] SourceCrc = 3'd3;
  localparam logic [SourceWidth-1:0] SourceSoftGrant = 3'd4;
  localparam logic [SourceWidth-1:0] SourceSweepGrant = 3'd5;
  localparam logic [SourceWidth-1:0] SourceSweepResult = 3'd6;
  localparam logic [SourceWidth-1:0] SourcePeer = 3'd7;

  event_t source_event[SourceCount];
  logic [SourceCount-1:0] source_valid;
  logic [SourceCount-1:0] source_open;
  logic [SourceCount-1:0] source_grant;
  logic [SourceWidth-1:0] source_pointer;
  logic [SourceWidth-1:0] granted_source;

  logic start_waiting;
  logic sweep_waiting;
  logic [WaitWidth-1:0] start_wait;
  logic [WaitWidth-1:0] sweep_wait;
  logic start_hold;
  logic sweep_hold;
  logic start_hold_next;
  logic sweep_hold_next;
  logic peer_open;

  // event sources
  always_comb begin
    for (int unsigned index = 0; index < SourceCount; index++) begin
      source_event[index] = '0;
    end

    source_event[SourceStart].kind = EventStart;
    source_event[SourceStart].tag = start.req.tag;
    source_event[SourceStart].gen = start.req.gen;
    source_event[SourceStart].req = start.req;

    source_event[SourceReadDone].kind = EventReadDone;
    source_event[SourceReadDone].tag = read_done.tag;
    source_event[SourceReadDone].gen = read_done.gen;
    source_event[SourceReadDone].read_kind = read_done.kind;
    source_event[SourceReadDone].aux = read_done.aux;
    source_event[SourceReadDone].result = read_done.result;
    source_event[SourceReadDone].hard_buf = read_done.hard_buf;
    source_event[SourceReadDone].peer.slot = rebuild_slot_t'(read_done.aux.unit);
    source_event[SourceReadDone].peer.member = aux_member(read_done.aux);

    source_event[SourceDecode].kind = EventDecode;
    source_event[SourceDecode].tag = decode_result.tag;
    source_event[SourceDecode].gen = decode_result.gen;
    source_event[SourceDecode].pass = decode_result.success;
    source_event[SourceDecode].soft_job = decode_result.soft_job;
    source_event[SourceDecode].peer = decode_result.peer;

    source_event[SourceCrc].kind = EventCrc;
    source_event[SourceCrc].tag = crc_result.tag;
    source_event[SourceCrc].gen = crc_result.gen;
    source_event[SourceCrc].pass = crc_result.pass;
    source_event[SourceCrc].peer = crc_result.peer;

    source_event[SourceSoftGrant].kind = EventSoftGrant;
    source_event[SourceSoftGrant].tag = soft_grant_tag;
    source_event[SourceSoftGrant].gen = soft_grant_gen;
    source_event[SourceSoftGrant].unit = soft_grant_unit;

    source_event[SourceSweepGrant].kind = EventSweepGrant;
    source_event[SourceSweepGrant].tag = sweep_grant_tag;
    source_event[SourceSweepGrant].gen = sweep_grant_gen;
    source_event[SourceSweepGrant].unit = SoftBufWidth'(sweep_grant_unit);

    source_event[SourceSweepResult].kind = EventSweepResult;
    source_event[SourceSweepResult].tag = sweep_result_tag;
    source_event[SourceSweepResult].gen = sweep_result_gen;
    source_event[SourceSweepResult].unit = SoftBufWidth'(sweep_result_slot);
    source_event[SourceSweepResult].offsets = sweep_result_offsets;

    // a slot grant goes ahead of the peer requests, which need the context it sets
    if (rebuild_grant_valid) begin
      source_event[SourcePeer].kind = EventRebuildGrant;
      source_event[SourcePeer].tag = rebuild_grant_tag;
      source_event[SourcePeer].gen = rebuild_grant_gen;
      source_event[SourcePeer].peer.slot = rebuild_grant_unit;
    end else begin
      source_event[SourcePeer].kind = peer_fail ? EventPeerFail : EventPeerRead;
      source_event[SourcePeer].tag = peer_tag;
      source_event[SourcePeer].gen = peer_gen;
      source_event[SourcePeer].req.die = peer_die;
      source_event[SourcePeer].req.page_addr = peer_page_addr;
      source_event[SourcePeer].peer.valid = 1'b1;
      source_event[SourcePeer].peer.slot = peer_slot;
      source_event[SourcePeer].peer.member = peer_member;
      source_event[SourcePeer].attempt = peer_attempt;
    end
  end

  // A peer read is taken only while its slot has room in the issue path, counting the peer
  // reads in stage 1 and 2. The end of a rebuild needs no room.
  assign peer_open = rebuild_grant_valid || (peer_valid && (peer_fail || peer_room[peer_slot]));

  // Start and sweep result are the events that write the record file in stage 2. They wait
  // in the cycle a tier 0 or tier 1 read is granted, because its offsets take the write port
  // two cycles after the grant, when an event granted now would be in stage 2.
  assign source_valid = {
    peer_open,
    EnableTracker && sweep_result_valid && !record_claimed,
    sweep_grant_valid,
    soft_grant_valid,
    crc_result.valid && crc_room,
    decode_result.valid,
    read_done.valid,
    start.valid && !record_claimed
  };

  // An event is held back while an event of the same tag sits in stage 1, because that
  // one writes its context only at the end of stage 2, after the newcomer would read it.
  always_comb begin
    for (int unsigned index = 0; index < SourceCount; index++) begin
      source_open[index] = source_valid[index] &&
          !(stage1_valid && stage1_tag == source_event[index].tag);
    end
  end

  // round-robin grant, after the held record writers
  always_comb begin
    logic [  SourceWidth:0] wide_index;
    logic [SourceWidth-1:0] index;
    source_grant   = '0;
    granted_source = '0;
    wide_index     = '0;
    index          = '0;
    if (queue_room) begin
      if (start_hold && source_open[SourceStart]) begin
        source_grant[SourceStart] = 1'b1;
        granted_source = SourceStart;
      end else if (sweep_hold && source_open[SourceSweepResult]) begin
        source_grant[SourceSweepResult] = 1'b1;
        granted_source = SourceSweepResult;
      end else begin
        for (int unsigned offset = 0; offset < SourceCount; offset++) begin
          wide_index = {1'b0, source_pointer} + (SourceWidth + 1)'(offset);
          if (wide_index >= (SourceWidth + 1)'(SourceCount)) begin
            wide_index = wide_index - (SourceWidth + 1)'(SourceCount);
          end
          index = SourceWidth'(wide_index);
          if (source_grant == '0 && source_open[index]) begin
            source_grant[index] = 1'b1;
            granted_source = index;
          end
        end
      end
    end
  end

  // The reset closes the grant at its outputs only, so that rst_n reaches them through one
  // gate and not through the priority select.
  assign grant_valid = rst_n && source_grant != '0;
  assign grant_event = source_event[granted_source];
  assign start.ready = rst_n && source_grant[SourceStart];
  assign read_done.ready = rst_n && source_grant[SourceReadDone];
  assign decode_result.ready = rst_n && source_grant[SourceDecode];
  assign crc_result.ready = rst_n && source_grant[SourceCrc];
  assign soft_grant_ready = rst_n && source_grant[SourceSoftGrant];
  assign sweep_grant_ready = rst_n && source_grant[SourceSweepGrant];
  assign sweep_result_ready = rst_n && source_grant[SourceSweepResult];
  assign rebuild_grant_ready = rst_n && source_grant[SourcePeer] && rebuild_grant_valid;
  assign peer_ready = rst_n && source_grant[SourcePeer] && !rebuild_grant_valid;

  // waits of the record writers
  // A start or sweep result that has waited StartHoldLimit cycles with queue room is granted
  // ahead of the round robin. Until then record_hold keeps new tier 0 and tier 1 reads from the
  // read-ID port, so at most the read already on offer can still claim the record port.
  assign start_waiting = start.valid && !start.ready;
  assign sweep_waiting = EnableTracker && sweep_result_valid && !sweep_result_ready;
  assign start_hold_next = start_waiting &&
      (start_hold || (queue_room && start_wait == WaitWidth'(StartHoldLimit - 1)));
  assign sweep_hold_next = sweep_waiting &&
      (sweep_hold || (queue_room && sweep_wait == WaitWidth'(StartHoldLimit - 1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_wait  <= '0;
      sweep_wait  <= '0;
      start_hold  <= 1'b0;
      sweep_hold  <= 1'b0;
      record_hold <= 1'b0;
    end else begin
      if (!start_waiting) begin
        start_wait <= '0;
      end else if (queue_room && !start_hold) begin
        start_wait <= start_wait + 1'b1;
      end
      if (!sweep_waiting) begin
        sweep_wait <= '0;
      end else if (queue_room && !sweep_hold) begin
        sweep_wait <= sweep_wait + 1'b1;
      end
      start_hold  <= start_hold_next;
      sweep_hold  <= sweep_hold_next;
      record_hold <= start_hold_next || sweep_hold_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_pointer <= '0;
    end else if (grant_valid) begin
      source_pointer <= granted_source == SourceWidth'(SourceCount - 1) ? '0 :
          granted_source + 1'b1;
    end
  end

endmodule
