-- request, cancel, timeout, commit and tag-reuse protocol with the read tracker
-- one tag, two read IDs, one hard buffer, so that a stale read of a previous
-- request meets the reads of the next one on the tracker and the buffer

const
  READ_IDS: 2;
  GENS: 2;
  RETRY: 1;

type
  rid_t: 0..READ_IDS-1;
  gen_t: 0..GENS-1;
  reads_t: 0..RETRY+1;

  ctx_state_t: enum { CtxIdle, CtxActive, CtxCommitted, CtxCompleting };
  status_t: enum { StOk, StFail, StErased, StTimeout, StCancelled };
  seq_state_t: enum { SeqIdle, SeqNeedRead, SeqWaitData, SeqHoldBuffer, SeqWaitCrc };
  out_state_t: enum { OutIdle, OutCheck, OutWaitGrant, OutStream };

  tracker_t: record
    valid: boolean;
    gen: gen_t;
    discard: boolean;
    queued: boolean;   -- allocated, flash command not yet sent
    flight: boolean;   -- sent, burst not yet returned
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

  -- recovery sequencer
  seq_state: seq_state_t;
  seq_gen: gen_t;
  seq_reads: reads_t;
  seq_buffer_gen: gen_t;
  seq_buffer_valid: boolean;

  -- output unit
  out_state: out_state_t;
  out_gen: gen_t;
  out_source_gen: gen_t;

procedure Complete(status: status_t);
begin
  assert ctx_state = CtxActive | ctx_state = CtxCommitted "completion from a finished context";
  assert !cpl_valid "second completion queued";
  cpl_valid := true;
  cpl_status := status;
  cpl_gen := ctx_gen;
  ctx_state := CtxCompleting;
end;

procedure Kill();
begin
  for r: rid_t do
    if tracker[r].valid & tracker[r].gen = ctx_gen then
      tracker[r].discard := true;
    endif;
  endfor;
  if seq_state != SeqIdle & seq_gen = ctx_gen then
    if seq_buffer_valid then
      buffer_free := true;
      seq_buffer_valid := false;
    endif;
    seq_state := SeqIdle;
  endif;
  if (out_state = OutCheck | out_state = OutWaitGrant) & out_gen = ctx_gen & !grant_pending then
    buffer_free := true;
    out_state := OutIdle;
  endif;
end;

function busy(): boolean;
begin
  return syn_valid | seq_state != SeqIdle | out_state != OutIdle;
end;

procedure NextRead();
begin
  if seq_reads <= RETRY then
    seq_state := SeqNeedRead;
  else
    seq_state := SeqIdle;
    if ctx_state = CtxActive & ctx_gen = seq_gen then
      Complete(StFail);
    endif;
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
  endfor;
  syn_valid := false;
  syn_gen := 0;
  syn_rid := 0;
  buffer_free := true;
  seq_state := SeqIdle;
  seq_gen := 0;
  seq_reads := 0;
  seq_buffer_gen := 0;
  seq_buffer_valid := false;
  out_state := OutIdle;
  out_gen := 0;
  out_source_gen := 0;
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
    seq_reads := seq_reads + 1;
    seq_state := SeqWaitData;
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
    tracker[r].flight & !syn_valid & buffer_free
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
end;

rule "crc fails"
  out_state = OutCheck
==>
begin
  out_state := OutIdle;
  buffer_free := true;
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
    buffer_free := true;
  endif;
end;

rule "stream done"
  out_state = OutStream
==>
begin
  assert out_source_gen = ctx_gen "stale data delivered";
  fw_data := true;
  out_state := OutIdle;
  buffer_free := true;
  Complete(StOk);
end;

-- properties

invariant "one owner of the hard buffer"
  (buffer_free ? 0 : 1) = (syn_valid ? 1 : 0) + (seq_buffer_valid ? 1 : 0)
    + (out_state != OutIdle ? 1 : 0);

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
