module tvn_seq_ladder
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter bit EnableTracker = 1'b1
) (
    input logic stage2_valid,
    input event_t stage2_event,
    input context_t stage2_context,
    input record_t stage2_record,
    input logic stage2_dead,
    input logic stage2_current,

    // verilator lint_off UNUSEDSIGNAL
    // the ladder uses the retry, iteration, sweep and rebuild enable fields of the configuration
    input config_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [BudgetWidth-1:0] budget_left,
    output logic [SweepStepWidth-1:0] sweep_steps,

    // die and page address of the peer of a read done, from the member lookup in stage 1
    input logic [DieWidth-1:0] lookup_die,
    input logic [PageAddrWidth-1:0] lookup_page_addr,

    output logic context_write,
    output context_t next_context,
    output logic record_write,
    output record_t next_record,
    output logic job_push,
    output job_t job_entry,
    output logic outcome_push,
    output outcome_t outcome_entry,
    output logic plan_load,
    output issue_plan_t plan_entry,
    output logic answer,
    output logic soft_want,
    output logic sweep_want,
    output logic rebuild_want,
    output logic peer_load,
    output peer_read_t peer_read,
    output logic peer_outcome,
    output logic peer_erased,
    output logic soft_release,
    output logic sweep_release,
    output logic tier_failed,
    output logic history_write,
    output page_offsets_t history_offsets
);

  logic [TierReadsWidth-1:0] sweep_reads;
  logic [TierReadsWidth-1:0] tier_reads;
  logic [RetryEntryWidth-1:0] entry_limit;
  logic [RetryEntryWidth-1:0] next_entry;
  logic [IterWidth-1:0] hard_iter_limit;
  logic [IterWidth-1:0] soft2_iter_limit;
  logic [IterWidth-1:0] soft3_iter_limit;
  logic gather_match;
  logic peer_match;
  logic peer_job;
  logic failed_attempt;

  function automatic logic [IterWidth-1:0] iter_clamp(input logic [IterWidth-1:0] limit);
    if (limit == '0) begin
      return IterWidth'(1);
    end else if (limit > IterWidth'(IterCap)) begin
      return IterWidth'(IterCap);
    end
    return limit;
  endfunction

  // table retry limit of the page type, values above 8 used as 8
  always_comb begin
    entry_limit = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (stage2_record.page_type == PageTypeWidth'(type_index)) begin
        entry_limit = cfg.retry_entries[type_index];
      end
    end
    if (entry_limit > RetryEntryWidth'(RetryEntriesMax)) begin
      entry_limit = RetryEntryWidth'(RetryEntriesMax);
    end
  end

  assign hard_iter_limit = iter_clamp(cfg.iter_hard);
  assign soft2_iter_limit = iter_clamp(cfg.iter_soft2);
  assign soft3_iter_limit = iter_clamp(cfg.iter_soft3);

  assign sweep_steps = cfg.sweep_steps < SweepStepWidth'(SweepStepsMin) ?
      SweepStepWidth'(SweepStepsMin) : cfg.sweep_steps;
  assign sweep_reads = TierReadsWidth'(page_level_count(
      stage2_record.page_type
  )) * TierReadsWidth'(sweep_steps);

  always_comb begin
    unique case (stage2_context.tier)
      TierValley: tier_reads = sweep_reads;
      TierSoft2: tier_reads = TierReadsWidth'(Soft2Reads);
      default: tier_reads = TierReadsWidth'(Soft3Reads);
    endcase
  end

  assign next_entry = stage2_context.tier == TierHard ? '0 :
      RetryEntryWidth'(stage2_context.entry) + 1'b1;

  // a sweep or soft burst of the tier the context is gathering
  assign gather_match = stage2_context.state == CtxGather &&
      stage2_event.aux.unit == stage2_context.unit &&
      (stage2_context.tier == TierValley ? stage2_event.read_kind == ReadKindSweep :
       stage2_event.read_kind == ReadKindSoft &&
       stage2_event.aux.level == PageLevelWidth'(stage2_context.tier == TierSoft3));

  assign peer_read.tag = stage2_event.tag;
  assign peer_read.gen = stage2_event.gen;
  assign peer_read.member = stage2_event.peer.member;
  assign peer_read.die = stage2_event.req.die;
  assign peer_read.page_addr = stage2_event.req.page_addr;
  assign peer_read.attempt = stage2_event.attempt;

  // an event of the slot that the context holds in the rebuild tier
  assign peer_match = stage2_current && stage2_context.state == CtxRebuild &&
      SoftBufWidth'(stage2_event.peer.slot) == stage2_context.unit;

  always_comb begin
    context_write = 1'b0;
    next_context = stage2_context;
    record_write = 1'b0;
    next_record = stage2_record;
    failed_attempt = 1'b0;
    tier_failed = 1'b0;
    answer = 1'b0;
    plan_load = 1'b0;
    plan_entry = '0;
    plan_entry.gen = stage2_event.gen;
    plan_entry.kind = ReadKindHard;
    plan_entry.tier = stage2_context.tier;
    plan_entry.unit = '0;
    soft_want = 1'b0;
    sweep_want = 1'b0;
    rebuild_want = 1'b0;
    peer_load = 1'b0;
    peer_outcome = 1'b0;
    peer_erased = 1'b0;
    peer_job = 1'b0;
    soft_release = 1'b0;
    sweep_release = 1'b0;
    history_write = 1'b0;
    job_push = 1'b0;
    job_entry = '0;
    job_entry.tag = stage2_event.tag;
    job_entry.gen = stage2_event.gen;
    job_entry.hard_buf = stage2_event.hard_buf;
    outcome_push = 1'b0;
    outcome_entry = '0;
    outcome_entry.tag = stage2_event.tag;
    outcome_entry.gen = stage2_event.gen;

    if (stage2_valid) begin
      unique case (stage2_event.kind)
        EventStart: begin
          if (!stage2_dead) begin
            context_write = 1'b1;
            next_context.state = CtxRead;
            next_context.gen = stage2_event.req.gen;
            next_context.tier = TierHard;
            next_context.entry = '0;
            next_context.answered = '0;
            next_context.unit = '0;
            next_context.valley_valid = 1'b0;
            record_write = 1'b1;
            next_record.die = stage2_event.req.die;
            next_record.page_type = stage2_event.req.page_type;
            next_record.stripe_enable = stage2_event.req.stripe_enable;
            next_record.stripe_index = stage2_event.req.stripe_index;
            next_record.page_addr = stage2_event.req.page_addr;
            next_record.cw_index = stage2_event.req.cw_index;
            next_record.wl_group = stage2_event.req.wl_group;
            next_record.centre = '0;
            next_record.retry = '0;
            next_record.valley = '0;
            plan_load = 1'b1;
            plan_entry.tier = TierHard;
            plan_entry.unit = '0;
            plan_entry.count = TierReadsWidth'(1);
          end
        end

        EventReadDone: begin
          if (stage2_event.read_kind == ReadKindHard) begin
            if (stage2_current && stage2_context.state == CtxRead) begin
              answer = 1'b1;
              unique case (stage2_event.result)
                ReadClean: begin
                  context_write = 1'b1;
                  next_context.state = CtxCrc;
                  job_push = 1'b1;
                  job_entry.op = JobBypass;
                end
                ReadErrors: begin
                  context_write = 1'b1;
                  next_context.state = CtxDecode;
                  job_push = 1'b1;
                  job_entry.op = JobHard;
                end
                ReadErased: begin
                  context_write = 1'b1;
                  next_context.state = CtxIdle;
                  outcome_push = 1'b1;
                  outcome_entry.status = StatusErased;
                  outcome_entry.tier = stage2_context.tier;
                end
                default: failed_attempt = 1'b1;
              endcase
            end else if (peer_match) begin
              // a peer read, which leaves the request in the rebuild tier
              answer = 1'b1;
              unique case (stage2_event.result)
                ReadClean: begin
                  job_push = 1'b1;
                  job_entry.op = JobBypass;
                  peer_job = 1'b1;
                end
                ReadErrors: begin
                  job_push = 1'b1;
                  job_entry.op = JobHard;
                  peer_job = 1'b1;
                end
                ReadErased: begin
                  peer_outcome = 1'b1;
                  peer_erased  = 1'b1;
                end
                default: peer_outcome = 1'b1;
              endcase
            end else if (stage2_event.result == ReadClean || stage2_event.result == ReadErrors) begin
              // a buffer handed over for a dead request still has to go back
              job_push = 1'b1;
              job_entry.op = JobRelease;
            end
          end else if (stage2_current && gather_match) begin
            answer = 1'b1;
            if (stage2_event.result == ReadMerged || stage2_event.result == ReadSwept) begin
              context_write = 1'b1;
              next_context.answered = stage2_context.answered + 1'b1;
              if (next_context.answered == tier_reads) begin
                if (stage2_context.tier == TierValley && stage2_context.valley_valid) begin
                  next_context.state = CtxRead;
                  plan_load = 1'b1;
                  plan_entry.count = TierReadsWidth'(1);
                end else if (stage2_context.tier == TierValley) begin
                  next_context.state = CtxValley;
                end else begin
                  next_context.state = CtxDecode;
                  job_push = 1'b1;
                  job_entry.op = JobSoft;
                end
              end
            end else begin
              tier_failed = 1'b1;
              failed_attempt = 1'b1;
            end
          end
        end

        EventDecode: begin
          if (stage2_event.peer.valid) begin
            peer_outcome = peer_match && !stage2_event.pass;
          end else if (stage2_current && stage2_context.state == CtxDecode &&
                       stage2_event.soft_job == (stage2_context.tier >= TierSoft2)) begin
            if (stage2_event.pass) begin
              context_write = 1'b1;
              next_context.state = CtxCrc;
            end else begin
              failed_attempt = 1'b1;
            end
          end
        end

        // The output unit can report the crc of a decoded codeword before the decode result
        // has been taken here, so the verdict is also accepted while the decode is pending.
        // The decode result that follows then finds the context moved on and is dropped.
        // In the rebuild tier a verdict without a peer mark is that of the rebuilt word, which
        // never writes the history.
        EventCrc: begin
          if (stage2_event.peer.valid) begin
            peer_outcome = peer_match && !stage2_event.pass;
          end else if (stage2_current &&
                       (stage2_context.state == CtxCrc || stage2_context.state == CtxDecode)) begin
            if (stage2_event.pass) begin
              context_write = 1'b1;
              next_context.state = CtxIdle;
              history_write = EnableTracker && stage2_context.tier != TierHard;
            end else begin
              failed_attempt = 1'b1;
            end
          end else if (stage2_current && stage2_context.state == CtxRebuild) begin
            context_write = 1'b1;
            next_context.state = CtxIdle;
            if (!stage2_event.pass) begin
              outcome_push = 1'b1;
              outcome_entry.status = StatusUncorrectable;
              outcome_entry.tier = TierFail;
              outcome_entry.rebuild_failed = 1'b1;
            end
          end
        end

        EventSoftGrant: begin
          if (stage2_current && stage2_context.state == CtxReserve &&
              (stage2_context.tier == TierSoft2 || stage2_context.tier == TierSoft3)) begin
            context_write = 1'b1;
            next_context.state = CtxGather;
            next_context.unit = stage2_event.unit;
            next_context.answered = '0;
            plan_load = 1'b1;
            plan_entry.kind = ReadKindSoft;
            plan_entry.unit = stage2_event.unit;
            plan_entry.level = PageLevelWidth'(stage2_context.tier == TierSoft3);
            plan_entry.count = tier_reads;
          end else begin
            // granted in the cycle of a kill, so the owner check at the assembler decides
            soft_release = 1'b1;
          end
        end

        EventSweepGrant: begin
          if (stage2_current && stage2_context.state == CtxReserve &&
              stage2_context.tier == TierValley) begin
            context_write = 1'b1;
            next_context.state = CtxGather;
            next_context.unit = stage2_event.unit;
            next_context.answered = '0;
            plan_load = 1'b1;
            plan_entry.kind = ReadKindSweep;
            plan_entry.unit = stage2_event.unit;
            plan_entry.count = tier_reads;
          end else begin
            sweep_release = 1'b1;
          end
        end

        // The tracker sees the figures of a burst as its read done leaves the syndrome
        // unit, so its result can overtake the last read done here. It is then kept until
        // that read done arrives. Taking a stale result frees its slot, nothing else is owed.
        EventSweepResult: begin
          if (stage2_current && stage2_context.tier == TierValley &&
              stage2_event.unit == stage2_context.unit &&
              (stage2_context.state == CtxValley || stage2_context.state == CtxGather)) begin
            context_write = 1'b1;
            next_context.valley_valid = 1'b1;
            record_write = 1'b1;
            next_record.valley = stage2_event.offsets;
            if (stage2_context.state == CtxValley) begin
              next_context.state = CtxRead;
              plan_load = 1'b1;
              plan_entry.count = TierReadsWidth'(1);
            end
          end
        end

        // The rebuild unit frees a slot granted in the cycle of a kill on its own kill port.
        EventRebuildGrant: begin
          if (stage2_current && stage2_context.state == CtxReserve &&
              stage2_context.tier == TierRebuild) begin
            context_write = 1'b1;
            next_context.state = CtxRebuild;
            next_context.unit = SoftBufWidth'(stage2_event.peer.slot);
          end
        end

        // a peer read of an ended rebuild is dropped
        EventPeerRead: begin
          peer_load = peer_match;
        end

        // The failed rebuild stops the tag, so that the pending peer read is dropped and its
        // reads in flight are discarded.
        EventPeerFail: begin
          if (peer_match) begin
            context_write = 1'b1;
            next_context.state = CtxIdle;
            tier_failed = 1'b1;
            outcome_push = 1'b1;
            outcome_entry.status = StatusUncorrectable;
            outcome_entry.tier = TierFail;
            outcome_entry.rebuild_failed = 1'b1;
          end
        end

        default: ;
      endcase
    end

    // jobs carry the request fields
    if (job_entry.op != JobRelease) begin
      job_entry.page_type = stage2_record.page_type;
      job_entry.wl_group = stage2_record.wl_group;
      job_entry.seed =
          scrambler_seed(stage2_record.die, stage2_record.page_addr, stage2_record.cw_index);
      job_entry.iter_limit = hard_iter_limit;
      job_entry.depth = DepthHard;
      if (peer_job) begin
        job_entry.seed = scrambler_seed(lookup_die, lookup_page_addr, stage2_record.cw_index);
        job_entry.peer.valid = 1'b1;
        job_entry.peer.slot = stage2_event.peer.slot;
        job_entry.peer.member = stage2_event.peer.member;
      end
      if (job_entry.op == JobSoft) begin
        job_entry.hard_buf = '0;
        job_entry.soft_buf = stage2_context.unit;
        job_entry.depth = stage2_context.tier == TierSoft2 ? DepthSoft2 : DepthSoft3;
        job_entry.iter_limit = stage2_context.tier == TierSoft2 ? soft2_iter_limit :
            soft3_iter_limit;
      end
    end

    // failed tier of several reads
    // The rest of its reads are discarded and its buffer or slot goes back before the
    // ladder moves on. The units hold a release until the burst being written has ended.
    if (tier_failed) begin
      if (stage2_context.tier == TierValley) begin
        sweep_release = 1'b1;
      end else if (stage2_context.tier != TierRebuild) begin
        soft_release = 1'b1;
      end
    end

    // next rung after a failed attempt, skipping every tier the budget cannot pay for
    if (failed_attempt) begin
      context_write = 1'b1;
      plan_load = 1'b1;
      plan_entry.count = '0;
      next_context.answered = '0;
      if ((stage2_context.tier == TierHard || stage2_context.tier == TierRetry) &&
          budget_left != '0 && next_entry < entry_limit) begin
        next_context.state = CtxRead;
        next_context.tier = TierRetry;
        next_context.entry = EntryIndexWidth'(next_entry);
        plan_entry.tier = TierRetry;
        plan_entry.count = TierReadsWidth'(1);
      end else if (EnableTracker && stage2_context.tier < TierValley &&
                   budget_left >= BudgetWidth'(sweep_reads) + 1'b1) begin
        next_context.state = CtxReserve;
        next_context.tier = TierValley;
        sweep_want = 1'b1;
      end else if (stage2_context.tier < TierSoft2 && budget_left >= BudgetWidth'(Soft2Reads)) begin
        next_context.state = CtxReserve;
        next_context.tier = TierSoft2;
        soft_want = 1'b1;
      end else if (stage2_context.tier < TierSoft3 && budget_left >= BudgetWidth'(Soft3Reads)) begin
        next_context.state = CtxReserve;
        next_context.tier = TierSoft3;
        soft_want = 1'b1;
      end else if (stage2_record.stripe_enable && cfg.rebuild_enable) begin
        next_context.state = CtxReserve;
        next_context.tier = TierRebuild;
        plan_entry.tier = TierRebuild;
        rebuild_want = 1'b1;
      end else begin
        next_context.state = CtxIdle;
        outcome_push = 1'b1;
        outcome_entry.status = StatusUncorrectable;
        outcome_entry.tier = TierFail;
      end
    end

    plan_entry.entry = next_context.entry;
  end

  // offsets of the read that delivered the data
  always_comb begin
    unique case (stage2_context.tier)
      TierRetry: history_offsets = stage2_record.retry;
      TierValley: history_offsets = stage2_record.valley;
      default:
      history_offsets = stage2_context.valley_valid ? stage2_record.valley : stage2_record.centre;
    endcase
  end

endmodule
