const
  SEQ_MOD: 3;
  POSTED_DEPTH: 2;
  CPL_DEPTH: 1;
  STAGING_DEPTH: 2;
  -- serial numbers tell apart the tlps of one class in flight, three at most
  SERIAL_MOD: 3;
  MAX_CELLS: 2;

  -- register stages from the ingress posted counter to the scheduler
  ENQUEUED_DELAY: 1;
  -- register stages from the retired counter to the scheduler
  RETIRED_DELAY: 1;

  P_CREDITS: 2;

  -- false for a run that checks safety only
  CHECK_DRAIN: true;
  -- false to leave out the purge of s or d, either of which frees queues and so
  -- reaches a drained state from where the normal path may hang
  PURGE_S: true;
  PURGE_D: true;

  -- plan variants, each false in the adopted design
  RETIRE_AT_GRANT: false;
  DATALESS_BYPASS: false;
  PURGE_SETS_RETIRED: false;
  PURGE_COUNTS_SHARED_TWICE: false;

type
  seq_t: 0..SEQ_MOD-1;
  serial_t: 0..SERIAL_MOD-1;
  ahead_t: 0..POSTED_DEPTH;
  cells_t: 0..MAX_CELLS;
  credit_t: 0..P_CREDITS;
  enqueued_stage_t: 1..ENQUEUED_DELAY;
  retired_stage_t: 1..RETIRED_DELAY;

  class_t: enum { CLS_P, CLS_NP, CLS_CPL };
  shape_t: enum { SHAPE_WRITE, SHAPE_READ, SHAPE_CPLD, SHAPE_CPL };
  ingress_t: enum {
    INGRESS_NONE,
    INGRESS_WRITE,
    INGRESS_READ,
    INGRESS_CPLD,
    INGRESS_CPL
  };
  grant_t: enum { GRANT_NONE, GRANT_P, GRANT_NP, GRANT_CPL };
  prefetch_t: enum { PREFETCH_IDLE, PREFETCH_READING, PREFETCH_HELD };

  -- descriptor in the buffer queue or the prefetch slot
  desc_t: record
    shape: shape_t;
    pieces: 1..2;
    stamp: seq_t;
    ahead: ahead_t;
    serial: serial_t;
  end;

  -- granted piece in the cell read, decode and staging path
  piece_t: record
    class: class_t;
    cells: cells_t;
    read: cells_t;
    checked: cells_t;
    sent: cells_t;
    write_end: boolean;
    ahead: ahead_t;
    serial: serial_t;
  end;

var
  fenced: boolean;
  -- purge of d itself, which frees the same queues of buffer s toward d
  d_purged: boolean;
  s_freed: ahead_t;
  -- a write counted by ingress s before a purge and linked after the purge began
  late_write: boolean;

  -- ingress s
  enqueued: seq_t;
  enqueued_pipe: array [enqueued_stage_t] of seq_t;

  -- buffer s queues toward d and the prefetch state of their heads
  posted_queue: array [0..POSTED_DEPTH-1] of desc_t;
  posted_count: 0..POSTED_DEPTH;
  read_queue: desc_t;
  read_count: 0..1;
  cpl_queue: array [0..CPL_DEPTH-1] of desc_t;
  cpl_count: 0..CPL_DEPTH;
  prefetch: array [class_t] of prefetch_t;

  -- egress d
  retired: seq_t;
  retired_pipe: array [retired_stage_t] of seq_t;
  posted_credit: credit_t;
  posted_credit_return: 0..1;
  staging: array [0..STAGING_DEPTH-1] of piece_t;
  staging_count: 0..STAGING_DEPTH;
  bypass_valid: boolean;
  bypass: piece_t;

  -- host d
  host_posted_used: credit_t;
  write_serial_next: serial_t;
  write_serial_expect: serial_t;
  cpl_serial_next: serial_t;
  cpl_serial_expect: serial_t;

  -- reference: posted writes enqueued and neither delivered nor purged
  writes_open: ahead_t;
  -- reference: writes whose last piece is granted but not delivered
  writes_in_flight: ahead_t;

function distance(base: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_MOD - base) % SEQ_MOD;
end;

function enqueued_view(): seq_t;
begin
  return enqueued_pipe[ENQUEUED_DELAY];
end;

function retired_view(): seq_t;
begin
  return retired_pipe[RETIRED_DELAY];
end;

function stamp_met(stamp: seq_t): boolean;
var gap: seq_t;
begin
  gap := distance(retired_view(), stamp);
  return !(gap > 0 & gap <= distance(retired_view(), enqueued_view()));
end;

function class_of(shape: shape_t): class_t;
begin
  switch shape
  case SHAPE_WRITE: return CLS_P;
  case SHAPE_READ: return CLS_NP;
  else return CLS_CPL;
  end;
end;

function queue_count(class: class_t): 0..POSTED_DEPTH;
begin
  switch class
  case CLS_P: return posted_count;
  case CLS_NP: return read_count;
  else return cpl_count;
  end;
end;

function head(class: class_t): desc_t;
begin
  switch class
  case CLS_P: return posted_queue[0];
  case CLS_NP: return read_queue;
  else return cpl_queue[0];
  end;
end;

function cells_of(shape: shape_t): cells_t;
begin
  switch shape
  case SHAPE_WRITE, SHAPE_CPLD: return 1;
  else return 0;
  end;
end;

function staging_has_room(): boolean;
begin
  return staging_count < STAGING_DEPTH;
end;

function grant_ok(grant: grant_t): boolean;
var
  class: class_t;
  desc: desc_t;
begin
  switch grant
  case GRANT_NONE: return true;
  case GRANT_P: class := CLS_P;
  case GRANT_NP: class := CLS_NP;
  else class := CLS_CPL;
  end;
  if d_purged | prefetch[class] != PREFETCH_HELD | !staging_has_room() then
    return false;
  end;
  if class = CLS_P then
    return posted_credit > 0;
  end;
  desc := head(class);
  return stamp_met(desc.stamp);
end;

function ingress_ok(op: ingress_t): boolean;
begin
  if op = INGRESS_NONE then
    return true;
  end;
  if fenced | d_purged then
    return false;
  end;
  switch op
  case INGRESS_WRITE:
    return writes_open < POSTED_DEPTH & posted_count < POSTED_DEPTH;
  case INGRESS_READ:
    return read_count = 0;
  else
    return cpl_count < CPL_DEPTH;
  end;
end;

function return_ok(free_credit: boolean): boolean;
begin
  return !free_credit | host_posted_used > 0;
end;

-- reference bookkeeping when a posted write stops being open
procedure close_write();
begin
  assert writes_open > 0 "closing a write that is not open";
  writes_open := writes_open - 1;
  for i: 0..POSTED_DEPTH-1 do
    if i < posted_count & posted_queue[i].ahead > 0 then
      posted_queue[i].ahead := posted_queue[i].ahead - 1;
    end;
  end;
  if read_count > 0 & read_queue.ahead > 0 then
    read_queue.ahead := read_queue.ahead - 1;
  end;
  for i: 0..CPL_DEPTH-1 do
    if i < cpl_count & cpl_queue[i].ahead > 0 then
      cpl_queue[i].ahead := cpl_queue[i].ahead - 1;
    end;
  end;
  for i: 0..STAGING_DEPTH-1 do
    if i < staging_count & staging[i].ahead > 0 then
      staging[i].ahead := staging[i].ahead - 1;
    end;
  end;
  if bypass_valid & bypass.ahead > 0 then
    bypass.ahead := bypass.ahead - 1;
  end;
end;

-- reference bookkeeping when the purge frees the open writes not in flight
procedure purge_writes();
begin
  writes_open := writes_in_flight;
  if late_write then
    writes_open := writes_open + 1;
  end;
  for i: 0..CPL_DEPTH-1 do
    if i < cpl_count & cpl_queue[i].ahead > writes_in_flight then
      cpl_queue[i].ahead := writes_in_flight;
    end;
  end;
  for i: 0..STAGING_DEPTH-1 do
    if i < staging_count & staging[i].ahead > writes_in_flight then
      staging[i].ahead := writes_in_flight;
    end;
  end;
  if bypass_valid & bypass.ahead > writes_in_flight then
    bypass.ahead := writes_in_flight;
  end;
end;

procedure retire_one();
begin
  retired := (retired + 1) % SEQ_MOD;
end;

-- The write was counted before the purge, behind every queued tlp, and nothing is
-- enqueued behind it once the purge has begun.
function late_write_ok(): boolean;
begin
  return !fenced & !d_purged & !late_write & writes_open < POSTED_DEPTH;
end;

procedure count_late_write();
begin
  enqueued := (enqueued + 1) % SEQ_MOD;
  write_serial_next := (write_serial_next + 1) % SERIAL_MOD;
  writes_open := writes_open + 1;
  late_write := true;
end;

-- host d takes one complete piece
procedure deliver(p: piece_t);
begin
  switch p.class
  case CLS_P:
    assert host_posted_used < P_CREDITS "posted piece sent without a credit";
    host_posted_used := host_posted_used + 1;
    if p.write_end then
      assert p.serial = write_serial_expect "posted writes out of order";
      write_serial_expect := (write_serial_expect + 1) % SERIAL_MOD;
      assert writes_in_flight > 0 "write ended twice";
      writes_in_flight := writes_in_flight - 1;
      close_write();
      if !RETIRE_AT_GRANT then
        retire_one();
      end;
    end;
  case CLS_NP:
    assert p.ahead = 0 "read passed a posted write";
  case CLS_CPL:
    assert p.ahead = 0 "completion passed a posted write";
    assert p.serial = cpl_serial_expect "completions out of order";
    cpl_serial_expect := (cpl_serial_expect + 1) % SERIAL_MOD;
  end;
end;

procedure pop_staging();
begin
  for i: 0..STAGING_DEPTH-1 do
    if i + 1 < staging_count then
      staging[i] := staging[i + 1];
    end;
  end;
  staging_count := staging_count - 1;
  undefine staging[staging_count];
end;

procedure pop_queue(class: class_t);
begin
  switch class
  case CLS_P:
    for i: 0..POSTED_DEPTH-1 do
      if i + 1 < posted_count then
        posted_queue[i] := posted_queue[i + 1];
      end;
    end;
    posted_count := posted_count - 1;
    undefine posted_queue[posted_count];
  case CLS_NP:
    read_count := 0;
    undefine read_queue;
  case CLS_CPL:
    for i: 0..CPL_DEPTH-1 do
      if i + 1 < cpl_count then
        cpl_queue[i] := cpl_queue[i + 1];
      end;
    end;
    cpl_count := cpl_count - 1;
    undefine cpl_queue[cpl_count];
  end;
  prefetch[class] := PREFETCH_IDLE;
end;

startstate "reset"
begin
  fenced := false;
  d_purged := false;
  s_freed := 0;
  late_write := false;
  enqueued := 0;
  for i: enqueued_stage_t do
    enqueued_pipe[i] := 0;
  end;
  undefine posted_queue;
  posted_count := 0;
  undefine read_queue;
  read_count := 0;
  undefine cpl_queue;
  cpl_count := 0;
  retired := 0;
  for i: retired_stage_t do
    retired_pipe[i] := 0;
  end;
  for c: class_t do
    prefetch[c] := PREFETCH_IDLE;
  end;
  posted_credit := P_CREDITS;
  posted_credit_return := 0;
  host_posted_used := 0;
  undefine staging;
  staging_count := 0;
  bypass_valid := false;
  undefine bypass;
  write_serial_next := 0;
  write_serial_expect := 0;
  cpl_serial_next := 0;
  cpl_serial_expect := 0;
  writes_open := 0;
  writes_in_flight := 0;
end;

ruleset op: ingress_t; grant: grant_t; cell_stall: boolean; free_credit: boolean do
rule "clock"
  ingress_ok(op) & grant_ok(grant) & return_ok(free_credit)
  & (!cell_stall | exists i: 0..STAGING_DEPTH-1 do i < staging_count & staging[i].read < staging[i].cells end)
==>
var
  granted: piece_t;
  granted_class: class_t;
  desc: desc_t;
  chosen: boolean;
  read_done: boolean;
  old_retired: seq_t;
  old_enqueued: seq_t;
begin
  old_retired := retired;
  old_enqueued := enqueued;

  -- transmit, bypass first when the staging head has not started
  if bypass_valid & (staging_count = 0 | staging[0].sent = 0) then
    deliver(bypass);
    bypass_valid := false;
    undefine bypass;
  elsif staging_count > 0 & staging[0].checked = staging[0].cells then
    staging[0].sent := staging[0].sent + 1;
    if staging[0].sent >= staging[0].cells then
      deliver(staging[0]);
      pop_staging();
    end;
  end;

  -- decode stage, one cycle behind the cell read
  for i: 0..STAGING_DEPTH-1 do
    if i < staging_count then
      staging[i].checked := staging[i].read;
    end;
  end;

  -- cell read, one cell per cycle unless a write takes the bank
  if !cell_stall then
    read_done := false;
    for i: 0..STAGING_DEPTH-1 do
      if !read_done & i < staging_count then
        if staging[i].read < staging[i].cells then
          staging[i].read := staging[i].read + 1;
          read_done := true;
        end;
      end;
    end;
  end;

  -- scheduler grant
  if grant != GRANT_NONE then
    switch grant
    case GRANT_P: granted_class := CLS_P;
    case GRANT_NP: granted_class := CLS_NP;
    else granted_class := CLS_CPL;
    end;
    desc := head(granted_class);
    if granted_class = CLS_P then
      posted_credit := posted_credit - 1;
    end;
    granted.class := granted_class;
    granted.cells := cells_of(desc.shape);
    granted.read := 0;
    granted.checked := 0;
    granted.sent := 0;
    granted.write_end := granted_class = CLS_P & desc.pieces = 1;
    granted.ahead := desc.ahead;
    granted.serial := desc.serial;
    if granted_class = CLS_P then
      granted.ahead := 0;
      if desc.pieces = 1 then
        writes_in_flight := writes_in_flight + 1;
        pop_queue(CLS_P);
        if RETIRE_AT_GRANT then
          retire_one();
        end;
      else
        posted_queue[0].pieces := desc.pieces - 1;
      end;
    else
      pop_queue(granted_class);
    end;
    if DATALESS_BYPASS & granted.cells = 0 then
      assert !bypass_valid "bypass register overrun";
      bypass := granted;
      bypass_valid := true;
    else
      staging[staging_count] := granted;
      staging_count := staging_count + 1;
    end;
  end;

  -- prefetch, one descriptor read per cycle, data held the cycle after
  for c: class_t do
    if prefetch[c] = PREFETCH_READING then
      prefetch[c] := PREFETCH_HELD;
    end;
  end;
  chosen := false;
  for c: class_t do
    if !chosen & prefetch[c] = PREFETCH_IDLE & queue_count(c) > 0 then
      prefetch[c] := PREFETCH_READING;
      chosen := true;
    end;
  end;

  -- credits freed by host d reach the scheduler through the accumulator
  posted_credit := posted_credit + posted_credit_return;
  posted_credit_return := 0;
  if free_credit then
    host_posted_used := host_posted_used - 1;
    posted_credit_return := 1;
  end;

  -- ingress enqueue, stamped with the counter after the write it follows
  if op != INGRESS_NONE then
    switch op
    case INGRESS_WRITE: desc.shape := SHAPE_WRITE;
    case INGRESS_READ: desc.shape := SHAPE_READ;
    case INGRESS_CPLD: desc.shape := SHAPE_CPLD;
    else desc.shape := SHAPE_CPL;
    end;
    desc.pieces := 1;
    desc.stamp := enqueued;
    desc.ahead := writes_open;
    desc.serial := 0;
    switch class_of(desc.shape)
    case CLS_P:
      desc.pieces := 2;
      enqueued := (enqueued + 1) % SEQ_MOD;
      desc.stamp := 0;
      desc.ahead := 0;
      desc.serial := write_serial_next;
      write_serial_next := (write_serial_next + 1) % SERIAL_MOD;
      writes_open := writes_open + 1;
      posted_queue[posted_count] := desc;
      posted_count := posted_count + 1;
    case CLS_NP:
      read_queue := desc;
      read_count := 1;
    case CLS_CPL:
      desc.serial := cpl_serial_next;
      cpl_serial_next := (cpl_serial_next + 1) % SERIAL_MOD;
      cpl_queue[cpl_count] := desc;
      cpl_count := cpl_count + 1;
    end;
  end;

  -- count pipelines toward the scheduler
  for i: enqueued_stage_t do
    if ENQUEUED_DELAY + 1 - i > 1 then
      enqueued_pipe[ENQUEUED_DELAY + 1 - i] := enqueued_pipe[ENQUEUED_DELAY - i];
    end;
  end;
  enqueued_pipe[1] := old_enqueued;
  for i: retired_stage_t do
    if RETIRED_DELAY + 1 - i > 1 then
      retired_pipe[RETIRED_DELAY + 1 - i] := retired_pipe[RETIRED_DELAY - i];
    end;
  end;
  retired_pipe[1] := old_retired;
end;
end;

-- purge of the pair when host s is contained, between two cycles
ruleset late: boolean do
rule "host s is contained"
  PURGE_S & !fenced & (!late | late_write_ok())
==>
var freed_writes: ahead_t;
begin
  if late then
    count_late_write();
  end;
  fenced := true;

  -- writes with a granted last piece finish, the rest are freed
  freed_writes := posted_count;
  while posted_count > 0 do
    pop_queue(CLS_P);
  end;
  if read_count > 0 then
    pop_queue(CLS_NP);
  end;
  purge_writes();
  if PURGE_COUNTS_SHARED_TWICE then
    s_freed := freed_writes;
  end;

  if PURGE_SETS_RETIRED then
    retired := enqueued;
  else
    retired := (retired + freed_writes) % SEQ_MOD;
  end;
end;
end;

-- Purge of d, before, with or after that of s. The queues of buffer s toward d
-- are shared by both purges, and a write is freed and counted once.
ruleset late: boolean do
rule "host d is purged"
  PURGE_D & !d_purged & (!late | late_write_ok())
==>
var freed_writes: ahead_t;
begin
  if late then
    count_late_write();
  end;
  d_purged := true;

  freed_writes := posted_count;
  while posted_count > 0 do
    pop_queue(CLS_P);
  end;
  if read_count > 0 then
    pop_queue(CLS_NP);
  end;
  while cpl_count > 0 do
    pop_queue(CLS_CPL);
  end;
  purge_writes();

  retired := (retired + freed_writes) % SEQ_MOD;
  if PURGE_COUNTS_SHARED_TWICE & fenced then
    retired := (retired + s_freed) % SEQ_MOD;
  end;
end;
end;

-- The walk frees the late write once, whichever purges named its queue, and it
-- counts as retired like the writes freed at the purge.
rule "the purge frees the late write"
  late_write
==>
begin
  late_write := false;
  writes_open := writes_open - 1;
  retire_one();
end;

invariant "retired never passes enqueued"
  distance(retired, enqueued) <= writes_open;

invariant "open writes are queued or in flight"
  writes_open = posted_count + writes_in_flight + (late_write ? 1 : 0);

liveness "pipeline drains"
  !CHECK_DRAIN | !late_write & posted_count = 0 & read_count = 0 & cpl_count = 0 & staging_count = 0 & !bypass_valid;
