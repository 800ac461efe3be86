-- Edayur-NTB lock stage and synchronization-memory pipeline, one rule firing per clock cycle

const
  -- pipeline under check, one per run
  LOCK_PART: true;
  SYNC_PART: false;

  -- rules under check, each cleared in turn by run.sh
  COMPARE_SEES_UPDATE: true;
  PARK_BEHIND_PARKED: true;
  EXIT_WAITS_FOR_LINE: true;
  ADMIT_BEFORE_COMPARE: true;
  RESULT_BYPASS: true;
  FULL_WRITE_WAITS_RMW: true;
  NP_AFTER_LOCAL_WRITES: true;

  -- mixed writes and atomics, else FetchAdd streams only
  SYNC_MIXED: true;
  -- mixed program with host A on word 1, so host B's full write of word 0 meets
  -- read-modify-writes of the other word
  SYNC_CROSS_WORD: false;

  REQS: 5;
  LINES: 3;
  LOCKS: 2;
  SIDE: 3;
  CROSSING: 2;

  OPS: 3;
  WORDS: 2;

type
  -- lock stage
  req_id_t: 0..REQS - 1;
  line_t: 0..LINES - 1;
  lock_id_t: 0..LOCKS - 1;
  side_idx_t: 0..SIDE - 1;
  req_stage_t: enum {R_NONE, R_CQ, R_CMP, R_UPD, R_SQ, R_HELD, R_DONE};
  lock_req_t: record
    stage: req_stage_t;
    atomic: boolean;
    line: line_t;
  end;
  lock_entry_t: record
    valid: boolean;
    line: line_t;
    owner: req_id_t;
  end;
  -- 0 nothing, then an atomic to each line, then a read to each line
  arrival_t: 0..2 * LINES;

  -- synchronization memory
  host_t: 0..1;
  op_idx_t: 0..OPS - 1;
  port_t: 0..3;
  word_t: 0..WORDS - 1;
  value_t: 0..7;
  op_kind_t: enum {FULLW, PARTW, FETCHADD, READ};
  op_state_t: enum {O_WAIT, O_PRESENT, O_PIPE, O_DONE};
  op_t: record
    kind: op_kind_t;
    word: word_t;
    state: op_state_t;
    expect: value_t;
  end;
  stage_reg_t: record
    valid: boolean;
    host: host_t;
    idx: op_idx_t;
    data: value_t;
  end;

var
  -- lock stage
  reqs: array [req_id_t] of lock_req_t;
  next_req: 0..REQS;
  cmp_valid: boolean;
  cmp_id: req_id_t;
  cmp_from_side: boolean;
  upd_valid: boolean;
  upd_id: req_id_t;
  upd_park: boolean;
  side: array [side_idx_t] of req_id_t;
  side_count: 0..SIDE;
  locks: array [lock_id_t] of lock_entry_t;
  enq: 0..REQS;
  stamp: array [req_id_t] of 0..REQS;
  released_seq: array [line_t] of 0..REQS;

  -- synchronization memory, one bank
  ops: array [host_t] of array [op_idx_t] of op_t;
  mem: array [word_t] of value_t;
  serial: array [word_t] of value_t;
  d_reg: stage_reg_t;
  w_reg: stage_reg_t;
  w_word: word_t;
  w_result: value_t;
  rr: port_t;
  fetched: array [word_t] of array [value_t] of boolean;

----------------------------------------------------------------------------
-- lock stage helpers

function locked(l: line_t): boolean;
begin
  return exists e: lock_id_t do locks[e].valid & locks[e].line = l end;
end;

function free_locks(): 0..LOCKS;
var n: 0..LOCKS;
begin
  n := 0;
  for e: lock_id_t do
    if !locks[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function crossing_count(): 0..REQS;
var n: 0..REQS;
begin
  n := 0;
  for r: req_id_t do
    if reqs[r].stage = R_CQ then
      n := n + 1;
    end;
  end;
  return n;
end;

function crossing_head_valid(): boolean;
begin
  return exists r: req_id_t do reqs[r].stage = R_CQ end;
end;

function crossing_head(): req_id_t;
var h: req_id_t;
begin
  h := REQS - 1;
  for r: req_id_t do
    if reqs[r].stage = R_CQ & r < h then
      h := r;
    end;
  end;
  return h;
end;

-- atomic of the line in compare or update
function atomic_in_flight(l: line_t): boolean;
begin
  return (cmp_valid & reqs[cmp_id].atomic & reqs[cmp_id].line = l) |
         (upd_valid & !upd_park & reqs[upd_id].atomic & reqs[upd_id].line = l);
end;

-- a lock entry stays free after the grants in compare and update
function entry_left(): boolean;
var promised: 0..2;
begin
  promised := 0;
  if cmp_valid & reqs[cmp_id].atomic then
    promised := promised + 1;
  end;
  if upd_valid & !upd_park & reqs[upd_id].atomic then
    promised := promised + 1;
  end;
  return free_locks() > promised;
end;

-- request of the line parked or parking
function line_parked(l: line_t): boolean;
begin
  return (exists i: side_idx_t do i < side_count & reqs[side[i]].line = l end) |
         (upd_valid & upd_park & reqs[upd_id].line = l);
end;

-- every parked request is older than the crossing head, so no age compare is needed
function compare_parks(r: req_id_t; from_side: boolean): boolean;
var l: line_t;
begin
  l := reqs[r].line;
  return locked(l) |
         (COMPARE_SEES_UPDATE & upd_valid & !upd_park & reqs[upd_id].atomic & reqs[upd_id].line = l) |
         (PARK_BEHIND_PARKED & !from_side & line_parked(l));
end;

-- checks at the moment a request leaves the lock stage
procedure check_grant(r: req_id_t);
var l: line_t;
begin
  l := reqs[r].line;
  for x: req_id_t do
    if x != r & reqs[x].stage != R_NONE & reqs[x].line = l & reqs[x].atomic then
      assert reqs[x].stage != R_HELD "request granted while an atomic holds its line";
      if x < r then
        assert !(reqs[x].stage = R_CQ | reqs[x].stage = R_CMP | reqs[x].stage = R_SQ)
          "request passed an older atomic of its line";
      end;
    end;
  end;
  assert enq >= released_seq[l] "request stamped before the write of the atomic it follows";
end;

procedure lock_cycle(arrival: arrival_t; release: boolean; release_entry: lock_id_t);
var
  cmp_park: boolean;
  cmp_stall: boolean;
  exit_found: boolean;
  exit_slot: side_idx_t;
  next_side: 0..SIDE;
  next_locks: 0..LOCKS;
  cmp_free: boolean;
  r: req_id_t;
  head: req_id_t;
  admit: boolean;
begin
  -- compare stage decision
  cmp_park := false;
  cmp_stall := false;
  if cmp_valid then
    cmp_park := compare_parks(cmp_id, cmp_from_side);
    if cmp_park then
      cmp_stall := side_count + (upd_valid & upd_park ? 1 : 0) >= SIDE;
    elsif reqs[cmp_id].atomic then
      cmp_stall := free_locks() - (upd_valid & !upd_park & reqs[upd_id].atomic ? 1 : 0) = 0;
    end;
    assert !(ADMIT_BEFORE_COMPARE & cmp_stall) "compare stage stalled";
  end;

  -- oldest parked request of a free line
  exit_found := false;
  exit_slot := 0;
  for i: side_idx_t do
    if !exit_found & i < side_count then
      if !locked(reqs[side[i]].line) &
         !(EXIT_WAITS_FOR_LINE & atomic_in_flight(reqs[side[i]].line)) &
         !(ADMIT_BEFORE_COMPARE & reqs[side[i]].atomic & !entry_left()) &
         !(exists j: side_idx_t do j < i & reqs[side[j]].line = reqs[side[i]].line end) then
        exit_found := true;
        exit_slot := i;
      end;
    end;
  end;

  -- update stage
  if upd_valid then
    r := upd_id;
    if upd_park then
      side[side_count] := r;
      side_count := side_count + 1;
      reqs[r].stage := R_SQ;
    else
      check_grant(r);
      stamp[r] := enq;
      if reqs[r].atomic then
        for e: lock_id_t do
          if !locks[e].valid & reqs[r].stage = R_UPD then
            locks[e].valid := true;
            locks[e].line := reqs[r].line;
            locks[e].owner := r;
            reqs[r].stage := R_HELD;
          end;
        end;
        assert reqs[r].stage = R_HELD "no free lock entry at grant";
      else
        reqs[r].stage := R_DONE;
        undefine stamp[r];
      end;
    end;
    upd_valid := false;
    undefine upd_id;
    undefine upd_park;
  end;

  -- compare moves to update
  cmp_free := !cmp_valid;
  if cmp_valid & !cmp_stall then
    upd_valid := true;
    upd_id := cmp_id;
    upd_park := cmp_park;
    reqs[cmp_id].stage := R_UPD;
    cmp_valid := false;
    undefine cmp_id;
    undefine cmp_from_side;
    cmp_free := true;
  end;

  -- compare input, parked requests first
  if cmp_free then
    if exit_found then
      r := side[exit_slot];
      for i: side_idx_t do
        if i >= exit_slot & i < side_count - 1 then
          side[i] := side[i + 1];
        end;
      end;
      side_count := side_count - 1;
      undefine side[side_count];
      cmp_valid := true;
      cmp_id := r;
      cmp_from_side := true;
      reqs[r].stage := R_CMP;
    elsif crossing_head_valid() then
      head := crossing_head();
      admit := true;
      if ADMIT_BEFORE_COMPARE then
        next_side := side_count + (upd_valid & upd_park ? 1 : 0);
        admit := next_side + 1 <= SIDE;
        -- an atomic that will not park needs an entry not already promised
        if reqs[head].atomic & !locked(reqs[head].line) & !atomic_in_flight(reqs[head].line) then
          next_locks := LOCKS - free_locks();
          if upd_valid & !upd_park & reqs[upd_id].atomic then
            next_locks := next_locks + 1;
          end;
          admit := admit & next_locks < LOCKS;
        end;
      end;
      if admit then
        cmp_valid := true;
        cmp_id := head;
        cmp_from_side := false;
        reqs[head].stage := R_CMP;
      end;
    end;
  end;

  -- release, which numbers the atomic's write
  if release then
    r := locks[release_entry].owner;
    locks[release_entry].valid := false;
    undefine locks[release_entry].line;
    undefine locks[release_entry].owner;
    enq := enq + 1;
    released_seq[reqs[r].line] := enq;
    reqs[r].stage := R_DONE;
    undefine stamp[r];
  end;

  -- dispatch into the crossing queue
  if arrival != 0 then
    r := next_req;
    next_req := next_req + 1;
    reqs[r].stage := R_CQ;
    reqs[r].atomic := arrival <= LINES;
    reqs[r].line := (arrival - 1) % LINES;
  end;
end;

----------------------------------------------------------------------------
-- synchronization memory helpers

function is_posted(k: op_kind_t): boolean;
begin
  return k = FULLW | k = PARTW;
end;

function apply(k: op_kind_t; old: value_t): value_t;
begin
  switch k
  case FULLW:
    return 2;
  case PARTW:
    return (old % 4) + 4;
  case FETCHADD:
    return (old + 1) % 8;
  else
    return old;
  end;
end;

function port_of(h: host_t; k: op_idx_t): port_t;
begin
  return 2 * h + (is_posted(ops[h][k].kind) ? 0 : 1);
end;

-- port head
function port_head_valid(p: port_t): boolean;
begin
  return exists h: host_t do exists k: op_idx_t do
           port_of(h, k) = p & (ops[h][k].state = O_WAIT | ops[h][k].state = O_PRESENT)
         end end;
end;

function port_head_host(p: port_t): host_t;
begin
  return p / 2;
end;

function port_head_idx(p: port_t): op_idx_t;
var found: boolean;
    idx: op_idx_t;
    h: host_t;
begin
  found := false;
  idx := 0;
  h := p / 2;
  for k: op_idx_t do
    if !found & port_of(h, k) = p &
       (ops[h][k].state = O_WAIT | ops[h][k].state = O_PRESENT) then
      found := true;
      idx := k;
    end;
  end;
  return idx;
end;

function earlier_local_writes_granted(h: host_t; k: op_idx_t): boolean;
begin
  return forall j: op_idx_t do
           j >= k | !is_posted(ops[h][j].kind) |
           ops[h][j].state = O_PIPE | ops[h][j].state = O_DONE
         end;
end;

function grantable(p: port_t): boolean;
var h: host_t;
    k: op_idx_t;
begin
  if !port_head_valid(p) then
    return false;
  end;
  h := port_head_host(p);
  k := port_head_idx(p);
  if ops[h][k].state != O_PRESENT then
    return false;
  end;
  if NP_AFTER_LOCAL_WRITES & !is_posted(ops[h][k].kind) & !earlier_local_writes_granted(h, k) then
    return false;
  end;
  -- any read-modify-write in the data stage holds a full write back, whatever its word
  if FULL_WRITE_WAITS_RMW & ops[h][k].kind = FULLW & d_reg.valid then
    if ops[d_reg.host][d_reg.idx].kind != READ then
      return false;
    end;
  end;
  return true;
end;

procedure sync_cycle(present: array [port_t] of boolean);
var
  value: value_t;
  result: value_t;
  granted: boolean;
  p: port_t;
  h: host_t;
  k: op_idx_t;
  next_w: stage_reg_t;
  next_w_word: word_t;
  next_w_result: value_t;
  next_d: stage_reg_t;
  w_busy: boolean;
begin
  undefine next_w;
  next_w.valid := false;
  undefine next_w_word;
  undefine next_w_result;
  undefine next_d;
  next_d.valid := false;
  w_busy := w_reg.valid;

  -- data stage with result bypass
  if d_reg.valid then
    alias o: ops[d_reg.host][d_reg.idx] do
      value := d_reg.data;
      if RESULT_BYPASS & w_reg.valid & w_word = o.word then
        value := w_result;
      end;
      assert value = o.expect "access saw a stale word";
      if o.kind = FETCHADD & !SYNC_MIXED then
        assert !fetched[o.word][value] "two FetchAdds returned the same value";
        fetched[o.word][value] := true;
      end;
      result := apply(o.kind, value);
      if o.kind = READ | o.kind = FETCHADD then
        o.state := O_DONE;
      end;
      if o.kind = PARTW | o.kind = FETCHADD then
        next_w.valid := true;
        next_w.host := d_reg.host;
        next_w.idx := d_reg.idx;
        next_w_word := o.word;
        next_w_result := result;
      end;
    end;
  end;

  -- write-back owns the RAM port this cycle
  if w_reg.valid then
    mem[w_word] := w_result;
    alias o: ops[w_reg.host][w_reg.idx] do
      if o.kind = PARTW then
        o.state := O_DONE;
        undefine o.expect;
      end;
    end;
  end;

  -- round-robin grant over the four ports
  granted := false;
  if !w_busy then
    for i: port_t do
      p := (rr + i) % 4;
      if !granted & grantable(p) then
        granted := true;
        h := port_head_host(p);
        k := port_head_idx(p);
        alias o: ops[h][k] do
          if !is_posted(o.kind) then
            assert earlier_local_writes_granted(h, k) "local access overtook its host's earlier write";
          end;
          o.expect := serial[o.word];
          serial[o.word] := apply(o.kind, serial[o.word]);
          if o.kind = FULLW then
            mem[o.word] := apply(FULLW, mem[o.word]);
            o.state := O_DONE;
            undefine o.expect;
          else
            o.state := O_PIPE;
            next_d.valid := true;
            next_d.host := h;
            next_d.idx := k;
            next_d.data := mem[o.word];
          end;
        end;
        rr := (p + 1) % 4;
      end;
    end;
  end;

  -- retire the data stage op
  if d_reg.valid then
    alias o: ops[d_reg.host][d_reg.idx] do
      if o.state = O_DONE then
        undefine o.expect;
      end;
    end;
  end;

  -- ports raise valid and hold it until granted
  for q: port_t do
    if present[q] & port_head_valid(q) then
      h := port_head_host(q);
      k := port_head_idx(q);
      if ops[h][k].state = O_WAIT then
        ops[h][k].state := O_PRESENT;
      end;
    end;
  end;

  d_reg := next_d;
  w_reg := next_w;
  if next_w.valid then
    w_word := next_w_word;
    w_result := next_w_result;
  else
    undefine w_word;
    undefine w_result;
  end;
end;

----------------------------------------------------------------------------

ruleset arrival: arrival_t; release: boolean; release_entry: lock_id_t do
  rule "lock stage clock"
    LOCK_PART &
    (arrival = 0 | (next_req < REQS & crossing_count() < CROSSING)) &
    (!release | (locks[release_entry].valid &
                 reqs[locks[release_entry].owner].stage = R_HELD))
  ==>
  begin
    lock_cycle(arrival, release, release_entry);
  end;
end;

ruleset pa: boolean; na: boolean; pb: boolean; nb: boolean do
  rule "synchronization memory clock"
    SYNC_PART
  ==>
  var present: array [port_t] of boolean;
  begin
    present[0] := pa;
    present[1] := na;
    present[2] := pb;
    present[3] := nb;
    sync_cycle(present);
  end;
end;

startstate
begin
  -- lock stage
  for r: req_id_t do
    reqs[r].stage := R_NONE;
    undefine reqs[r].atomic;
    undefine reqs[r].line;
    undefine stamp[r];
  end;
  next_req := 0;
  cmp_valid := false;
  undefine cmp_id;
  undefine cmp_from_side;
  upd_valid := false;
  undefine upd_id;
  undefine upd_park;
  for i: side_idx_t do
    undefine side[i];
  end;
  side_count := 0;
  for e: lock_id_t do
    locks[e].valid := false;
    undefine locks[e].line;
    undefine locks[e].owner;
  end;
  enq := 0;
  for l: line_t do
    released_seq[l] := 0;
  end;

  -- synchronization memory programs, one per host
  for h: host_t do
    for k: op_idx_t do
      ops[h][k].state := O_WAIT;
      ops[h][k].word := 0;
      ops[h][k].kind := FETCHADD;
      undefine ops[h][k].expect;
    end;
  end;
  if SYNC_MIXED then
    ops[0][0].kind := PARTW;
    ops[0][1].kind := FETCHADD;
    ops[0][2].kind := READ;
    ops[1][0].kind := FETCHADD;
    ops[1][1].kind := FULLW;
    ops[1][2].kind := FETCHADD;
    ops[1][2].word := 1;
    if SYNC_CROSS_WORD then
      ops[0][0].word := 1;
      ops[0][1].word := 1;
    end;
  else
    ops[0][2].kind := READ;
    ops[1][2].kind := READ;
  end;
  if !SYNC_PART then
    for h: host_t do
      for k: op_idx_t do
        ops[h][k].state := O_DONE;
      end;
    end;
  end;
  for w: word_t do
    mem[w] := 0;
    serial[w] := 0;
    for v: value_t do
      fetched[w][v] := false;
    end;
  end;
  undefine d_reg;
  d_reg.valid := false;
  undefine w_reg;
  w_reg.valid := false;
  undefine w_word;
  undefine w_result;
  rr := 0;
end;

invariant "memory matches the serial order once the pipeline drains"
  d_reg.valid | w_reg.valid |
  forall w: word_t do mem[w] = serial[w] end;

invariant "FetchAdd stream sum is exact"
  SYNC_MIXED | d_reg.valid | w_reg.valid |
  !(forall h: host_t do forall k: op_idx_t do ops[h][k].state = O_DONE end end) |
  mem[0] = 4;

liveness "every request and access finishes"
  !cmp_valid & !upd_valid & side_count = 0 &
  (forall r: req_id_t do reqs[r].stage = R_NONE | reqs[r].stage = R_DONE end) &
  (forall h: host_t do forall k: op_idx_t do ops[h][k].state = O_DONE end end);
