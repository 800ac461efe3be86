-- Edayur-NTB ordering protocol, message level, request path from host A into node B

const
  -- rules under check, each cleared in turn by run.sh
  STAMP_AT_LOCK_EXIT: true;
  POSTED_IN_SEQ_ORDER: true;
  NATIVE_LOCK_UNTIL_QUIET: true;
  TAG_QUARANTINE: true;
  ORPHAN_AT_LINK_DOWN: true;
  ATOMIC_CPL_AFTER_WRITE: true;
  CROSSING_AFTER_LOCAL: true;
  FLUSH_ADVANCES_SENT: true;

  -- scenario switches, set per run by run.sh
  USE_NAT: true;
  USE_EMU: true;
  USE_RD: true;
  USE_FLAG_WRITE: true;
  USE_LOCAL_WRITE: true;
  USE_FAR_WRITE: true;
  LINK_A_DROP: true;
  LINK_B_DROP: true;
  TIMEOUTS: true;

type
  -- NAT native FetchAdd, EMU emulated FetchAdd, RD read, RD2 the read again after link A returns
  req_t: enum {NAT, EMU, RD, RD2};
  stage_t: enum {IDLE, NPQ, SIDEQ, TAGQ, EGRESS, OUT, ENGWR, CPL, DONE};
  link_msg_t: enum {NONE, REQ, RSP};
  status_t: enum {SC, CA};
  tag_state_t: enum {FREE, BUSY, QUAR};
  host_state_t: enum {H_IDLE, H_WAIT, H_DONE, H_LOST};
  posted_t: enum {P_IDLE, P_QUEUED, P_SENT, P_DROPPED};
  local_t: enum {L_IDLE, L_QUEUED, L_DONE};
  value_t: 0..3;
  seq_t: 0..2;
  order_t: 0..3;
  tag_t: 0..1;

  request_t: record
    stage: stage_t;
    order: order_t;
    stamp: seq_t;
    local_stamp: boolean;
    tag: tag_t;
    orphan: boolean;
    link: link_msg_t;
    link_data: value_t;
    status: status_t;
    data: value_t;
    cpl_stamp: 0..1;
    -- checker state
    after_write: boolean;
    after_far_write: boolean;
    floor: value_t;
    owns_line: boolean;
    applied: boolean;
    ok_delivered: boolean;
  end;

  tag_entry_t: record
    state: tag_state_t;
    owner: req_t;
  end;

var
  requests: array [req_t] of request_t;
  host: array [req_t] of host_state_t;
  next_order: 0..4;

  -- lock table, one entry, one line
  lock_held: boolean;
  lock_owner: req_t;

  tags: array [tag_t] of tag_entry_t;

  -- posted traffic toward egress B
  enq_b: seq_t;
  sent_b: seq_t;
  write: posted_t;
  write_seq: seq_t;
  write_local_stamp: boolean;
  emu_write: posted_t;
  emu_write_seq: seq_t;
  emu_write_data: value_t;
  emu_old: value_t;

  -- posted traffic toward egress A
  enq_a: 0..1;
  sent_a: 0..1;
  far_write: posted_t;

  -- host A local write and node B FetchAdd on one synchronization word
  local: local_t;
  sync_word: value_t;
  far_fetch_done: boolean;

  -- node B memory
  line: value_t;
  flag: boolean;

  link_a_up: boolean;
  link_b_up: boolean;
  a_dropped: boolean;
  b_dropped: boolean;

  returned: array [value_t] of boolean;
  ok_floor: value_t;

-- helpers

function enabled(r: req_t): boolean;
begin
  return (r = NAT & USE_NAT) | (r = EMU & USE_EMU) | (r = RD & USE_RD) |
         (r = RD2 & USE_RD & LINK_A_DROP);
end;

function is_atomic(r: req_t): boolean;
begin
  return r = NAT | r = EMU;
end;

function in_bridge(r: req_t): boolean;
var s: stage_t;
begin
  s := requests[r].stage;
  return s = NPQ | s = SIDEQ | s = TAGQ | s = EGRESS | s = OUT | s = ENGWR;
end;

function is_head(r: req_t; s: stage_t): boolean;
begin
  return requests[r].stage = s &
         forall q: req_t do
           q = r | requests[q].stage != s | requests[q].order > requests[r].order
         end;
end;

function side_nonempty(): boolean;
begin
  return exists q: req_t do requests[q].stage = SIDEQ end;
end;

function applied_count(): value_t;
var n: value_t;
begin
  n := 0;
  for r: req_t do
    if requests[r].applied then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure release_lock();
begin
  lock_held := false;
  undefine lock_owner;
end;

procedure free_tag(t: tag_t);
begin
  tags[t].state := FREE;
  undefine tags[t].owner;
end;

-- drop fields that no longer matter so equal states compare equal
procedure tidy(r: req_t);
begin
  alias q: requests[r] do
    if q.stage != NPQ & q.stage != SIDEQ & q.stage != TAGQ & q.stage != EGRESS then
      undefine q.stamp;
      undefine q.local_stamp;
    end;
    if q.stage != NPQ & q.stage != SIDEQ & q.stage != TAGQ & q.stage != EGRESS & q.link != REQ then
      undefine q.after_write;
    end;
    if q.stage != NPQ & q.stage != SIDEQ then
      undefine q.order;
    end;
    if q.link = NONE & q.stage != EGRESS & q.stage != OUT then
      undefine q.tag;
    end;
    if q.link != RSP then
      undefine q.link_data;
    end;
    if q.stage != CPL then
      undefine q.status;
      undefine q.data;
      undefine q.cpl_stamp;
      undefine q.after_far_write;
    end;
    if q.stage = IDLE | q.stage = DONE then
      undefine q.floor;
      q.orphan := false;
    end;
  end;
end;

procedure finish(r: req_t);
begin
  requests[r].stage := DONE;
  tidy(r);
end;

-- completion toward host A, dropped when host A has lost the request
procedure complete(r: req_t; st: status_t; value: value_t);
begin
  alias q: requests[r] do
    if q.orphan | !link_a_up then
      finish(r);
    else
      q.stage := CPL;
      q.status := st;
      if st = SC then
        q.data := value;
        q.cpl_stamp := enq_a;
        q.after_far_write := far_write = P_QUEUED | far_write = P_SENT;
      end;
      tidy(r);
    end;
  end;
end;

-- lock stage exit
procedure pass_lock_stage(r: req_t);
begin
  alias q: requests[r] do
    for p: req_t do
      if p != r & is_atomic(p) & (requests[p].stage = NPQ | requests[p].stage = SIDEQ) then
        assert requests[p].order > q.order "request passed the lock stage ahead of an earlier atomic";
      end;
    end;
    if is_atomic(r) then
      assert !lock_held "lock taken twice";
      lock_held := true;
      lock_owner := r;
      q.owns_line := true;
    end;
    q.stage := TAGQ;
    tidy(r);
  end;
end;

procedure arrive(r: req_t);
begin
  alias q: requests[r] do
    host[r] := H_WAIT;
    q.orphan := false;
    if r = RD | r = RD2 then
      q.floor := ok_floor;
    end;
    if !link_b_up then
      complete(r, CA, 0);
    else
      q.stage := NPQ;
      q.order := next_order;
      next_order := next_order + 1;
      q.stamp := enq_b;
      q.local_stamp := local = L_QUEUED;
      q.after_write := write = P_QUEUED | write = P_SENT;
    end;
  end;
end;

ruleset r: req_t do

  -- host A

  rule "host A issues a request"
    enabled(r) & link_a_up & host[r] = H_IDLE &
    (r != RD2 | host[RD] = H_LOST)
  ==>
  begin
    arrive(r);
  end;

  -- lock stage

  rule "crossing queue head meets the lock stage"
    is_head(r, NPQ) & !(side_nonempty() & !lock_held)
  ==>
  begin
    if lock_held | side_nonempty() then
      requests[r].stage := SIDEQ;
    else
      if STAMP_AT_LOCK_EXIT then
        requests[r].stamp := enq_b;
      end;
      pass_lock_stage(r);
    end;
  end;

  rule "side queue head leaves"
    is_head(r, SIDEQ) & !lock_held
  ==>
  begin
    requests[r].stamp := enq_b;
    pass_lock_stage(r);
  end;

  -- tag allocation, the engine restamps its read here
  ruleset t: tag_t do
    rule "tag allocated"
      requests[r].stage = TAGQ & tags[t].state = FREE
    ==>
    begin
      tags[t].state := BUSY;
      tags[t].owner := r;
      requests[r].tag := t;
      requests[r].stage := EGRESS;
      if r = EMU then
        requests[r].stamp := enq_b;
      end;
    end;
  end;

  -- egress B

  rule "egress B sends the request"
    requests[r].stage = EGRESS & link_b_up & sent_b >= requests[r].stamp &
    (!CROSSING_AFTER_LOCAL | !requests[r].local_stamp | local = L_DONE)
  ==>
  begin
    requests[r].stage := OUT;
    requests[r].link := REQ;
    tidy(r);
  end;

  -- node B

  rule "node B executes the request"
    requests[r].link = REQ
  ==>
  begin
    alias q: requests[r] do
      if !isundefined(q.after_write) then
        assert !q.after_write | write = P_SENT "request reached node B ahead of an earlier posted write";
      end;
      q.link_data := line;
      if r = NAT then
        line := line + 1;
        q.applied := true;
        q.owns_line := false;
      end;
      q.link := RSP;
    end;
  end;

  rule "node B never answers"
    TIMEOUTS & requests[r].link = REQ
  ==>
  begin
    requests[r].link := NONE;
    if r = NAT then
      requests[r].owns_line := false;
    end;
    tidy(r);
  end;

  -- completion from node B, matched by tag

  rule "completion reaches the bridge"
    requests[r].link = RSP
  ==>
  var t: tag_t;
      value: value_t;
  begin
    alias q: requests[r] do
      t := q.tag;
      value := q.link_data;
      q.link := NONE;
      if tags[t].state = FREE then
        error "completion on a free tag";
      elsif tags[t].owner != r then
        error "late completion matched the new owner of its tag";
      elsif tags[t].state = QUAR then
        free_tag(t);
        tidy(r);
      else
        assert q.stage = OUT "completion for a request not outstanding";
        free_tag(t);
        if r = EMU then
          -- engine releases the line once its write has a number
          emu_old := value;
          enq_b := enq_b + 1;
          emu_write := P_QUEUED;
          emu_write_seq := enq_b;
          emu_write_data := value + 1;
          assert lock_owner = EMU "engine finished without the lock";
          release_lock();
          q.owns_line := false;
          if ATOMIC_CPL_AFTER_WRITE then
            q.stage := ENGWR;
            tidy(r);
          else
            complete(r, SC, value);
          end;
        else
          if r = NAT then
            assert lock_owner = NAT "native atomic finished without the lock";
            release_lock();
          end;
          complete(r, SC, value);
        end;
      end;
    end;
  end;

  -- completion timeout

  rule "request times out"
    TIMEOUTS & in_bridge(r)
  ==>
  begin
    alias q: requests[r] do
      if q.stage = EGRESS then
        free_tag(q.tag);
      elsif q.stage = OUT then
        if TAG_QUARANTINE then
          tags[q.tag].state := QUAR;
        else
          free_tag(q.tag);
        end;
      end;
      if lock_held & lock_owner = r then
        if !(r = NAT & q.stage = OUT & NATIVE_LOCK_UNTIL_QUIET) then
          release_lock();
        end;
      end;
      if r = EMU | q.stage != OUT then
        q.owns_line := false;
      end;
      complete(r, CA, 0);
    end;
  end;

  -- a timed-out native atomic holds its line until nothing of it is left on the link
  rule "quiet native atomic releases its line"
    lock_held & lock_owner = r & !in_bridge(r) & requests[r].link = NONE
  ==>
  begin
    release_lock();
  end;

  -- egress A

  rule "egress A delivers the completion"
    requests[r].stage = CPL & link_a_up &
    (requests[r].status = CA | sent_a >= requests[r].cpl_stamp)
  ==>
  begin
    alias q: requests[r] do
      if host[r] != H_WAIT then
        error "host A got a completion it does not expect";
      end;
      if q.status = SC then
        assert !q.after_far_write | far_write = P_SENT "completion passed node B's earlier posted write";
        if is_atomic(r) then
          assert !returned[q.data] "two atomics returned the same old value";
          returned[q.data] := true;
          if q.data + 1 > ok_floor then
            ok_floor := q.data + 1;
          end;
          q.ok_delivered := true;
        else
          assert q.data >= q.floor "read returned a value older than a completed atomic";
        end;
      end;
      host[r] := H_DONE;
      finish(r);
    end;
  end;

end;

-- fixed quarantine, which outlasts any completion still on the link
ruleset t: tag_t do
  rule "tag leaves quarantine"
    tags[t].state = QUAR & requests[tags[t].owner].link = NONE
  ==>
  var r: req_t;
  begin
    r := tags[t].owner;
    free_tag(t);
    tidy(r);
  end;
end;

-- posted writes of host A

rule "host A writes the synchronization word"
  USE_LOCAL_WRITE & link_a_up & local = L_IDLE
==>
begin
  local := L_QUEUED;
end;

rule "local write performed"
  local = L_QUEUED
==>
begin
  local := L_DONE;
  sync_word := 1;
end;

rule "host A writes the flag in node B"
  USE_FLAG_WRITE & link_a_up & write = P_IDLE
==>
begin
  if !link_b_up then
    write := P_DROPPED;
  else
    enq_b := enq_b + 1;
    write := P_QUEUED;
    write_seq := enq_b;
    write_local_stamp := local = L_QUEUED;
  end;
end;

rule "egress B sends the flag write"
  write = P_QUEUED & link_b_up &
  (!POSTED_IN_SEQ_ORDER | write_seq = sent_b + 1) &
  (!CROSSING_AFTER_LOCAL | !write_local_stamp | local = L_DONE)
==>
begin
  write := P_SENT;
  sent_b := sent_b + 1;
  flag := true;
  undefine write_seq;
end;

rule "egress B sends the engine's write"
  emu_write = P_QUEUED & link_b_up &
  (!POSTED_IN_SEQ_ORDER | emu_write_seq = sent_b + 1)
==>
begin
  emu_write := P_SENT;
  sent_b := sent_b + 1;
  line := emu_write_data;
  requests[EMU].applied := true;
  undefine emu_write_seq;
  undefine emu_write_data;
  if ATOMIC_CPL_AFTER_WRITE & requests[EMU].stage = ENGWR then
    complete(EMU, SC, emu_old);
  end;
  undefine emu_old;
end;

-- node B traffic

rule "node B writes host A"
  USE_FAR_WRITE & link_b_up & far_write = P_IDLE
==>
begin
  if !link_a_up then
    far_write := P_DROPPED;
  else
    far_write := P_QUEUED;
    enq_a := 1;
  end;
end;

rule "egress A sends node B's write"
  far_write = P_QUEUED & link_a_up
==>
begin
  far_write := P_SENT;
  sent_a := 1;
end;

rule "node B FetchAdds the synchronization word after the flag"
  USE_LOCAL_WRITE & flag & !far_fetch_done
==>
begin
  if write_local_stamp then
    assert sync_word >= 1 "far FetchAdd missed host A's earlier local write";
  end;
  sync_word := sync_word + 1;
  far_fetch_done := true;
end;

-- link events, each side once

rule "link A drops"
  LINK_A_DROP & link_a_up & !a_dropped
==>
begin
  link_a_up := false;
  a_dropped := true;
  if far_write = P_QUEUED then
    far_write := P_DROPPED;
  end;
  if FLUSH_ADVANCES_SENT then
    sent_a := enq_a;
  end;
  for r: req_t do
    if requests[r].stage = CPL then
      finish(r);
    elsif in_bridge(r) & ORPHAN_AT_LINK_DOWN then
      requests[r].orphan := true;
    end;
    if host[r] = H_WAIT then
      host[r] := H_LOST;
    end;
  end;
end;

rule "link A returns"
  !link_a_up
==>
begin
  link_a_up := true;
end;

rule "link B drops"
  LINK_B_DROP & link_b_up & !b_dropped
==>
begin
  link_b_up := false;
  b_dropped := true;
  if write = P_QUEUED then
    write := P_DROPPED;
    undefine write_seq;
  end;
  if emu_write = P_QUEUED then
    emu_write := P_DROPPED;
    undefine emu_write_seq;
    undefine emu_write_data;
  end;
  if FLUSH_ADVANCES_SENT then
    sent_b := enq_b;
  end;
  for t: tag_t do
    free_tag(t);
  end;
  if lock_held then
    release_lock();
  end;
  for r: req_t do
    requests[r].link := NONE;
    requests[r].owns_line := false;
    if in_bridge(r) then
      complete(r, CA, 0);
    else
      tidy(r);
    end;
  end;
  if emu_write = P_DROPPED then
    undefine emu_old;
  end;
end;

rule "link B returns"
  !link_b_up
==>
begin
  link_b_up := true;
end;

startstate
begin
  for r: req_t do
    undefine requests[r];
    requests[r].stage := IDLE;
    requests[r].orphan := false;
    requests[r].link := NONE;
    requests[r].owns_line := false;
    requests[r].applied := false;
    requests[r].ok_delivered := false;
    host[r] := H_IDLE;
  end;
  next_order := 0;
  lock_held := false;
  undefine lock_owner;
  for t: tag_t do
    free_tag(t);
  end;
  enq_b := 0;
  sent_b := 0;
  write := P_IDLE;
  undefine write_seq;
  write_local_stamp := false;
  emu_write := P_IDLE;
  undefine emu_write_seq;
  undefine emu_write_data;
  undefine emu_old;
  enq_a := 0;
  sent_a := 0;
  far_write := P_IDLE;
  local := L_IDLE;
  sync_word := 0;
  far_fetch_done := false;
  line := 0;
  flag := false;
  link_a_up := true;
  link_b_up := true;
  a_dropped := false;
  b_dropped := false;
  for v: value_t do
    returned[v] := false;
  end;
  ok_floor := 0;
end;

invariant "at most one atomic owns the line"
  !(requests[NAT].owns_line & requests[EMU].owns_line);

invariant "line holds each applied atomic once"
  line = applied_count();

invariant "a completed atomic took effect"
  forall r: req_t do
    !(is_atomic(r) & requests[r].ok_delivered) |
    requests[r].applied | (r = EMU & emu_write = P_QUEUED)
  end;

liveness "every request finishes"
  !lock_held &
  (forall t: tag_t do tags[t].state = FREE end) &
  (forall r: req_t do
     (requests[r].stage = IDLE | requests[r].stage = DONE) &
     requests[r].link = NONE & host[r] != H_WAIT
   end) &
  write != P_QUEUED & emu_write != P_QUEUED & far_write != P_QUEUED & local != L_QUEUED;
