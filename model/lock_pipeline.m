-- Lock table pipeline

const
  PIECES: 3;
  BUCKETS: 2;
  -- Forward the last bucket written from the write register to stage B.
  -- Set false to see a younger operation read a stale bucket.
  FORWARD_WRITE_REGISTER: true;
  -- Count a piece from the cycle its acquire passes the barrier gate.
  -- Set false to count it two cycles later, as it leaves stage B, and see a
  -- barrier clear while that piece is on its way to a bucket.
  COUNT_AT_GATE: true;
  -- Raise the barrier in the step that admits its command, as the issue
  -- stage does. Set false to raise it in a later clock, as the space engine
  -- did after the range check, and see a piece issued after the barrier
  -- command pass the gate.
  RAISE_AT_ADMISSION: true;

type
  piece_t: scalarset(PIECES);
  bucket_t: 0..BUCKETS-1;
  count_t: 0..PIECES;
  slot_t: 0..PIECES-1;

  mode_t: enum { SHARED, EXCLUSIVE };
  op_t: enum { ACQUIRE, RELEASE, CONTINUE };
  phase_t: enum { IDLE, ISSUED, ACQUIRE_PENDING, HELD_BY_BARRIER, WAITING, HOLDING,
                  RELEASE_PENDING };
  barrier_state_t: enum { LOWERED, ADMITTED, RAISED, RUNNING };

  bucket_entry_t: record
    writer: boolean;
    readers: count_t;
    waiting: boolean;
    head: piece_t;
    tail: piece_t;
    head_mode: mode_t;
  end;

  piece_entry_t: record
    next: piece_t;
    next_mode: mode_t;
  end;

  stage_t: record
    valid: boolean;
    op: op_t;
    piece: piece_t;
    bucket: bucket_t;
    mode: mode_t;
    counted: boolean;
  end;

  -- Stage C also carries what stage B decided
  decided_t: record
    entry: bucket_entry_t;
    grant: boolean;
    grant_piece: piece_t;
    grant_mode: mode_t;
    dequeue: boolean;
  end;

  write_register_t: record
    valid: boolean;
    bucket: bucket_t;
    entry: bucket_entry_t;
  end;

  piece_record_t: record
    phase: phase_t;
    bucket: bucket_t;
    mode: mode_t;
    grant_valid: boolean;
    -- Issued after the barrier command was admitted, until the barrier lowers
    later: boolean;
  end;

  ghost_bucket_t: record
    writer: boolean;
    readers: count_t;
    queue: array [slot_t] of piece_t;
    modes: array [slot_t] of mode_t;
    count: count_t;
  end;

var
  bucket_ram: array [bucket_t] of bucket_entry_t;
  piece_ram: array [piece_t] of piece_entry_t;
  stage_a: stage_t;
  stage_b: stage_t;
  read_data_b: bucket_entry_t;
  stage_c: stage_t;
  decided_c: decided_t;
  piece_data_c: piece_entry_t;
  write_register: write_register_t;
  continue_valid: array [bucket_t] of boolean;
  pieces: array [piece_t] of piece_record_t;
  ghost: array [bucket_t] of ghost_bucket_t;
  -- One namespace holds every bucket, with one barrier, its count and its held queue
  barrier: barrier_state_t;
  live_count: count_t;
  held: array [slot_t] of piece_t;
  held_count: count_t;

function grantable(writer: boolean; readers: count_t; mode: mode_t): boolean;
begin
  return !writer & (mode = SHARED | readers = 0);
end;

-- Pieces between the barrier gate and their release
function past_gate(): count_t;
var n: count_t;
begin
  n := 0;
  for p: piece_t do
    if pieces[p].phase = WAITING | pieces[p].phase = HOLDING |
       pieces[p].phase = RELEASE_PENDING then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Finish stage C: new head from the piece table
function finish_c(): bucket_entry_t;
var entry: bucket_entry_t;
begin
  entry := decided_c.entry;
  if decided_c.dequeue then
    entry.head := piece_data_c.next;
    entry.head_mode := piece_data_c.next_mode;
  endif;
  return entry;
end;

-- Check the decoded bucket against the abstract one
procedure check_against_ghost(b: bucket_t; entry: bucket_entry_t);
begin
  if entry.writer != ghost[b].writer | entry.readers != ghost[b].readers then
    error "bucket holders differ from the abstract lock";
  endif;
  if entry.waiting != (ghost[b].count > 0) then
    error "bucket waiting flag differs from the abstract queue";
  endif;
  if entry.waiting then
    if entry.head != ghost[b].queue[0] | entry.head_mode != ghost[b].modes[0] then
      error "bucket head differs from the abstract queue";
    endif;
    if entry.tail != ghost[b].queue[ghost[b].count - 1] then
      error "bucket tail differs from the abstract queue";
    endif;
  endif;
end;

procedure ghost_pop(b: bucket_t);
begin
  for j: slot_t do
    if j + 1 < ghost[b].count then
      ghost[b].queue[j] := ghost[b].queue[j + 1];
      ghost[b].modes[j] := ghost[b].modes[j + 1];
    endif;
  endfor;
  ghost[b].count := ghost[b].count - 1;
  undefine ghost[b].queue[ghost[b].count];
  undefine ghost[b].modes[ghost[b].count];
end;

procedure ghost_take(b: bucket_t; mode: mode_t);
begin
  if mode = SHARED then
    ghost[b].readers := ghost[b].readers + 1;
  else
    ghost[b].writer := true;
  endif;
end;

-- Start state

startstate
begin
  for b: bucket_t do
    bucket_ram[b].writer := false;
    bucket_ram[b].readers := 0;
    bucket_ram[b].waiting := false;
    continue_valid[b] := false;
    ghost[b].writer := false;
    ghost[b].readers := 0;
    ghost[b].count := 0;
  endfor;
  stage_a.valid := false;
  stage_b.valid := false;
  stage_c.valid := false;
  write_register.valid := false;
  barrier := LOWERED;
  live_count := 0;
  held_count := 0;
  for p: piece_t do
    pieces[p].phase := IDLE;
    pieces[p].grant_valid := false;
    pieces[p].later := false;
  endfor;
end;

-- Pieces

ruleset p: piece_t do
  rule "piece is issued"
    pieces[p].phase = IDLE
  ==>
  begin
    pieces[p].phase := ISSUED;
    pieces[p].later := barrier != LOWERED;
  end;
endruleset;

ruleset p: piece_t; b: bucket_t; m: mode_t do
  rule "piece asks for a lock"
    pieces[p].phase = ISSUED
  ==>
  begin
    pieces[p].phase := ACQUIRE_PENDING;
    pieces[p].bucket := b;
    pieces[p].mode := m;
  end;
endruleset;

ruleset p: piece_t do
  rule "piece takes its grant"
    pieces[p].grant_valid
  ==>
  begin
    if pieces[p].phase != WAITING then
      error "unexpected grant";
    endif;
    pieces[p].grant_valid := false;
    pieces[p].phase := HOLDING;
  end;

  rule "piece ends its media access"
    pieces[p].phase = HOLDING
  ==>
  begin
    pieces[p].phase := RELEASE_PENDING;
  end;
endruleset;

-- Barrier of the namespace

rule "barrier command is admitted before its raise"
  !RAISE_AT_ADMISSION & barrier = LOWERED
==>
begin
  barrier := ADMITTED;
end;

rule "barrier clears"
  barrier = RAISED & live_count = 0
==>
begin
  barrier := RUNNING;
end;

rule "barrier lowers"
  barrier = RUNNING
==>
begin
  barrier := LOWERED;
  for p: piece_t do
    pieces[p].later := false;
  endfor;
end;

-- One clock cycle. The input is a pending continuation, a piece's
-- operation, the replay of the oldest held acquire, or a bubble. A barrier
-- may be raised in the same cycle, and the gate sees that raise. With
-- RAISE_AT_ADMISSION the raise admits the barrier command too.

ruleset input: 0..BUCKETS + 2; chosen: piece_t; raise: boolean do
  rule "clock"
    (!raise | (RAISE_AT_ADMISSION & barrier = LOWERED) |
     (!RAISE_AT_ADMISSION & barrier = ADMITTED)) &
    ((input = BUCKETS + 1 &
      (forall b: bucket_t do !continue_valid[b] endforall)) |
     (input < BUCKETS & continue_valid[input]) |
     (input = BUCKETS &
      (forall b: bucket_t do !continue_valid[b] endforall) &
      (pieces[chosen].phase = ACQUIRE_PENDING | pieces[chosen].phase = RELEASE_PENDING)) |
     (input = BUCKETS + 2 &
      (forall b: bucket_t do !continue_valid[b] endforall) &
      held_count > 0 & (barrier = LOWERED | barrier = ADMITTED) & !raise &
      held[0] = chosen))
  ==>
  var entry: bucket_entry_t;
  var final_c: bucket_entry_t;
  var next_c: stage_t;
  var next_decided: decided_t;
  var next_piece_data: piece_entry_t;
  var next_a: stage_t;
  var next_read: bucket_entry_t;
  var head: piece_t;
  var gate_closed: boolean;
  begin
    gate_closed := raise | barrier = RAISED | barrier = RUNNING | held_count > 0;
    if raise then
      barrier := RAISED;
    endif;

    -- Stage A reads the bucket RAM before stage C writes it
    undefine next_read;
    if stage_a.valid then
      next_read := bucket_ram[stage_a.bucket];
    endif;

    -- Stage C: write the bucket back, send the grant, queue a continuation
    if stage_c.valid then
      final_c := finish_c();
      bucket_ram[stage_c.bucket] := final_c;
      if decided_c.grant then
        if pieces[decided_c.grant_piece].grant_valid then
          error "duplicated grant";
        endif;
        pieces[decided_c.grant_piece].grant_valid := true;
        if decided_c.grant_mode = SHARED & final_c.waiting &
           final_c.head_mode = SHARED & !final_c.writer then
          continue_valid[stage_c.bucket] := true;
        endif;
      endif;
    endif;

    -- A piece counted late is counted as it leaves stage B
    if stage_b.valid & stage_b.op = ACQUIRE & !stage_b.counted then
      live_count := live_count + 1;
    endif;

    -- Stage B: forward, decide, access the piece table
    undefine next_c;
    undefine next_decided;
    undefine next_piece_data;
    next_c.valid := false;
    if stage_b.valid then
      entry := read_data_b;
      if FORWARD_WRITE_REGISTER & write_register.valid &
         write_register.bucket = stage_b.bucket then
        entry := write_register.entry;
      endif;
      if stage_c.valid & stage_c.bucket = stage_b.bucket then
        entry := final_c;
      endif;
      check_against_ghost(stage_b.bucket, entry);

      next_decided.grant := false;
      next_decided.dequeue := false;
      if stage_b.op = ACQUIRE then
        if !entry.waiting & grantable(entry.writer, entry.readers, stage_b.mode) then
          if stage_b.mode = SHARED then
            entry.readers := entry.readers + 1;
          else
            entry.writer := true;
          endif;
          next_decided.grant := true;
          next_decided.grant_piece := stage_b.piece;
          next_decided.grant_mode := stage_b.mode;
          ghost_take(stage_b.bucket, stage_b.mode);
        else
          -- Link behind the tail
          if entry.waiting then
            piece_ram[entry.tail].next := stage_b.piece;
            piece_ram[entry.tail].next_mode := stage_b.mode;
          else
            entry.waiting := true;
            entry.head := stage_b.piece;
            entry.head_mode := stage_b.mode;
          endif;
          entry.tail := stage_b.piece;
          ghost[stage_b.bucket].queue[ghost[stage_b.bucket].count] := stage_b.piece;
          ghost[stage_b.bucket].modes[ghost[stage_b.bucket].count] := stage_b.mode;
          ghost[stage_b.bucket].count := ghost[stage_b.bucket].count + 1;
        endif;
      else
        if stage_b.op = RELEASE then
          if stage_b.mode = SHARED then
            if entry.readers = 0 then
              error "release of a shared lock not held";
            endif;
            entry.readers := entry.readers - 1;
            ghost[stage_b.bucket].readers := ghost[stage_b.bucket].readers - 1;
          else
            if !entry.writer then
              error "release of an exclusive lock not held";
            endif;
            entry.writer := false;
            ghost[stage_b.bucket].writer := false;
          endif;
        endif;

        -- Grant the head waiter if it fits
        if entry.waiting & grantable(entry.writer, entry.readers, entry.head_mode) then
          head := entry.head;
          next_decided.grant := true;
          next_decided.grant_piece := head;
          next_decided.grant_mode := entry.head_mode;
          if entry.head_mode = SHARED then
            entry.readers := entry.readers + 1;
          else
            entry.writer := true;
          endif;
          ghost_take(stage_b.bucket, entry.head_mode);
          if ghost[stage_b.bucket].queue[0] != head then
            error "grant out of FIFO order";
          endif;
          ghost_pop(stage_b.bucket);
          if entry.head = entry.tail then
            entry.waiting := false;
            undefine entry.head;
            undefine entry.tail;
            undefine entry.head_mode;
          else
            next_decided.dequeue := true;
            next_piece_data := piece_ram[head];
            undefine entry.head;
            undefine entry.head_mode;
          endif;
          undefine piece_ram[head];
        endif;
      endif;
      if !entry.waiting then
        undefine entry.head;
        undefine entry.tail;
        undefine entry.head_mode;
      endif;
      next_decided.entry := entry;
      next_c := stage_b;
    endif;

    -- Write register holds the value stage C wrote
    if stage_c.valid then
      write_register.valid := true;
      write_register.bucket := stage_c.bucket;
      write_register.entry := final_c;
    else
      write_register.valid := false;
      undefine write_register.bucket;
      undefine write_register.entry;
    endif;

    -- Stage A: take the input and read the bucket
    undefine next_a;
    next_a.valid := false;
    if input < BUCKETS then
      next_a.valid := true;
      next_a.op := CONTINUE;
      next_a.counted := true;
      next_a.bucket := input;
      continue_valid[input] := false;
    elsif input = BUCKETS + 2 then
      -- Replay the oldest held acquire through the gate
      next_a.valid := true;
      next_a.op := ACQUIRE;
      next_a.piece := chosen;
      next_a.bucket := pieces[chosen].bucket;
      next_a.mode := pieces[chosen].mode;
      next_a.counted := COUNT_AT_GATE;
      if COUNT_AT_GATE then
        live_count := live_count + 1;
      endif;
      pieces[chosen].phase := WAITING;
      for j: slot_t do
        if j + 1 < held_count then
          held[j] := held[j + 1];
        endif;
      endfor;
      held_count := held_count - 1;
      undefine held[held_count];
    elsif input = BUCKETS then
      if pieces[chosen].phase = ACQUIRE_PENDING & gate_closed then
        -- Hold the acquire in arrival order
        held[held_count] := chosen;
        held_count := held_count + 1;
        pieces[chosen].phase := HELD_BY_BARRIER;
      else
        next_a.valid := true;
        next_a.piece := chosen;
        next_a.bucket := pieces[chosen].bucket;
        next_a.mode := pieces[chosen].mode;
        if pieces[chosen].phase = ACQUIRE_PENDING then
          next_a.op := ACQUIRE;
          next_a.counted := COUNT_AT_GATE;
          if COUNT_AT_GATE then
            live_count := live_count + 1;
          endif;
          pieces[chosen].phase := WAITING;
        else
          next_a.op := RELEASE;
          next_a.counted := true;
          live_count := live_count - 1;
          pieces[chosen].phase := IDLE;
          undefine pieces[chosen].bucket;
          undefine pieces[chosen].mode;
        endif;
      endif;
    endif;

    -- Advance the stages
    stage_c := next_c;
    decided_c := next_decided;
    piece_data_c := next_piece_data;
    stage_b := stage_a;
    read_data_b := next_read;
    stage_a := next_a;
  end;
endruleset;

-- Properties

ruleset b: bucket_t do
  invariant "mutual exclusion"
    forall p: piece_t do
      forall q: piece_t do
        (p != q &
         pieces[p].phase = HOLDING & pieces[q].phase = HOLDING &
         pieces[p].bucket = b & pieces[q].bucket = b)
        -> (pieces[p].mode = SHARED & pieces[q].mode = SHARED)
      endforall
    endforall;

  invariant "no lost grant"
    (ghost[b].count > 0 & grantable(ghost[b].writer, ghost[b].readers, ghost[b].modes[0]))
    -> (continue_valid[b] |
        (stage_a.valid & stage_a.bucket = b) |
        (stage_b.valid & stage_b.bucket = b) |
        (stage_c.valid & stage_c.bucket = b &
         decided_c.grant & decided_c.grant_mode = SHARED) |
        exists p: piece_t do
          pieces[p].phase = RELEASE_PENDING & pieces[p].bucket = b
        endexists);
endruleset;

invariant "barrier running with a piece past the gate"
  barrier = RUNNING ->
    forall p: piece_t do
      pieces[p].phase != WAITING & pieces[p].phase != HOLDING &
      pieces[p].phase != RELEASE_PENDING
    endforall;

invariant "piece issued after the barrier command passed the gate"
  forall p: piece_t do
    pieces[p].later ->
      (pieces[p].phase != WAITING & pieces[p].phase != HOLDING &
       pieces[p].phase != RELEASE_PENDING)
  endforall;

invariant "count differs from the pieces past the gate"
  COUNT_AT_GATE -> live_count = past_gate();

liveness "the pipeline can drain with every piece at rest"
  !stage_a.valid & !stage_b.valid & !stage_c.valid &
  (forall p: piece_t do pieces[p].phase = IDLE endforall);
