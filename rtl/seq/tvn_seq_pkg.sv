package tvn_seq_pkg;
  import tvn_pkg::*;

  // retry table, word 8 p + e
  localparam int unsigned PageTypeCount = 7;
  localparam int unsigned RetryWords = PageTypeCount * RetryEntriesMax;
  localparam int unsigned RetryIndexWidth = $clog2(RetryWords);
  localparam int unsigned EntryIndexWidth = $clog2(RetryEntriesMax);

  // reads of one tier, at most 4 levels x 15 steps of a sweep
  localparam int unsigned TierReadsWidth = 6;
  localparam int unsigned InFlightWidth = $clog2(ReadsInFlightMax + 1);
  localparam int unsigned BudgetWidth = RetryBudgetWidth + 1;
  localparam int unsigned DeltaWidth = 10;
  localparam int unsigned SweepStepsMin = 2;

  // Cycles with queue room that a start or sweep result waits before it is granted ahead of the
  // round robin and new tier 0 and tier 1 reads are held. A start loses at most six grants to the
  // round robin alone, so the limit is above that.
  localparam int unsigned StartHoldLimit = 8;

  // longest wait from offer to grant while the job and outcome queues have room
  localparam int unsigned StartWaitBound = StartHoldLimit + 1;
  localparam int unsigned SweepResultWaitBound = StartHoldLimit + 5;

  // reset offset of entry e, used in every byte of its word
  localparam logic [OffsetWidth-1:0] RetryResetOffset[RetryEntriesMax] = '{
      8'hFC,
      8'h04,
      8'hF8,
      8'h08,
      8'hF4,
      8'h0C,
      8'hF0,
      8'h10
  };

  // read levels of each page type in increasing order, zero where unused
  localparam logic [3:0] PageLevel[PageTypeCount][PageLevelsMax] = '{
      '{4'd3, 4'd7, 4'd0, 4'd0},
      '{4'd2, 4'd4, 4'd6, 4'd0},
      '{4'd1, 4'd5, 4'd0, 4'd0},
      '{4'd1, 4'd3, 4'd5, 4'd11},
      '{4'd2, 4'd8, 4'd13, 4'd15},
      '{4'd4, 4'd7, 4'd9, 4'd14},
      '{4'd6, 4'd10, 4'd12, 4'd0}
  };

  typedef enum logic [2:0] {
    CtxIdle = 3'd0,
    CtxRead = 3'd1,
    CtxDecode = 3'd2,
    CtxCrc = 3'd3,
    CtxReserve = 3'd4,
    CtxGather = 3'd5,
    CtxValley = 3'd6,
    CtxRebuild = 3'd7
  } context_state_e;

  // ladder state of one tag, in flops
  typedef struct packed {
    context_state_e state;
    gen_t gen;
    tier_e tier;
    logic [EntryIndexWidth-1:0] entry;
    logic [TierReadsWidth-1:0] answered;
    logic [SoftBufWidth-1:0] unit;
    logic valley_valid;
  } context_t;

  // request fields and offsets of one tag, in the record file
  // The die, page type and stripe fields sit beside the page address in the top word, which is
  // the only word the rebuild copy keeps. The record fills three 46-bit words exactly.
  typedef struct packed {
    logic [DieWidth-1:0] die;
    logic [PageTypeWidth-1:0] page_type;
    logic stripe_enable;
    stripe_t stripe_index;
    logic [PageAddrWidth-1:0] page_addr;
    logic [CwIndexWidth-1:0] cw_index;
    logic [WlGroupWidth-1:0] wl_group;
    page_offsets_t centre;
    page_offsets_t retry;
    page_offsets_t valley;
  } record_t;

  typedef enum logic [3:0] {
    EventStart = 4'd0,
    EventReadDone = 4'd1,
    EventDecode = 4'd2,
    EventCrc = 4'd3,
    EventSoftGrant = 4'd4,
    EventSweepGrant = 4'd5,
    EventSweepResult = 4'd6,
    EventRebuildGrant = 4'd7,
    EventPeerRead = 4'd8,
    EventPeerFail = 4'd9
  } event_kind_e;

  // A peer read event keeps the die and page address of the peer in req. The peer mark of a
  // read done is taken from its aux, with valid low.
  typedef struct packed {
    event_kind_e kind;
    tag_t tag;
    gen_t gen;
    request_t req;
    read_kind_e read_kind;
    read_aux_t aux;
    read_result_e result;
    hard_buf_t hard_buf;
    logic pass;
    logic soft_job;
    logic [SoftBufWidth-1:0] unit;
    page_offsets_t offsets;
    peer_mark_t peer;
    logic [RetryEntryWidth-1:0] attempt;
  } event_t;

  typedef struct packed {
    tag_t tag;
    gen_t gen;
    status_e status;
    tier_e tier;
    logic rebuild_failed;
  } outcome_t;

  // peer read waiting in the issue path for its read ID
  typedef struct packed {
    tag_t tag;
    gen_t gen;
    member_t member;
    logic [DieWidth-1:0] die;
    logic [PageAddrWidth-1:0] page_addr;
    logic [RetryEntryWidth-1:0] attempt;
  } peer_read_t;

  // reads the issue path sends for one tag, replaced as a whole by the ladder
  typedef struct packed {
    gen_t gen;
    read_kind_e kind;
    tier_e tier;
    logic [SoftBufWidth-1:0] unit;
    logic [PageLevelWidth-1:0] level;
    logic [EntryIndexWidth-1:0] entry;
    logic [TierReadsWidth-1:0] count;
  } issue_plan_t;

  // plan fields read only for the picked tag, in the plan file with the die and page type of
  // the request
  typedef struct packed {
    logic [DieWidth-1:0] die;
    logic [PageTypeWidth-1:0] page_type;
    tier_e tier;
    logic [SoftBufWidth-1:0] unit;
    logic [PageLevelWidth-1:0] level;
    logic [EntryIndexWidth-1:0] entry;
  } plan_word_t;

  function automatic logic [2:0] page_level_count(input logic [PageTypeWidth-1:0] page_type);
    logic [2:0] count = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (page_type == PageTypeWidth'(type_index)) begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          if (PageLevel[type_index][level] != 4'd0) begin
            count = count + 1'b1;
          end
        end
      end
    end
    return count;
  endfunction

  // page-level offsets placed on the read levels of the page type
  function automatic level_offsets_t spread_offsets(input logic [PageTypeWidth-1:0] page_type,
                                                    input page_offsets_t page);
    level_offsets_t offsets = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (page_type == PageTypeWidth'(type_index)) begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          if (PageLevel[type_index][level] != 4'd0) begin
            offsets[PageLevel[type_index][level]-1] = page[level];
          end
        end
      end
    end
    return offsets;
  endfunction

  // read-level offsets gathered onto the page levels of the page type
  function automatic page_offsets_t gather_offsets(input logic [PageTypeWidth-1:0] page_type,
                                                   input level_offsets_t offsets);
    page_offsets_t page = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (page_type == PageTypeWidth'(type_index)) begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          if (PageLevel[type_index][level] != 4'd0) begin
            page[level] = offsets[PageLevel[type_index][level]-1];
          end
        end
      end
    end
    return page;
  endfunction

  function automatic offset_t offset_add(input offset_t base,
                                         input logic signed [DeltaWidth-1:0] delta);
    logic signed [DeltaWidth:0] sum;
    sum = (DeltaWidth + 1)'(base) + (DeltaWidth + 1)'(delta);
    if (sum > (DeltaWidth + 1)'(127)) begin
      return offset_t'(127);
    end else if (sum < -(DeltaWidth + 1)'(128)) begin
      return offset_t'(-128);
    end
    return offset_t'(sum);
  endfunction

  // First set bit at or above the pointer, wrapping. One search runs over the
  // requests at or above the pointer followed by all of them, and the top bit of
  // its index is dropped.
  function automatic tag_t round_robin_pick(input logic [TagCount-1:0] requests,
                                            input logic [TagWidth-1:0] pointer);
    logic [TagCount-1:0] upper;
    upper = requests & ({TagCount{1'b1}} << pointer);
    return tag_t'(lowest_set_bit(BitSearchWidth'({requests, upper})));
  endfunction

endpackage
