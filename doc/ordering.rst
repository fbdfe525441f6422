Ordering and region locks
=========================

The ordering tracker serializes pieces that touch the same lock granule of a namespace. A piece is the part of a command inside one lock granule, and it takes a region lock just before its media access and gives it back when that access ends. This document specifies the lock rules and the lock table pipeline that the tracker RTL must implement. Both were model-checked before the RTL was written (see Model checking).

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
5. A Write Zeroes, Write Uncorrectable or Dataset Management deallocate command raises the barrier of its namespace. New lock requests of that namespace are then held, in arrival order, in front of the lock table. When no piece of the namespace holds a lock, the command runs and lowers the barrier, and the held requests are replayed in order.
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

Model checking
--------------

Two Murphi models are kept in ``model/`` and run by ``make model`` (rumur, with its C output compiled at -O2 -mcx16). They run outside CI. Idle fields are undefined so that states do not multiply.

========================= ============================================================= ========================= ==================
Model                     Size                                                          Result                    Run time, 8 cores
========================= ============================================================= ========================= ==================
Lock protocol             3 pieces, 2 namespaces, 2 buckets each, 3 granules a          no error, 889,611 states  about 75 s
                          namespace with granules 1 and 2 in one bucket, one barrier
                          per namespace
Lock protocol without     the same                                                      deadlock (expected)       about 11 s
rule 6
Lock pipeline             3 pieces, 2 buckets, stages A to C with both forwarding       no error, 132,827 states  about 6 s
                          paths, bubbles between operations at any point
Lock pipeline without     the same                                                      lost update (expected)    under 1 s
the write register
========================= ============================================================= ========================= ==================

``make model`` passes only when the two full models find no error and the two reduced ones find exactly the error shown.

The protocol model checks that no two pieces with conflicting modes are in their media access on one bucket, that the writer flag and reader count match the holders, that a bucket with waiters always has a holder that blocks its head, that every waiter waits for the bucket it is queued in, that a running barrier has no piece of its namespace in a media access, and that a piece is never queued in two places. It flags every unexpected message as an error, and it checks that from every state all pieces and barriers can come to rest.

The pipeline model compares every bucket value that stage B selects with an abstract lock (holders and an ordered queue), and fails on any difference, on a grant that is not the abstract head, and on a grant to a piece that is not waiting. It also checks mutual exclusion among holders, that a grantable head always has an operation or continuation on its way, and that the pipeline can always drain.

These models leave things out:

- The protocol model takes each message as one atomic step of the lock table. The pipeline model covers the timing.
- The pipeline model has no barrier and no piece that needs two buckets. Those are rules of the protocol and do not change the pipeline.
- Neither model has credit, media tags or command slots. The resource order (slot, admission, credit, locks, media tag) keeps those free of cycles.
- Sizes are the smallest at which requests collide. Larger tables only add symmetric copies.

Decisions
---------

These choices were made while writing the models, and the RTL must follow them:

- A piece holding its first lock passes a barrier with its second request (rule 6).
- A barrier replays held requests in order before any new request of its namespace, and a request that arrives while held ones remain is held too.
- Readers behind a granted reader are granted by continuations, one per pass, not in one cycle.
- The lock table forwards from stage C and from the write register, and never stalls for a hazard.
- Releases of one piece's two buckets are separate operations, and may be taken in either order.

Test plan
---------

The tracker's unit testbench and the top-level testbench must cover these cases. None of them exists yet, because the lock RTL is not written.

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
=============================== ============================================================================
