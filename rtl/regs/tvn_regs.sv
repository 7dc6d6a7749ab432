module tvn_regs
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
    parameter bit EnableBitFlip = 1'b0,
    parameter bit EnableTracker = 1'b0,
    parameter bit EnableStats = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    // the byte offset within a word is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ApbAddrWidth-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ApbDataWidth-1:0] pwdata,
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,

    output logic irq,

    tvn_config_if.regs config_bus,
    tvn_table_if.regs  retry_table,
    tvn_table_if.regs  llr_table,
    tvn_table_if.regs  stats_table,
    tvn_event_if.regs  events,

    tvn_write_report_if.regs write_report,
    tvn_rbd_regs_if.regs     rbd
);

  localparam int unsigned WordWidth = ApbAddrWidth - 2;

  // register offsets, in words
  localparam logic [WordWidth-1:0] AddrId = WordWidth'('h000 >> 2);
  localparam logic [WordWidth-1:0] AddrBuild = WordWidth'('h004 >> 2);
  localparam logic [WordWidth-1:0] AddrStatus = WordWidth'('h008 >> 2);
  localparam logic [WordWidth-1:0] AddrWriteStatus = WordWidth'('h00C >> 2);
  localparam logic [WordWidth-1:0] AddrIrqStatus = WordWidth'('h010 >> 2);
  localparam logic [WordWidth-1:0] AddrIrqEnable = WordWidth'('h014 >> 2);
  localparam logic [WordWidth-1:0] AddrErasedThreshold = WordWidth'('h020 >> 2);
  localparam logic [WordWidth-1:0] AddrMsConfig = WordWidth'('h024 >> 2);
  localparam logic [WordWidth-1:0] AddrIterLimits = WordWidth'('h028 >> 2);
  localparam logic [WordWidth-1:0] AddrRetryEntries = WordWidth'('h02C >> 2);
  localparam logic [WordWidth-1:0] AddrSoftSteps = WordWidth'('h030 >> 2);
  localparam logic [WordWidth-1:0] AddrSweepConfig = WordWidth'('h034 >> 2);
  localparam logic [WordWidth-1:0] AddrBfConfig = WordWidth'('h038 >> 2);
  localparam logic [WordWidth-1:0] AddrCounterBase = WordWidth'('h040 >> 2);
  localparam logic [WordWidth-1:0] AddrRebuildConfig = WordWidth'('h068 >> 2);
  localparam logic [WordWidth-1:0] AddrRebuildPageBits = WordWidth'('h06C >> 2);
  localparam logic [WordWidth-1:0] AddrRebuildStatus = WordWidth'('h070 >> 2);
  localparam logic [WordWidth-1:0] AddrRebuildCounterBase = WordWidth'('h074 >> 2);
  localparam logic [WordWidth-1:0] AddrStripeMembers = WordWidth'('h0C0 >> 2);
  localparam logic [WordWidth-1:0] AddrRetryTable = WordWidth'('h200 >> 2);
  localparam logic [WordWidth-1:0] AddrLlrTable = WordWidth'('h400 >> 2);
  localparam logic [WordWidth-1:0] AddrStats = WordWidth'('h800 >> 2);
  localparam logic [WordWidth-1:0] AddrStripeMember = WordWidth'('h1000 >> 2);

  localparam int unsigned RetryTableWords = 56;
  localparam int unsigned LlrTableWords = 168;
  localparam int unsigned RetryTableAddrWidth = $clog2(RetryTableWords);
  localparam int unsigned LlrTableAddrWidth = $clog2(LlrTableWords);
  localparam int unsigned StatsWords = 128;
  localparam int unsigned StatsAddrWidth = $clog2(StatsWords);
  localparam int unsigned MemberAddrWidth = StripeWidth + MemberWidth;
  localparam int unsigned MemberWords = StripeCount * MembersMax;
  localparam int unsigned MemberDataWidth = DieWidth + PageAddrWidth;
  localparam int unsigned TableAddrWidth = MemberAddrWidth;

  // reset values
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h54564E01;
  localparam logic [CountWidth-1:0] ErasedThresholdReset = 16'h0100;
  localparam logic [OffsetBetaWidth-1:0] MsOffsetReset = 2'd3;
  localparam logic [IterWidth-1:0] IterHardReset = 6'd16;
  localparam logic [IterWidth-1:0] IterSoftReset = 6'd20;
  localparam logic [RetryEntryWidth-1:0] RetryEntriesReset = 4'd4;
  localparam logic [StepSizeWidth-1:0] Soft2StepReset = 4'd4;
  localparam logic [StepSizeWidth-1:0] Soft3StepReset = 4'd4;
  localparam logic [SweepStepWidth-1:0] SweepStepsReset = 4'd9;
  localparam logic [StepSizeWidth-1:0] SweepStepReset = 4'd4;
  localparam logic [CountWidth-1:0] SweepMarginReset = 16'd32;
  localparam logic [BfPassWidth-1:0] BfPassCapReset = 4'd8;
  localparam logic [PeerRetryWidth-1:0] PeerRetriesReset = 4'd4;

  // counters and interrupt events
  localparam int unsigned FirstCounterCount = 10;
  localparam int unsigned RebuildCounterCount = 5;
  localparam int unsigned CounterCount = FirstCounterCount + RebuildCounterCount;
  localparam int unsigned CounterIndexWidth = $clog2(CounterCount);
  localparam int unsigned IrqEventCount = 10;
  localparam int unsigned CounterWriteSent = 8;
  localparam int unsigned CounterWriteLength = 9;
  localparam int unsigned IrqWriteLength = 7;
  localparam int unsigned IrqStripeMismatch = 8;
  localparam int unsigned IrqRebuildCrc = 9;

  localparam logic [ApbDataWidth-1:0] BuildValue = {
    16'(Z), 13'd0, EnableStats, EnableTracker, EnableBitFlip
  };

  // access decode
  logic access;
  logic [WordWidth-1:0] word;
  logic hit_id;
  logic hit_build;
  logic hit_status;
  logic hit_write_status;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_erased_threshold;
  logic hit_ms_config;
  logic hit_iter_limits;
  logic hit_retry_entries;
  logic hit_soft_steps;
  logic hit_sweep_config;
  logic hit_bf_config;
  logic hit_rebuild_config;
  logic hit_rebuild_page_bits;
  logic hit_rebuild_status;
  logic hit_first_counter;
  logic hit_rebuild_counter;
  logic hit_counter;
  logic hit_stripe_members;
  logic hit_retry_table;
  logic hit_llr_table;
  logic hit_stats;
  logic hit_stripe_member;
  logic hit_table;
  logic hit_idle_only;
  logic mapped;
  logic table_wait;
  logic write_done;
  logic write_refused;
  logic write_allowed;
  logic [CounterIndexWidth-1:0] counter_index;
  stripe_t members_index;
  stripe_t member_stripe;

  assign access = psel && penable;
  assign word = paddr[ApbAddrWidth-1:2];
  assign counter_index = hit_rebuild_counter ?
      CounterIndexWidth'(FirstCounterCount) + CounterIndexWidth'(word - AddrRebuildCounterBase) :
      CounterIndexWidth'(word - AddrCounterBase);
  assign members_index = stripe_t'(word - AddrStripeMembers);
  assign member_stripe = word[MemberAddrWidth-1-:StripeWidth];

  assign hit_id = word == AddrId;
  assign hit_build = word == AddrBuild;
  assign hit_status = word == AddrStatus;
  assign hit_write_status = word == AddrWriteStatus;
  assign hit_irq_status = word == AddrIrqStatus;
  assign hit_irq_enable = word == AddrIrqEnable;
  assign hit_erased_threshold = word == AddrErasedThreshold;
  assign hit_ms_config = word == AddrMsConfig;
  assign hit_iter_limits = word == AddrIterLimits;
  assign hit_retry_entries = word == AddrRetryEntries;
  assign hit_soft_steps = word == AddrSoftSteps;
  assign hit_sweep_config = word == AddrSweepConfig;
  assign hit_bf_config = word == AddrBfConfig;
  assign hit_rebuild_config = word == AddrRebuildConfig;
  assign hit_rebuild_page_bits = word == AddrRebuildPageBits;
  assign hit_rebuild_status = word == AddrRebuildStatus;
  assign hit_first_counter = word >= AddrCounterBase &&
      word < AddrCounterBase + WordWidth'(FirstCounterCount);
  assign hit_rebuild_counter = word >= AddrRebuildCounterBase &&
      word < AddrRebuildCounterBase + WordWidth'(RebuildCounterCount);
  assign hit_counter = hit_first_counter || hit_rebuild_counter;
  assign hit_stripe_members = word >= AddrStripeMembers &&
      word < AddrStripeMembers + WordWidth'(StripeCount);
  assign hit_retry_table = word >= AddrRetryTable &&
      word < AddrRetryTable + WordWidth'(RetryTableWords);
  assign hit_llr_table = word >= AddrLlrTable && word < AddrLlrTable + WordWidth'(LlrTableWords);
  assign hit_stats = word >= AddrStats && word < AddrStats + WordWidth'(StatsWords);
  assign hit_stripe_member = word >= AddrStripeMember &&
      word < AddrStripeMember + WordWidth'(MemberWords);
  assign hit_table = hit_retry_table || hit_llr_table;
  assign hit_idle_only = hit_erased_threshold || hit_ms_config || hit_iter_limits ||
      hit_retry_entries || hit_soft_steps || hit_sweep_config || hit_bf_config ||
      hit_rebuild_config || hit_table;
  assign mapped = hit_id || hit_build || hit_status || hit_write_status || hit_irq_status ||
      hit_irq_enable || hit_idle_only || hit_counter || hit_stats || hit_rebuild_page_bits ||
      hit_rebuild_status || hit_stripe_members || hit_stripe_member;

  // stripe descriptors and page bits are locked while a rebuild slot uses them
  assign write_refused = (hit_idle_only && !config_bus.idle) ||
      (hit_rebuild_page_bits && |rbd.slot_busy) ||
      (hit_stripe_members && rbd.stripe_busy[members_index]) ||
      (hit_stripe_member && rbd.stripe_busy[member_stripe]);

  // Table accesses leave from flops, so that no APB input reaches a macro pin
  // in its own cycle. A read strobes in the cycle after the access starts and
  // its data returns one cycle later, so pready stays low for two cycles.
  logic table_strobe;
  logic table_data;
  logic table_read_start;
  logic table_write;
  logic [TableAddrWidth-1:0] table_addr;
  logic [ApbDataWidth-1:0] table_wdata;
  logic table_retry;
  logic table_llr;
  logic table_stats;
  logic table_member;
  logic count_write;
  logic page_bits_write;
  logic hit_waited;

  assign hit_waited = hit_table || hit_stats || hit_stripe_member;
  assign table_read_start = access && !pwrite && hit_waited && !table_strobe && !table_data;
  assign table_wait = access && !pwrite && hit_waited && !table_data;
  assign pready = rst_n && !table_wait;
  assign write_done = access && pwrite && pready;
  assign write_allowed = write_done && mapped && !write_refused;
  assign pslverr = access && pready && (!mapped || (pwrite && write_refused));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_strobe <= 1'b0;
      table_data <= 1'b0;
      table_write <= 1'b0;
      table_retry <= 1'b0;
      table_llr <= 1'b0;
      table_stats <= 1'b0;
      table_member <= 1'b0;
      count_write <= 1'b0;
      page_bits_write <= 1'b0;
    end else begin
      table_strobe <= table_read_start;
      table_data <= table_strobe;
      table_write <= write_allowed && (hit_table || hit_stats || hit_stripe_member);
      count_write <= write_allowed && hit_stripe_members;
      page_bits_write <= write_allowed && hit_rebuild_page_bits;
      if (table_read_start || write_allowed) begin
        table_retry <= hit_retry_table;
        table_llr <= hit_llr_table;
        table_stats <= hit_stats;
        table_member <= hit_stripe_member;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_read_start || write_allowed) begin
      table_addr <= hit_retry_table ? TableAddrWidth'(word - AddrRetryTable) :
          hit_llr_table ? TableAddrWidth'(word - AddrLlrTable) :
          hit_stats ? TableAddrWidth'(word - AddrStats) :
          hit_stripe_members ? TableAddrWidth'(members_index) :
          TableAddrWidth'(word - AddrStripeMember);
      table_wdata <= pwdata;
    end
  end

  // tables
  assign retry_table.read = table_strobe && table_retry;
  assign retry_table.write = table_write && table_retry;
  assign retry_table.addr = RetryTableAddrWidth'(table_addr);
  assign retry_table.wdata = table_wdata;
  assign llr_table.read = table_strobe && table_llr;
  assign llr_table.write = table_write && table_llr;
  assign llr_table.addr = LlrTableAddrWidth'(table_addr);
  assign llr_table.wdata = table_wdata;
  assign stats_table.read = table_strobe && table_stats;
  assign stats_table.write = table_write && table_stats;
  assign stats_table.addr = StatsAddrWidth'(table_addr);
  assign stats_table.wdata = table_wdata;

  // Descriptor writes leave a cycle after the busy bits that accepted them, like table writes.
  // A slot taken in the access cycle meets the strobe at its entry check, which the rebuild unit
  // takes as a stripe mismatch.
  assign rbd.member_read = table_strobe && table_member;
  assign rbd.member_write = table_write && table_member;
  assign rbd.member_addr = MemberAddrWidth'(table_addr);
  assign rbd.count_write = count_write;
  assign rbd.count_index = stripe_t'(table_addr);
  assign rbd.page_bits_write = page_bits_write;
  assign rbd.wdata = table_wdata;

  // bits above the descriptor word read as zero
  // verilator lint_off UNUSEDSIGNAL
  logic unused_member_rdata;
  assign unused_member_rdata = ^rbd.member_rdata[ApbDataWidth-1:MemberDataWidth];
  // verilator lint_on UNUSEDSIGNAL

  // configuration registers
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erased_threshold <= ErasedThresholdReset;
      ms_offset <= MsOffsetReset;
      iter_hard <= IterHardReset;
      iter_soft2 <= IterSoftReset;
      iter_soft3 <= IterSoftReset;
      retry_entries <= {7{RetryEntriesReset}};
      soft2_step <= Soft2StepReset;
      soft3_step <= Soft3StepReset;
      sweep_steps <= SweepStepsReset;
      sweep_step <= SweepStepReset;
      sweep_margin <= SweepMarginReset;
      bf_pass_cap <= BfPassCapReset;
      rebuild_enable <= 1'b0;
      peer_retries <= PeerRetriesReset;
    end else if (write_allowed) begin
      if (hit_erased_threshold) begin
        erased_threshold <= pwdata[CountWidth-1:0];
      end
      if (hit_ms_config) begin
        ms_offset <= pwdata[OffsetBetaWidth-1:0];
      end
      if (hit_iter_limits) begin
        iter_hard  <= pwdata[IterWidth-1:0];
        iter_soft2 <= pwdata[8+:IterWidth];
        iter_soft3 <= pwdata[16+:IterWidth];
      end
      if (hit_retry_entries) begin
        retry_entries <= pwdata[7*RetryEntryWidth-1:0];
      end
      if (hit_soft_steps) begin
        soft2_step <= pwdata[StepSizeWidth-1:0];
        soft3_step <= pwdata[8+:StepSizeWidth];
      end
      if (hit_sweep_config) begin
        sweep_steps <= pwdata[SweepStepWidth-1:0];
        sweep_step <= pwdata[8+:StepSizeWidth];
        sweep_margin <= pwdata[16+:CountWidth];
      end
      if (hit_bf_config) begin
        bf_pass_cap <= pwdata[BfPassWidth-1:0];
      end
      if (hit_rebuild_config) begin
        rebuild_enable <= pwdata[0];
        peer_retries   <= pwdata[8+:PeerRetryWidth];
      end
    end
  end

  assign config_bus.cfg = '{
          erased_threshold: erased_threshold,
          ms_offset: ms_offset,
          iter_hard: iter_hard,
          iter_soft2: iter_soft2,
          iter_soft3: iter_soft3,
          retry_entries: retry_entries,
          soft2_step: soft2_step,
          soft3_step: soft3_step,
          sweep_steps: sweep_steps,
          sweep_step: sweep_step,
          sweep_margin: sweep_margin,
          bf_pass_cap: bf_pass_cap,
          rebuild_enable: rebuild_enable,
          peer_retries: peer_retries
      };

  // event counters
  logic [CounterCount-1:0] event_bits;
  logic [ApbDataWidth-1:0] counter[CounterCount];

  assign event_bits[CounterCount-1:FirstCounterCount] = {
    events.events.rebuild_crc,
    events.events.stripe_mismatch,
    events.events.rebuild_fail,
    events.events.rebuild_done,
    events.events.rebuild_start
  };
  assign event_bits[CounterWriteSent] = write_report.sent;
  assign event_bits[CounterWriteLength] = write_report.length_error;
  assign event_bits[CounterWriteSent-1:0] = {
    events.events.timeout,
    events.events.miscorrection,
    events.events.read_fault,
    events.events.bad_length,
    events.events.unknown_id,
    events.events.idle_cancel,
    events.events.bad_opcode,
    events.events.busy_tag
  };

  // A write clears a counter, and an event in the same cycle still counts.
  for (genvar i = 0; i < CounterCount; i++) begin : g_counter
    logic clear;

    assign clear = write_allowed && hit_counter && counter_index == CounterIndexWidth'(i);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counter[i] <= '0;
      end else if (clear) begin
        counter[i] <= ApbDataWidth'(event_bits[i]);
      end else if (event_bits[i]) begin
        counter[i] <= counter[i] + 1'b1;
      end
    end
  end

  // interrupt
  logic [IrqEventCount-1:0] irq_events;
  logic [IrqEventCount-1:0] irq_status;
  logic [IrqEventCount-1:0] irq_status_next;
  logic [IrqEventCount-1:0] irq_enable;
  logic [IrqEventCount-1:0] irq_enable_next;
  logic irq_pending;

  assign irq_events[IrqRebuildCrc] = events.events.rebuild_crc;
  assign irq_events[IrqStripeMismatch] = events.events.stripe_mismatch;
  assign irq_events[IrqWriteLength] = write_report.length_error;
  assign irq_events[IrqWriteLength-1:0] = {
    events.events.timeout,
    events.events.miscorrection,
    events.events.read_fault,
    events.events.bad_length,
    events.events.unknown_id,
    events.events.bad_opcode,
    events.events.busy_tag
  };

  always_comb begin
    irq_status_next = irq_status;
    irq_enable_next = irq_enable;
    if (write_allowed && hit_irq_status) begin
      irq_status_next = irq_status & ~pwdata[IrqEventCount-1:0];
    end
    if (write_allowed && hit_irq_enable) begin
      irq_enable_next = pwdata[IrqEventCount-1:0];
    end
    irq_status_next = irq_status_next | irq_events;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status  <= '0;
      irq_enable  <= '0;
      irq_pending <= 1'b0;
    end else begin
      irq_status  <= irq_status_next;
      irq_enable  <= irq_enable_next;
      irq_pending <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = rst_n && irq_pending;

  // read data
  always_comb begin
    prdata = '0;
    if (access && !pwrite) begin
      if (hit_id) begin
        prdata = IdValue;
      end
      if (hit_build) begin
        prdata = BuildValue;
      end
      if (hit_status) begin
        prdata[0] = config_bus.idle;
        prdata[8+:TagWidth+1] = config_bus.busy_count;
      end
      if (hit_write_status) begin
        prdata[0] = write_report.idle;
        prdata[8+:WriteQueueWidth] = write_report.waiting;
      end
      if (hit_irq_status) begin
        prdata[IrqEventCount-1:0] = irq_status;
      end
      if (hit_irq_enable) begin
        prdata[IrqEventCount-1:0] = irq_enable;
      end
      if (hit_erased_threshold) begin
        prdata[CountWidth-1:0] = erased_threshold;
      end
      if (hit_ms_config) begin
        prdata[OffsetBetaWidth-1:0] = ms_offset;
      end
      if (hit_iter_limits) begin
        prdata[IterWidth-1:0] = iter_hard;
        prdata[8+:IterWidth]  = iter_soft2;
        prdata[16+:IterWidth] = iter_soft3;
      end
      if (hit_retry_entries) begin
        prdata[7*RetryEntryWidth-1:0] = retry_entries;
      end
      if (hit_soft_steps) begin
        prdata[StepSizeWidth-1:0] = soft2_step;
        prdata[8+:StepSizeWidth]  = soft3_step;
      end
      if (hit_sweep_config) begin
        prdata[SweepStepWidth-1:0] = sweep_steps;
        prdata[8+:StepSizeWidth]   = sweep_step;
        prdata[16+:CountWidth]     = sweep_margin;
      end
      if (hit_bf_config) begin
        prdata[BfPassWidth-1:0] = bf_pass_cap;
      end
      if (hit_rebuild_config) begin
        prdata[0] = rebuild_enable;
        prdata[8+:PeerRetryWidth] = peer_retries;
      end
      if (hit_rebuild_page_bits) begin
        prdata[PageBitsWidth-1:0] = rbd.page_bits;
      end
      if (hit_rebuild_status) begin
        prdata[RebuildSlotCount-1:0] = rbd.slot_busy;
      end
      if (hit_stripe_members) begin
        prdata[MemberCountWidth-1:0] = rbd.member_count[members_index];
        prdata[8+:WriteCountWidth]   = rbd.write_count[members_index];
      end
      if (hit_counter) begin
        prdata = counter[counter_index];
      end
      if (hit_retry_table) begin
        prdata = retry_table.rdata;
      end
      if (hit_llr_table) begin
        prdata = llr_table.rdata;
      end
      if (hit_stats) begin
        prdata = stats_table.rdata;
      end
      if (hit_stripe_member) begin
        prdata[MemberDataWidth-1:0] = rbd.member_rdata[MemberDataWidth-1:0];
      end
    end
  end

endmodule
