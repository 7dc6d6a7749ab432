package tvn_seq_pkg;
  import tvn_pkg::*;

  // retry table, word 8 p + e
  localparam int unsigned PageTypeCount = 7;
  localparam int unsigned RetryWords = PageTypeCount * RetryEntriesMax;
  localparam int unsigned RetryIndexWidth = $clog2(RetryWords);
  localparam int unsigned EntryIndexWidth = $clog2(RetryEntriesMax);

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

  typedef enum logic [1:0] {
    CtxIdle = 2'd0,
    CtxRead = 2'd1,
    CtxDecode = 2'd2,
    CtxCrc = 2'd3
  } context_state_e;

  // ladder state of one tag
  typedef struct packed {
    context_state_e state;
    gen_t gen;
    logic [DieWidth-1:0] die;
    logic [PageAddrWidth-1:0] page_addr;
    logic [CwIndexWidth-1:0] cw_index;
    logic [PageTypeWidth-1:0] page_type;
    logic [WlGroupWidth-1:0] wl_group;
    tier_e tier;
    logic [EntryIndexWidth-1:0] entry;
    logic [RetryBudgetWidth-1:0] reads_left;
  } context_t;

  typedef enum logic [1:0] {
    EventStart = 2'd0,
    EventReadDone = 2'd1,
    EventDecode = 2'd2,
    EventCrc = 2'd3
  } event_kind_e;

  typedef struct packed {
    event_kind_e kind;
    tag_t tag;
    gen_t gen;
    request_t req;
    read_result_e result;
    hard_buf_t hard_buf;
    logic pass;
  } event_t;

  typedef struct packed {
    tag_t tag;
    gen_t gen;
    status_e status;
    tier_e tier;
  } outcome_t;

  // offsets of one flash command from the page type and a retry word
  function automatic level_offsets_t retry_offsets(input logic [PageTypeWidth-1:0] page_type,
                                                   input logic [ApbDataWidth-1:0] word);
    level_offsets_t offsets = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (page_type == PageTypeWidth'(type_index)) begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          if (PageLevel[type_index][level] != 4'd0) begin
            offsets[PageLevel[type_index][level]-1] = word[OffsetWidth*level+:OffsetWidth];
          end
        end
      end
    end
    return offsets;
  endfunction

endpackage
