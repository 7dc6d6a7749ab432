package tvn_pkg;

  // contexts and reads
  localparam int unsigned TagCount = 32;
  localparam int unsigned TagWidth = $clog2(TagCount);
  localparam int unsigned GenWidth = 4;
  localparam int unsigned ReadIdCount = 32;
  localparam int unsigned ReadIdWidth = $clog2(ReadIdCount);

  // request fields
  localparam int unsigned DieCount = 32;
  localparam int unsigned DieWidth = $clog2(DieCount);
  localparam int unsigned PageAddrWidth = 24;
  localparam int unsigned CwIndexWidth = 2;
  localparam int unsigned PageTypeWidth = 3;
  localparam int unsigned WlGroupCount = 8;
  localparam int unsigned WlGroupWidth = $clog2(WlGroupCount);
  localparam int unsigned RetryBudgetWidth = 6;
  localparam int unsigned CycleBudgetWidth = 16;
  localparam int unsigned BudgetUnitLog2 = 6;

  // read levels
  localparam int unsigned ReadLevels = 15;
  localparam int unsigned OffsetWidth = 8;
  localparam int unsigned PageLevelsMax = 4;

  // decoding
  localparam int unsigned LlrWidth = 4;
  localparam int unsigned AppWidth = 8;
  localparam int unsigned MsgMagWidth = 5;
  localparam int unsigned OffsetBetaWidth = 2;
  localparam int unsigned IterCap = 20;
  localparam int unsigned IterWidth = 6;
  localparam int unsigned CorrCountWidth = 16;
  localparam int unsigned ReadsUsedWidth = 7;
  localparam int unsigned SoftCountWidth = 3;

  // buffers and streams
  localparam int unsigned HardBufCount = 4;
  localparam int unsigned HardBufIdWidth = $clog2(HardBufCount);
  localparam int unsigned OutBufCount = 2;
  localparam int unsigned StreamWidth = 128;
  localparam int unsigned CompletionWidth = 64;
  localparam int unsigned CountWidth = 16;

  // registers
  localparam int unsigned ApbAddrWidth = 13;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned RetryEntriesMax = 8;
  localparam int unsigned RetryEntryWidth = $clog2(RetryEntriesMax + 1);

  // soft reads, sweeps and offset history
  localparam int unsigned SoftBufCount = 2;
  localparam int unsigned SoftBufWidth = $clog2(SoftBufCount);
  localparam int unsigned Soft2Reads = 3;
  localparam int unsigned Soft3Reads = 7;
  localparam int unsigned SoftReadLatency = 2;
  localparam int unsigned SweepSlotCount = 2;
  localparam int unsigned SweepSlotWidth = $clog2(SweepSlotCount);
  localparam int unsigned SweepStepsMax = 15;
  localparam int unsigned SweepStepWidth = $clog2(SweepStepsMax + 1);
  localparam int unsigned StepSizeWidth = 4;
  localparam int unsigned PageLevelWidth = $clog2(PageLevelsMax);
  localparam int unsigned ReadsInFlightMax = 8;

  // crc-32 and scrambler of the information word
  localparam int unsigned CrcWidth = 32;
  localparam logic [CrcWidth-1:0] CrcPoly = 32'h04C11DB7;
  localparam logic [CrcWidth-1:0] CrcInit = 32'hFFFFFFFF;
  // Running the register on past the stored CRC leaves this residue exactly
  // when the CRC matches.
  localparam logic [CrcWidth-1:0] CrcResidue = 32'hC704DD7B;
  localparam int unsigned LfsrWidth = 32;

  // write path
  localparam int unsigned WriteCompletionWidth = 16;
  localparam int unsigned WriteQueueDepth = 4;
  localparam int unsigned WriteQueueWidth = $clog2(WriteQueueDepth + 1);

  // cross-die parity rebuild
  localparam int unsigned StripeCount = 16;
  localparam int unsigned StripeWidth = $clog2(StripeCount);
  localparam int unsigned MembersMax = 32;
  localparam int unsigned MemberWidth = $clog2(MembersMax);
  localparam int unsigned MemberCountWidth = $clog2(MembersMax + 1);
  localparam int unsigned MembersMin = 2;
  localparam int unsigned RebuildSlotCount = 2;
  localparam int unsigned RebuildSlotWidth = $clog2(RebuildSlotCount);
  // A request lives at most 2^22 cycles and an APB write takes two, so a
  // count this wide never comes back to its sample.
  localparam int unsigned WriteCountWidth = 24;
  localparam int unsigned PageBitsWidth = $clog2(PageAddrWidth + 1);
  localparam int unsigned PeerRetryWidth = RetryEntryWidth;

  // bit-flipping pass cap
  localparam int unsigned BfPassCapMax = 8;
  localparam int unsigned BfPassWidth = $clog2(BfPassCapMax + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [ReadIdWidth-1:0] read_id_t;
  typedef logic [HardBufIdWidth-1:0] hard_buf_t;
  typedef logic signed [OffsetWidth-1:0] offset_t;
  typedef offset_t [ReadLevels-1:0] level_offsets_t;
  typedef offset_t [PageLevelsMax-1:0] page_offsets_t;
  typedef logic [SoftBufWidth-1:0] soft_buf_t;
  typedef logic [SweepSlotWidth-1:0] sweep_slot_t;
  typedef logic [RebuildSlotWidth-1:0] rebuild_slot_t;
  typedef logic [MemberWidth-1:0] member_t;
  typedef logic [StripeWidth-1:0] stripe_t;

  // a peer codeword of a rebuild: its slot and member
  typedef struct packed {
    logic valid;
    rebuild_slot_t slot;
    member_t member;
  } peer_mark_t;

  typedef enum logic [7:0] {
    OpRead   = 8'h01,
    OpCancel = 8'h02
  } opcode_e;

  typedef enum logic [PageTypeWidth-1:0] {
    PageTlcLower = 3'd0,
    PageTlcMiddle = 3'd1,
    PageTlcUpper = 3'd2,
    PageQlcLower = 3'd3,
    PageQlcMiddle = 3'd4,
    PageQlcUpper = 3'd5,
    PageQlcTop = 3'd6,
    PageReserved = 3'd7
  } page_type_e;

  typedef enum logic [2:0] {
    StatusOk = 3'd0,
    StatusUncorrectable = 3'd1,
    StatusErased = 3'd2,
    StatusTimeout = 3'd3,
    StatusCancelled = 3'd4
  } status_e;

  typedef enum logic [2:0] {
    TierHard = 3'd0,
    TierRetry = 3'd1,
    TierValley = 3'd2,
    TierSoft2 = 3'd3,
    TierSoft3 = 3'd4,
    TierRebuild = 3'd5,
    TierFail = 3'd6
  } tier_e;

  typedef enum logic [1:0] {
    DepthHard = 2'd0,
    DepthSoft2 = 2'd1,
    DepthSoft3 = 2'd2
  } depth_e;

  typedef enum logic [1:0] {
    ReadKindHard = 2'd0,
    ReadKindSweep = 2'd1,
    ReadKindSoft = 2'd2
  } read_kind_e;

  // outcome of one flash read as seen by the syndrome unit
  typedef enum logic [2:0] {
    ReadClean = 3'd0,
    ReadErrors = 3'd1,
    ReadErased = 3'd2,
    ReadFault = 3'd3,
    ReadBadLength = 3'd4,
    ReadMerged = 3'd5,
    ReadSwept = 3'd6
  } read_result_e;

  // command beat, 128 bits
  typedef struct packed {
    logic [23:0] reserved4;
    stripe_t stripe_index;
    logic [2:0] reserved3;
    logic stripe_enable;
    logic [CycleBudgetWidth-1:0] cycle_budget;
    logic [1:0] reserved2;
    logic [RetryBudgetWidth-1:0] retry_budget;
    logic [5:0] reserved1;
    logic [CwIndexWidth-1:0] cw_index;
    logic [7:0] reserved0;
    logic [PageAddrWidth-1:0] page_addr;
    logic pad_wl;
    logic [WlGroupWidth-1:0] wl_group;
    logic pad_pt;
    logic [PageTypeWidth-1:0] page_type;
    logic [2:0] pad_die;
    logic [DieWidth-1:0] die;
    logic [2:0] pad_tag;
    logic [TagWidth-1:0] tag;
    logic [7:0] opcode;
  } command_t;

  // the request as held by a context
  typedef struct packed {
    tag_t tag;
    gen_t gen;
    logic [DieWidth-1:0] die;
    logic [PageAddrWidth-1:0] page_addr;
    logic [CwIndexWidth-1:0] cw_index;
    logic [PageTypeWidth-1:0] page_type;
    logic [WlGroupWidth-1:0] wl_group;
    logic [RetryBudgetWidth-1:0] retry_budget;
    logic stripe_enable;
    stripe_t stripe_index;
  } request_t;

  // flash command toward the channel sequencer
  typedef struct packed {
    level_offsets_t offsets;
    logic [PageTypeWidth-1:0] page_type;
    logic [CwIndexWidth-1:0] cw_index;
    logic [PageAddrWidth-1:0] page_addr;
    logic [DieWidth-1:0] die;
    read_id_t read_id;
  } flash_cmd_t;

  // completion beat, 64 bits
  typedef struct packed {
    logic [15:0] reserved2;
    logic [CorrCountWidth-1:0] corrected;
    logic reserved1;
    logic [ReadsUsedWidth-1:0] reads_used;
    logic [1:0] pad_iter;
    logic [IterWidth-1:0] iterations;
    logic pad_tier;
    logic [2:0] tier;
    logic pad_status;
    logic [2:0] status;
    logic [2:0] pad_tag;
    tag_t tag;
  } completion_t;

  // write header beat, and the header beat of a program packet with the same layout
  typedef struct packed {
    logic [61:0] reserved3;
    logic [CwIndexWidth-1:0] cw_index;
    logic [7:0] reserved2;
    logic [PageAddrWidth-1:0] page_addr;
    logic [4:0] reserved1;
    logic [PageTypeWidth-1:0] page_type;
    logic [2:0] pad_die;
    logic [DieWidth-1:0] die;
    logic [2:0] pad_tag;
    tag_t tag;
    logic [7:0] reserved0;
  } write_header_t;

  typedef enum logic [1:0] {
    WriteSent = 2'd0,
    WriteLengthError = 2'd1
  } write_status_e;

  // write completion beat, 16 bits
  typedef struct packed {
    logic [5:0] reserved1;
    write_status_e status;
    logic [2:0] reserved0;
    tag_t tag;
  } write_completion_t;

  // program data tuser bits
  localparam int unsigned ProgramUserWidth = 2;
  localparam int unsigned ProgramUserStart = 0;
  localparam int unsigned ProgramUserAbort = 1;

  // where a soft or sweep burst goes: soft buffer or sweep slot, page level, sweep step
  typedef struct packed {
    logic [SoftBufWidth-1:0] unit;
    logic [PageLevelWidth-1:0] level;
    logic [SweepStepWidth-1:0] step;
  } read_aux_t;

  // A peer read keeps its slot in aux.unit and its member in the low bits of
  // aux.level and aux.step.
  function automatic read_aux_t peer_aux(input rebuild_slot_t slot, input member_t member);
    read_aux_t aux;
    logic [PageLevelWidth+SweepStepWidth-1:0] member_bits;
    member_bits = (PageLevelWidth + SweepStepWidth)'(member);
    aux.unit = SoftBufWidth'(slot);
    {aux.level, aux.step} = member_bits;
    return aux;
  endfunction

  // the unit field and the top level bit are not part of the member
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic member_t aux_member(input read_aux_t aux);
    return MemberWidth'({aux.level, aux.step});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // read tracker entry
  typedef struct packed {
    logic valid;
    logic discard;
    tag_t tag;
    gen_t gen;
    read_kind_e kind;
    tier_e tier;
    read_aux_t aux;
  } read_entry_t;

  // scrambler seed, never zero because of the leading one
  function automatic logic [31:0] scrambler_seed(input logic [DieWidth-1:0] die,
                                                 input logic [PageAddrWidth-1:0] page_addr,
                                                 input logic [CwIndexWidth-1:0] cw_index);
    return {1'b1, page_addr, die, cw_index};
  endfunction

  // lowest set bit search over vectors of up to BitSearchWidth bits
  localparam int unsigned BitSearchWidth = 256;
  localparam int unsigned BitSearchIndexWidth = $clog2(BitSearchWidth);

  // Found flag above the index of the lowest set bit, all zero when no bit is
  // set. The width is fixed, because Yosys with read_slang fails an internal
  // assertion on a design that holds two widths of a class-parameterized one.
  // The search is a tree, so its depth grows with the log of the width, and
  // the leaves above a caller's own width fold away in synthesis.
  function automatic logic [BitSearchIndexWidth:0] lowest_set_bit(
      input logic [BitSearchWidth-1:0] bits);
    logic [2*BitSearchWidth-1:1] any;
    logic [BitSearchIndexWidth-1:0] index[2*BitSearchWidth];
    for (int node = 2 * BitSearchWidth - 1; node >= 1; node--) begin
      if (node >= BitSearchWidth) begin
        any[node]   = bits[node-BitSearchWidth];
        index[node] = BitSearchIndexWidth'(node - BitSearchWidth);
      end else begin
        any[node]   = any[2*node] || any[2*node+1];
        index[node] = any[2*node] ? index[2*node] : index[2*node+1];
      end
    end
    return any[1] ? {1'b1, index[1]} : '0;
  endfunction

  // guard before the cycle budget ends
  function automatic int unsigned watchdog_guard(input int unsigned z);
    return (72 * z - 8 * z) / StreamWidth + 64;
  endfunction

  typedef enum logic [1:0] {
    JobRelease = 2'd0,
    JobBypass = 2'd1,
    JobHard = 2'd2,
    JobSoft = 2'd3
  } job_op_e;

  // decode or delivery job from the recovery sequencer to the scheduler
  typedef struct packed {
    job_op_e op;
    tag_t tag;
    gen_t gen;
    hard_buf_t hard_buf;
    soft_buf_t soft_buf;
    depth_e depth;
    logic [PageTypeWidth-1:0] page_type;
    logic [WlGroupWidth-1:0] wl_group;
    logic [31:0] seed;
    logic [IterWidth-1:0] iter_limit;
    peer_mark_t peer;
  } job_t;

  // header of a codeword offered to the output unit
  typedef struct packed {
    tag_t tag;
    gen_t gen;
    logic soft_job;
    logic plain;
    logic [31:0] seed;
    logic [IterWidth-1:0] iterations;
    peer_mark_t peer;
  } source_header_t;

  // configuration fanned out from the register block
  typedef struct packed {
    logic [CountWidth-1:0] erased_threshold;
    logic [OffsetBetaWidth-1:0] ms_offset;
    logic [IterWidth-1:0] iter_hard;
    logic [IterWidth-1:0] iter_soft2;
    logic [IterWidth-1:0] iter_soft3;
    logic [6:0][RetryEntryWidth-1:0] retry_entries;
    logic [StepSizeWidth-1:0] soft2_step;
    logic [StepSizeWidth-1:0] soft3_step;
    logic [SweepStepWidth-1:0] sweep_steps;
    logic [StepSizeWidth-1:0] sweep_step;
    logic [CountWidth-1:0] sweep_margin;
    logic [BfPassWidth-1:0] bf_pass_cap;
    logic rebuild_enable;
    logic [PeerRetryWidth-1:0] peer_retries;
  } config_t;

  // error and statistics events, one cycle each
  typedef struct packed {
    logic rebuild_start;
    logic rebuild_done;
    logic rebuild_fail;
    logic stripe_mismatch;
    logic rebuild_crc;
    logic busy_tag;
    logic bad_opcode;
    logic idle_cancel;
    logic unknown_id;
    logic bad_length;
    logic read_fault;
    logic miscorrection;
    logic timeout;
  } events_t;

endpackage
