const
  SEQ_MOD: 3;
  POSTED_DEPTH: 2;
  MAX_PIECES: 1;
  NUM_IDS: 2;
  NUM_SUBS: 2;
  CPL_DEPTH: 3;
  INTERNAL_DEPTH: 3;

  -- false for a run that checks safety only
  CHECK_DRAIN: true;
  -- false to leave out the containment of s or d, either of which empties queues and so
  -- reaches a drained state from where the normal path may hang
  PURGE_S: true;
  PURGE_D: true;

  -- plan variants, each false in the adopted design
  PLAN_SUB_ERROR: false;
  PLAN_PURGE: false;
  SHARED_INTERNAL_QUEUE: false;
  PLAN_ANSWER_PURGED: false;

type
  seq_t: 0..SEQ_MOD-1;
  id_t: scalarset(NUM_IDS);
  posted_count_t: 0..POSTED_DEPTH;
  posted_index_t: 0..POSTED_DEPTH-1;
  piece_t: 1..MAX_PIECES;
  sub_t: 0..NUM_SUBS-1;
  sub_edge_t: 0..NUM_SUBS;
  cpl_count_t: 0..CPL_DEPTH;
  cpl_index_t: 0..CPL_DEPTH-1;
  internal_count_t: 0..INTERNAL_DEPTH;
  internal_index_t: 0..INTERNAL_DEPTH-1;

  attr_t: enum { ATTR_NONE, ATTR_RO, ATTR_IDO };

  write_t: record
    id: id_t;
    pieces: piece_t;
    serial: seq_t;
  end;

  stamp_t: record
    free: boolean;
    seq: seq_t;
  end;

  -- reference ordering, kept apart from the stamps: the posted writes queued
  -- ahead of a tlp when it was stamped, and whether one of them was purged
  follow_t: record
    ahead: posted_count_t;
    by_id: boolean;
    id: id_t;
    stale: boolean;
  end;

  cpl_kind_t: enum { CPL_DATA, CPL_ERROR };

  cpl_t: record
    kind: cpl_kind_t;
    first: sub_t;
    stamp: stamp_t;
    follow: follow_t;
    abort: boolean;
  end;

  internal_kind_t: enum { INTERNAL_MSIX, INTERNAL_REGISTER, INTERNAL_CA };

  internal_t: record
    kind: internal_kind_t;
    stamp: stamp_t;
    follow: follow_t;
    abort: boolean;
  end;

  read_t: record
    stamp: stamp_t;
    follow: follow_t;
  end;

  sub_state_t: enum {
    SUB_UNISSUED,
    SUB_OUTSTANDING,
    SUB_PARKED,
    SUB_QUEUED,
    SUB_QUARANTINE,
    SUB_RELEASED
  };

  split_state_t: enum { SPLIT_IDLE, SPLIT_WAITING, SPLIT_STARTED, SPLIT_ENDED };

var
  stall: boolean;
  contained: boolean;
  contained_d: boolean;

  -- the purge of s has marked and freed, and its tracker has not answered yet
  s_answer_open: boolean;

  -- posted queue of the pair
  enqueued: seq_t;
  retired: seq_t;
  posted: array [posted_index_t] of write_t;
  posted_count: posted_count_t;

  -- id-based ordering table
  ido_valid: boolean;
  ido_id: id_t;
  ido_seq: seq_t;
  ido_floor: seq_t;

  -- read of host s toward d
  s_read_valid: boolean;
  s_read: read_t;

  -- split read of host d toward s, in tracker s
  split_state: split_state_t;
  split_attr: attr_t;
  split_completer: id_t;
  sub_state: array [sub_t] of sub_state_t;
  parked: array [sub_t] of cpl_t;
  host_owes: array [sub_t] of boolean;

  -- completion queue of the pair
  cpl: array [cpl_index_t] of cpl_t;
  cpl_count: cpl_count_t;

  -- internal source toward d
  internal: array [internal_index_t] of internal_t;
  internal_count: internal_count_t;

  -- what host d has seen
  next_serial: seq_t;
  expect_serial: seq_t;
  answer_next: sub_edge_t;
  answered: boolean;
  register_read_pending: boolean;

function distance(base: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_MOD - base) % SEQ_MOD;
end;

-- outstanding window rule
function unmet(seq: seq_t): boolean;
begin
  return distance(retired, seq) > 0 & distance(retired, seq) <= distance(retired, enqueued);
end;

function met(stamp: stamp_t): boolean;
begin
  return stamp.free | !unmet(stamp.seq);
end;

-- stamps and references without id-based ordering, whose id is left undefined
function stamp_of(attr: attr_t): stamp_t;
var s: stamp_t;
begin
  s.free := attr = ATTR_RO;
  s.seq := enqueued;
  if attr = ATTR_RO then
    s.seq := 0;
  end;
  return s;
end;

function stamp_by_id(id: id_t): stamp_t;
var s: stamp_t;
begin
  s.free := false;
  if ido_valid & ido_id = id then
    s.seq := ido_seq;
  else
    s.seq := ido_floor;
  end;
  return s;
end;

function follow_of(attr: attr_t): follow_t;
var f: follow_t;
begin
  f.ahead := posted_count;
  if attr = ATTR_RO then
    f.ahead := 0;
  end;
  f.by_id := false;
  undefine f.id;
  f.stale := false;
  return f;
end;

function follow_by_id(id: id_t): follow_t;
var f: follow_t;
begin
  f.ahead := posted_count;
  f.by_id := true;
  f.id := id;
  f.stale := false;
  return f;
end;

function pending(f: follow_t): boolean;
begin
  assert f.ahead <= posted_count "follow count beyond the posted queue";
  return exists i: posted_index_t do
    i < f.ahead & (!f.by_id | posted[i].id = f.id)
  end;
end;

procedure retire_follow(var f: follow_t);
begin
  if f.ahead > 0 then
    f.ahead := f.ahead - 1;
  end;
end;

procedure purge_follow(var f: follow_t);
begin
  if pending(f) then
    f.stale := true;
  end;
  f.ahead := 0;
end;

procedure for_each_follow_retire();
begin
  if s_read_valid then
    retire_follow(s_read.follow);
  end;
  for i: cpl_index_t do
    if i < cpl_count then
      retire_follow(cpl[i].follow);
    end;
  end;
  for k: sub_t do
    if sub_state[k] = SUB_PARKED then
      retire_follow(parked[k].follow);
    end;
  end;
  for i: internal_index_t do
    if i < internal_count then
      retire_follow(internal[i].follow);
    end;
  end;
end;

procedure for_each_follow_purge();
begin
  if s_read_valid then
    purge_follow(s_read.follow);
  end;
  for i: cpl_index_t do
    if i < cpl_count then
      purge_follow(cpl[i].follow);
    end;
  end;
  for k: sub_t do
    if sub_state[k] = SUB_PARKED then
      purge_follow(parked[k].follow);
    end;
  end;
  for i: internal_index_t do
    if i < internal_count then
      purge_follow(internal[i].follow);
    end;
  end;
end;

procedure push_cpl(c: cpl_t);
begin
  assert cpl_count < CPL_DEPTH "completion queue overflow";
  cpl[cpl_count] := c;
  cpl_count := cpl_count + 1;
end;

procedure pop_cpl(index: cpl_index_t);
begin
  for i: cpl_index_t do
    if i >= index & i + 1 < cpl_count then
      cpl[i] := cpl[i + 1];
    end;
  end;
  cpl_count := cpl_count - 1;
  undefine cpl[cpl_count];
end;

procedure push_internal(kind: internal_kind_t);
var t: internal_t;
begin
  assert internal_count < INTERNAL_DEPTH "internal queue overflow";
  t.kind := kind;
  t.stamp := stamp_of(ATTR_NONE);
  t.follow := follow_of(ATTR_NONE);
  t.abort := false;
  internal[internal_count] := t;
  internal_count := internal_count + 1;
end;

procedure pop_internal(index: internal_index_t);
begin
  for i: internal_index_t do
    if i >= index & i + 1 < internal_count then
      internal[i] := internal[i + 1];
    end;
  end;
  internal_count := internal_count - 1;
  undefine internal[internal_count];
end;

-- completion of host s, stamped when it reaches the queue side of ingress s
function new_cpl(kind: cpl_kind_t; first: sub_t): cpl_t;
var c: cpl_t;
begin
  c.kind := kind;
  c.first := first;
  if split_attr = ATTR_IDO then
    c.stamp := stamp_by_id(split_completer);
    c.follow := follow_by_id(split_completer);
  else
    c.stamp := stamp_of(split_attr);
    c.follow := follow_of(split_attr);
  end;
  c.abort := false;
  return c;
end;

function first_unqueued(): sub_edge_t;
var first: sub_edge_t;
begin
  first := NUM_SUBS;
  for k: sub_t do
    if first = NUM_SUBS & sub_state[k] != SUB_QUEUED then
      first := k;
    end;
  end;
  return first;
end;

-- one error completion for every byte not yet queued, then the chain is let go
procedure end_split_with_error(quarantine: boolean);
var first: sub_edge_t;
begin
  first := first_unqueued();
  assert first < NUM_SUBS "error completion with no bytes left";
  push_cpl(new_cpl(CPL_ERROR, first));
  for k: sub_t do
    switch sub_state[k]
    case SUB_OUTSTANDING:
      if quarantine then
        sub_state[k] := SUB_QUARANTINE;
      else
        sub_state[k] := SUB_RELEASED;
      end;
    case SUB_PARKED, SUB_UNISSUED:
      sub_state[k] := SUB_RELEASED;
      undefine parked[k];
    else
    end;
  end;
  split_state := SPLIT_ENDED;
end;

procedure splice_parked();
var stop: boolean;
begin
  stop := false;
  for k: sub_t do
    if !stop & sub_state[k] = SUB_PARKED & first_unqueued() = k then
      push_cpl(parked[k]);
      undefine parked[k];
      sub_state[k] := SUB_QUEUED;
    elsif sub_state[k] != SUB_QUEUED then
      stop := true;
    end;
  end;
end;

procedure tracker_receive(k: sub_t; success: boolean);
var kind: cpl_kind_t;
begin
  switch sub_state[k]
  case SUB_OUTSTANDING:
    if success | PLAN_SUB_ERROR then
      if success then
        kind := CPL_DATA;
      else
        kind := CPL_ERROR;
      end;
      if first_unqueued() = k then
        push_cpl(new_cpl(kind, k));
        sub_state[k] := SUB_QUEUED;
        splice_parked();
      else
        parked[k] := new_cpl(kind, k);
        sub_state[k] := SUB_PARKED;
      end;
      if first_unqueued() = NUM_SUBS then
        split_state := SPLIT_ENDED;
      end;
    else
      sub_state[k] := SUB_RELEASED;
      end_split_with_error(true);
    end;
  case SUB_QUARANTINE:
    sub_state[k] := SUB_RELEASED;
  case SUB_RELEASED:
  else
    error "completion for a sub-request in a state that does not expect one";
  end;
end;

procedure deliver_cpl(c: cpl_t);
begin
  assert !contained_d "completion delivered to a contained host";
  assert !answered "completion delivered after the read was answered";
  assert c.first = answer_next "completion out of address order or bytes missing";
  if c.kind = CPL_DATA then
    assert !pending(c.follow) "completion passed a posted write it must not pass";
    assert !c.follow.stale "success completion behind a purged posted write";
    answer_next := answer_next + 1;
    if answer_next = NUM_SUBS then
      answered := true;
    end;
  else
    answered := true;
  end;
end;

function msix_queued(): boolean;
begin
  return exists i: internal_index_t do
    i < internal_count & internal[i].kind = INTERNAL_MSIX
  end;
end;

function internal_ready(i: internal_index_t): boolean;
begin
  if i >= internal_count then
    return false;
  end;
  if internal[i].kind != INTERNAL_MSIX & stall then
    return false;
  end;
  if !met(internal[i].stamp) then
    return false;
  end;
  if SHARED_INTERNAL_QUEUE then
    return i = 0;
  end;

  -- msi-x writes pass internal completions, which wait while any msi-x write is queued
  if internal[i].kind = INTERNAL_MSIX then
    return forall j: internal_index_t do
      j >= i | internal[j].kind != INTERNAL_MSIX
    end;
  end;
  return i = 0 & !msix_queued();
end;

ruleset withhold: boolean do
startstate "reset"
begin
  stall := withhold;
  contained := false;
  contained_d := false;
  s_answer_open := false;
  enqueued := 0;
  retired := 0;
  undefine posted;
  posted_count := 0;
  ido_valid := false;
  undefine ido_id;
  undefine ido_seq;
  ido_floor := 0;
  s_read_valid := false;
  undefine s_read;
  split_state := SPLIT_IDLE;
  undefine split_attr;
  undefine split_completer;
  undefine parked;
  for k: sub_t do
    sub_state[k] := SUB_RELEASED;
    host_owes[k] := false;
  end;
  undefine cpl;
  cpl_count := 0;
  undefine internal;
  internal_count := 0;
  next_serial := 0;
  expect_serial := 0;
  answer_next := 0;
  answered := false;
  register_read_pending := false;
end;
end;

-- host s

ruleset id: id_t; pieces: piece_t do
rule "host s posts a write to d"
  !contained & !contained_d & posted_count < POSTED_DEPTH
==>
begin
  enqueued := (enqueued + 1) % SEQ_MOD;
  posted[posted_count].id := id;
  posted[posted_count].pieces := pieces;
  posted[posted_count].serial := next_serial;
  posted_count := posted_count + 1;
  next_serial := (next_serial + 1) % SEQ_MOD;

  -- id table, evicting into the floor
  if !(ido_valid & ido_id = id) then
    if ido_valid then
      ido_floor := ido_seq;
    end;
    ido_valid := true;
    ido_id := id;
  end;
  ido_seq := enqueued;
end;
end;

rule "host s reads from d"
  !contained & !contained_d & !s_read_valid
==>
begin
  s_read_valid := true;
  s_read.stamp := stamp_of(ATTR_NONE);
  s_read.follow := follow_of(ATTR_NONE);
end;

ruleset id: id_t do
rule "host s reads from d with id-based ordering"
  !contained & !contained_d & !s_read_valid & NUM_IDS > 1
==>
begin
  s_read_valid := true;
  s_read.stamp := stamp_by_id(id);
  s_read.follow := follow_by_id(id);
end;
end;

rule "host s rings a doorbell of d"
  !contained & !contained_d & !msix_queued() & internal_count < INTERNAL_DEPTH
==>
begin
  push_internal(INTERNAL_MSIX);
end;

ruleset k: sub_t; success: boolean do
rule "host s answers a sub-request"
  !contained & host_owes[k]
==>
begin
  host_owes[k] := false;
  tracker_receive(k, success);
end;
end;

-- host d and tracker s

rule "host d reads a register of its own bar0"
  !contained_d & !register_read_pending
==>
begin
  register_read_pending := true;
  push_internal(INTERNAL_REGISTER);
end;

procedure start_split(attr: attr_t);
begin
  split_state := SPLIT_WAITING;
  split_attr := attr;
  for k: sub_t do
    sub_state[k] := SUB_UNISSUED;
  end;
end;

ruleset attr: attr_t do
rule "host d reads from s"
  !contained & !contained_d & split_state = SPLIT_IDLE & attr != ATTR_IDO
==>
begin
  start_split(attr);
end;
end;

ruleset id: id_t do
rule "host d reads from s with id-based ordering"
  !contained & !contained_d & split_state = SPLIT_IDLE & NUM_IDS > 1
==>
begin
  start_split(ATTR_IDO);
  split_completer := id;
end;
end;

rule "egress s issues the first sub-request"
  !contained & !contained_d & split_state = SPLIT_WAITING
==>
begin
  split_state := SPLIT_STARTED;
  sub_state[0] := SUB_OUTSTANDING;
  host_owes[0] := true;
end;

ruleset k: sub_t do
rule "egress s issues a later sub-request"
  !contained & !contained_d & split_state = SPLIT_STARTED & k > 0 & sub_state[k] = SUB_UNISSUED
  & sub_state[k - 1] != SUB_UNISSUED
==>
begin
  sub_state[k] := SUB_OUTSTANDING;
  host_owes[k] := true;
end;
end;

ruleset k: sub_t do
rule "sub-request times out"
  split_state = SPLIT_STARTED & sub_state[k] = SUB_OUTSTANDING
==>
begin
  end_split_with_error(true);
end;
end;

ruleset k: sub_t do
rule "quarantine ends after one more timeout period"
  sub_state[k] = SUB_QUARANTINE
==>
begin
  sub_state[k] := SUB_RELEASED;
end;
end;

-- containment of host s

rule "host s is contained"
  PURGE_S & !contained
==>
begin
  contained := true;

  -- mark what the purge leaves behind a lost write
  if !PLAN_PURGE then
    for i: cpl_index_t do
      if i < cpl_count then
        cpl[i].abort := !met(cpl[i].stamp);
      end;
    end;
    for i: internal_index_t do
      if i < internal_count then
        internal[i].abort := !met(internal[i].stamp);
      end;
    end;
  end;

  -- posted writes purged and counted retired
  for_each_follow_purge();
  expect_serial := (expect_serial + posted_count) % SEQ_MOD;
  posted_count := 0;
  undefine posted;
  retired := enqueued;

  -- reads of s freed
  s_read_valid := false;
  undefine s_read;
  s_answer_open := true;
end;

-- The tracker and the buffers answer in a later step, so that the purge of d
-- can join while the purge of s is in progress.
rule "the purge of s answers"
  s_answer_open
==>
var first_abort: cpl_count_t;
begin
  s_answer_open := false;

  -- tracker s answers what it owns, internal source answers what never started
  if split_state = SPLIT_STARTED then
    end_split_with_error(false);
  elsif split_state = SPLIT_WAITING then
    push_internal(INTERNAL_CA);
    split_state := SPLIT_ENDED;
  end;

  -- first marked completion becomes the error, the rest of its read goes
  first_abort := CPL_DEPTH;
  for i: cpl_index_t do
    if first_abort = CPL_DEPTH & i < cpl_count & cpl[i].abort then
      first_abort := i;
    end;
  end;
  if first_abort < CPL_DEPTH then
    cpl[first_abort].kind := CPL_ERROR;
    while cpl_count > first_abort + 1 do
      pop_cpl(cpl_count - 1);
    end;
  end;

  -- cancel marked msi-x writes
  for i: internal_index_t do
    if i < internal_count then
      if internal[i].kind = INTERNAL_MSIX & internal[i].abort then
        pop_internal(i);
      end;
    end;
  end;
end;

-- containment of host d, before, during or after that of s

rule "host d is contained"
  PURGE_D & !contained_d
==>
begin
  contained_d := true;

  -- tracker s lets go of the read of d, unless the purge of s kept it
  if !(PLAN_ANSWER_PURGED & s_answer_open) & split_state != SPLIT_IDLE then
    for k: sub_t do
      switch sub_state[k]
      case SUB_OUTSTANDING:
        sub_state[k] := SUB_QUARANTINE;
      case SUB_PARKED, SUB_UNISSUED:
        sub_state[k] := SUB_RELEASED;
        undefine parked[k];
      else
      end;
    end;
    split_state := SPLIT_ENDED;
  end;

  -- everything toward d is freed, the posted writes counted retired
  expect_serial := (expect_serial + posted_count) % SEQ_MOD;
  posted_count := 0;
  undefine posted;
  retired := enqueued;
  s_read_valid := false;
  undefine s_read;
  cpl_count := 0;
  undefine cpl;
  internal_count := 0;
  undefine internal;
  register_read_pending := false;
end;

-- egress d

rule "egress d sends a posted piece"
  posted_count > 0
==>
begin
  if posted[0].pieces > 1 then
    posted[0].pieces := posted[0].pieces - 1;
  else
    assert posted[0].serial = expect_serial "posted writes out of order";
    expect_serial := (expect_serial + 1) % SEQ_MOD;
    for_each_follow_retire();
    for i: posted_index_t do
      if i + 1 < posted_count then
        posted[i] := posted[i + 1];
      end;
    end;
    posted_count := posted_count - 1;
    undefine posted[posted_count];
    retired := (retired + 1) % SEQ_MOD;
  end;
end;

rule "egress d sends the read of host s"
  s_read_valid & !stall & met(s_read.stamp)
==>
begin
  assert !pending(s_read.follow) "read passed a posted write";
  s_read_valid := false;
  undefine s_read;
end;

rule "egress d sends the completion head"
  cpl_count > 0 & !stall & !s_answer_open & met(cpl[0].stamp)
==>
begin
  deliver_cpl(cpl[0]);
  pop_cpl(0);
end;

ruleset i: internal_index_t do
rule "egress d sends an internal tlp"
  !s_answer_open & internal_ready(i)
==>
begin
  assert !contained_d "internal tlp delivered to a contained host";
  if internal[i].kind = INTERNAL_MSIX then
    assert !pending(internal[i].follow) "msi-x write passed a posted write";
    assert !internal[i].follow.stale "msi-x write behind a purged posted write";
  elsif internal[i].kind = INTERNAL_REGISTER then
    assert register_read_pending "register completion nobody asked for";
    if !internal[i].abort then
      assert !pending(internal[i].follow) "register completion passed a posted write";
      assert !internal[i].follow.stale "register completion behind a purged posted write";
    end;
    register_read_pending := false;
  else
    assert !answered "internal completion after the read was answered";
    assert answer_next = 0 "internal completion after data";
    answered := true;
  end;
  pop_internal(i);
end;
end;

invariant "window matches the posted queue"
  distance(retired, enqueued) = posted_count % SEQ_MOD;

invariant "nothing is queued toward a contained host"
  !contained_d | (posted_count = 0 & cpl_count = 0 & internal_count = 0 & !s_read_valid);

-- posted writes must drain even while d withholds non-posted and completion credits
liveness "queues drain and reads are answered"
  !CHECK_DRAIN | posted_count = 0 & !msix_queued()
  & (stall | contained_d | (!s_read_valid & !register_read_pending
               & (answered | split_state = SPLIT_IDLE)));
