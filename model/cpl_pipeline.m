-- kh_cpl posting pipeline

const
  -- sizes
  CQS: 2;
  CQ_ENTRIES: 3;
  TAGS: 3;
  MERGE_MAX: 2;

  -- design rules (false shows a counterexample)
  ROOM_FROM_RESERVED_TAIL: true;
  TAG_ON_WRITE_RESPONSE: true;
  ONE_AWID_PER_CQ: true;

type
  cq_t: 0..CQS-1;
  cq_choice_t: 0..CQS;
  slot_t: 0..CQ_ENTRIES-1;
  phase_t: 0..1;
  tag_t: scalarset(TAGS);
  tag_count_t: 0..TAGS;
  burst_index_t: 0..TAGS-1;
  merge_count_t: 0..MERGE_MAX;
  merge_index_t: 0..MERGE_MAX-1;

  pool_t: enum { POOL_FREE, POOL_EXECUTING, POOL_RETIRED };
  stage_t: enum { STAGE_EMPTY, STAGE_PENDING, STAGE_GRANTED, STAGE_FORMED, STAGE_ISSUED };
  entry_state_t: enum { ENTRY_FREE, ENTRY_VALID, ENTRY_CONSUMED };

  -- tag pool, owned by the command stage
  pool_entry_t: record
    state: pool_t;
    cq: cq_t;
  end;

  -- staging by tag, with the pending list link
  staging_t: record
    state: stage_t;
    cq: cq_t;
    next: tag_t;
    written: boolean;
  end;

  pending_list_t: record
    count: tag_count_t;
    head: tag_t;
    tail: tag_t;
  end;

  cq_register_t: record
    head: slot_t;
    tail: slot_t;
    phase: phase_t;
    posted_tail: slot_t;
  end;

  burst_t: record
    valid: boolean;
    cq: cq_t;
    slot: slot_t;
    phase: phase_t;
    count: merge_count_t;
    tag: array [merge_index_t] of tag_t;
  end;

  outstanding_t: record
    slot: slot_t;
    phase: phase_t;
    count: merge_count_t;
    tag: array [merge_index_t] of tag_t;
    landed: boolean;
  end;

  write_list_t: record
    count: tag_count_t;
    burst: array [burst_index_t] of outstanding_t;
  end;

  cq_memory_t: record
    state: entry_state_t;
    phase: phase_t;
  end;

  host_cq_t: record
    head: slot_t;
    phase: phase_t;
  end;

var
  pool: array [tag_t] of pool_entry_t;
  staging: array [tag_t] of staging_t;
  pending: array [cq_t] of pending_list_t;
  cq_register: array [cq_t] of cq_register_t;
  request: array [cq_t] of boolean;
  last_grant: cq_t;
  grant: burst_t;
  formed: burst_t;
  writes: array [cq_t] of write_list_t;

  cq_memory: array [cq_t] of array [slot_t] of cq_memory_t;
  host_cq: array [cq_t] of host_cq_t;

-- ring arithmetic

function distance(later: slot_t; earlier: slot_t): slot_t;
begin
  return (later + CQ_ENTRIES - earlier) % CQ_ENTRIES;
end;

function minimum(a: 0..16; b: 0..16): 0..16;
begin
  if a < b then
    return a;
  end;
  return b;
end;

-- room as the grant stage sees it
function room(c: cq_t): slot_t;
begin
  if ROOM_FROM_RESERVED_TAIL then
    return CQ_ENTRIES - 1 - distance(cq_register[c].tail, cq_register[c].head);
  end;
  return CQ_ENTRIES - 1 - distance(cq_register[c].posted_tail, cq_register[c].head);
end;

-- entries one grant can take: pending, merge limit, no wrap, room
function grant_size(c: cq_t): merge_count_t;
var
  size: 0..16;
begin
  size := minimum(pending[c].count, MERGE_MAX);
  size := minimum(size, CQ_ENTRIES - cq_register[c].tail);
  size := minimum(size, room(c));
  return size;
end;

procedure clear_burst(var burst: burst_t);
begin
  burst.valid := false;
  undefine burst.cq;
  undefine burst.slot;
  undefine burst.phase;
  undefine burst.count;
  undefine burst.tag;
end;

startstate "reset"
begin
  for t: tag_t do
    pool[t].state := POOL_FREE;
    undefine pool[t].cq;
    staging[t].state := STAGE_EMPTY;
    undefine staging[t].cq;
    undefine staging[t].next;
    staging[t].written := false;
  end;
  for c: cq_t do
    pending[c].count := 0;
    undefine pending[c].head;
    undefine pending[c].tail;
    cq_register[c].head := 0;
    cq_register[c].tail := 0;
    cq_register[c].phase := 1;
    if ROOM_FROM_RESERVED_TAIL then
      undefine cq_register[c].posted_tail;
    else
      cq_register[c].posted_tail := 0;
    end;
    request[c] := false;
    writes[c].count := 0;
    undefine writes[c].burst;
    host_cq[c].head := 0;
    host_cq[c].phase := 1;
    for s: slot_t do
      cq_memory[c][s].state := ENTRY_FREE;
      cq_memory[c][s].phase := 0;
    end;
  end;
  last_grant := CQS - 1;
  clear_burst(grant);
  clear_burst(formed);
end;

-- retire port
procedure retire(t: tag_t);
var
  c: cq_t;
begin
  if staging[t].state != STAGE_EMPTY then
    error "staging entry overwritten by a reused tag";
  end;
  c := pool[t].cq;
  staging[t].state := STAGE_PENDING;
  staging[t].cq := c;
  undefine staging[t].next;
  if pending[c].count = 0 then
    pending[c].head := t;
  else
    staging[pending[c].tail].next := t;
  end;
  pending[c].tail := t;
  pending[c].count := pending[c].count + 1;
  if TAG_ON_WRITE_RESPONSE then
    pool[t].state := POOL_RETIRED;
  else
    pool[t].state := POOL_FREE;
    undefine pool[t].cq;
  end;
end;

-- write response, with the interrupt event for its entries
procedure write_response(c: cq_t; index: burst_index_t);
var
  t: tag_t;
begin
  alias list: writes[c] do
    for older: burst_index_t do
      if older < index then
        if !list.burst[older].landed then
          error "interrupt event sent before an earlier entry of its CQ is visible";
        end;
      end;
    end;

    -- return the tags
    alias burst: list.burst[index] do
      for i: merge_index_t do
        if i < burst.count then
          t := burst.tag[i];
          if staging[t].state != STAGE_ISSUED | !staging[t].written then
            error "write response for a staging entry that is not posted";
          end;
          staging[t].state := STAGE_EMPTY;
          undefine staging[t].cq;
          staging[t].written := false;
          if TAG_ON_WRITE_RESPONSE then
            pool[t].state := POOL_FREE;
            undefine pool[t].cq;
          end;
        end;
      end;
    end;

    for i: burst_index_t do
      if i >= index & i + 1 < list.count then
        list.burst[i] := list.burst[i + 1];
      end;
    end;
    list.count := list.count - 1;
    undefine list.burst[list.count];
  end;
end;

-- one clock edge of the grant, formation and AW stages
procedure clock(awready: boolean);
var
  next_request: array [cq_t] of boolean;
  posted: array [cq_t] of merge_count_t;
  chosen: cq_choice_t;
  candidate: cq_t;
  size: merge_count_t;
  t: tag_t;
begin
  -- register the request vector from this cycle's state
  for c: cq_t do
    next_request[c] := pending[c].count > 0 & room(c) > 0;
    posted[c] := 0;
  end;

  -- issue the AW from the formation register
  if formed.valid & awready then
    alias list: writes[formed.cq] do
      alias burst: list.burst[list.count] do
        burst.slot := formed.slot;
        burst.phase := formed.phase;
        burst.count := formed.count;
        burst.tag := formed.tag;
        burst.landed := false;
      end;
      list.count := list.count + 1;
    end;
    for i: merge_index_t do
      if i < formed.count then
        staging[formed.tag[i]].state := STAGE_ISSUED;
      end;
    end;
    posted[formed.cq] := formed.count;
    clear_burst(formed);
  end;

  -- form the burst from staging one cycle after the grant
  if grant.valid & !formed.valid then
    for i: merge_index_t do
      if i < grant.count then
        t := grant.tag[i];
        if staging[t].state != STAGE_GRANTED | staging[t].cq != grant.cq then
          error "staging entry changed between grant and formation";
        end;
        staging[t].state := STAGE_FORMED;
      end;
    end;
    formed := grant;
    clear_burst(grant);
  end;

  -- grant from the registered requests, sized against this cycle's tail
  if !grant.valid then
    chosen := CQS;
    for offset: 1..CQS do
      candidate := (last_grant + offset) % CQS;
      if chosen = CQS & request[candidate] & grant_size(candidate) > 0 then
        chosen := candidate;
      end;
    end;
    if chosen != CQS then
      size := grant_size(chosen);
      grant.valid := true;
      grant.cq := chosen;
      grant.slot := cq_register[chosen].tail;
      grant.phase := cq_register[chosen].phase;
      grant.count := size;
      for i: merge_index_t do
        if i < size then
          t := pending[chosen].head;
          grant.tag[i] := t;
          staging[t].state := STAGE_GRANTED;
          pending[chosen].count := pending[chosen].count - 1;
          if pending[chosen].count = 0 then
            undefine pending[chosen].head;
            undefine pending[chosen].tail;
          else
            pending[chosen].head := staging[t].next;
          end;
          undefine staging[t].next;
        end;
      end;

      -- reserve tail and phase at once
      cq_register[chosen].tail := (cq_register[chosen].tail + size) % CQ_ENTRIES;
      if cq_register[chosen].tail = 0 then
        cq_register[chosen].phase := 1 - cq_register[chosen].phase;
      end;
      last_grant := chosen;
    end;
  end;

  -- move the posted tail after this cycle's grant has used it
  if !ROOM_FROM_RESERVED_TAIL then
    for c: cq_t do
      cq_register[c].posted_tail := (cq_register[c].posted_tail + posted[c]) % CQ_ENTRIES;
    end;
  end;

  request := next_request;
end;

-- An idle edge changes nothing, so it is left out.
function clock_changes_state(): boolean;
begin
  if grant.valid | formed.valid then
    return true;
  end;
  for c: cq_t do
    if request[c] != (pending[c].count > 0 & room(c) > 0) then
      return true;
    end;
    if request[c] & grant_size(c) > 0 then
      return true;
    end;
  end;
  return false;
end;

ruleset awready: boolean do
  rule "clock"
    clock_changes_state() & (formed.valid | awready)
  ==>
  begin
    clock(awready);
  end;
end;

-- Port inputs (retire, head doorbell, write response) arrive between clock
-- edges and are sampled at the next one. Several may arrive before one
-- edge, which is more than the ports carry in a cycle.

ruleset t: tag_t do
  rule "retire"
    pool[t].state = POOL_EXECUTING
  ==>
  begin
    retire(t);
  end;
end;

ruleset c: cq_t do
  rule "head doorbell"
    host_cq[c].head != cq_register[c].head
  ==>
  var
    slot: slot_t;
  begin
    -- accept a head from the head up to the reserved tail, else ignore it
    alias register: cq_register[c] do
      if distance(host_cq[c].head, register.head) <= distance(register.tail, register.head) then
        slot := register.head;
        while slot != host_cq[c].head do
          if cq_memory[c][slot].state != ENTRY_CONSUMED then
            error "host released a CQ entry it has not consumed";
          end;
          cq_memory[c][slot].state := ENTRY_FREE;
          slot := (slot + 1) % CQ_ENTRIES;
        end;
        register.head := host_cq[c].head;
      end;
    end;
  end;
end;

ruleset c: cq_t; i: burst_index_t do
  rule "write response"
    i < writes[c].count
    & writes[c].burst[i].landed
    & (i = 0 | !ONE_AWID_PER_CQ)
  ==>
  begin
    write_response(c, i);
  end;
end;

-- command stage and host

ruleset t: tag_t; c: cq_t do
  rule "command starts on a free tag"
    pool[t].state = POOL_FREE
  ==>
  begin
    pool[t].state := POOL_EXECUTING;
    pool[t].cq := c;
  end;
end;

ruleset c: cq_t; i: burst_index_t do
  rule "host memory takes a CQ write"
    i < writes[c].count
    & !writes[c].burst[i].landed
    & (!ONE_AWID_PER_CQ
       | forall older: burst_index_t do older < i -> writes[c].burst[older].landed end)
  ==>
  begin
    alias burst: writes[c].burst[i] do
      for k: merge_index_t do
        if k < burst.count then
          alias entry: cq_memory[c][burst.slot + k] do
            if entry.state != ENTRY_FREE then
              error "completion overwrote an entry the host has not released";
            end;
            if entry.phase = burst.phase then
              error "completion phase tag did not invert";
            end;
            if staging[burst.tag[k]].written then
              error "staged completion posted twice";
            end;
            staging[burst.tag[k]].written := true;
            entry.state := ENTRY_VALID;
            entry.phase := burst.phase;
          end;
        end;
      end;
      burst.landed := true;
    end;
  end;
end;

ruleset c: cq_t do
  rule "host consumes a CQ entry"
    cq_memory[c][host_cq[c].head].phase = host_cq[c].phase
  ==>
  begin
    if cq_memory[c][host_cq[c].head].state != ENTRY_VALID then
      error "host took a stale CQ entry as new";
    end;
    cq_memory[c][host_cq[c].head].state := ENTRY_CONSUMED;
    host_cq[c].head := (host_cq[c].head + 1) % CQ_ENTRIES;
    if host_cq[c].head = 0 then
      host_cq[c].phase := 1 - host_cq[c].phase;
    end;
  end;
end;

-- properties

function pending_entries(c: cq_t): tag_count_t;
var
  count: tag_count_t;
begin
  count := 0;
  for t: tag_t do
    if staging[t].state = STAGE_PENDING then
      if staging[t].cq = c then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

invariant "pending lists hold exactly the pending entries"
  forall c: cq_t do pending[c].count = pending_entries(c) end;

liveness "every staged completion can be posted and its tag returned"
  forall t: tag_t do staging[t].state = STAGE_EMPTY end;

cover "two entries merged in one burst"
  formed.valid & formed.count = 2;

cover "stale request refused by the reserved tail"
  exists c: cq_t do
    request[c] & pending[c].count > 0 & room(c) = 0
  end;

cover "CQ full with entries pending while the other CQ posts"
  exists c: cq_t do
    pending[c].count > 0 & room(c) = 0
    & formed.valid & formed.cq != c
  end;

cover "two bursts of one CQ outstanding"
  exists c: cq_t do writes[c].count >= 2 end;

cover "CQ wrapped"
  exists c: cq_t do cq_register[c].phase = 0 end;

cover "entry released before its write response"
  exists c: cq_t do
    writes[c].count > 0
    & cq_memory[c][writes[c].burst[0].slot].state = ENTRY_FREE
    & writes[c].burst[0].landed
  end;

cover "every tag staged"
  forall t: tag_t do staging[t].state != STAGE_EMPTY end;
