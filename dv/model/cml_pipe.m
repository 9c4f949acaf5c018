-- SIZE
const
  SETS: 2;          -- set 0 takes the colliding lines, set 1 one line of its own
  LINES: 4;         -- lines 0 to 2 map to set 0, line 3 to set 1
  WAYS: 2;
  IDS: 2;
  MSHRS: 2;
  LIST_DEPTH: 2;    -- waiting requests per MSHR, merge full at this count
  WBQ_ENTRIES: 2;
  OPQ_DEPTH: 5;
  READS_PER_ID: 2;
  MAX_READS: 2;
  PIPE_SLOTS: 2;    -- passes past I and not past W
  W_NORMAL: 3;
  W_LONG: 5;
  TRACKED: 0;       -- the only line whose writes change its data
  REQUESTS: 3;      -- requests in one run
  IDLE_BOUND: 2;    -- drain cycles in a row that change nothing

  -- Decisions that the checks depend on. Each is true in the specification.
  STREAM_AFTER_CLAIM: true;   -- first stream op only once the claim is visible to issue
  PIN_BEATS_B: true;          -- a pin and a B in one cycle keep the entry

type
  set_t: 0..SETS-1;
  line_t: 0..LINES-1;
  way_t: 0..WAYS-1;
  id_t: scalarset(IDS);
  mshr_t: 0..MSHRS-1;
  wbq_t: 0..WBQ_ENTRIES-1;
  slot_t: 0..PIPE_SLOTS-1;
  bit_t: 0..1;
  age_t: 0..W_LONG;
  list_count_t: 0..LIST_DEPTH;
  opq_count_t: 0..OPQ_DEPTH;
  read_count_t: 0..READS_PER_ID;
  idle_t: 0..IDLE_BOUND;
  budget_t: 0..REQUESTS;

  line_state_t: enum { INVALID, CLEAN, DIRTY };
  req_kind_t: enum { RD, WR_FULL, WR_PART };
  write_t: enum { FULL_0, FULL_1, PARTIAL };
  outcome_t: enum { ATTACH, HIT, MISS };
  op_kind_t: enum { OP_READ, OP_WRITE, OP_RMW, OP_VICTIM, OP_FENCE };

  way_rec: record
    state: line_state_t;
    line: line_t;
    data: bit_t;
  end;

  request_rec: record
    valid: boolean;
    kind: req_kind_t;
    line: line_t;
    data: bit_t;      -- written value, or the XOR mask of a partial write
    seq: bit_t;
  end;

  pass_rec: record
    valid: boolean;
    age: age_t;       -- cycles since I
    long: boolean;
    kind: req_kind_t;
    line: line_t;
    id: id_t;
    seq: bit_t;
    expect: bit_t;    -- ghost: newest data at the read's pass
    data: bit_t;
    outcome: outcome_t;
    way: way_t;       -- hit way, reserved way or victim
    mshr: mshr_t;     -- MSHR attached to
    victim_dirty: boolean;
    victim_line: line_t;
    from_wbq: boolean;
    wbq: wbq_t;       -- entry pinned at T1
  end;

  wait_rec: record
    kind: req_kind_t;
    id: id_t;
    seq: bit_t;
    expect: bit_t;
    data: bit_t;
  end;

  mshr_rec: record
    valid: boolean;
    line: line_t;
    way: way_t;
    from_wbq: boolean;
    wbq: wbq_t;
    vop_done: boolean;
    filled: boolean;
    streaming: boolean;   -- o_stream_valid
    count: list_count_t;
    list: array [0..LIST_DEPTH-1] of wait_rec;
  end;

  wbq_rec: record
    valid: boolean;
    line: line_t;
    data: bit_t;
    landed: boolean;
    sent: boolean;
    bdone: boolean;
    forward: boolean;
    pinned: boolean;
    waits: boolean;
    after: wbq_t;
  end;

  op_rec: record
    kind: op_kind_t;
    set: set_t;
    way: way_t;
    id: id_t;
    seq: bit_t;
    expect: bit_t;
    data: bit_t;
    wbq: wbq_t;
    has_mshr: boolean;
    mshr: mshr_t;
  end;

var
  -- CACHE
  even: boolean;
  tags: array [set_t] of array [way_t] of way_rec;
  pipe: array [slot_t] of pass_rec;
  mshr: array [mshr_t] of mshr_rec;
  wbq: array [wbq_t] of wbq_rec;
  opq: array [0..OPQ_DEPTH-1] of op_rec;
  opq_count: opq_count_t;
  pending_miss: array [id_t] of boolean;

  -- REQUESTERS
  head: array [id_t] of request_rec;
  reads: array [id_t] of array [0..READS_PER_ID-1] of bit_t;   -- sequence bits, oldest first
  read_count: array [id_t] of read_count_t;

  -- MEMORY
  mem: array [line_t] of bit_t;
  r_flight: array [mshr_t] of boolean;
  r_data: array [mshr_t] of bit_t;
  w_flight: array [wbq_t] of boolean;

  -- GHOST
  newest: array [line_t] of bit_t;
  budget: budget_t;
  draining: boolean;
  idle_cycles: idle_t;

-- QUERIES
function set_of(l: line_t): set_t;
begin
  if l = LINES - 1 & SETS = 2 then return SETS - 1; endif;
  return 0;
end;

function total_reads(): 0..IDS*READS_PER_ID;
var n: 0..IDS*READS_PER_ID;
begin
  n := 0;
  for i: id_t do n := n + read_count[i]; endfor;
  return n;
end;

function busy_count(): 0..PIPE_SLOTS;
var n: 0..PIPE_SLOTS;
begin
  n := 0;
  for p: slot_t do
    if pipe[p].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function set_busy(s: set_t): boolean;
begin
  return exists p: slot_t do pipe[p].valid & set_of(pipe[p].line) = s endexists;
end;

function set_streaming(s: set_t): boolean;
begin
  return exists m: mshr_t do
    mshr[m].valid & mshr[m].streaming & set_of(mshr[m].line) = s
  endexists;
end;

function reserved(s: set_t; w: way_t): boolean;
begin
  return exists m: mshr_t do
    mshr[m].valid & set_of(mshr[m].line) = s & mshr[m].way = w
  endexists;
end;

function mshr_count_free(): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if !mshr[m].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function wbq_count_free(): 0..WBQ_ENTRIES;
var n: 0..WBQ_ENTRIES;
begin
  n := 0;
  for e: wbq_t do
    if !wbq[e].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function lowest_free_mshr(): mshr_t;
begin
  for m: mshr_t do
    if !mshr[m].valid then return m; endif;
  endfor;
  error "no free MSHR at allocation";
end;

function lowest_free_wbq(): wbq_t;
begin
  for e: wbq_t do
    if !wbq[e].valid then return e; endif;
  endfor;
  error "no free WBQ entry at allocation";
end;

function slot_free(): boolean;
begin
  return even & !exists p: slot_t do pipe[p].valid & pipe[p].age = 2 & pipe[p].long endexists;
end;

function quiescent(): boolean;
begin
  if total_reads() != 0 | opq_count != 0 then return false; endif;
  for i: id_t do
    if head[i].valid then return false; endif;
  endfor;
  for p: slot_t do
    if pipe[p].valid then return false; endif;
  endfor;
  for m: mshr_t do
    if mshr[m].valid | r_flight[m] then return false; endif;
  endfor;
  for e: wbq_t do
    if wbq[e].valid | w_flight[e] then return false; endif;
  endfor;
  return true;
end;

-- ISSUE HOLDS
function held(id: id_t): boolean;
var l: line_t;
    s: set_t;
    busy: 0..PIPE_SLOTS;
begin
  l := head[id].line;
  s := set_of(l);
  busy := busy_count();

  if set_busy(s) | set_streaming(s) then return true; endif;
  if head[id].kind = RD & pending_miss[id] then return true; endif;
  if exists m: mshr_t do mshr[m].valid & mshr[m].line = l & mshr[m].count = LIST_DEPTH endexists
  then
    return true;
  endif;
  if forall w: way_t do reserved(s, w) endforall then return true; endif;

  if head[id].kind != WR_FULL & mshr_count_free() < busy + 1 then return true; endif;
  if wbq_count_free() < busy + 1 then return true; endif;
  if OPQ_DEPTH - opq_count < 2 * busy + 3 then return true; endif;
  return false;
end;

function can_issue(id: id_t): boolean;
begin
  return head[id].valid & !held(id);
end;

-- HELPERS
procedure push_op(kind: op_kind_t; s: set_t; w: way_t; var count: opq_count_t);
begin
  if count = OPQ_DEPTH then error "data-op queue overflow"; endif;
  undefine opq[count];
  opq[count].kind := kind;
  opq[count].set := s;
  opq[count].way := w;
  opq[count].has_mshr := false;
  count := count + 1;
end;

procedure remove_read(id: id_t);
begin
  if read_count[id] = 2 then reads[id][0] := reads[id][1]; endif;
  undefine reads[id][read_count[id]-1];
  read_count[id] := read_count[id] - 1;
end;

procedure free_wbq_entry(e: wbq_t);
begin
  undefine wbq[e];
  wbq[e].valid := false;
end;

-- T1
-- Tags, MSHR CAM and WBQ CAM are read from registered state. No tag row is written in the
-- cycle before T1 because W falls on odd cycles only.
procedure stage_t1(p: slot_t; v: way_t; var pin_valid: boolean; var pin_idx: wbq_t);
var s: set_t;
    l: line_t;
    found: boolean;
begin
  l := pipe[p].line;
  s := set_of(l);
  pipe[p].long := false;

  found := false;
  for m: mshr_t do
    if mshr[m].valid & mshr[m].line = l then
      found := true;
      pipe[p].outcome := ATTACH;
      pipe[p].mshr := m;
      pipe[p].way := mshr[m].way;
    endif;
  endfor;

  if !found then
    for w: way_t do
      if tags[s][w].state != INVALID & tags[s][w].line = l & !reserved(s, w) then
        found := true;
        pipe[p].outcome := HIT;
        pipe[p].way := w;
      endif;
    endfor;
  endif;

  if !found then
    pipe[p].outcome := MISS;
    pipe[p].way := v;
    pipe[p].victim_dirty := tags[s][v].state = DIRTY;
    if tags[s][v].state != INVALID then pipe[p].victim_line := tags[s][v].line; endif;
    pipe[p].long := exists w: way_t do tags[s][w].state = DIRTY & !reserved(s, w) endexists;
    pipe[p].from_wbq := false;
    if pipe[p].kind != WR_FULL then
      for e: wbq_t do
        if wbq[e].valid & wbq[e].line = l & wbq[e].forward then
          pipe[p].from_wbq := true;
          pipe[p].wbq := e;
          pin_valid := true;
          pin_idx := e;
        endif;
      endfor;
    endif;
  endif;

  if pipe[p].kind = RD & pipe[p].outcome != HIT then
    if pending_miss[pipe[p].id] then error "second pending miss for one ID"; endif;
    pending_miss[pipe[p].id] := true;
  endif;
end;

-- W
procedure stage_w(p: slot_t; var count: opq_count_t; var new_mshr: boolean;
                  var new_mshr_idx: mshr_t; var new_wbq: boolean; var new_wbq_idx: wbq_t;
                  mshr_freeing: boolean; freeing_idx: mshr_t);
var s: set_t;
    l: line_t;
    v: way_t;
    m: mshr_t;
    e: wbq_t;
    n: list_count_t;
begin
  l := pipe[p].line;
  s := set_of(l);
  v := pipe[p].way;

  switch pipe[p].outcome
  case ATTACH:
    m := pipe[p].mshr;
    if !mshr[m].valid | mshr[m].line != l then error "attach to an MSHR that has gone"; endif;
    if mshr_freeing & freeing_idx = m then error "attach in the cycle its MSHR frees"; endif;
    n := mshr[m].count;
    if n = LIST_DEPTH then error "attach to a full MSHR"; endif;
    undefine mshr[m].list[n];
    mshr[m].list[n].kind := pipe[p].kind;
    mshr[m].list[n].id := pipe[p].id;
    if pipe[p].kind = RD then
      mshr[m].list[n].seq := pipe[p].seq;
      mshr[m].list[n].expect := pipe[p].expect;
    else
      mshr[m].list[n].data := pipe[p].data;
      tags[s][v].state := DIRTY;
    endif;
    mshr[m].count := n + 1;

  case HIT:
    if pipe[p].kind = RD then
      push_op(OP_READ, s, v, count);
      opq[count-1].id := pipe[p].id;
      opq[count-1].seq := pipe[p].seq;
      opq[count-1].expect := pipe[p].expect;
    else
      if pipe[p].kind = WR_FULL then
        push_op(OP_WRITE, s, v, count);
      else
        push_op(OP_RMW, s, v, count);
      endif;
      opq[count-1].data := pipe[p].data;
      tags[s][v].state := DIRTY;
    endif;

  case MISS:
    -- VICTIM
    if pipe[p].victim_dirty then
      e := lowest_free_wbq();
      new_wbq := true;
      new_wbq_idx := e;
      undefine wbq[e];
      wbq[e].valid := true;
      wbq[e].line := pipe[p].victim_line;
      wbq[e].landed := false;
      wbq[e].sent := false;
      wbq[e].bdone := false;
      wbq[e].forward := true;
      wbq[e].pinned := false;
      wbq[e].waits := false;
      for o: wbq_t do
        if o != e & wbq[o].valid & wbq[o].line = pipe[p].victim_line then
          wbq[o].forward := false;
          if !wbq[o].bdone then
            if wbq[e].waits then error "three write-backs of one line"; endif;
            wbq[e].waits := true;
            wbq[e].after := o;
          endif;
        endif;
      endfor;
      push_op(OP_VICTIM, s, v, count);
      opq[count-1].wbq := e;
    elsif pipe[p].kind != WR_FULL then
      push_op(OP_FENCE, s, v, count);
    endif;

    tags[s][v].line := l;
    if pipe[p].kind = WR_FULL then
      push_op(OP_WRITE, s, v, count);
      opq[count-1].data := pipe[p].data;
      tags[s][v].state := DIRTY;
    else
      -- ALLOCATE
      m := lowest_free_mshr();
      new_mshr := true;
      new_mshr_idx := m;
      opq[count-1].has_mshr := true;
      opq[count-1].mshr := m;
      undefine mshr[m];
      mshr[m].valid := true;
      mshr[m].line := l;
      mshr[m].way := v;
      mshr[m].vop_done := false;
      mshr[m].filled := false;
      mshr[m].streaming := false;
      mshr[m].count := 1;
      mshr[m].list[0].kind := pipe[p].kind;
      mshr[m].list[0].id := pipe[p].id;
      if pipe[p].kind = RD then
        mshr[m].list[0].seq := pipe[p].seq;
        mshr[m].list[0].expect := pipe[p].expect;
        tags[s][v].state := CLEAN;
      else
        mshr[m].list[0].data := pipe[p].data;
        tags[s][v].state := DIRTY;
      endif;
      mshr[m].from_wbq := pipe[p].from_wbq;
      if pipe[p].from_wbq then
        mshr[m].wbq := pipe[p].wbq;
        if !wbq[pipe[p].wbq].valid | !wbq[pipe[p].wbq].pinned then
          error "fill source lost between T1 and W";
        endif;
      else
        -- AR at W. Memory reads the line as the AR arrives, the earliest it can.
        if r_flight[m] then error "AR for an MSHR with a fill in flight"; endif;
        r_flight[m] := true;
        r_data[m] := mem[l];
      endif;
    endif;
  endswitch;
end;

-- DATA OP
procedure data_op(var retire: boolean; var retire_idx: mshr_t; var land: boolean;
                  var land_idx: wbq_t);
var op: op_rec;
begin
  op := opq[0];
  for i: 0..OPQ_DEPTH-2 do opq[i] := opq[i+1]; endfor;
  undefine opq[OPQ_DEPTH-1];
  opq_count := opq_count - 1;

  switch op.kind
  case OP_READ:
    if read_count[op.id] = 0 then error "R with no read outstanding"; endif;
    if reads[op.id][0] != op.seq then error "R out of order within its ID"; endif;
    if tags[op.set][op.way].data != op.expect then error "read returned stale data"; endif;
    remove_read(op.id);
  case OP_WRITE:
    tags[op.set][op.way].data := op.data;
  case OP_RMW:
    if op.data = 1 then tags[op.set][op.way].data := 1 - tags[op.set][op.way].data; endif;
  case OP_VICTIM:
    if !wbq[op.wbq].valid | wbq[op.wbq].landed then error "victim data not expected"; endif;
    wbq[op.wbq].data := tags[op.set][op.way].data;
    land := true;
    land_idx := op.wbq;
  endswitch;

  if op.has_mshr then
    if !mshr[op.mshr].valid | mshr[op.mshr].vop_done then
      error "victim op retire not expected by its MSHR";
    endif;
    retire := true;
    retire_idx := op.mshr;
  endif;
end;

-- REQUESTERS
ruleset id: id_t; l: line_t do
  rule "read request"
    !draining & budget > 0 & !head[id].valid & read_count[id] < READS_PER_ID
    & total_reads() < MAX_READS
  ==>
  begin
    budget := budget - 1;
    head[id].valid := true;
    head[id].kind := RD;
    head[id].line := l;
    if read_count[id] = 0 then
      head[id].seq := 0;
    else
      head[id].seq := 1 - reads[id][read_count[id]-1];
    endif;
    reads[id][read_count[id]] := head[id].seq;
    read_count[id] := read_count[id] + 1;
  end;

  ruleset w: write_t do
    rule "write request"
      !draining & budget > 0 & !head[id].valid & (w != FULL_1 | l = TRACKED)
    ==>
    begin
      budget := budget - 1;
      head[id].valid := true;
      if w = PARTIAL then head[id].kind := WR_PART; else head[id].kind := WR_FULL; endif;
      head[id].line := l;
      if w = FULL_1 | w = PARTIAL & l = TRACKED then head[id].data := 1; else head[id].data := 0; endif;
    end;
  endruleset;
endruleset;

-- CLOCK
-- One firing is one clock cycle. The parameters are the inputs of the cycle: which ready
-- request the round robin favours, which R and B the memory returns, RREADY of the slave
-- port and the replacement choice.
function victim_ok(v: way_t): boolean;
var s: set_t;
begin
  for p: slot_t do
    if pipe[p].valid & pipe[p].age = 1 then
      s := set_of(pipe[p].line);
      if reserved(s, v) then return false; endif;
      if tags[s][v].state = INVALID then return true; endif;
      return !exists w: way_t do tags[s][w].state = INVALID & !reserved(s, w) endexists;
    endif;
  endfor;
  return v = 0;
end;

function r_ready(m: mshr_t): boolean;
begin
  return mshr[m].valid & !mshr[m].from_wbq & !mshr[m].filled & mshr[m].vop_done;
end;

function first_r(): 0..MSHRS;
begin
  for m: mshr_t do
    if r_flight[m] & r_ready(m) then return m; endif;
  endfor;
  return MSHRS;
end;

function first_b(): 0..WBQ_ENTRIES;
begin
  for e: wbq_t do
    if w_flight[e] then return e; endif;
  endfor;
  return WBQ_ENTRIES;
end;

ruleset pick: id_t; rdel: 0..MSHRS; bdel: 0..WBQ_ENTRIES; rready: boolean; v: way_t do
  rule "cycle"
    (rdel = MSHRS | r_flight[rdel] & r_ready(rdel))
    & (bdel = WBQ_ENTRIES | w_flight[bdel])
    & (rready | opq_count > 0 & opq[0].kind = OP_READ)
    & victim_ok(v)
    & (!draining | rdel = first_r() & bdel = first_b() & rready)
  ==>
  var count: opq_count_t;
      busy: 0..PIPE_SLOTS;
      issue: boolean;
      issue_id: id_t;
      pin_valid: boolean;
      pin_idx: wbq_t;
      retire: boolean;
      retire_idx: mshr_t;
      land: boolean;
      land_idx: wbq_t;
      unpin: boolean;
      unpin_idx: wbq_t;
      fill_way_valid: boolean;
      fill_set: set_t;
      fill_way: way_t;
      stream: boolean;
      stream_idx: mshr_t;
      freeing: boolean;
      claim: boolean;
      claim_idx: mshr_t;
      new_mshr: boolean;
      new_mshr_idx: mshr_t;
      new_wbq: boolean;
      new_wbq_idx: wbq_t;
      req: wait_rec;
      b_entry: wbq_t;
      slot: slot_t;
      s: set_t;
      old_tags: array [set_t] of array [way_t] of way_rec;
      old_pipe: array [slot_t] of pass_rec;
      old_mshr: array [mshr_t] of mshr_rec;
      old_wbq: array [wbq_t] of wbq_rec;
      old_opq: array [0..OPQ_DEPTH-1] of op_rec;
      old_head: array [id_t] of request_rec;
      old_r_flight: array [mshr_t] of boolean;
      old_w_flight: array [wbq_t] of boolean;
  begin
    old_tags := tags;
    old_pipe := pipe;
    old_mshr := mshr;
    old_wbq := wbq;
    old_opq := opq;
    old_head := head;
    old_r_flight := r_flight;
    old_w_flight := w_flight;
    busy := busy_count();
    count := opq_count;
    pin_valid := false;
    retire := false;
    land := false;
    unpin := false;
    fill_way_valid := false;
    stream := false;
    freeing := false;
    claim := false;
    new_mshr := false;
    new_wbq := false;
    issue := false;

    -- ISSUE, from registered state
    if slot_free() then
      if can_issue(pick) then
        issue := true;
        issue_id := pick;
      else
        for i: id_t do
          if can_issue(i) then
            issue := true;
            issue_id := i;
          endif;
        endfor;
      endif;
    endif;

    -- MSHR COMPLETION, from registered state
    for m: mshr_t do
      if mshr[m].valid & mshr[m].streaming & !set_busy(set_of(mshr[m].line))
         & OPQ_DEPTH - opq_count >= 2 * busy + 1 then
        stream := true;
        stream_idx := m;
      endif;
    endfor;
    if !exists m: mshr_t do mshr[m].valid & mshr[m].streaming endexists then
      for m: mshr_t do
        if mshr[m].valid & mshr[m].filled & !claim then
          claim := true;
          claim_idx := m;
          if !STREAM_AFTER_CLAIM & !set_busy(set_of(mshr[m].line))
             & OPQ_DEPTH - opq_count >= 2 * busy + 1 then
            stream := true;
            stream_idx := m;
          endif;
        endif;
      endfor;
    endif;
    if stream then
      freeing := mshr[stream_idx].count = 1;
    endif;

    -- MSHR FILLS
    if rdel != MSHRS then
      tags[set_of(mshr[rdel].line)][mshr[rdel].way].data := r_data[rdel];
      fill_way_valid := true;
      fill_set := set_of(mshr[rdel].line);
      fill_way := mshr[rdel].way;
      r_flight[rdel] := false;
      undefine r_data[rdel];
      mshr[rdel].filled := true;
    endif;
    for m: mshr_t do
      -- One fill write per cycle, and a memory beat goes first.
      if mshr[m].valid & mshr[m].from_wbq & !mshr[m].filled & mshr[m].vop_done
         & wbq[mshr[m].wbq].landed & !fill_way_valid then
        if !wbq[mshr[m].wbq].pinned | wbq[mshr[m].wbq].line != mshr[m].line then
          error "forward from a lost entry";
        endif;
        tags[set_of(mshr[m].line)][mshr[m].way].data := wbq[mshr[m].wbq].data;
        fill_way_valid := true;
        fill_set := set_of(mshr[m].line);
        fill_way := mshr[m].way;
        unpin := true;
        unpin_idx := mshr[m].wbq;
        mshr[m].filled := true;
      endif;
    endfor;

    -- DATA OP, head of the queue
    if opq_count > 0 & (rready | opq[0].kind != OP_READ) then
      if fill_way_valid & opq[0].set = fill_set & opq[0].way = fill_way then
        error "data op and fill on one way in one cycle";
      endif;
      data_op(retire, retire_idx, land, land_idx);
      count := count - 1;
    endif;

    -- PIPELINE
    if exists a: slot_t do exists b: slot_t do
         a != b & pipe[a].valid & pipe[b].valid & pipe[a].age = pipe[b].age endexists endexists
    then
      error "two passes in one stage";
    endif;
    if exists a: slot_t do exists b: slot_t do
         a != b & pipe[a].valid & pipe[b].valid
         & (pipe[a].age = W_NORMAL & !pipe[a].long | pipe[a].age = W_LONG)
         & (pipe[b].age = W_NORMAL & !pipe[b].long | pipe[b].age = W_LONG) endexists endexists
    then
      error "two passes in W in one cycle";
    endif;
    for p: slot_t do
      if pipe[p].valid & pipe[p].age = 1 then
        stage_t1(p, v, pin_valid, pin_idx);
      endif;
    endfor;
    for p: slot_t do
      if pipe[p].valid & (pipe[p].age = W_NORMAL & !pipe[p].long | pipe[p].age = W_LONG) then
        stage_w(p, count, new_mshr, new_mshr_idx, new_wbq, new_wbq_idx, freeing, stream_idx);
        undefine pipe[p];
        pipe[p].valid := false;
      endif;
    endfor;

    -- STREAM OP after the pipeline ops of the cycle
    if stream then
      req := mshr[stream_idx].list[0];
      for i: 0..LIST_DEPTH-2 do mshr[stream_idx].list[i] := mshr[stream_idx].list[i+1]; endfor;
      undefine mshr[stream_idx].list[LIST_DEPTH-1];
      mshr[stream_idx].count := mshr[stream_idx].count - 1;
      s := set_of(mshr[stream_idx].line);
      if req.kind = RD then
        push_op(OP_READ, s, mshr[stream_idx].way, count);
        opq[count-1].id := req.id;
        opq[count-1].seq := req.seq;
        opq[count-1].expect := req.expect;
        if !pending_miss[req.id] then error "ID release without a pending miss"; endif;
        pending_miss[req.id] := false;
      else
        if req.kind = WR_FULL then
          push_op(OP_WRITE, s, mshr[stream_idx].way, count);
        else
          push_op(OP_RMW, s, mshr[stream_idx].way, count);
        endif;
        opq[count-1].data := req.data;
      endif;
      mshr[stream_idx].streaming := true;
      if mshr[stream_idx].count = 0 then
        undefine mshr[stream_idx];
        mshr[stream_idx].valid := false;
      endif;
    endif;
    if claim then
      mshr[claim_idx].streaming := true;
    endif;
    opq_count := count;

    -- VICTIM OP RETIRE AND LANDING, seen from the next cycle
    if retire then mshr[retire_idx].vop_done := true; endif;
    if land then wbq[land_idx].landed := true; endif;

    -- WRITE-BACKS
    if bdel != WBQ_ENTRIES then
      b_entry := bdel;
      if !wbq[b_entry].valid | !wbq[b_entry].sent | wbq[b_entry].bdone then
        error "B not expected by its entry";
      endif;
      mem[wbq[b_entry].line] := wbq[b_entry].data;
      w_flight[b_entry] := false;
      wbq[b_entry].bdone := true;
      for o: wbq_t do
        if wbq[o].valid & wbq[o].waits then
          if wbq[o].after = b_entry then
            wbq[o].waits := false;
            undefine wbq[o].after;
          endif;
        endif;
      endfor;
    endif;
    if pin_valid then
      if wbq[pin_idx].pinned then error "WBQ entry pinned twice"; endif;
      if !PIN_BEATS_B & bdel = pin_idx then
        -- the B frees the entry before the pin lands
      else
        wbq[pin_idx].pinned := true;
      endif;
    endif;
    if unpin then wbq[unpin_idx].pinned := false; endif;
    for e: wbq_t do
      if wbq[e].valid & wbq[e].bdone & !wbq[e].pinned then
        free_wbq_entry(e);
      endif;
    endfor;
    for e: wbq_t do
      if wbq[e].valid & wbq[e].landed & !wbq[e].sent & !wbq[e].waits
         & !(new_wbq & new_wbq_idx = e) & !(land & land_idx = e) then
        wbq[e].sent := true;
        w_flight[e] := true;
      endif;
    endfor;

    -- PIPELINE ADVANCE AND ISSUE
    for p: slot_t do
      if pipe[p].valid then pipe[p].age := pipe[p].age + 1; endif;
    endfor;
    if issue then
      if busy_count() = PIPE_SLOTS then error "more than two passes in flight"; endif;
      slot := 0;
      for p: slot_t do
        if !pipe[p].valid then slot := p; endif;
      endfor;
      undefine pipe[slot];
      pipe[slot].valid := true;
      pipe[slot].age := 1;
      pipe[slot].kind := head[issue_id].kind;
      pipe[slot].line := head[issue_id].line;
      pipe[slot].id := issue_id;
      if head[issue_id].kind = RD then
        pipe[slot].seq := head[issue_id].seq;
        pipe[slot].expect := newest[head[issue_id].line];
      else
        pipe[slot].data := head[issue_id].data;
        -- The pass is the point where a write becomes the newest data.
        if head[issue_id].kind = WR_FULL then
          newest[head[issue_id].line] := head[issue_id].data;
        elsif head[issue_id].data = 1 then
          newest[head[issue_id].line] := 1 - newest[head[issue_id].line];
        endif;
      endif;
      undefine head[issue_id];
      head[issue_id].valid := false;
    endif;

    even := !even;
    if draining & !quiescent() then
      if tags = old_tags & pipe = old_pipe & mshr = old_mshr & wbq = old_wbq & opq = old_opq
         & head = old_head & r_flight = old_r_flight & w_flight = old_w_flight then
        if idle_cycles = IDLE_BOUND then error "drain stands still"; endif;
        idle_cycles := idle_cycles + 1;
      else
        idle_cycles := 0;
      endif;
    endif;
  end;
endruleset;

-- DRAIN
-- Once the requesters stop and memory answers at once, every cycle must change the state
-- until the cache is at rest. A drain that stands still is a deadlock.
rule "start drain"
  !draining
==>
begin
  draining := true;
  idle_cycles := 0;
end;

-- INITIAL STATE
-- A warm start has the tracked line dirty with new data in way 0 and another line clean in
-- way 1 of each set, so short runs reach evictions.
ruleset warm: boolean do
startstate
begin
  even := true;
  for s: set_t do
    for w: way_t do
      undefine tags[s][w];
      tags[s][w].state := INVALID;
    endfor;
  endfor;
  for p: slot_t do
    undefine pipe[p];
    pipe[p].valid := false;
  endfor;
  for m: mshr_t do
    undefine mshr[m];
    mshr[m].valid := false;
    r_flight[m] := false;
    undefine r_data[m];
  endfor;
  for e: wbq_t do
    free_wbq_entry(e);
    w_flight[e] := false;
  endfor;
  for i: 0..OPQ_DEPTH-1 do undefine opq[i]; endfor;
  opq_count := 0;
  for i: id_t do
    pending_miss[i] := false;
    undefine head[i];
    head[i].valid := false;
    undefine reads[i];
    read_count[i] := 0;
  endfor;
  for l: line_t do
    mem[l] := 0;
    newest[l] := 0;
  endfor;
  if warm then
    tags[0][0].state := DIRTY;
    tags[0][0].line := TRACKED;
    tags[0][0].data := 1;
    newest[TRACKED] := 1;
    tags[0][1].state := CLEAN;
    tags[0][1].line := 1;
    tags[0][1].data := 0;
    if SETS = 2 then
      tags[SETS-1][0].state := CLEAN;
      tags[SETS-1][0].line := LINES - 1;
      tags[SETS-1][0].data := 0;
    endif;
  endif;
  budget := REQUESTS;
  draining := false;
  undefine idle_cycles;
end;
endruleset;

-- PROPERTIES
invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    a != b & mshr[a].valid & mshr[b].valid -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "one way per line"
  forall s: set_t do forall a: way_t do forall b: way_t do
    a != b & tags[s][a].state != INVALID & tags[s][b].state != INVALID
    -> tags[s][a].line != tags[s][b].line
  endforall endforall endforall;

invariant "one forward source per line"
  forall a: wbq_t do forall b: wbq_t do
    a != b & wbq[a].valid & wbq[b].valid & wbq[a].line = wbq[b].line
    -> !(wbq[a].forward & wbq[b].forward)
  endforall endforall;

invariant "R only for an MSHR that waits on memory"
  forall m: mshr_t do
    r_flight[m] -> mshr[m].valid & !mshr[m].from_wbq & !mshr[m].filled
  endforall;

invariant "newest data kept at rest"
  quiescent() ->
    forall l: line_t do
      (exists w: way_t do
         tags[set_of(l)][w].state = DIRTY & tags[set_of(l)][w].line = l
         & tags[set_of(l)][w].data = newest[l]
       endexists)
      | mem[l] = newest[l]
        & forall w: way_t do
            tags[set_of(l)][w].state != INVALID & tags[set_of(l)][w].line = l
            -> tags[set_of(l)][w].data = newest[l]
          endforall
    endforall;
