-- NVMe queue protocol

const
  -- sizes
  QUEUES: 1;
  SQ_ENTRIES: 3;
  CQ_ENTRIES: 3;
  TAGS: 2;
  CIDS: 3;
  PAGES: 2;
  FETCH_MAX: 2;
  FETCH_SLOTS: 1;
  FETCH_BUFFER: 2;

  -- host behaviour
  ALLOW_RESET: true;
  ALLOW_DELETE: true;
  ALLOW_BAD_DOORBELL: true;
  HOST_HOLDS_CQ0: false;

  -- design rules (false shows a counterexample)
  FETCH_CREDIT: true;
  COUNT_FROM_GRANT: true;
  HEAD_ON_DATA: true;
  TRACK_ON_ACCEPT: true;
  MASK_AT_GRANT: true;

type
  queue_t: 0..QUEUES-1;
  sq_slot_t: 0..SQ_ENTRIES-1;
  cq_slot_t: 0..CQ_ENTRIES-1;
  tag_t: scalarset(TAGS);
  cid_t: scalarset(CIDS);
  page_t: 0..PAGES-1;
  phase_t: 0..1;
  fetch_count_t: 0..FETCH_MAX;
  fetch_slot_t: 0..FETCH_SLOTS-1;
  fetch_index_t: 0..FETCH_MAX-1;
  buffer_count_t: 0..FETCH_BUFFER;
  buffer_index_t: 0..FETCH_BUFFER-1;
  command_count_t: 0..TAGS+FETCH_BUFFER;
  post_count_t: 0..TAGS;
  post_index_t: 0..TAGS-1;

  host_mode_t: enum { HOST_RUNNING, HOST_RESETTING };
  sq_state_t: enum { SQ_ACTIVE, SQ_DELETING, SQ_DELETED };
  command_state_t: enum { CMD_FREE, CMD_SUBMITTED };
  entry_state_t: enum { ENTRY_FREE, ENTRY_VALID, ENTRY_CONSUMED };
  controller_mode_t: enum { CTRL_READY, CTRL_DRAINING, CTRL_DISABLED };
  tag_state_t: enum { TAG_FREE, TAG_DATA, TAG_STAGED, TAG_POSTING };
  segment_t: enum { SEG_NONE, SEG_ACCEPTED, SEG_ISSUED, SEG_DONE };
  bus_t: enum { BUS_IDLE, BUS_REQUEST, BUS_RESPONSE };

  -- host memory and host driver
  sq_memory_t: record
    fresh: boolean;
    cid: cid_t;
  end;

  cq_memory_t: record
    state: entry_state_t;
    phase: phase_t;
    cid: cid_t;
    sqhd: sq_slot_t;
  end;

  command_t: record
    state: command_state_t;
    fetched: boolean;
    landed: array [page_t] of boolean;
  end;

  host_sq_t: record
    state: sq_state_t;
    tail: sq_slot_t;
    head_view: sq_slot_t;
  end;

  host_cq_t: record
    head: cq_slot_t;
    phase: phase_t;
  end;

  -- controller
  sq_register_t: record
    active: boolean;
    deleting: boolean;
    tail: sq_slot_t;
    head: sq_slot_t;
    inflight: command_count_t;
    fetching: boolean;
    ready: boolean;
  end;

  fetch_t: record
    busy: boolean;
    queue: queue_t;
    count: fetch_count_t;
  end;

  buffer_entry_t: record
    queue: queue_t;
    cid: cid_t;
  end;

  tag_record_t: record
    state: tag_state_t;
    queue: queue_t;
    cid: cid_t;
    segment: array [page_t] of segment_t;
  end;

  cq_register_t: record
    head: cq_slot_t;
    tail: cq_slot_t;
    phase: phase_t;
    unposted: command_count_t;
  end;

  posting_t: record
    count: post_count_t;
    tag: array [post_index_t] of tag_t;
  end;

  -- host AXI channels
  fetch_bus_t: record
    state: bus_t;
    queue: queue_t;
    first: sq_slot_t;
    count: fetch_count_t;
    cid: array [fetch_index_t] of cid_t;
  end;

  data_bus_t: record
    state: bus_t;
    queue: queue_t;
    cid: cid_t;
  end;

  cq_write_t: record
    state: bus_t;
    slot: cq_slot_t;
    phase: phase_t;
    cid: cid_t;
    sqhd: sq_slot_t;
  end;

  cq_bus_t: record
    count: post_count_t;
    write: array [post_index_t] of cq_write_t;
  end;

var
  host_mode: host_mode_t;
  sq_memory: array [queue_t] of array [sq_slot_t] of sq_memory_t;
  cq_memory: array [queue_t] of array [cq_slot_t] of cq_memory_t;
  command: array [queue_t] of array [cid_t] of command_t;
  host_sq: array [queue_t] of host_sq_t;
  host_cq: array [queue_t] of host_cq_t;

  controller_mode: controller_mode_t;
  sq_register: array [queue_t] of sq_register_t;
  fetch: array [fetch_slot_t] of fetch_t;
  fetch_buffer: array [buffer_index_t] of buffer_entry_t;
  buffer_count: buffer_count_t;
  tag: array [tag_t] of tag_record_t;
  cq_register: array [queue_t] of cq_register_t;
  posting: array [queue_t] of posting_t;
  invalid_doorbell: boolean;

  fetch_bus: array [fetch_slot_t] of fetch_bus_t;
  data_bus: array [tag_t] of array [page_t] of data_bus_t;
  cq_bus: array [queue_t] of cq_bus_t;

-- ring arithmetic

function sq_distance(later: sq_slot_t; earlier: sq_slot_t): 0..SQ_ENTRIES-1;
begin
  return (later + SQ_ENTRIES - earlier) % SQ_ENTRIES;
end;

function cq_distance(later: cq_slot_t; earlier: cq_slot_t): 0..CQ_ENTRIES-1;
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

-- controller views

function cq_room(q: queue_t): 0..CQ_ENTRIES-1;
begin
  return CQ_ENTRIES - 1 - cq_distance(cq_register[q].tail, cq_register[q].head);
end;

function buffer_space(): 0..FETCH_BUFFER;
var
  reserved: 0..FETCH_BUFFER;
begin
  reserved := buffer_count;
  for f: fetch_slot_t do
    if fetch[f].busy then
      reserved := reserved + fetch[f].count;
    end;
  end;
  return FETCH_BUFFER - reserved;
end;

function fetch_size(q: queue_t): 0..FETCH_MAX;
var
  size: 0..16;
begin
  size := minimum(FETCH_MAX, sq_distance(sq_register[q].tail, sq_register[q].head));
  size := minimum(size, SQ_ENTRIES - sq_register[q].head);
  size := minimum(size, buffer_space());
  if FETCH_CREDIT then
    if cq_room(q) <= cq_register[q].unposted then
      return 0;
    end;
    size := minimum(size, cq_room(q) - cq_register[q].unposted);
  end;
  return size;
end;

function fetch_wanted(q: queue_t): boolean;
begin
  return controller_mode = CTRL_READY
       & sq_register[q].active
       & !sq_register[q].deleting
       & !sq_register[q].fetching
       & sq_register[q].tail != sq_register[q].head;
end;

function tracker_busy(t: tag_t): boolean;
begin
  for p: page_t do
    if tag[t].segment[p] = SEG_ISSUED then
      return true;
    end;
    if TRACK_ON_ACCEPT & tag[t].segment[p] = SEG_ACCEPTED then
      return true;
    end;
  end;
  return false;
end;

function segments_accepted(t: tag_t): boolean;
begin
  for p: page_t do
    if tag[t].segment[p] = SEG_NONE then
      return false;
    end;
  end;
  return true;
end;

function bus_quiet(): boolean;
begin
  for f: fetch_slot_t do
    if fetch_bus[f].state != BUS_IDLE then
      return false;
    end;
  end;
  for q: queue_t do
    if cq_bus[q].count != 0 then
      return false;
    end;
  end;
  for t: tag_t do
    for p: page_t do
      if data_bus[t][p].state != BUS_IDLE then
        return false;
      end;
    end;
  end;
  return true;
end;

function controller_holds(q: queue_t): boolean;
begin
  if sq_register[q].fetching then
    return true;
  end;
  for f: fetch_slot_t do
    if fetch[f].busy then
      if fetch[f].queue = q then
        return true;
      end;
    end;
  end;
  for i: buffer_index_t do
    if i < buffer_count then
      if fetch_buffer[i].queue = q then
        return true;
      end;
    end;
  end;
  for t: tag_t do
    if tag[t].state != TAG_FREE then
      if tag[t].queue = q then
        return true;
      end;
    end;
  end;
  return false;
end;

-- state set up

procedure clear_tag(t: tag_t);
begin
  tag[t].state := TAG_FREE;
  undefine tag[t].queue;
  undefine tag[t].cid;
  for p: page_t do
    tag[t].segment[p] := SEG_NONE;
  end;
end;

procedure clear_controller();
begin
  for q: queue_t do
    sq_register[q].active := true;
    sq_register[q].deleting := false;
    sq_register[q].tail := 0;
    sq_register[q].head := 0;
    sq_register[q].inflight := 0;
    sq_register[q].fetching := false;
    sq_register[q].ready := false;
    cq_register[q].head := 0;
    cq_register[q].tail := 0;
    cq_register[q].phase := 1;
    cq_register[q].unposted := 0;
    posting[q].count := 0;
    undefine posting[q].tag;
  end;
  for f: fetch_slot_t do
    fetch[f].busy := false;
    undefine fetch[f].queue;
    undefine fetch[f].count;
  end;
  undefine fetch_buffer;
  buffer_count := 0;
  for t: tag_t do
    clear_tag(t);
  end;
  invalid_doorbell := false;
end;

procedure clear_host();
begin
  host_mode := HOST_RUNNING;
  for q: queue_t do
    host_sq[q].state := SQ_ACTIVE;
    host_sq[q].tail := 0;
    host_sq[q].head_view := 0;
    host_cq[q].head := 0;
    host_cq[q].phase := 1;
    for s: sq_slot_t do
      sq_memory[q][s].fresh := false;
      undefine sq_memory[q][s].cid;
    end;
    for s: cq_slot_t do
      cq_memory[q][s].state := ENTRY_FREE;
      cq_memory[q][s].phase := 0;
      undefine cq_memory[q][s].cid;
      undefine cq_memory[q][s].sqhd;
    end;
    for c: cid_t do
      command[q][c].state := CMD_FREE;
      command[q][c].fetched := false;
      for p: page_t do
        command[q][c].landed[p] := false;
      end;
    end;
  end;
end;

procedure free_command(q: queue_t; c: cid_t);
begin
  command[q][c].state := CMD_FREE;
  command[q][c].fetched := false;
  for p: page_t do
    command[q][c].landed[p] := false;
  end;
end;

startstate "power on"
begin
  clear_host();
  controller_mode := CTRL_READY;
  clear_controller();
  for f: fetch_slot_t do
    fetch_bus[f].state := BUS_IDLE;
    undefine fetch_bus[f].queue;
    undefine fetch_bus[f].first;
    undefine fetch_bus[f].count;
    undefine fetch_bus[f].cid;
  end;
  for q: queue_t do
    cq_bus[q].count := 0;
    undefine cq_bus[q].write;
  end;
  for t: tag_t do
    for p: page_t do
      data_bus[t][p].state := BUS_IDLE;
      undefine data_bus[t][p].queue;
      undefine data_bus[t][p].cid;
    end;
  end;
end;

-- host driver

ruleset q: queue_t; c: cid_t do
  rule "host writes an SQ entry"
    host_mode = HOST_RUNNING
    & host_sq[q].state = SQ_ACTIVE
    & command[q][c].state = CMD_FREE
    & (host_sq[q].tail + 1) % SQ_ENTRIES != host_sq[q].head_view
  ==>
  begin
    alias slot: host_sq[q].tail do
      if sq_memory[q][slot].fresh then
        error "host overwrote an SQ entry the controller has not read";
      end;
      sq_memory[q][slot].fresh := true;
      sq_memory[q][slot].cid := c;
      command[q][c].state := CMD_SUBMITTED;
      slot := (slot + 1) % SQ_ENTRIES;
    end;
  end;
end;

ruleset q: queue_t do
  rule "host rings the SQ tail doorbell"
    host_mode = HOST_RUNNING
    & host_sq[q].state = SQ_ACTIVE
    & sq_register[q].tail != host_sq[q].tail
  ==>
  begin
    sq_register[q].tail := host_sq[q].tail;
  end;
end;

ruleset q: queue_t do
  rule "host consumes a CQ entry"
    host_mode = HOST_RUNNING
    & cq_memory[q][host_cq[q].head].phase = host_cq[q].phase
  ==>
  var
    c: cid_t;
    sqhd: sq_slot_t;
  begin
    alias entry: cq_memory[q][host_cq[q].head] do
      if entry.state != ENTRY_VALID then
        error "host took a stale CQ entry as new";
      end;
      c := entry.cid;
      sqhd := entry.sqhd;
      if command[q][c].state != CMD_SUBMITTED | !command[q][c].fetched then
        error "completion for a command that is not outstanding";
      end;

      -- check SQHD against the host's own view of the SQ
      if host_sq[q].state != SQ_DELETED then
        if sq_distance(sqhd, host_sq[q].head_view) > sq_distance(host_sq[q].tail, host_sq[q].head_view) then
          error "SQHD passed the SQ tail or moved backwards";
        end;
        host_sq[q].head_view := sqhd;
      end;

      free_command(q, c);
      entry.state := ENTRY_CONSUMED;
      undefine entry.cid;
      undefine entry.sqhd;
    end;
    host_cq[q].head := (host_cq[q].head + 1) % CQ_ENTRIES;
    if host_cq[q].head = 0 then
      host_cq[q].phase := 1 - host_cq[q].phase;
    end;
  end;
end;

-- accept a CQ head from the head up to the reserved tail, else flag it
procedure cq_head_doorbell(q: queue_t; value: cq_slot_t);
var
  slot: cq_slot_t;
begin
  if cq_distance(value, cq_register[q].head) > cq_distance(cq_register[q].tail, cq_register[q].head) then
    invalid_doorbell := true;
  else
    slot := cq_register[q].head;
    while slot != value do
      if cq_memory[q][slot].state != ENTRY_CONSUMED then
        error "host released a CQ entry it has not consumed";
      end;
      cq_memory[q][slot].state := ENTRY_FREE;
      slot := (slot + 1) % CQ_ENTRIES;
    end;
    cq_register[q].head := value;
  end;
end;

ruleset q: queue_t do
  rule "host rings the CQ head doorbell"
    host_mode = HOST_RUNNING
    & controller_mode = CTRL_READY
    & !(HOST_HOLDS_CQ0 & q = 0)
    & cq_register[q].head != host_cq[q].head
  ==>
  begin
    cq_head_doorbell(q, host_cq[q].head);
  end;
end;

ruleset q: queue_t; value: cq_slot_t do
  rule "host writes a CQ head past the reserved tail"
    ALLOW_BAD_DOORBELL
    & host_mode = HOST_RUNNING
    & controller_mode = CTRL_READY
    & !invalid_doorbell
    & cq_distance(value, cq_register[q].head) > cq_distance(cq_register[q].tail, cq_register[q].head)
  ==>
  begin
    cq_head_doorbell(q, value);
  end;
end;

rule "host clears CC.EN"
  ALLOW_RESET
  & host_mode = HOST_RUNNING
  & controller_mode = CTRL_READY
==>
begin
  host_mode := HOST_RESETTING;
  controller_mode := CTRL_DRAINING;
end;

rule "host sees CSTS.RDY low and enables again"
  host_mode = HOST_RESETTING
  & controller_mode = CTRL_DISABLED
==>
begin
  clear_host();
  controller_mode := CTRL_READY;
end;

ruleset q: queue_t do
  rule "host deletes the SQ"
    ALLOW_DELETE
    & host_mode = HOST_RUNNING
    & controller_mode = CTRL_READY
    & host_sq[q].state = SQ_ACTIVE
  ==>
  begin
    host_sq[q].state := SQ_DELETING;
    sq_register[q].deleting := true;
  end;
end;

ruleset q: queue_t do
  rule "host creates the SQ again"
    host_mode = HOST_RUNNING
    & controller_mode = CTRL_READY
    & host_sq[q].state = SQ_DELETED
    & forall c: cid_t do command[q][c].state = CMD_FREE end
  ==>
  begin
    host_sq[q].state := SQ_ACTIVE;
    host_sq[q].tail := 0;
    host_sq[q].head_view := 0;
    sq_register[q].active := true;
    sq_register[q].tail := 0;
    sq_register[q].head := 0;
  end;
end;

-- host memory

ruleset f: fetch_slot_t do
  rule "host memory answers an SQ fetch"
    fetch_bus[f].state = BUS_REQUEST
  ==>
  var
    q: queue_t;
    slot: sq_slot_t;
  begin
    q := fetch_bus[f].queue;
    for i: fetch_index_t do
      if i < fetch_bus[f].count then
        slot := fetch_bus[f].first + i;
        if !sq_memory[q][slot].fresh then
          error "SQ fetch read an entry that is not new";
        end;
        fetch_bus[f].cid[i] := sq_memory[q][slot].cid;
        command[q][sq_memory[q][slot].cid].fetched := true;
        sq_memory[q][slot].fresh := false;
        undefine sq_memory[q][slot].cid;
      end;
    end;
    fetch_bus[f].state := BUS_RESPONSE;
  end;
end;

ruleset t: tag_t; p: page_t do
  rule "host memory takes a data write"
    data_bus[t][p].state = BUS_REQUEST
  ==>
  begin
    alias write: data_bus[t][p] do
      if command[write.queue][write.cid].state != CMD_SUBMITTED then
        error "data write to a buffer the host does not own";
      end;
      command[write.queue][write.cid].landed[p] := true;
      write.state := BUS_RESPONSE;
    end;
  end;
end;

ruleset q: queue_t do
  rule "host memory takes a CQ entry write"
    cq_bus[q].count > 0
    & exists i: post_index_t do
        i < cq_bus[q].count & cq_bus[q].write[i].state = BUS_REQUEST
      end
  ==>
  var
    oldest: post_index_t;
  begin
    -- land writes of one AWID in order
    oldest := 0;
    while cq_bus[q].write[oldest].state != BUS_REQUEST do
      oldest := oldest + 1;
    end;
    alias write: cq_bus[q].write[oldest] do
      alias entry: cq_memory[q][write.slot] do
        if entry.state != ENTRY_FREE then
          error "completion overwrote an entry the host has not released";
        end;
        if entry.phase = write.phase then
          error "completion phase tag did not invert";
        end;
        for p: page_t do
          if !command[q][write.cid].landed[p] then
            error "completion entry visible before its data";
          end;
        end;
        entry.state := ENTRY_VALID;
        entry.phase := write.phase;
        entry.cid := write.cid;
        entry.sqhd := write.sqhd;
      end;
      write.state := BUS_RESPONSE;
    end;
  end;
end;

-- controller: fetch

ruleset q: queue_t do
  rule "registered ready set updates"
    sq_register[q].ready != fetch_wanted(q)
  ==>
  begin
    sq_register[q].ready := fetch_wanted(q);
  end;
end;

ruleset q: queue_t; f: fetch_slot_t do
  rule "arbiter grants an SQ fetch"
    sq_register[q].ready
    & (fetch_wanted(q) | !MASK_AT_GRANT)
    & controller_mode = CTRL_READY
    & fetch_size(q) > 0
    & !fetch[f].busy
    & forall lower: fetch_slot_t do lower < f -> fetch[lower].busy end
  ==>
  var
    size: fetch_count_t;
  begin
    size := fetch_size(q);
    sq_register[q].fetching := true;
    fetch[f].busy := true;
    fetch[f].queue := q;
    fetch[f].count := size;
    if COUNT_FROM_GRANT then
      sq_register[q].inflight := sq_register[q].inflight + size;
    end;
    cq_register[q].unposted := cq_register[q].unposted + size;
    assert fetch_bus[f].state = BUS_IDLE "fetch slot reused while its read is in flight";
    fetch_bus[f].state := BUS_REQUEST;
    fetch_bus[f].queue := q;
    fetch_bus[f].first := sq_register[q].head;
    fetch_bus[f].count := size;
    if !HEAD_ON_DATA then
      sq_register[q].head := (sq_register[q].head + size) % SQ_ENTRIES;
    end;
  end;
end;

ruleset f: fetch_slot_t do
  rule "SQ fetch data arrives"
    fetch_bus[f].state = BUS_RESPONSE
  ==>
  var
    q: queue_t;
  begin
    if controller_mode = CTRL_DISABLED | !fetch[f].busy then
      error "SQ fetch data arrived with no fetch outstanding";
    end;
    q := fetch[f].queue;
    if controller_mode = CTRL_READY then
      for i: fetch_index_t do
        if i < fetch[f].count then
          assert buffer_count < FETCH_BUFFER "fetch buffer overflow";
          fetch_buffer[buffer_count].queue := q;
          fetch_buffer[buffer_count].cid := fetch_bus[f].cid[i];
          buffer_count := buffer_count + 1;
        end;
      end;
      if HEAD_ON_DATA then
        sq_register[q].head := (sq_register[q].head + fetch[f].count) % SQ_ENTRIES;
      end;
    end;
    sq_register[q].fetching := false;
    fetch[f].busy := false;
    undefine fetch[f].queue;
    undefine fetch[f].count;
    fetch_bus[f].state := BUS_IDLE;
    undefine fetch_bus[f].queue;
    undefine fetch_bus[f].first;
    undefine fetch_bus[f].count;
    undefine fetch_bus[f].cid;
  end;
end;

-- controller: commands

ruleset t: tag_t do
  rule "command takes a tag"
    controller_mode = CTRL_READY
    & buffer_count > 0
    & tag[t].state = TAG_FREE
  ==>
  begin
    tag[t].state := TAG_DATA;
    tag[t].queue := fetch_buffer[0].queue;
    tag[t].cid := fetch_buffer[0].cid;
    if !COUNT_FROM_GRANT then
      sq_register[tag[t].queue].inflight := sq_register[tag[t].queue].inflight + 1;
    end;
    for i: buffer_index_t do
      if i + 1 < buffer_count then
        fetch_buffer[i] := fetch_buffer[i + 1];
      end;
    end;
    buffer_count := buffer_count - 1;
    undefine fetch_buffer[buffer_count];
  end;
end;

ruleset t: tag_t; p: page_t do
  rule "write engine accepts a data segment"
    controller_mode = CTRL_READY
    & tag[t].state = TAG_DATA
    & tag[t].segment[p] = SEG_NONE
    & forall earlier: page_t do earlier < p -> tag[t].segment[earlier] != SEG_NONE end
  ==>
  begin
    tag[t].segment[p] := SEG_ACCEPTED;
  end;
end;

ruleset t: tag_t; p: page_t do
  rule "write engine issues a data burst"
    controller_mode = CTRL_READY
    & tag[t].segment[p] = SEG_ACCEPTED
    & forall earlier: page_t do earlier < p -> tag[t].segment[earlier] != SEG_ACCEPTED end
  ==>
  begin
    tag[t].segment[p] := SEG_ISSUED;
    assert data_bus[t][p].state = BUS_IDLE "data burst ID reused while in flight";
    data_bus[t][p].state := BUS_REQUEST;
    data_bus[t][p].queue := tag[t].queue;
    data_bus[t][p].cid := tag[t].cid;
  end;
end;

ruleset t: tag_t; p: page_t do
  rule "data write response arrives"
    data_bus[t][p].state = BUS_RESPONSE
  ==>
  begin
    if tag[t].segment[p] != SEG_ISSUED then
      error "data write response with no burst outstanding";
    end;
    tag[t].segment[p] := SEG_DONE;
    data_bus[t][p].state := BUS_IDLE;
    undefine data_bus[t][p].queue;
    undefine data_bus[t][p].cid;
  end;
end;

ruleset t: tag_t do
  rule "command retires to the completion stage"
    controller_mode = CTRL_READY
    & tag[t].state = TAG_DATA
    & segments_accepted(t)
    & !tracker_busy(t)
  ==>
  begin
    tag[t].state := TAG_STAGED;
  end;
end;

ruleset t: tag_t do
  rule "completion is granted a CQ slot"
    controller_mode = CTRL_READY
    & tag[t].state = TAG_STAGED
    & cq_room(tag[t].queue) > 0
  ==>
  var
    q: queue_t;
  begin
    q := tag[t].queue;
    alias write: cq_bus[q].write[cq_bus[q].count] do
      write.state := BUS_REQUEST;
      write.slot := cq_register[q].tail;
      write.phase := cq_register[q].phase;
      write.cid := tag[t].cid;
      write.sqhd := sq_register[q].head;
    end;
    cq_bus[q].count := cq_bus[q].count + 1;
    posting[q].tag[posting[q].count] := t;
    posting[q].count := posting[q].count + 1;
    cq_register[q].tail := (cq_register[q].tail + 1) % CQ_ENTRIES;
    if cq_register[q].tail = 0 then
      cq_register[q].phase := 1 - cq_register[q].phase;
    end;
    cq_register[q].unposted := cq_register[q].unposted - 1;
    tag[t].state := TAG_POSTING;
  end;
end;

ruleset q: queue_t do
  rule "CQ entry write response arrives"
    cq_bus[q].count > 0
    & cq_bus[q].write[0].state = BUS_RESPONSE
  ==>
  var
    t: tag_t;
  begin
    if posting[q].count = 0 then
      error "CQ write response with no entry posting";
    end;
    t := posting[q].tag[0];
    if tag[t].state != TAG_POSTING then
      error "CQ write response for a tag that is not posting";
    end;
    for p: page_t do
      if tag[t].segment[p] = SEG_ACCEPTED | tag[t].segment[p] = SEG_ISSUED then
        error "tag returned with a data burst outstanding";
      end;
    end;

    -- return the tag and the per-SQ count
    clear_tag(t);
    sq_register[q].inflight := sq_register[q].inflight - 1;

    for i: post_index_t do
      if i + 1 < posting[q].count then
        posting[q].tag[i] := posting[q].tag[i + 1];
        cq_bus[q].write[i] := cq_bus[q].write[i + 1];
      end;
    end;
    posting[q].count := posting[q].count - 1;
    cq_bus[q].count := cq_bus[q].count - 1;
    undefine posting[q].tag[posting[q].count];
    undefine cq_bus[q].write[cq_bus[q].count];
  end;
end;

ruleset q: queue_t do
  rule "SQ delete completes"
    controller_mode = CTRL_READY
    & sq_register[q].deleting
    & sq_register[q].inflight = 0
  ==>
  begin
    if controller_holds(q) then
      error "SQ delete completed while the controller holds a command of it";
    end;
    sq_register[q].active := false;
    sq_register[q].deleting := false;
    sq_register[q].tail := 0;
    sq_register[q].head := 0;

    -- drop the entries never fetched, which the host treats as aborted
    for c: cid_t do
      if command[q][c].state = CMD_SUBMITTED & !command[q][c].fetched then
        free_command(q, c);
      end;
    end;
    for s: sq_slot_t do
      sq_memory[q][s].fresh := false;
      undefine sq_memory[q][s].cid;
    end;
    host_sq[q].state := SQ_DELETED;
    host_sq[q].tail := 0;
    host_sq[q].head_view := 0;
  end;
end;

rule "drain ends and the controller is cleared"
  controller_mode = CTRL_DRAINING
  & forall f: fetch_slot_t do !fetch[f].busy end
  & forall q: queue_t do posting[q].count = 0 end
  & forall t: tag_t do
      forall p: page_t do tag[t].segment[p] != SEG_ISSUED end
    end
==>
begin
  if !bus_quiet() then
    error "controller cleared with a host transfer in flight";
  end;
  clear_controller();
  controller_mode := CTRL_DISABLED;
end;

-- properties

-- A posting tag may outlive its command, because the host can consume the
-- entry before the write response returns.
function tag_owns_command(t: tag_t): boolean;
begin
  return tag[t].state = TAG_DATA | tag[t].state = TAG_STAGED;
end;

invariant "a tag holds exactly one outstanding command"
  forall t: tag_t do
    tag_owns_command(t)
    -> command[tag[t].queue][tag[t].cid].state = CMD_SUBMITTED
       & command[tag[t].queue][tag[t].cid].fetched
       & forall u: tag_t do
           u != t & tag_owns_command(u)
           -> !(tag[u].queue = tag[t].queue & tag[u].cid = tag[t].cid)
         end
  end;

invariant "fetched commands never exceed the room in their CQ"
  FETCH_CREDIT
  -> forall q: queue_t do
       cq_distance(cq_register[q].tail, cq_register[q].head) + cq_register[q].unposted <= CQ_ENTRIES - 1
     end;

liveness "every command of the last queue can complete"
  forall c: cid_t do command[QUEUES-1][c].state = CMD_FREE end;

liveness "a controller reset drains"
  controller_mode != CTRL_DRAINING;

cover "CQ full with a completion staged"
  FETCH_CREDIT
  | exists t: tag_t do
      tag[t].state = TAG_STAGED & cq_room(tag[t].queue) = 0
    end;

cover "fetch held back for want of CQ room"
  !FETCH_CREDIT
  | exists q: queue_t do
      fetch_wanted(q) & cq_room(q) <= cq_register[q].unposted
    end;

cover "two data writes in flight"
  TAGS * PAGES < 2
  | exists t: tag_t do
      exists u: tag_t do
        exists p: page_t do
          exists r: page_t do
            (t != u | p != r)
            & data_bus[t][p].state != BUS_IDLE
            & data_bus[u][r].state != BUS_IDLE
          end
        end
      end
    end;

cover "CQ wrapped"
  exists q: queue_t do cq_register[q].phase = 0 end;

-- With two CQ entries the credit allows one entry per fetch.
cover "fetch of more than one entry"
  FETCH_MAX = 1
  | FETCH_CREDIT & CQ_ENTRIES = 2
  | exists f: fetch_slot_t do fetch[f].busy & fetch[f].count > 1 end;

cover "host released an entry before its write response"
  exists q: queue_t do
    cq_bus[q].count > 0 & cq_memory[q][cq_bus[q].write[0].slot].state = ENTRY_FREE
    & cq_bus[q].write[0].state = BUS_RESPONSE
  end;

cover "reset with a data burst in flight"
  !ALLOW_RESET
  | controller_mode = CTRL_DRAINING
  & exists t: tag_t do
      exists p: page_t do data_bus[t][p].state != BUS_IDLE end
    end;

cover "delete pending with an entry of its SQ in the fetch buffer"
  !ALLOW_DELETE
  | exists i: buffer_index_t do
      i < buffer_count & sq_register[fetch_buffer[i].queue].deleting
    end;

cover "SQ deleted"
  !ALLOW_DELETE
  | exists q: queue_t do host_sq[q].state = SQ_DELETED end;

cover "CQ head past the reserved tail ignored"
  !ALLOW_BAD_DOORBELL | invalid_doorbell;
