-- rebuild slot, accumulate transfer and peer words of two tags

const
  GENS: 2;
  MEMBERS: 3;
  ATTEMPTS: 2;
  ENTRIES: 2;

type
  tag_t: scalarset(2);
  entry_t: scalarset(ENTRIES);
  gen_t: 0..GENS-1;
  member_t: 0..MEMBERS-1;
  member_count_t: 0..MEMBERS;
  attempt_t: 0..ATTEMPTS-1;

  ctx_state_t: enum { CtxIdle, CtxActive, CtxCommitted, CtxCompleting };
  status_t: enum { StOk, StFail, StCancelled };
  seq_state_t: enum { SeqIdle, SeqReserve, SeqRebuild };
  member_state_t: enum { MemIdle, MemLost, MemOutstanding, MemRetry, MemDone };
  rebuilt_state_t: enum { RebuiltNone, RebuiltOffer, RebuiltMoving };
  word_state_t: enum { WordNone, WordMoving, WordCheck, WordWaitGrant, WordStream };

  -- one peer read from its read ID to its outcome or accumulate transfer
  peer_stage_t: enum { PeerFree, PeerFlight, PeerDecode, PeerHeld, PeerMoving, PeerOutcome };

  peer_t: record
    stage: peer_stage_t;
    tag: tag_t;
    gen: gen_t;
    member: member_t;
    discard: boolean;
  end;

  req_t: record
    valid: boolean;
    fail: boolean;
    tag: tag_t;
    gen: gen_t;
    member: member_t;
  end;

var
  -- firmware and context manager
  fw_busy: array [tag_t] of boolean;
  fw_data: array [tag_t] of boolean;
  ctx_state: array [tag_t] of ctx_state_t;
  ctx_gen: array [tag_t] of gen_t;
  ctx_started: array [tag_t] of boolean;
  cpl_valid: array [tag_t] of boolean;
  cpl_status: array [tag_t] of status_t;
  commit_pending: boolean;

  -- recovery sequencer
  seq_state: array [tag_t] of seq_state_t;
  seq_gen: array [tag_t] of gen_t;

  -- rebuild slot
  slot_owned: boolean;
  slot_tag: tag_t;
  slot_gen: gen_t;
  slot_next: member_count_t;
  slot_lost: 0..2;
  slot_accumulated: member_count_t;
  slot_foreign: boolean;
  slot_fail: boolean;
  slot_fail_offered: boolean;
  slot_fail_taken: boolean;
  slot_killed: boolean;
  member_state: array [member_t] of member_state_t;
  member_attempt: array [member_t] of attempt_t;
  rebuilt: rebuilt_state_t;
  req: req_t;

  -- peer reads and the accumulate transfer
  peer: array [entry_t] of peer_t;
  xfer_valid: boolean;
  xfer_entry: entry_t;
  xfer_into: boolean;

  -- output unit
  word_state: word_state_t;
  word_tag: tag_t;
  word_gen: gen_t;

procedure ClearPeer(e: entry_t);
begin
  peer[e].stage := PeerFree;
  undefine peer[e].tag;
  undefine peer[e].gen;
  undefine peer[e].member;
  peer[e].discard := false;
end;

procedure ClearReq();
begin
  req.valid := false;
  req.fail := false;
  undefine req.tag;
  undefine req.gen;
  undefine req.member;
end;

procedure DropIssue();
begin
  slot_next := 0;
  slot_lost := 0;
  slot_accumulated := 0;
  slot_fail := false;
  slot_fail_offered := false;
  slot_fail_taken := false;
  for m: member_t do
    member_state[m] := MemIdle;
    undefine member_attempt[m];
  endfor;
end;

procedure ReleaseSlot();
begin
  slot_owned := false;
  undefine slot_tag;
  undefine slot_gen;
  slot_next := 0;
  slot_lost := 0;
  slot_accumulated := 0;
  slot_foreign := false;
  slot_fail := false;
  slot_fail_offered := false;
  slot_fail_taken := false;
  slot_killed := false;
  for m: member_t do
    member_state[m] := MemIdle;
    undefine member_attempt[m];
  endfor;
  rebuilt := RebuiltNone;
end;

procedure ClearWord();
begin
  word_state := WordNone;
  undefine word_tag;
  undefine word_gen;
end;

procedure Complete(t: tag_t; status: status_t);
begin
  assert ctx_state[t] = CtxActive | ctx_state[t] = CtxCommitted "completion from a finished context";
  assert !cpl_valid[t] "second completion queued";
  cpl_valid[t] := true;
  cpl_status[t] := status;
  ctx_state[t] := CtxCompleting;
end;

function owner(t: tag_t; g: gen_t): boolean;
begin
  return slot_owned & slot_tag = t & slot_gen = g;
end;

function live(t: tag_t; g: gen_t): boolean;
begin
  return ctx_state[t] = CtxActive & ctx_gen[t] = g;
end;

function rebuilding(t: tag_t; g: gen_t): boolean;
begin
  return seq_state[t] = SeqRebuild & seq_gen[t] = g & live(t, g);
end;

-- a failed rebuild ends once its req_fail is taken and no transfer runs into the slot
procedure TryFailRelease();
begin
  if slot_fail & slot_fail_taken & !xfer_into then
    ReleaseSlot();
  endif;
end;

procedure FailSlot();
begin
  slot_fail := true;
  for m: member_t do
    if member_state[m] = MemRetry then
      member_state[m] := MemIdle;
      undefine member_attempt[m];
    endif;
  endfor;
end;

function done_count(): member_count_t;
var n: member_count_t;
begin
  n := 0;
  for m: member_t do
    if member_state[m] = MemDone then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function busy(t: tag_t): boolean;
begin
  return seq_state[t] != SeqIdle
    | (slot_owned & slot_tag = t)
    | (req.valid & req.tag = t)
    | (word_state != WordNone & word_tag = t)
    | exists e: entry_t do peer[e].stage != PeerFree & peer[e].tag = t endexists;
end;

function stream_busy(): boolean;
begin
  return word_state = WordStream | xfer_valid;
end;

procedure Kill(t: tag_t);
var g: gen_t;
begin
  g := ctx_gen[t];

  -- sequencer
  if seq_state[t] != SeqIdle & seq_gen[t] = g then
    seq_state[t] := SeqIdle;
    undefine seq_gen[t];
  endif;

  -- tracker marks, later units may still hold the word
  for e: entry_t do
    if peer[e].stage = PeerFlight & peer[e].tag = t & peer[e].gen = g then
      peer[e].discard := true;
    endif;
  endfor;

  -- a peer request on offer stays there until the sequencer drops it
  if owner(t, g) then
    if xfer_into | rebuilt = RebuiltMoving then
      DropIssue();
      slot_killed := true;
    else
      ReleaseSlot();
    endif;
  endif;

  -- output word not yet granted
  if (word_state = WordCheck | word_state = WordWaitGrant) & word_tag = t & word_gen = g
     & !commit_pending then
    ClearWord();
  endif;
end;

startstate
begin
  for t: tag_t do
    fw_busy[t] := false;
    fw_data[t] := false;
    ctx_state[t] := CtxIdle;
    ctx_gen[t] := 0;
    ctx_started[t] := false;
    cpl_valid[t] := false;
    undefine cpl_status[t];
    seq_state[t] := SeqIdle;
    undefine seq_gen[t];
  endfor;
  commit_pending := false;
  ReleaseSlot();
  ClearReq();
  for e: entry_t do
    ClearPeer(e);
  endfor;
  xfer_valid := false;
  undefine xfer_entry;
  xfer_into := false;
  ClearWord();
end;

-- firmware and context manager

ruleset t: tag_t do
  rule "read command"
    !fw_busy[t]
  ==>
  begin
    assert ctx_state[t] = CtxIdle "read accepted on a busy tag";
    fw_busy[t] := true;
    fw_data[t] := false;
    ctx_state[t] := CtxActive;
    ctx_gen[t] := (ctx_gen[t] + 1) % GENS;
    ctx_started[t] := false;
  end;

  rule "cancel or timeout"
    ctx_state[t] = CtxActive
  ==>
  begin
    Complete(t, StCancelled);
    Kill(t);
  end;

  rule "completion taken"
    cpl_valid[t]
  ==>
  begin
    assert fw_busy[t] "completion without a request";
    assert cpl_status[t] != StOk | fw_data[t] "OK completion without data";
    assert cpl_status[t] = StOk | !fw_data[t] "data of a failed request";
    cpl_valid[t] := false;
    undefine cpl_status[t];
    ctx_state[t] := CtxIdle;
    ctx_started[t] := false;
    fw_busy[t] := false;
    fw_data[t] := false;
  end;

  rule "start ladder"
    ctx_state[t] = CtxActive & !ctx_started[t] & !busy(t)
  ==>
  begin
    assert !(slot_owned & slot_tag = t) "start while the tag holds a slot";
    ctx_started[t] := true;
    seq_state[t] := SeqReserve;
    seq_gen[t] := ctx_gen[t];
  end;

  -- slot grant, with the entry check

  ruleset mismatch: boolean do
    rule "slot granted"
      seq_state[t] = SeqReserve & !slot_owned
    ==>
    begin
      assert !req.valid | req.tag != t | req.gen != seq_gen[t] "request of the new owner before its grant";
      seq_state[t] := SeqRebuild;
      slot_owned := true;
      slot_tag := t;
      slot_gen := seq_gen[t];
      if mismatch then
        FailSlot();
      endif;
    end;
  endruleset;
endruleset;

-- rebuild issue: the next member from the descriptor, or a retry

ruleset lost: boolean do
  rule "read next member"
    slot_owned & !slot_fail & !slot_killed & !req.valid & slot_next < MEMBERS
  ==>
  var m: member_t;
  begin
    m := slot_next;
    slot_next := slot_next + 1;
    if lost then
      member_state[m] := MemLost;
      slot_lost := slot_lost + 1;
      if slot_lost = 2 then
        FailSlot();
      endif;
    else
      member_state[m] := MemOutstanding;
      member_attempt[m] := 0;
      req.valid := true;
      req.fail := false;
      req.tag := slot_tag;
      req.gen := slot_gen;
      req.member := m;
    endif;
  end;
endruleset;

ruleset m: member_t do
  rule "retry member"
    slot_owned & !slot_fail & !slot_killed & !req.valid & member_state[m] = MemRetry
  ==>
  begin
    member_state[m] := MemOutstanding;
    req.valid := true;
    req.fail := false;
    req.tag := slot_tag;
    req.gen := slot_gen;
    req.member := m;
  end;
endruleset;

rule "lost count checked"
  slot_owned & !slot_fail & !slot_killed & slot_next = MEMBERS & slot_lost != 1
==>
begin
  FailSlot();
end;

rule "offer req_fail"
  slot_owned & slot_fail & !slot_fail_offered & !req.valid
==>
begin
  slot_fail_offered := true;
  req.valid := true;
  req.fail := true;
  req.tag := slot_tag;
  req.gen := slot_gen;
  undefine req.member;
end;

rule "offer rebuilt word"
  slot_owned & !slot_fail & !slot_killed & rebuilt = RebuiltNone & slot_next = MEMBERS
  & slot_lost = 1 & forall m: member_t do member_state[m] = MemLost | member_state[m] = MemDone endforall
==>
begin
  assert slot_accumulated = MEMBERS - 1 "rebuilt word offered without every peer word";
  assert !slot_foreign "rebuilt word holds a word of another request";
  rebuilt := RebuiltOffer;
end;

-- sequencer takes a peer request

rule "sequencer takes req_fail"
  req.valid & req.fail
==>
var t: tag_t;
var g: gen_t;
begin
  t := req.tag;
  g := req.gen;
  if rebuilding(t, g) then
    assert owner(t, g) "req_fail of a request without its slot";
    Complete(t, StFail);
    seq_state[t] := SeqIdle;
    undefine seq_gen[t];
    for e: entry_t do
      if peer[e].stage = PeerFlight & peer[e].tag = t
         & peer[e].gen = g then
        peer[e].discard := true;
      endif;
    endfor;
  endif;
  ClearReq();
  if owner(t, g) then
    slot_fail_taken := true;
    TryFailRelease();
  endif;
end;

rule "sequencer drops a stale peer read"
  req.valid & !req.fail & !rebuilding(req.tag, req.gen)
==>
begin
  ClearReq();
end;

ruleset e: entry_t do
  rule "sequencer takes a peer read"
    req.valid & !req.fail & rebuilding(req.tag, req.gen) & peer[e].stage = PeerFree
  ==>
  begin
    peer[e].stage := PeerFlight;
    peer[e].tag := req.tag;
    peer[e].gen := req.gen;
    peer[e].member := req.member;
    peer[e].discard := false;
    ClearReq();
  end;

  -- an allocated read is always sent, and its burst is dropped after a discard
  ruleset clean: boolean do
    rule "peer burst ends"
      peer[e].stage = PeerFlight
    ==>
    begin
      if peer[e].discard then
        ClearPeer(e);
      else
        peer[e].stage := clean ? PeerDecode : PeerOutcome;
      endif;
    end;
  endruleset;

  -- decode and crc of the output unit
  ruleset pass: boolean do
    rule "peer word checked"
      peer[e].stage = PeerDecode
    ==>
    begin
      peer[e].stage := pass ? PeerHeld : PeerOutcome;
    end;
  endruleset;

  -- a unit that saw the kill may drop the word, one that did not passes it on
  rule "dead peer word dropped"
    (peer[e].stage = PeerDecode | peer[e].stage = PeerHeld) & !live(peer[e].tag, peer[e].gen)
  ==>
  begin
    ClearPeer(e);
  end;

  -- failed attempt, or the peer page found erased
  ruleset erased: boolean do
    rule "rbd takes outcome"
      peer[e].stage = PeerOutcome
    ==>
    var m: member_t;
    begin
      m := peer[e].member;
      if owner(peer[e].tag, peer[e].gen) & !slot_fail & !slot_killed then
        if member_state[m] != MemOutstanding then
          error "outcome of a member that has no read outstanding";
        endif;
        if erased | member_attempt[m] + 1 = ATTEMPTS then
          member_state[m] := MemIdle;
          undefine member_attempt[m];
          FailSlot();
        else
          member_state[m] := MemRetry;
          member_attempt[m] := member_attempt[m] + 1;
        endif;
      endif;
      ClearPeer(e);
    end;
  endruleset;

  -- accumulate transfer: the stream stage is free and no commit is asked for
  rule "accumulate transfer starts"
    peer[e].stage = PeerHeld & !stream_busy() & !commit_pending
  ==>
  begin
    peer[e].stage := PeerMoving;
    xfer_valid := true;
    xfer_entry := e;
    xfer_into := owner(peer[e].tag, peer[e].gen) & !slot_killed;
  end;
endruleset;

rule "accumulate transfer last beat"
  xfer_valid
==>
var e: entry_t;
var m: member_t;
begin
  e := xfer_entry;
  m := peer[e].member;
  if xfer_into then
    if !owner(peer[e].tag, peer[e].gen) then
      slot_foreign := true;
    elsif !slot_fail & !slot_killed then
      if member_state[m] != MemOutstanding then
        error "peer word of a member that has no read outstanding";
      endif;
      member_state[m] := MemDone;
      undefine member_attempt[m];
      slot_accumulated := slot_accumulated + 1;
    endif;
  endif;
  xfer_valid := false;
  undefine xfer_entry;
  xfer_into := false;
  ClearPeer(e);
  if slot_killed & rebuilt != RebuiltMoving then
    ReleaseSlot();
  else
    TryFailRelease();
  endif;
end;

-- rebuilt word into the output unit

rule "rebuilt header taken"
  rebuilt = RebuiltOffer & word_state = WordNone
==>
begin
  rebuilt := RebuiltMoving;
  word_state := WordMoving;
  word_tag := slot_tag;
  word_gen := slot_gen;
end;

rule "rebuilt last column taken"
  word_state = WordMoving
==>
begin
  assert rebuilt = RebuiltMoving & slot_tag = word_tag & slot_gen = word_gen
    "rebuilt columns from a slot of another owner";
  word_state := WordCheck;
  ReleaseSlot();
end;

ruleset pass: boolean do
  rule "output crc verdict"
    word_state = WordCheck
  ==>
  var t: tag_t;
  var g: gen_t;
  begin
    t := word_tag;
    g := word_gen;
    if pass then
      word_state := WordWaitGrant;
      if seq_state[t] != SeqIdle & seq_gen[t] = g then
        seq_state[t] := SeqIdle;
        undefine seq_gen[t];
      endif;
    else
      ClearWord();
      if rebuilding(t, g) then
        Complete(t, StFail);
        seq_state[t] := SeqIdle;
        undefine seq_gen[t];
      endif;
    endif;
  end;
endruleset;

-- commit request only while the stream stage is free

rule "commit request"
  word_state = WordWaitGrant & !commit_pending & !stream_busy()
==>
begin
  commit_pending := true;
end;

rule "commit answer"
  commit_pending
==>
begin
  commit_pending := false;
  assert !xfer_valid "peer transfer in the stream stage at a commit grant";
  if live(word_tag, word_gen) then
    ctx_state[word_tag] := CtxCommitted;
    word_state := WordStream;
  else
    ClearWord();
  endif;
end;

rule "stream done"
  word_state = WordStream
==>
var t: tag_t;
begin
  t := word_tag;
  assert word_gen = ctx_gen[t] "stale data delivered";
  fw_data[t] := true;
  ClearWord();
  Complete(t, StOk);
end;

-- properties

invariant "one owner of the slot"
  forall t: tag_t do
    (seq_state[t] = SeqRebuild & !(word_state != WordNone & word_tag = t))
      -> owner(t, seq_gen[t])
  endforall;

invariant "a transfer into the slot is of its owner"
  xfer_into -> (slot_owned & slot_tag = peer[xfer_entry].tag & slot_gen = peer[xfer_entry].gen);

invariant "no word of another request in the slot"
  !slot_foreign;

invariant "accumulated words match finished members"
  slot_owned -> slot_accumulated = done_count();

invariant "committed context has its stream"
  forall t: tag_t do ctx_state[t] = CtxCommitted -> (word_state = WordStream & word_tag = t) endforall;

invariant "slot free when nothing holds work"
  (forall t: tag_t do !busy(t) endforall) -> !slot_owned;

liveness "slot comes back"
  !slot_owned;

liveness "firmware can always issue a read"
  forall t: tag_t do !fw_busy[t] endforall;

cover "kill during a transfer into the slot"
  slot_killed & xfer_into;

cover "stale transfer while another tag owns the slot"
  xfer_valid & !xfer_into & slot_owned & slot_tag != peer[xfer_entry].tag;

cover "stale outcome while another tag owns the slot"
  exists e: entry_t do
    peer[e].stage = PeerOutcome & slot_owned & slot_tag != peer[e].tag
  endexists;

cover "failed rebuild waits for its transfer"
  slot_fail & slot_fail_taken & xfer_into;

cover "retry issued"
  exists m: member_t do member_state[m] = MemOutstanding & member_attempt[m] = 1 endexists;

cover "rebuilt word streamed"
  word_state = WordStream;

cover "peer request of an ended request still on offer"
  req.valid & !rebuilding(req.tag, req.gen);

cover "peer transfer waits for a commit request"
  commit_pending & exists e: entry_t do peer[e].stage = PeerHeld endexists;
