-- Region lock protocol

const
  PIECES: 3;
  NAMESPACES: 2;
  BUCKETS_PER_NS: 2;
  BUCKETS: 4;
  GRANULES: 3;
  -- A piece that already holds its first lock sends its second request past
  -- a raised barrier. Set false to see the barrier deadlock.
  SECOND_PASSES_BARRIER: true;

type
  piece_t: scalarset(PIECES);
  ns_t: 0..NAMESPACES-1;
  bucket_t: 0..BUCKETS-1;
  granule_t: 0..GRANULES-1;
  count_t: 0..PIECES;
  slot_t: 0..PIECES-1;

  kind_t: enum { READ, WRITE, FUSED };
  mode_t: enum { SHARED, EXCLUSIVE };
  phase_t: enum { IDLE, WAIT_FIRST, WAIT_SECOND, ACCESS, COMPARE, WRITE_PHASE };
  op_t: enum { REQUEST, RELEASE };
  barrier_state_t: enum { LOWERED, RAISED, RUNNING };
  hold_t: enum { NOT_HELD, HELD_SHARED, HELD_EXCLUSIVE };

  message_t: record
    op: op_t;
    bucket: bucket_t;
    mode: mode_t;
    second: boolean;
  end;

  piece_record_t: record
    phase: phase_t;
    kind: kind_t;
    mode: mode_t;
    first: bucket_t;
    last: bucket_t;
    two: boolean;
    outbox: array [0..1] of message_t;
    outbox_count: 0..2;
    grant_valid: boolean;
    grant_bucket: bucket_t;
  end;

  waiter_t: record
    piece: piece_t;
    mode: mode_t;
  end;

  bucket_record_t: record
    writer: boolean;
    readers: count_t;
    queue: array [slot_t] of waiter_t;
    queue_count: count_t;
  end;

  held_t: record
    piece: piece_t;
    bucket: bucket_t;
    mode: mode_t;
  end;

  barrier_record_t: record
    state: barrier_state_t;
    held: array [slot_t] of held_t;
    held_count: count_t;
  end;

var
  pieces: array [piece_t] of piece_record_t;
  buckets: array [bucket_t] of bucket_record_t;
  barriers: array [ns_t] of barrier_record_t;
  holds: array [piece_t] of array [bucket_t] of hold_t;

-- Bucket of a granule
function hash(ns: ns_t; granule: granule_t): bucket_t;
begin
  -- granules 1 and 2 collide
  if granule = 0 then
    return ns * BUCKETS_PER_NS;
  else
    return ns * BUCKETS_PER_NS + 1;
  endif;
end;

function ns_of(bucket: bucket_t): ns_t;
begin
  return bucket / BUCKETS_PER_NS;
end;

function ns_has_holder(ns: ns_t): boolean;
begin
  for p: piece_t do
    for b: bucket_t do
      if holds[p][b] != NOT_HELD & ns_of(b) = ns then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

-- Send a grant to a piece
procedure send_grant(p: piece_t; b: bucket_t; mode: mode_t);
begin
  if pieces[p].grant_valid then
    error "grant channel overflow";
  endif;
  if holds[p][b] != NOT_HELD then
    error "duplicated grant";
  endif;
  holds[p][b] := (mode = SHARED) ? HELD_SHARED : HELD_EXCLUSIVE;
  pieces[p].grant_valid := true;
  pieces[p].grant_bucket := b;
end;

-- Grant the head waiter and the readers behind it up to the next writer
procedure grant_waiters(b: bucket_t);
var granted: count_t;
var i: slot_t;
begin
  if buckets[b].writer | buckets[b].readers > 0 | buckets[b].queue_count = 0 then
    return;
  endif;
  granted := 0;
  if buckets[b].queue[0].mode = EXCLUSIVE then
    buckets[b].writer := true;
    send_grant(buckets[b].queue[0].piece, b, EXCLUSIVE);
    granted := 1;
  else
    while granted < buckets[b].queue_count & buckets[b].queue[granted].mode = SHARED do
      buckets[b].readers := buckets[b].readers + 1;
      send_grant(buckets[b].queue[granted].piece, b, SHARED);
      granted := granted + 1;
    endwhile;
  endif;

  -- Shift the rest to the head
  for j: slot_t do
    if j + granted < buckets[b].queue_count then
      buckets[b].queue[j] := buckets[b].queue[j + granted];
    endif;
  endfor;
  buckets[b].queue_count := buckets[b].queue_count - granted;
  for j: slot_t do
    if j >= buckets[b].queue_count then
      undefine buckets[b].queue[j];
    endif;
  endfor;
end;

-- Take a request into its bucket
procedure apply_request(p: piece_t; b: bucket_t; mode: mode_t);
begin
  if buckets[b].queue_count = 0 &
     !buckets[b].writer &
     (mode = SHARED | buckets[b].readers = 0) then
    if mode = SHARED then
      buckets[b].readers := buckets[b].readers + 1;
    else
      buckets[b].writer := true;
    endif;
    send_grant(p, b, mode);
  else
    if buckets[b].queue_count = PIECES then
      error "bucket queue overflow";
    endif;
    buckets[b].queue[buckets[b].queue_count].piece := p;
    buckets[b].queue[buckets[b].queue_count].mode := mode;
    buckets[b].queue_count := buckets[b].queue_count + 1;
  endif;
end;

procedure send(p: piece_t; op: op_t; b: bucket_t; mode: mode_t; second: boolean);
begin
  if pieces[p].outbox_count = 2 then
    error "piece outbox overflow";
  endif;
  pieces[p].outbox[pieces[p].outbox_count].op := op;
  pieces[p].outbox[pieces[p].outbox_count].bucket := b;
  pieces[p].outbox[pieces[p].outbox_count].mode := mode;
  pieces[p].outbox[pieces[p].outbox_count].second := second;
  pieces[p].outbox_count := pieces[p].outbox_count + 1;
end;

-- Send the releases and clear the piece
procedure finish(p: piece_t);
begin
  send(p, RELEASE, pieces[p].first, pieces[p].mode, false);
  if pieces[p].two then
    send(p, RELEASE, pieces[p].last, pieces[p].mode, false);
  endif;
  pieces[p].phase := IDLE;
  undefine pieces[p].kind;
  undefine pieces[p].mode;
  undefine pieces[p].first;
  undefine pieces[p].last;
  undefine pieces[p].two;
end;

function uses(p: piece_t; b: bucket_t): boolean;
begin
  return pieces[p].first = b | (pieces[p].two & pieces[p].last = b);
end;

function accessing(p: piece_t): boolean;
begin
  return pieces[p].phase = ACCESS |
         pieces[p].phase = COMPARE |
         pieces[p].phase = WRITE_PHASE;
end;

function idle_everywhere(): boolean;
begin
  for p: piece_t do
    if pieces[p].phase != IDLE | pieces[p].outbox_count != 0 then
      return false;
    endif;
  endfor;
  for n: ns_t do
    if barriers[n].state != LOWERED | barriers[n].held_count != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

-- Start state

startstate
begin
  for p: piece_t do
    pieces[p].phase := IDLE;
    pieces[p].outbox_count := 0;
    pieces[p].grant_valid := false;
    for b: bucket_t do
      holds[p][b] := NOT_HELD;
    endfor;
  endfor;
  for b: bucket_t do
    buckets[b].writer := false;
    buckets[b].readers := 0;
    buckets[b].queue_count := 0;
  endfor;
  for n: ns_t do
    barriers[n].state := LOWERED;
    barriers[n].held_count := 0;
  endfor;
end;

-- Pieces

ruleset p: piece_t; n: ns_t; g: granule_t; span: 1..2; k: kind_t do
  rule "piece starts"
    pieces[p].phase = IDLE & pieces[p].outbox_count = 0 & g + span <= GRANULES
  ==>
  var low: bucket_t;
  var high: bucket_t;
  begin
    low := hash(n, g);
    high := hash(n, g + span - 1);
    if high < low then
      high := hash(n, g);
      low := hash(n, g + span - 1);
    endif;
    pieces[p].kind := k;
    pieces[p].mode := (k = READ) ? SHARED : EXCLUSIVE;
    pieces[p].first := low;
    pieces[p].two := low != high;
    if low != high then
      pieces[p].last := high;
    endif;
    pieces[p].phase := WAIT_FIRST;
    send(p, REQUEST, low, pieces[p].mode, false);
  end;
endruleset;

ruleset p: piece_t do
  rule "piece takes a grant"
    pieces[p].grant_valid
  ==>
  var b: bucket_t;
  begin
    b := pieces[p].grant_bucket;
    pieces[p].grant_valid := false;
    undefine pieces[p].grant_bucket;
    if pieces[p].phase = WAIT_FIRST & b = pieces[p].first then
      if pieces[p].two then
        pieces[p].phase := WAIT_SECOND;
        send(p, REQUEST, pieces[p].last, pieces[p].mode, true);
      elsif pieces[p].kind = FUSED then
        pieces[p].phase := COMPARE;
      else
        pieces[p].phase := ACCESS;
      endif;
    elsif pieces[p].phase = WAIT_SECOND & b = pieces[p].last then
      if pieces[p].kind = FUSED then
        pieces[p].phase := COMPARE;
      else
        pieces[p].phase := ACCESS;
      endif;
    else
      error "unexpected grant";
    endif;
  end;

  rule "piece finishes its media access"
    pieces[p].phase = ACCESS
  ==>
  begin
    finish(p);
  end;

  rule "fused compare matches"
    pieces[p].phase = COMPARE
  ==>
  begin
    pieces[p].phase := WRITE_PHASE;
  end;

  rule "fused compare fails"
    pieces[p].phase = COMPARE
  ==>
  begin
    finish(p);
  end;

  rule "fused write ends"
    pieces[p].phase = WRITE_PHASE
  ==>
  begin
    finish(p);
  end;
endruleset;

-- Tracker

ruleset p: piece_t do
  rule "tracker takes a message"
    pieces[p].outbox_count > 0
  ==>
  var m: message_t;
  var n: ns_t;
  begin
    m := pieces[p].outbox[0];
    pieces[p].outbox[0] := pieces[p].outbox[1];
    undefine pieces[p].outbox[1];
    pieces[p].outbox_count := pieces[p].outbox_count - 1;
    n := ns_of(m.bucket);

    if m.op = REQUEST then
      if holds[p][m.bucket] != NOT_HELD then
        error "request for a lock already held";
      endif;
      if (barriers[n].state != LOWERED | barriers[n].held_count > 0) &
         !(SECOND_PASSES_BARRIER & m.second) then
        barriers[n].held[barriers[n].held_count].piece := p;
        barriers[n].held[barriers[n].held_count].bucket := m.bucket;
        barriers[n].held[barriers[n].held_count].mode := m.mode;
        barriers[n].held_count := barriers[n].held_count + 1;
      else
        apply_request(p, m.bucket, m.mode);
      endif;
    else
      if holds[p][m.bucket] = NOT_HELD then
        error "release of a lock not held";
      endif;
      if holds[p][m.bucket] = HELD_EXCLUSIVE then
        buckets[m.bucket].writer := false;
      else
        buckets[m.bucket].readers := buckets[m.bucket].readers - 1;
      endif;
      holds[p][m.bucket] := NOT_HELD;
      grant_waiters(m.bucket);
    endif;
  end;
endruleset;

-- Namespace barrier

ruleset n: ns_t do
  rule "barrier raised"
    barriers[n].state = LOWERED
  ==>
  begin
    barriers[n].state := RAISED;
  end;

  rule "barrier runs"
    barriers[n].state = RAISED & !ns_has_holder(n)
  ==>
  begin
    barriers[n].state := RUNNING;
  end;

  rule "barrier lowered"
    barriers[n].state = RUNNING
  ==>
  begin
    barriers[n].state := LOWERED;
  end;

  rule "held request replayed"
    barriers[n].state = LOWERED & barriers[n].held_count > 0
  ==>
  var h: held_t;
  begin
    h := barriers[n].held[0];
    for j: slot_t do
      if j + 1 < barriers[n].held_count then
        barriers[n].held[j] := barriers[n].held[j + 1];
      endif;
    endfor;
    barriers[n].held_count := barriers[n].held_count - 1;
    undefine barriers[n].held[barriers[n].held_count];
    apply_request(h.piece, h.bucket, h.mode);
  end;
endruleset;

-- Properties

ruleset b: bucket_t do
  invariant "mutual exclusion at the media"
    forall p: piece_t do
      forall q: piece_t do
        (p != q & accessing(p) & accessing(q) & uses(p, b) & uses(q, b))
        -> (pieces[p].mode = SHARED & pieces[q].mode = SHARED)
      endforall
    endforall;

  invariant "bucket counts match the holders"
    (buckets[b].writer ->
      (buckets[b].readers = 0 &
       exists p: piece_t do holds[p][b] = HELD_EXCLUSIVE endexists))
    &
    (!buckets[b].writer ->
      forall p: piece_t do holds[p][b] != HELD_EXCLUSIVE endforall)
    &
    forall p: piece_t do
      forall q: piece_t do
        (p != q & holds[p][b] = HELD_EXCLUSIVE) -> holds[q][b] = NOT_HELD
      endforall
    endforall;

  invariant "no lost grant"
    buckets[b].queue_count > 0 ->
      (buckets[b].writer |
       (buckets[b].readers > 0 & buckets[b].queue[0].mode = EXCLUSIVE));

  invariant "waiters wait for their bucket"
    forall i: slot_t do
      i < buckets[b].queue_count ->
        (holds[buckets[b].queue[i].piece][b] = NOT_HELD &
         ((pieces[buckets[b].queue[i].piece].phase = WAIT_FIRST &
           pieces[buckets[b].queue[i].piece].first = b) |
          (pieces[buckets[b].queue[i].piece].phase = WAIT_SECOND &
           pieces[buckets[b].queue[i].piece].last = b)))
    endforall;
endruleset;

ruleset n: ns_t do
  invariant "barrier runs alone in its namespace"
    barriers[n].state = RUNNING ->
      forall p: piece_t do
        !(accessing(p) & ns_of(pieces[p].first) = n)
      endforall;
endruleset;

ruleset p: piece_t do
  invariant "a piece waits in one place at most"
    (pieces[p].grant_valid ? 1 : 0) +
    ((exists b: bucket_t do
        exists i: slot_t do
          i < buckets[b].queue_count & buckets[b].queue[i].piece = p
        endexists
      endexists) ? 1 : 0) +
    ((exists n: ns_t do
        exists i: slot_t do
          i < barriers[n].held_count & barriers[n].held[i].piece = p
        endexists
      endexists) ? 1 : 0) <= 1;
endruleset;

liveness "every piece and barrier can come to rest"
  idle_everywhere();
