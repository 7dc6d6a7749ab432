-- request, cancel, timeout, commit and tag-reuse protocol with the read tracker,
-- the soft tiers and the soft-read buffer reservation
-- one tag, two read IDs, one hard buffer and one soft buffer, so that a stale read
-- of a previous request or tier meets the reads of the next one on the tracker and
-- on both buffers

const
  READ_IDS: 2;
  GENS: 2;
  RETRY: 1;
  SOFT_TIERS: 2;
  SOFT_READS: 2;

type
  rid_t: scalarset(READ_IDS);
  gen_t: 0..GENS-1;
  reads_t: 0..RETRY+1;
  soft_tier_t: 0..SOFT_TIERS-1;
  soft_count_t: 0..SOFT_READS;

  ctx_state_t: enum { CtxIdle, CtxActive, CtxCommitted, CtxCompleting };
  status_t: enum { StOk, StFail, StErased, StTimeout, StCancelled };
  seq_state_t: enum { SeqIdle, SeqNeedRead, SeqWaitData, SeqHoldBuffer, SeqWaitCrc,
                      SeqReserve, SeqSoftRead, SeqSoftDecode };
  sched_state_t: enum { SchedIdle, SchedSoftLoad, SchedSoftDecode };
  out_state_t: enum { OutIdle, OutCheck, OutWaitGrant, OutStream };

  tracker_t: record
    valid: boolean;
    gen: gen_t;
    discard: boolean;
    queued: boolean;   -- allocated, flash command not yet sent
    flight: boolean;   -- sent, burst not yet returned
    soft: boolean;     -- a read of a soft tier, routed to the soft buffer
    tier: soft_tier_t;
  end;

  -- the soft buffer as the assembler holds it
  soft_buffer_t: record
    owned: boolean;
    gen: gen_t;
    tier: soft_tier_t;
    merged: soft_count_t;     -- bursts that ended in it since the grant
    foreign: boolean;         -- a burst of another request or tier wrote into it
    release_held: boolean;    -- a release waiting for the burst in progress
  end;

var
  -- firmware view
  fw_busy: boolean;
  fw_gen: gen_t;
  fw_completions: 0..2;
  fw_data: boolean;

  -- context manager
  ctx_state: ctx_state_t;
  ctx_gen: gen_t;
  ctx_started: boolean;
  cpl_valid: boolean;
  cpl_status: status_t;
  cpl_gen: gen_t;
  grant_pending: boolean;

  -- read tracker and channel
  tracker: array [rid_t] of tracker_t;

  -- syndrome unit: a burst holding the hard buffer, not yet handed over
  syn_valid: boolean;
  syn_gen: gen_t;
  syn_rid: rid_t;

  -- buffer ownership
  buffer_free: boolean;

  -- syndrome unit: a soft burst being written into the soft buffer
  soft_burst_valid: boolean;
  soft_burst_gen: gen_t;
  soft_burst_tier: soft_tier_t;
  soft_burst_rid: rid_t;

  -- read done of a soft burst on its way to the sequencer
  soft_done_valid: boolean;
  soft_done_gen: gen_t;
  soft_done_tier: soft_tier_t;
  soft_done_fault: boolean;

  -- assembler
  soft_buffer: soft_buffer_t;
  release_valid: boolean;     -- a release from the sequencer, not yet taken
  release_gen: gen_t;

  -- scheduler soft job
  sched_state: sched_state_t;
  sched_gen: gen_t;
  sched_tier: soft_tier_t;

  -- recovery sequencer
  seq_state: seq_state_t;
  seq_gen: gen_t;
  seq_reads: reads_t;
  seq_buffer_gen: gen_t;
  seq_buffer_valid: boolean;
  seq_tier: soft_tier_t;
  seq_soft: boolean;           -- on a soft tier
  seq_issued: soft_count_t;
  seq_merged: soft_count_t;

  -- output unit
  out_state: out_state_t;
  out_gen: gen_t;
  out_source_gen: gen_t;
  out_soft: boolean;           -- the codeword came from a soft decode, no hard buffer

procedure Complete(status: status_t);
begin
  assert ctx_state = CtxActive | ctx_state = CtxCommitted "completion from a finished context";
  assert !cpl_valid "second completion queued";
  cpl_valid := true;
  cpl_status := status;
  cpl_gen := ctx_gen;
  ctx_state := CtxCompleting;
end;

-- the assembler frees a buffer at once, or at the end of the burst being written
procedure ClearSoftBuffer();
begin
  soft_buffer.owned := false;
  soft_buffer.gen := 0;
  soft_buffer.tier := 0;
  soft_buffer.merged := 0;
  soft_buffer.foreign := false;
  soft_buffer.release_held := false;
end;

procedure FreeSoftBuffer();
begin
  if soft_burst_valid then
    soft_buffer.release_held := true;
  else
    ClearSoftBuffer();
  endif;
end;

procedure Kill();
begin
  for r: rid_t do
    if tracker[r].valid & tracker[r].gen = ctx_gen then
      tracker[r].discard := true;
    endif;
  endfor;
  if soft_buffer.owned & soft_buffer.gen = ctx_gen then
    FreeSoftBuffer();
  endif;
  if sched_state != SchedIdle & sched_gen = ctx_gen then
    sched_state := SchedIdle;
    sched_gen := 0;
    sched_tier := 0;
  endif;
  if seq_state != SeqIdle & seq_gen = ctx_gen then
    if seq_buffer_valid then
      buffer_free := true;
      seq_buffer_valid := false;
    endif;
    seq_state := SeqIdle;
    seq_soft := false;
    seq_tier := 0;
    seq_issued := 0;
    seq_merged := 0;
  endif;
  if (out_state = OutCheck | out_state = OutWaitGrant) & out_gen = ctx_gen & !grant_pending then
    if !out_soft then
      buffer_free := true;
    endif;
    out_state := OutIdle;
  endif;
end;

function busy(): boolean;
begin
  return syn_valid | seq_state != SeqIdle | out_state != OutIdle | soft_burst_valid
    | soft_done_valid | soft_buffer.owned | release_valid | sched_state != SchedIdle;
end;

procedure NextSoftTier();
begin
  seq_issued := 0;
  seq_merged := 0;
  if !seq_soft then
    seq_soft := true;
    seq_tier := 0;
    seq_state := SeqReserve;
  elsif seq_tier + 1 < SOFT_TIERS then
    seq_tier := seq_tier + 1;
    seq_state := SeqReserve;
  else
    seq_state := SeqIdle;
    seq_soft := false;
    seq_tier := 0;
    if ctx_state = CtxActive & ctx_gen = seq_gen then
      Complete(StFail);
    endif;
  endif;
end;

procedure NextRead();
begin
  if !seq_soft & seq_reads <= RETRY then
    seq_state := SeqNeedRead;
  else
    NextSoftTier();
  endif;
end;

startstate
begin
  fw_busy := false;
  fw_gen := 0;
  fw_completions := 0;
  fw_data := false;
  ctx_state := CtxIdle;
  ctx_gen := 0;
  ctx_started := false;
  cpl_valid := false;
  cpl_status := StOk;
  cpl_gen := 0;
  grant_pending := false;
  for r: rid_t do
    tracker[r].valid := false;
    tracker[r].gen := 0;
    tracker[r].discard := false;
    tracker[r].queued := false;
    tracker[r].flight := false;
    tracker[r].soft := false;
    tracker[r].tier := 0;
  endfor;
  syn_valid := false;
  syn_gen := 0;
  undefine syn_rid;
  buffer_free := true;
  soft_burst_valid := false;
  soft_burst_gen := 0;
  soft_burst_tier := 0;
  undefine soft_burst_rid;
  soft_done_valid := false;
  soft_done_gen := 0;
  soft_done_tier := 0;
  soft_done_fault := false;
  soft_buffer.owned := false;
  soft_buffer.gen := 0;
  soft_buffer.tier := 0;
  soft_buffer.merged := 0;
  soft_buffer.foreign := false;
  soft_buffer.release_held := false;
  release_valid := false;
  release_gen := 0;
  sched_state := SchedIdle;
  sched_gen := 0;
  sched_tier := 0;
  seq_state := SeqIdle;
  seq_gen := 0;
  seq_reads := 0;
  seq_buffer_gen := 0;
  seq_buffer_valid := false;
  seq_tier := 0;
  seq_soft := false;
  seq_issued := 0;
  seq_merged := 0;
  out_state := OutIdle;
  out_gen := 0;
  out_source_gen := 0;
  out_soft := false;
end;

-- firmware

rule "read command"
  !fw_busy
==>
begin
  fw_busy := true;
  fw_gen := (fw_gen + 1) % GENS;
  fw_completions := 0;
  fw_data := false;
  assert ctx_state = CtxIdle "read accepted on a busy tag";
  ctx_state := CtxActive;
  ctx_gen := (ctx_gen + 1) % GENS;
  ctx_started := false;
end;

rule "cancel command"
  true
==>
begin
  if ctx_state = CtxActive then
    Complete(StCancelled);
    Kill();
  endif;
end;

rule "watchdog fires"
  ctx_state = CtxActive
==>
begin
  Complete(StTimeout);
  Kill();
end;

rule "completion delivered"
  cpl_valid
==>
begin
  cpl_valid := false;
  assert fw_busy "completion without a request";
  assert cpl_gen = ctx_gen "completion of another generation";
  fw_completions := fw_completions + 1;
  assert fw_completions = 1 "duplicated completion";
  assert cpl_status != StOk | fw_data "OK completion without data";
  assert cpl_status = StOk | !fw_data "data delivered for a failed request";
  ctx_state := CtxIdle;
  fw_busy := false;
end;

-- ladder start once the previous generation is released

rule "start ladder"
  ctx_state = CtxActive & !ctx_started & !busy()
==>
begin
  ctx_started := true;
  seq_state := SeqNeedRead;
  seq_gen := ctx_gen;
  seq_reads := 0;
  seq_buffer_valid := false;
  seq_soft := false;
  seq_tier := 0;
end;

-- read issue

ruleset r: rid_t do
  rule "allocate read ID"
    seq_state = SeqNeedRead & !tracker[r].valid
  ==>
  begin
    tracker[r].valid := true;
    tracker[r].gen := seq_gen;
    tracker[r].discard := false;
    tracker[r].queued := true;
    tracker[r].soft := false;
    seq_reads := seq_reads + 1;
    seq_state := SeqWaitData;
  end;

  rule "allocate soft read ID"
    seq_state = SeqSoftRead & seq_issued < SOFT_READS & !tracker[r].valid
  ==>
  begin
    tracker[r].valid := true;
    tracker[r].gen := seq_gen;
    tracker[r].discard := false;
    tracker[r].queued := true;
    tracker[r].soft := true;
    tracker[r].tier := seq_tier;
    seq_issued := seq_issued + 1;
  end;

  -- an allocated command is always sent, even after a kill
  rule "send flash command"
    tracker[r].queued
  ==>
  begin
    tracker[r].queued := false;
    tracker[r].flight := true;
  end;

  rule "burst arrives"
    tracker[r].flight & !tracker[r].soft & !syn_valid & !soft_burst_valid & buffer_free
  ==>
  begin
    tracker[r].flight := false;
    if tracker[r].discard then
      tracker[r].valid := false;
    else
      buffer_free := false;
      syn_valid := true;
      syn_gen := tracker[r].gen;
      syn_rid := r;
    endif;
  end;

  -- the route is decided at the first beat, which is written at once
  rule "soft burst arrives"
    tracker[r].flight & tracker[r].soft & !syn_valid & !soft_burst_valid
  ==>
  begin
    tracker[r].flight := false;
    if tracker[r].discard then
      tracker[r].valid := false;
    else
      assert soft_buffer.owned & soft_buffer.gen = tracker[r].gen
        & soft_buffer.tier = tracker[r].tier "soft read merged into a buffer it does not own";
      soft_burst_valid := true;
      soft_burst_gen := tracker[r].gen;
      soft_burst_tier := tracker[r].tier;
      soft_burst_rid := r;
    endif;
  end;
endruleset;

-- end of a soft burst: every beat up to the last was written, even after a discard
ruleset fault: boolean do
  rule "soft burst ends"
    soft_burst_valid & !soft_done_valid
  ==>
  begin
    tracker[soft_burst_rid].valid := false;
    tracker[soft_burst_rid].soft := false;
    tracker[soft_burst_rid].tier := 0;
    tracker[soft_burst_rid].gen := 0;
    tracker[soft_burst_rid].discard := false;
    soft_burst_valid := false;
    if soft_buffer.gen != soft_burst_gen | soft_buffer.tier != soft_burst_tier then
      soft_buffer.foreign := true;
    elsif !fault then
      assert soft_buffer.merged < SOFT_READS "more bursts than reads in the tier";
      soft_buffer.merged := soft_buffer.merged + 1;
    endif;
    if soft_buffer.release_held then
      ClearSoftBuffer();
    endif;
    soft_done_valid := true;
    soft_done_gen := soft_burst_gen;
    soft_done_tier := soft_burst_tier;
    soft_done_fault := fault;
    soft_burst_gen := 0;
    soft_burst_tier := 0;
  end;
endruleset;

-- soft read done at the sequencer: merged, or the tier fails
rule "sequencer takes soft read done"
  soft_done_valid & !release_valid
==>
begin
  soft_done_valid := false;
  if seq_state = SeqSoftRead & seq_gen = soft_done_gen & seq_tier = soft_done_tier then
    if soft_done_fault then
      -- discard request and release, then the next tier
      for r: rid_t do
        if tracker[r].valid & tracker[r].gen = seq_gen then
          tracker[r].discard := true;
        endif;
      endfor;
      release_valid := true;
      release_gen := seq_gen;
      NextSoftTier();
    else
      seq_merged := seq_merged + 1;
      if seq_merged = SOFT_READS then
        -- soft job to the scheduler
        assert sched_state = SchedIdle "second soft job";
        sched_state := SchedSoftLoad;
        sched_gen := seq_gen;
        sched_tier := seq_tier;
        seq_state := SeqSoftDecode;
      endif;
    endif;
  endif;
  soft_done_gen := 0;
  soft_done_tier := 0;
  soft_done_fault := false;
end;

-- soft buffer reservation, held until a buffer is free
rule "soft buffer granted"
  seq_state = SeqReserve & !soft_buffer.owned
==>
begin
  soft_buffer.owned := true;
  soft_buffer.gen := seq_gen;
  soft_buffer.tier := seq_tier;
  soft_buffer.merged := 0;
  soft_buffer.foreign := false;
  soft_buffer.release_held := false;
  seq_state := SeqSoftRead;
  seq_issued := 0;
  seq_merged := 0;
end;

-- the assembler takes a release of its owner only
rule "assembler takes release"
  release_valid
==>
begin
  release_valid := false;
  if soft_buffer.owned & soft_buffer.gen = release_gen then
    FreeSoftBuffer();
  endif;
  release_gen := 0;
end;

-- scheduler: load the counts, release the buffer, decode
rule "soft load"
  sched_state = SchedSoftLoad
==>
begin
  assert soft_buffer.owned & soft_buffer.gen = sched_gen & soft_buffer.tier = sched_tier
    "soft load from a buffer the job does not own";
  assert !soft_buffer.foreign & soft_buffer.merged = SOFT_READS
    "soft decode over counts of another tier or request";
  FreeSoftBuffer();
  sched_state := SchedSoftDecode;
end;

ruleset pass: boolean do
  rule "soft decode ends"
    sched_state = SchedSoftDecode & (pass -> out_state = OutIdle)
  ==>
  begin
    sched_state := SchedIdle;
    sched_tier := 0;
    if seq_state = SeqSoftDecode & seq_gen = sched_gen then
      if pass then
        seq_state := SeqWaitCrc;
        out_state := OutCheck;
        out_gen := sched_gen;
        out_source_gen := sched_gen;
        out_soft := true;
      else
        NextSoftTier();
      endif;
    endif;
    sched_gen := 0;
  end;
endruleset;

-- end of burst: read ID freed, buffer handed to the sequencer or dropped

rule "burst ends"
  syn_valid
==>
begin
  tracker[syn_rid].valid := false;
  syn_valid := false;
  if tracker[syn_rid].discard then
    buffer_free := true;
  elsif seq_state = SeqWaitData & seq_gen = syn_gen then
    seq_state := SeqHoldBuffer;
    seq_buffer_valid := true;
    seq_buffer_gen := syn_gen;
  else
    -- stale read: the sequencer releases what it is handed
    buffer_free := true;
  endif;
end;

-- decode outcome, chosen freely

rule "decode fails"
  seq_state = SeqHoldBuffer
==>
begin
  buffer_free := true;
  seq_buffer_valid := false;
  NextRead();
end;

rule "page erased"
  seq_state = SeqHoldBuffer
==>
begin
  buffer_free := true;
  seq_buffer_valid := false;
  seq_state := SeqIdle;
  if ctx_state = CtxActive & ctx_gen = seq_gen then
    Complete(StErased);
  endif;
end;

rule "decode succeeds"
  seq_state = SeqHoldBuffer & out_state = OutIdle
==>
begin
  seq_buffer_valid := false;
  seq_state := SeqWaitCrc;
  out_state := OutCheck;
  out_gen := seq_gen;
  out_source_gen := seq_buffer_gen;
  out_soft := false;
end;

rule "crc fails"
  out_state = OutCheck
==>
begin
  out_state := OutIdle;
  if !out_soft then
    buffer_free := true;
  endif;
  if seq_state = SeqWaitCrc & seq_gen = out_gen then
    NextRead();
  endif;
end;

rule "crc passes"
  out_state = OutCheck
==>
begin
  out_state := OutWaitGrant;
  if seq_state = SeqWaitCrc & seq_gen = out_gen then
    seq_state := SeqIdle;
    seq_soft := false;
    seq_tier := 0;
  endif;
end;

-- commit grant, always answered

rule "commit request"
  out_state = OutWaitGrant & !grant_pending
==>
begin
  grant_pending := true;
end;

rule "commit answer"
  grant_pending
==>
begin
  grant_pending := false;
  if ctx_state = CtxActive & ctx_gen = out_gen then
    ctx_state := CtxCommitted;
    out_state := OutStream;
  else
    out_state := OutIdle;
    if !out_soft then
      buffer_free := true;
    endif;
  endif;
end;

rule "stream done"
  out_state = OutStream
==>
begin
  assert out_source_gen = ctx_gen "stale data delivered";
  fw_data := true;
  out_state := OutIdle;
  if !out_soft then
    buffer_free := true;
  endif;
  Complete(StOk);
end;

-- properties

invariant "one owner of the hard buffer"
  (buffer_free ? 0 : 1) = (syn_valid ? 1 : 0) + (seq_buffer_valid ? 1 : 0)
    + (out_state != OutIdle & !out_soft ? 1 : 0);

invariant "a soft burst writes only into an owned buffer"
  soft_burst_valid -> soft_buffer.owned;

invariant "soft buffer released when nothing holds work"
  (!busy() & !grant_pending) -> !soft_buffer.owned;

liveness "soft buffer comes back"
  !soft_buffer.owned;

invariant "buffer released when nothing holds work"
  (!busy() & !grant_pending) -> buffer_free;

liveness "hard buffer comes back"
  buffer_free;

liveness "read IDs come back"
  forall r: rid_t do !tracker[r].valid endforall;

liveness "firmware can always issue a read"
  !fw_busy;

invariant "committed context has its stream"
  ctx_state = CtxCommitted -> out_state = OutStream;

cover "soft decode loads its counts"
  sched_state = SchedSoftLoad;

cover "second soft tier reserves after the first fails"
  seq_state = SeqReserve & seq_tier = 1 & soft_buffer.owned;

cover "release held by a burst in progress"
  soft_buffer.release_held;

cover "discarded burst still writing"
  soft_burst_valid & tracker[soft_burst_rid].discard;

cover "soft decode delivers data"
  out_state = OutStream & out_soft;
