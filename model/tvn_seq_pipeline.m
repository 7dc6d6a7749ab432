-- recovery sequencer event pipeline, cycle by cycle, over its context table
-- two tags; each clock rule is one cycle: grant, stage 1, stage 2 with the
-- context write-back, the kill, and the read-issue path that reads the table;
-- the record file has one write port, taken by stage 2 for a start or sweep
-- result and two cycles after its grant by the offsets of a tier 0 or 1 read

const
  TAGS: 2;
  VERSIONS: 4;
  GENS: 2;

type
  tag_t: 0..TAGS-1;
  version_t: 0..VERSIONS-1;
  gen_t: 0..GENS-1;
  choice_t: 0..TAGS;            -- TAGS means no event offered this cycle
  kind_t: enum { Step, Extra }; -- Step is the event the context waits for

  context_t: record
    active: boolean;
    gen: gen_t;
    version: version_t;         -- bumped by every write-back
    waiting: boolean;           -- waits for an event, as opposed to a read issue
  end;

  stage_t: record
    valid: boolean;
    tag: tag_t;
    gen: gen_t;
    killed: boolean;
    kind: kind_t;
    seen: version_t;            -- context version read at the end of stage 1
    seen_waiting: boolean;      -- a step writes only if the context it read still waited
    writes_record: boolean;     -- a start or sweep result, which also writes the record
  end;

var
  contexts: array [tag_t] of context_t;
  written: array [tag_t] of version_t;   -- write-backs done, per tag
  -- up to two writing events of one context can be in flight (decode result and crc)
  step_inflight: array [tag_t] of 0..2;
  stage1: stage_t;
  stage2: stage_t;
  issue_wanted: array [tag_t] of boolean;
  issue_version: array [tag_t] of version_t;
  alloc_valid: boolean;
  alloc_tag: tag_t;
  alloc_gen: gen_t;
  alloc_version: version_t;
  alloc_first: boolean;                  -- the read on offer is a tier 0 or 1 read
  form_centre: boolean;                  -- its forming stage, which has its offsets
  centre_write: boolean;                 -- the offsets write, a cycle after forming

function kill_hits(k: choice_t; t: tag_t; g: gen_t): boolean;
begin
  return k != TAGS & k = t & contexts[t].gen = g & contexts[t].active;
end;

startstate
begin
  for t: tag_t do
    contexts[t].active := true;
    contexts[t].gen := 0;
    contexts[t].version := 0;
    written[t] := 0;
    step_inflight[t] := 0;
    contexts[t].waiting := true;
    issue_wanted[t] := false;
    issue_version[t] := 0;
  endfor;
  undefine stage1;
  undefine stage2;
  stage1.valid := false;
  stage2.valid := false;
  alloc_valid := false;
  undefine alloc_tag;
  undefine alloc_gen;
  undefine alloc_version;
  undefine alloc_first;
  form_centre := false;
  centre_write := false;
end;

-- one cycle: offer is the tag of the event at the arbiter, kill the tag killed
ruleset offer: choice_t; kind: kind_t; writes_record: boolean; next_read: boolean; first: boolean;
        kill: choice_t; restart: choice_t do
  rule "clock"
    -- a restart only on a killed context, the way a new request arrives
    restart = TAGS | !contexts[restart].active
    -- choices that cannot change the next state take one value only, which
    -- leaves the states explored as they are and fires fewer rules
    & (offer != TAGS | (kind = Step & !writes_record))
    & (!next_read | (stage2.valid & stage2.kind = Step))
    & (!first | (!alloc_valid & exists t: tag_t do issue_wanted[t] endexists))
  ==>
  var
    grant: boolean;
    claimed: boolean;
    write: boolean;
    record_write: boolean;
    next1: stage_t;
    next2: stage_t;
    pick: choice_t;
  begin
    -- arbitration: an event waits while one of its tag sits in stage 1; a context
    -- that wants a read gets no event of its generation until the read is issued;
    -- an event that writes the record waits while a tier 0 or 1 read is on offer
    claimed := false;
    if alloc_valid then
      claimed := alloc_first;
    endif;
    grant := offer != TAGS &
             (kind = Extra | (contexts[offer].active & contexts[offer].waiting & step_inflight[offer] < 2)) &
             !(stage1.valid & stage1.tag = offer) &
             !(writes_record & claimed);

    -- stage 2 decision and write-back, suppressed when killed now or earlier
    write := stage2.valid & stage2.kind = Step & stage2.seen_waiting & !stage2.killed & !kill_hits(kill, stage2.tag, stage2.gen) &
             contexts[stage2.tag].gen = stage2.gen;
    if write then
      assert stage2.seen = written[stage2.tag] "event read a context older than the last write";
    endif;

    -- record file write port: stage 2 writes the record of a start or sweep
    -- result that is not killed, whatever the context it read
    record_write := stage2.valid & stage2.writes_record & !stage2.killed &
                    !kill_hits(kill, stage2.tag, stage2.gen);
    assert !(record_write & centre_write) "two record writes in one cycle";
    centre_write := form_centre;
    form_centre := claimed;

    -- stage 1 to stage 2: the table is read at this edge, before this edge's write
    next2.valid := stage1.valid;
    if stage1.valid then
      next2.tag := stage1.tag;
      next2.gen := stage1.gen;
      next2.killed := stage1.killed | kill_hits(kill, stage1.tag, stage1.gen);
      next2.kind := stage1.kind;
      next2.seen := contexts[stage1.tag].version;
      next2.seen_waiting := contexts[stage1.tag].waiting;
    else
      undefine next2.tag;
      undefine next2.gen;
      undefine next2.killed;
      undefine next2.kind;
      undefine next2.seen;
      undefine next2.seen_waiting;
    endif;
    if stage1.valid then
      next2.writes_record := stage1.writes_record;
    else
      undefine next2.writes_record;
    endif;

    next1.valid := grant;
    if grant then
      next1.tag := offer;
      next1.gen := contexts[offer].gen;
      next1.killed := kill_hits(kill, offer, contexts[offer].gen);
      next1.kind := kind;
      next1.writes_record := writes_record;
      undefine next1.seen;
      undefine next1.seen_waiting;
    else
      undefine next1.writes_record;
      undefine next1.tag;
      undefine next1.gen;
      undefine next1.killed;
      undefine next1.kind;
      undefine next1.seen;
      undefine next1.seen_waiting;
    endif;
    if stage2.valid & stage2.kind = Step then
      step_inflight[stage2.tag] := step_inflight[stage2.tag] - 1;
    endif;
    if grant & kind = Step then
      step_inflight[offer] := step_inflight[offer] + 1;
    endif;

    -- read issue: pick a wanted tag, read its generation and version now
    pick := TAGS;
    for t: tag_t do
      if pick = TAGS & issue_wanted[t] & !alloc_valid then
        pick := t;
      endif;
    endfor;

    -- a read allocated for a killed or rewritten context would be a stale issue
    if alloc_valid & !kill_hits(kill, alloc_tag, alloc_gen) & contexts[alloc_tag].active then
      assert alloc_version = written[alloc_tag] "read issued from a stale context";
      contexts[alloc_tag].waiting := true;
    endif;
    alloc_valid := false;

    if pick != TAGS then
      alloc_valid := !kill_hits(kill, pick, contexts[pick].gen);
      alloc_tag := pick;
      alloc_gen := contexts[pick].gen;
      alloc_version := contexts[pick].version;
      alloc_first := first;
      issue_wanted[pick] := false;
    endif;

    -- table write: a kill wins over a write-back of the same tag
    if write then
      if !(kill != TAGS & kill = stage2.tag) then
        contexts[stage2.tag].version := (contexts[stage2.tag].version + 1) % VERSIONS;
        written[stage2.tag] := (written[stage2.tag] + 1) % VERSIONS;
        issue_wanted[stage2.tag] := next_read;
        contexts[stage2.tag].waiting := !next_read;
      endif;
    endif;
    if kill != TAGS & contexts[kill].active then
      contexts[kill].active := false;
      issue_wanted[kill] := false;
    endif;
    if restart != TAGS then
      contexts[restart].active := true;
      contexts[restart].gen := (contexts[restart].gen + 1) % GENS;
      contexts[restart].waiting := true;
      written[restart] := contexts[restart].version;
    endif;

    stage1 := next1;
    stage2 := next2;
    if !stage1.valid then undefine stage1; stage1.valid := false; endif;
    if !stage2.valid then undefine stage2; stage2.valid := false; endif;
    if !alloc_valid then undefine alloc_tag; undefine alloc_gen; undefine alloc_version; undefine alloc_first; endif;
  end;
endruleset;

invariant "a killed context wants no read"
  forall t: tag_t do (!contexts[t].active -> !issue_wanted[t]) endforall;
