Ordering and region locks
=========================

The ordering tracker serializes pieces that touch the same lock granule of a namespace. A piece is the part of a command inside one lock granule, and it takes a region lock just before its media access and gives it back when that access ends. This document specifies the lock rules, the lock table (``fxn_track_lock``) and how the tracker uses it. The rules and the pipeline are model-checked (see Model checking).

Lock rules
----------

Every namespace owns a power-of-two range of buckets in the 1024-bucket lock table, set by firmware. A granule index is hashed into that range, so two namespaces never share a bucket, and a hash collision only serializes granules of the same namespace.

Pieces take locks in these modes:

============================================== =========
Piece                                          Mode
============================================== =========
Read, Verify, Compare not part of a fused pair shared
Write, Copy destination                        exclusive
Fused Compare-and-Write                        exclusive
============================================== =========

A bucket holds a writer flag, a reader count and a FIFO of waiting pieces. The rules are:

1. A request is granted at once only if the bucket has no waiter and no holder that conflicts with it. Otherwise it joins the tail of the FIFO, so a stream of readers can't starve a writer.
2. When a release leaves the bucket without a holder, the head waiter is granted. If it is a reader, the readers queued directly behind it are granted too, up to the next writer.
3. A piece whose range touches two granules takes the bucket with the lower index first and its second bucket only after the first is granted. If both granules hash to one bucket, it takes one lock.
4. A fused Compare-and-Write takes one exclusive lock when both commands are present and keeps it from the start of the Compare until the Write ends or is aborted. A Compare that fails releases the lock without a write.
5. A Write Zeroes, Write Uncorrectable or Dataset Management deallocate command raises the barrier of its namespace as its piece is issued, before any piece of a later command of the namespace is issued. A Write Zeroes with PRACT set on a namespace with PI is the exception: its pieces take exclusive locks like a Write's. New lock requests of that namespace are then held, in arrival order, in front of the lock table. When no piece of the namespace holds a lock, the command runs and lowers the barrier, and the held requests are replayed in order.
6. The second request of a piece that already holds its first lock is never held by a barrier. It goes straight to its bucket.

Rule 6 is needed to avoid a deadlock, which is shown by the protocol model. Take a namespace without atomic boundaries and a granule of 8 blocks. A Write of LBA 4 to 11 is one piece that touches granules 0 and 1 and is granted bucket 3. A deallocate then raises the barrier before the Write asks for bucket 7. Without rule 6 the barrier waits for the Write's lock on bucket 3, and the Write's request for bucket 7 waits behind the barrier, so neither can proceed. With rule 6 the second request passes, the Write completes and releases both locks, and then the deallocate runs.

Note that a request that passes the barrier by rule 6 can overtake requests for the same bucket that the barrier is holding. FIFO order is kept among requests that have reached a bucket, not among requests still held by a barrier.

Every lock operation is a message between a piece and the lock table. The lock table treats these as protocol errors, and the RTL carries an assertion for each:

- a release for a bucket that the piece does not hold,
- a request for a bucket that the piece already holds,
- a grant to a piece that is not waiting for that bucket.

Lock table pipeline
-------------------

The bucket table is a 1024-entry RAM and the waiter links live in the 512-entry piece table, indexed by media tag. Both are behind the RAM wrappers with one cycle of read latency.

================ ============================================================
Bucket field     Meaning
================ ============================================================
``writer``       an exclusive lock is held
``readers``      number of shared locks held
``waiting``      the FIFO is not empty
``head``         tag of the first waiting piece
``tail``         tag of the last waiting piece
``head_mode``    mode that the head waiter asks for
================ ============================================================

================ ============================================================
Piece field      Meaning
================ ============================================================
``next``         tag of the waiter behind this piece
``next_mode``    mode that the waiter behind this piece asks for
================ ============================================================

The mode of a waiter is stored with the link that points to it, so the new head and its mode come from one piece table read when the head is dequeued.

One operation enters the pipeline each cycle. An operation is an acquire, a release, or a continuation that the pipeline issues to itself. The stages are:

======= ======================================================================
Stage   Work
======= ======================================================================
A       The operation is selected and the bucket RAM is read.
B       The bucket value is selected from the forwarding paths. The decision is made: grant at once, link behind the tail, release, or grant the head. The piece table is written (link behind the tail) or read (dequeue the head).
C       The new head is taken from the piece table data. The bucket is written back, the grant is sent, and a continuation is queued when needed.
======= ======================================================================

A bucket is read in stage A and written in stage C, two cycles later, and a RAM read in the same cycle as a write to the same address returns the old value. Stage B therefore selects the bucket value in this order of priority:

1. the value that stage C writes in the same cycle, for the operation directly ahead,
2. the write register, which holds the bucket number and value that stage C wrote in the previous cycle,
3. the RAM read data.

Both forwarding paths are required. The pipeline model found that without the write register, two operations on one bucket that enter two cycles apart (with a bubble or an operation on another bucket between them) leave the younger one with the value from before the older one's write. In the counterexample two exclusive acquires of one bucket were both granted.

The pipeline never stalls for a bucket hazard. The piece table needs no forwarding, because it is written and read only in stage B, one operation a cycle, and a write is visible to the read in the next cycle.

Only one waiter is granted per pass, because granting the readers behind the head would need one piece table read per reader. When stage C grants a shared lock and the new head also asks for a shared lock with no writer present, it queues a continuation for that bucket. A continuation enters stage A ahead of new acquires and releases and grants the new head if it still fits. A burst of k readers leaving the FIFO therefore takes k passes. The continuation queue needs at most three entries, one for each stage that can hold a grant.

A release of a shared lock while other readers still hold the bucket grants nothing. Acquires never grant waiters.

After reset the pipeline writes an empty value into every bucket, one a cycle, and takes no operation until it has done so (1024 cycles in the full build). The waiter links need no clearing, because a link is read only after it was written.

Lock table unit
---------------

``fxn_track_lock`` holds the barrier gate, the pipeline above and a queue of second-bucket requests. Its ports are:

======================= ====== ============ ================================================
Port                    Dir    Type         Meaning
======================= ====== ============ ================================================
``acq_valid``, ``acq``  in     lock_acq_t   acquire of one piece, with ``acq_ready``
``rel_valid``, ``rel``  in     lock_rel_t   release of one piece, with ``rel_ready``
``gnt_valid``           out    tag_t        the piece ``gnt_tag`` holds every bucket it asked for
``barrier_raise_*``     in     ns_t         raise the barrier of a namespace, with ready
``barrier_clear_*``     out    ns_t         the namespace holds no lock, one pulse
``barrier_lower_*``     in     ns_t         lower the barrier, always accepted
======================= ====== ============ ================================================

The parameters are ``NUM_TAG`` (512), ``NUM_BUCKET`` (1024) and ``NUM_NS`` (32). The unit keeps this contract:

1. An acquire names the piece's tag, namespace and mode, and one bucket (``two`` = 0) or two buckets (``two`` = 1, ``bucket0`` below ``bucket1``, never equal).
2. The unit requests ``bucket0`` first and ``bucket1`` only after ``bucket0`` is granted. It pulses ``gnt_valid`` with ``gnt_tag`` once, when every bucket of the piece is held. ``gnt_valid`` has no ready.
3. A tag has at most one acquire outstanding or held. Its release names the same buckets, comes only after the grant, and frees every bucket of the piece. Two buckets take two operations of the pipeline, in either order.
4. ``barrier_raise`` is accepted when no barrier of that namespace is up. From the cycle it is accepted, acquires of that namespace that have not passed the gate are held in arrival order. The gate and the raise are decided in one place in the same cycle. A raise is also accepted while acquires held by the namespace's last barrier are still being replayed. Those that remain stay held, in order and ahead of every later acquire, and are replayed after the new barrier lowers.
5. A piece counts against its namespace from the cycle its acquire passes the gate until its release is accepted. ``barrier_clear`` pulses once for the namespace when its count is zero.
6. ``barrier_lower`` may come only after the clear. The held acquires are then replayed in order before any new acquire of that namespace, and an acquire that arrives while held ones remain is held too.
7. The request for a piece's second bucket never meets the gate (rule 6 of the lock rules). Other namespaces are never slowed by a barrier.

Every violation of items 1 to 3 and 6 fires an assertion in the unit, in addition to the three protocol errors above.

The second-bucket queue holds a request for each two-bucket piece whose first bucket is granted. It is a 512-entry FIFO because each tag can be in it once. Stage A takes, in this order of priority, a continuation, a second-bucket request, the second half of a two-bucket release, a release, and then an acquire from the gate. At the gate a new acquire goes ahead of a replay, so that replays do not slow other namespaces, until the replay has waited three cycles, and then the replay goes first. One namespace replays at most one acquire every two cycles.

Locks in the tracker
--------------------

Buckets
~~~~~~~

The granule index of a block is ``(LBA - NABO) >> GRANULE_SHIFT``, counted with a signed shift so that blocks below NABO lie in granule -1. The tracker folds the 48-bit index into 10 bits by XOR of 10-bit slices and takes the bucket

    ``BUCKET_BASE + (fold & (2^BUCKET_SHIFT - 1))``

so that a namespace uses only its own range (R2). A piece inside one granule takes one bucket. A piece that spans two granules takes the buckets of both, in index order, or one bucket when both granules hash alike.

When locks are taken
~~~~~~~~~~~~~~~~~~~~

=================== ========== ================================== ======================================
Piece               Mode       Acquired                           Released
=================== ========== ================================== ======================================
Read                shared     when the data mover grants credit   at its media response
Verify              shared     when its settings reach the media   at its media response
Write               exclusive  at ``PEV_WR_LANDED`` without error  at its media response
Compare             shared     at ``PEV_WR_LANDED`` without error  at its media response
Fused pair          exclusive  at ``PEV_WR_LANDED`` without error  after the Write's media response, or when the compare fails
=================== ========== ================================== ======================================

A piece sends its media command when its grant arrives, so its media access always lies inside the time it holds the lock. A piece whose data fails to land takes no lock and sends nothing to the media. A lock is released before the piece's tag is returned to the pool, in one queue, so a reused tag never meets the old holder's lock.

Barrier raise
~~~~~~~~~~~~~

The issue stage (``fxn_track_issue``) makes every raise. A Write Zeroes or Write Uncorrectable piece, or the deallocate piece of a Dataset Management command whose list passed its check (a piece of more than one block), waits at the head of the stage until the space engine's input register is empty, and then offers ``barrier_raise`` for its namespace. The piece goes to the engine in the cycle the raise is accepted, and the pieces behind it wait until then. The splitter steps the pieces of a namespace in command order, the stage issues them in that order, and a piece asks for its lock only after it is issued, so every piece of a later command of the namespace reaches the gate after the raise and is held.

The deallocate piece of a Dataset Management command is requested from the rate limiter only after the space engine has checked the command's list, which has then landed and been detached. A list that passed gives a piece that carries its length in bytes and raises the barrier. A list that failed the check gives a piece of one block, which raises none and ends with LBA Out of Range, and a list that failed to land ends its command without a deallocate piece. After the raise the command waits for the clear, sends its requests and gives its list back, and none of these waits for a resource that a held piece keeps. The design guide gives the argument in full under Verify and space management.

Compare and Compare-and-Write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A Compare is split like a Read. For each piece the data mover reads the host compare data and sends ``PEV_WR_LANDED``. The tracker then takes a shared lock and sends a media read (op ``POP_COMPARE``) on the grant. The data mover lands the media blocks, compares them and sends ``PEV_CMP_DONE``. The piece is done after both ``PEV_CMP_DONE`` and ``PEV_MEDIA_DONE``.

When the host data of a Compare or fused pair fails to land, the tracker takes no lock and sends no media read, and the piece is done at ``PEV_CMP_DONE``, which the data mover sends with the landing status once it has freed the piece's buffer. Other pieces that fail to land are done at ``PEV_WR_LANDED``.

A fused pair reaches the tracker as one admitted command (``slot`` = Compare, ``second_slot`` = Write) and is always one piece (``POP_CAW``) of at most ACWU + 1 blocks in at most two granules (R18). The sequence is:

1. The data mover reads both host buffers and sends ``PEV_WR_LANDED``.
2. The tracker takes the exclusive lock and sends a media read (op ``POP_CAW``) on the grant.
3. After ``PEV_CMP_DONE`` and the read's ``PEV_MEDIA_DONE``, a successful compare sends the media write through the write path, with the lock still held. A failed compare releases the lock and writes nothing.
4. After the write's ``PEV_WR_SENT`` and ``PEV_MEDIA_DONE`` the lock is released.

The two commands complete as below, which follows the fused operation rules of the base specification and NVM Command Set 1.3 (Compare and Write): when the first command fails the second is aborted, and when the Write fails the Compare keeps its own result.

============================================== ======================== ===========================================
Outcome                                        Compare                  Write
============================================== ======================== ===========================================
Both succeed                                   success                  success
Host data fails to land                        that status              Command Aborted due to Failed Fused Command
Miscompare                                     Compare Failure (media)  Command Aborted due to Failed Fused Command
Media read error or a block error on landing   that status              Command Aborted due to Failed Fused Command
Write fails (protection or media)              success                  that status
============================================== ======================== ===========================================

Command Aborted due to Failed Fused Command is generic status 09h with DNR clear. The Compare's CQE is always posted first and the Write's right after it, as two consecutive completions of the tracker. The admission window bytes of the pair are returned with the first.

Statuses of a piece
~~~~~~~~~~~~~~~~~~~

A piece can collect several statuses: its landing, its media response, ``PEV_HOST_DONE``, ``PEV_CMP_DONE`` and ``PEV_WR_SENT``. The piece reports the failure of its lowest failing block (``piece_evt_t.blk``), and a command reports that of its lowest failing block over all pieces. On a tie the media response wins. A failure reported with ``PEV_WR_SENT`` wins over any media status of the same write, because that write was sent with the abort flag and the media answers it with ABORTED.

The parameter ``WR_SENT_EVENTS`` of ``fxn_track`` makes every media write wait for ``PEV_WR_SENT`` as well as its media response. Set it to match the data mover's parameter of the same name. With it clear, a write piece is done at its media response.

Atomic writes and multi-piece commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a namespace without atomic boundaries, a Write or fused pair that is one piece and spans two granules (an atomic write) never runs alongside a command of more than one piece. The splitter counts, per namespace, the pieces in flight of each of the two classes, from the split to the end of the piece. It holds a command of one class while the other class has pieces in flight, before the command takes buffer credit. Commands of a namespace are split in arrival order, so the waiting command also holds the commands behind it, and order is kept. No command table or RAM is searched.

Cost of a piece
~~~~~~~~~~~~~~~

Every stage of the tracker can take a new piece each cycle, and some stages are busy for more than one cycle with a piece. A 512-byte piece (one block, one bucket) uses each stage as follows.

=================== ======================================================================
Stage               Use by one 512-byte piece
=================== ======================================================================
Namespace queue     one command every 5 cycles in one namespace, one a cycle over several
Splitter, issue     1 cycle
Lock table          1 operation to acquire and 1 to release (2 each with two buckets), plus 1 per continuation
Event unit          3 events for a Read or a Write, 4 for a Write with ``PEV_WR_SENT`` or a Compare, up to 7 for a fused pair
Command table       3 operations for a one-piece command (admission, piece done, split end)
Media commands      1 cycle
=================== ======================================================================

The event unit takes one event a cycle while its done, lock and retire queues have room. A lock grant also waits for room in the media command queue, and each fused pair holds one entry of that queue from its grant to the end of its compare, so the write that a passing compare sends always fits. Data mover and media events never wait for that queue, because a media write at its head can wait for the data mover's write stream, which in turn waits for its ``PEV_WR_SENT`` to be taken.

Every stage therefore serves a 512-byte Read or Write piece in 5 cycles or fewer, and the command table's three operations per command set the limit when every command is one piece. The test ``track_unit_rate`` sends 2000 one-block commands with no stalls and measured these figures:

=========================== ====================
Commands                    Cycles per piece
=========================== ====================
Reads, one namespace        7.00
Writes, one namespace       7.00
Reads, every namespace      2.96
Writes, every namespace     3.53
=========================== ====================

The test draws the settings of every namespace at random, and the figures for one namespace depend on its granule size. Three in four commands start at an LBA of at most 4,000, so with a granule of 2,048 blocks most one-block Writes fall into two or three buckets and wait for one another's locks. Writes of one namespace then took 26.28 cycles a piece. Any change to the random draws of the bench can move these figures, including a change to the order of its processes, because the simulator seeds processes in the order of declaration.

``perf_random_read`` measured 15.31 cycles per 512-byte completion at the top level with locks in place.

Synthesis of ``fxn_track`` alone at the slow corner meets the 2,222 ps clock with 37 ps to spare by the synthesis estimate (108,239 cells, with the Verify, barrier and list pieces), and ``fxn_track_lock`` alone with 12 ps to spare (9,389 cells). Synthesis trades spare time for area, and estimates some 590 ps to spare for a build for speed. The longest path of the lock table runs through the gate's replay stage, and that of the tracker from the tenant of a namespace's command in the splitter to the namespace's request cursor.


Model checking
--------------

Two Murphi models are kept in ``model/`` and run by ``make model`` (rumur, with its C output compiled at -O2 -mcx16). They run outside CI. Idle fields are undefined so that states do not multiply.

========================= ============================================================= ========================= ==================
Model                     Size                                                          Result                    Run time
========================= ============================================================= ========================= ==================
Lock protocol             3 pieces, 2 namespaces, 2 buckets each, 3 granules a          no error, 889,611 states  66 s
                          namespace with granules 1 and 2 in one bucket, one barrier
                          per namespace
Lock protocol without     the same                                                      deadlock (expected)       4 s
rule 6
Lock pipeline             3 pieces, 2 buckets, stages A to C with both forwarding       no error, 1,123,050       62 s
                          paths, bubbles between operations at any point, one           states
                          namespace with its barrier gate, held queue and count,
                          pieces issued before they ask for a lock, and the raise
                          made in the step that admits the barrier command
Lock pipeline without     the same                                                      lost update (expected)    under 1 s
the write register
Lock pipeline counting    the same, with a piece counted as it leaves stage B           barrier running with a    under 1 s
late                                                                                    piece past the gate
                                                                                        (expected)
Lock pipeline raising     the same, with the barrier command admitted in one step and   piece issued after the    under 1 s
late                      its barrier raised in a later clock                           barrier command passed
                                                                                        the gate (expected)
========================= ============================================================= ========================= ==================

The run times are from one ``make model`` on 8 cores shared with other jobs.

``make model`` passes only when the two full models find no error and the four reduced ones find exactly the error shown.

The protocol model checks that no two pieces with conflicting modes are in their media access on one bucket, that the writer flag and reader count match the holders, that a bucket with waiters always has a holder that blocks its head, that every waiter waits for the bucket it is queued in, that a running barrier has no piece of its namespace in a media access, and that a piece is never queued in two places. It flags every unexpected message as an error, and it checks that from every state all pieces and barriers can come to rest.

The pipeline model compares every bucket value that stage B selects with an abstract lock (holders and an ordered queue), and fails on any difference, on a grant that is not the abstract head, and on a grant to a piece that is not waiting. It also checks mutual exclusion among holders, that a grantable head always has an operation or continuation on its way, and that the pipeline can always drain. Its one namespace has a barrier gate in front of stage A, with the raise decided in the same clock step as the gate, a held queue replayed in order, and the count of pieces past the gate. It checks that the count equals the pieces between the gate and their release, and that no such piece exists while the barrier is running. Counting a piece only as it leaves stage B breaks the second check, as the reduced run shows. Each piece is issued in a step of its own before it asks for its lock, and a piece issued after the barrier command's admission is marked until the barrier lowers. The model checks that no marked piece passes the gate. Admitting the barrier command in one step and raising its barrier in a later clock, as the space engine did after its range check, breaks that check at once, as the last reduced run shows.

These models leave things out:

- The protocol model takes each message as one atomic step of the lock table. The pipeline model covers the timing.
- The pipeline model has no piece that needs two buckets, so its barrier gate never sees a second request. Rule 6 is a rule of the protocol and is checked there.
- Neither model has credit, media tags or command slots. The resource order (slot, admission, credit, locks, media tag) keeps those free of cycles.
- Sizes are the smallest at which requests collide. Larger tables only add symmetric copies.

Decisions
---------

These choices were made while writing the models, and the RTL follows them:

- A piece holding its first lock passes a barrier with its second request (rule 6).
- A barrier replays held requests in order before any new request of its namespace, and a request that arrives while held ones remain is held too.
- The gate and the raise are decided in one place in the same cycle, and a piece is counted from the cycle its acquire passes the gate.
- The barrier is raised at the issue stage, in piece order, so no piece issued after a barrier command asks for its lock before the raise. In the pipeline model each piece is issued before it asks for its lock, and the raise is the step that admits the barrier command.
- Readers behind a granted reader are granted by continuations, one per pass, not in one cycle.
- The lock table forwards from stage C and from the write register, and never stalls for a hazard.
- Releases of one piece's two buckets are separate operations, and may be taken in either order.

Tests
-----

The tracker's unit testbench (``dv/unit/track/tb_track.sv``) runs random commands against its own model of splitting, statuses and completions. Its data mover and media models send every piece event, and it checks that no two pieces in conflicting modes reach the media with overlapping blocks of one namespace, that a barrier's clear comes only when no piece of its namespace is at the media and that no piece of that namespace reaches the media until the barrier lowers, and that an atomic write never takes credit beside a multi-piece command of its namespace. Its space engine model takes the barrier pieces, checks that the barrier is up as each arrives, holds it a while after its clear and lowers it, and it reports the check of each landed list, one in six failing. The testbench fails any lock grant to a piece of a command that its namespace loaded after a barrier command, from the cycle the rate limiter model admits the barrier command's piece until the barrier lowers, so a raise that comes after the admission is caught however short the gap.

======================= ==============================================================================
Test                    What it runs
======================= ==============================================================================
``track_unit``          Reads, Writes, Compares, fused pairs, flushes and aborts in six phases: clean,
                        media and host errors, stalls, a busy phase, a hot phase in which 80% of
                        commands touch LBAs 0 to 48, and a barrier phase in which 15% of commands
                        are Write Zeroes, Write Uncorrectable or Dataset Management, whose lists
                        land, fail to land or fail their check. ``PEV_WR_SENT`` is awaited.
``track_unit_reduced``  The same in the reduced build, with ``WR_SENT_EVENTS`` clear.
``track_unit_rate``     The piece rates of the table above, then a short run of every phase.
======================= ==============================================================================

The lock table's own testbench (``tb_track_lock``) is written from the unit contract above and holds these cases, which passed on this RTL:

=============================== ============================================================================
Test                            Case
=============================== ============================================================================
``track_barrier_second_lock``   Namespace without atomic boundaries, granule 8. Write of LBA 4 to 11 granted
                                bucket 3, deallocate raises the barrier, Write asks for bucket 7. The Write
                                must finish, then the deallocate.
``track_barrier_held_order``    Requests held by a barrier are granted in arrival order after it lowers.
``track_forward_two_cycles``    Two exclusive acquires of one bucket entering two cycles apart, with a
                                bubble and with an operation on another bucket between them. Only one may
                                be granted.
``track_forward_back_to_back``  Acquire, release and acquire of one bucket on consecutive cycles.
``track_reader_batch``          A writer holds, three readers and then a writer wait. On release the three
                                readers are granted on consecutive passes and the writer waits.
``track_fifo_no_starvation``    A reader holds, a writer waits, new readers keep arriving. The writer is
                                granted after the first reader releases.
``track_two_granules_one_lock`` A piece whose two granules hash to one bucket takes and releases one lock.
``track_fused_hold``            A fused Compare-and-Write keeps its lock from Compare to the end of Write,
                                and releases it after a failed Compare.
``track_namespaces_apart``      Two namespaces whose granules hash alike never wait on each other.
``track_barrier_race``          Raises from four cycles before to three cycles after an acquire of its
                                namespace.
``track_lock_random_*``         Random acquires, releases and barriers against a reference model.
=============================== ============================================================================

The top-level tests ``compare``, ``caw`` and ``random_compare`` send Compares and fused pairs through the tracker. Write Zeroes, Write Uncorrectable and Dataset Management raise barriers at the top level, and ``barrier_write_dealloc`` runs the deallocate of the example under rule 6 against the Write of LBA 4 to 11. ``barrier_dsm_write``, ``barrier_reads_writes`` and ``barrier_matrix`` put Reads, Writes, Verifies and Write Zeroes with PRACT behind each barrier command in one doorbell, and their media port watch fails any read or write of the namespace whose commands were all submitted after an unfinished barrier command of their SQ (see the verification plan).
