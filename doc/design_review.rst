Design review
=============

The architecture was reviewed twice and its later changes nine times more, each time from the specification and the design guide alone, by working concrete cases through them. The review of the reset timing also read the timing constraints, the layout checks and the reset synchronizer. The last seven reviews cover the stages that tenants share (buffer credit, host-in and media issue), the stop of commands at controller reset, shutdown and SQ deletion, the raise of the namespace barrier, Read answers that stream through the host-out segment rings, the timing of the reset, the SGL walker's lines kept between the requests of a list, and the line store that the walker's contexts share. Each fault found is listed below with its failing case, its severity, the change made to the design, and the test or run that covers it. Where the covering test is not written yet, the table says so. Identifiers such as D1 and R21 are used only to refer to a row, and Q marks a question of a review.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The Compare of a fused pair is admitted and locked on its own while its Write is stuck behind the tenant's slot quota, the admission window or a Hard bucket. Commands waiting on the lock hold slots and credit, so the namespace deadlocks, and other namespaces behind the same resources hang.
     - high
     - Decode holds the first fused command with only its slot. The pair is one admission entry, one credit reservation and one piece, and the lock is taken only when both are present. The first command is aborted as a missing fused command when the next entry of its queue does not match, when it was the last entry before the tail, on queue deletion and on controller reset.
     - Top-level test ``fused``: formed pairs, an unpaired first, a lone second, a first at the tail, a held first on SQ deletion, and pairs that fill the tenant's slot quota. Top-level run ``hard_caw``: pairs admitted at a Hard ceiling, alone and beside Writes, with their charge within 3%. A pair split at the burst end is not yet written.
   * - D2
     - With one bucket table hashed over all namespaces, a flooding tenant's writes hold about 5% of the buckets, so a victim's read collides and waits behind a host read and a media write, past twice its solo latency.
     - high
     - Each namespace has its own power-of-two range of buckets. Locks are held only during the media access (a write locks after its host data has landed, a read releases at the media response).
     - Lock table test ``track_namespaces_apart`` (two namespaces whose granules hash alike never wait on each other) and top-level test ``locks_namespaces``. Top-level runs ``victim_read_flood`` and ``victim_write_flood`` measure the victim against its solo latency.
   * - D3
     - The completion entry is written after data writes were issued but before their responses. An error response on a data write then can't be reported, or lands on the next owner of the slot.
     - high
     - Completion counts each command's outstanding write responses (one write ID, so responses return in order) and writes the entry only when all have returned, with Data Transfer Error if any failed. The slot is freed on the entry's own write response, and the interrupt follows that.
     - Top-level test ``data_write_error``: an error response on one data beat of a Read, with the slot reused at once by another tenant.
   * - D4
     - After a reset in mid-traffic, read data on an old ID or media packets on an old tag arrive after release and are taken as new, possibly into another tenant's buffer.
     - high
     - The reset clears the far end of every port together with the block, the testbench models reset with it, and an assertion flags any response for an ID or tag that is not outstanding.
     - Top-level test ``reset_traffic``: reset with fetches, data reads, media reads, a half-sent write burst and an open media packet outstanding, then an access in the first cycle after release.
   * - D5
     - A Copy of 8 ranges into one destination piece fails the protection check of range 3 on the write stream. The abort drops the whole piece, yet the completion reports range 3 as the first failure and so claims ranges 0 to 2 were copied.
     - high
     - Source protection and media flags are checked as the sources land, and write-side checks are made on the staged data before the write starts. The destination piece is cut before the failing range and the good part is written. A media write fault reports the lowest source range in the piece.
     - Top-level tests ``copy_fail_pi``, ``copy_fail_read``, ``copy_fail_nsze`` and ``copy_fail_write``: a Copy failing at range 3 of 8, with the ranges inside one destination granule and then spread over four, and the media contents checked. ``copy_bringup_cuts`` cuts a piece by a PRINFOW check at range 2 of 4, and by a read check in a range that starts in the piece before.
   * - D6
     - Buffer credit taken for a whole command: two 128 KiB commands (263 KiB with metadata) never fit the 256 KiB buffer, so sequential writes reach at most 69% of the host port.
     - high
     - Credit is reserved per piece before its lock and returned chunk by chunk. Buffer occupancy is budgeted as rate times residence time.
     - Target runs ``perf_seq_4k`` and ``perf_seq_512`` (see the README for the figures).
   * - D7
     - One metadata beat per block on the media stream limits a 512 B plus 8 B format to 88.9% of the host port.
     - high
     - A 64-bit metadata lane runs beside the 512-bit data on both media streams and in the buffer.
     - Target run ``perf_seq_512``. Reads reach 94.6% and Writes 76.1%, a miss listed in the README.
   * - D8
     - A flooding tenant holds all 40 data read IDs with 4 KiB reads (160 KiB). They queue for 2,100 cycles on the read data channel ahead of the victim's command fetch.
     - high
     - Outstanding data read bytes are capped by a register (40 KiB by default) and per tenant, and buffer credit is capped per tenant.
     - The caps are checked in the unit test ``fetch_hif_s1``, and the victim beside a 4 KiB write flood of 64 queues in the top-level run ``victim_write_flood``.
   * - D9
     - The admission loop (deficit compare, 32-way round robin, cost selection, bucket update) takes about 3.1 ns against the 2.22 ns clock, and 4.6 ns with the write bandwidth multiply.
     - high
     - Charges are multiplied when a command is queued, eligibility bits are registered, and a namespace is not eligible in the cycle after its own admission.
     - ``make synth`` meets 450 MHz on the whole design by the synthesis estimate (the routed unit has not been run). The unit test ``rate_unit`` checks that no namespace is admitted in two consecutive cycles, that two pieces of one Hard namespace whose bucket holds two commands are admitted back to back, and that with a bucket of exactly one command the second piece waits for a refill.
   * - D10
     - Two Soft namespaces limited in IOPS (200k and 100k) share a backend that delivers 150k. Deficit round robin on bytes splits 75k and 75k instead of 100k and 50k.
     - high
     - Deficit round robin on normalized cost, which is the largest charge times the reciprocal of its limit. The reciprocals come from a sequential divider.
     - The unit test ``rate_unit`` checks Soft shares behind a full admission window, for byte limits (four namespaces) and for IOPS limits (two namespaces at 2 to 1), each within 5%. Top-level runs ``soft_share_commands`` (this case scaled by six) and ``soft_share_bytes`` (three byte limits) under a backend shortage.
   * - D11
     - A fetch at entry 61 of a queue whose tail is 70 reads entries 61 to 68 in one burst, across a 4 KiB boundary, which AXI forbids.
     - medium
     - Every host burst is split at 4 KiB boundaries, and queue bursts end at multiples of 64 entries.
     - Top-level test ``sq_fetch_boundary`` (entries 61 to 68 in one doorbell), and the host memory model's check that no burst crosses 4 KiB, in every top-level test.
   * - D12
     - 512 B random reads with 256 chunks and 8-bit media tags leave only 6,144 cycles per command at one completion per 24 cycles.
     - high
     - 9-bit media tags, 512 pieces in flight, and chunks of 8 lines (512 chunks).
     - Target run ``perf_random_read``.

Two wording faults were fixed with these. A command is now admitted only if it fits the admission window, where before it could overshoot it. The resource order now lists credit before locks, and shows that Copy and fused pairs keep that order.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D13
     - A piece spanning two granules holds its first lock when a namespace barrier (Write Zeroes, Write Uncorrectable or deallocate) is raised. The barrier waits for that lock and the piece's second request waits behind the barrier, so both hang. Example: no atomic boundaries, granule of 8 blocks, a Write of LBA 4 to 11 granted bucket 3, then a deallocate before the request for bucket 7.
     - high
     - A piece that holds its first lock passes the barrier with its second request.
     - The lock protocol model in ``make model`` finds the deadlock without the fix and passes with it. Lock table test ``track_barrier_second_lock`` (the Write of LBA 4 to 11 with a barrier raised between its two requests). Top-level test ``barrier_write_dealloc``, which submits that Write and a deallocate of LBA 0 to 15 from 0 to 84 cycles apart, in both orders.
   * - D14
     - Resetting one instance resets the media backend that three other instances share. If the backend keeps running instead, the restarted instance reuses tags while responses to its old requests still arrive.
     - high
     - An instance resets only its own side of the media port. A drain request and acknowledge per instance on the media port make the backend discard or finish that instance's old requests and packets before the port accepts new ones.
     - Unit test ``media_unit`` (resets with requests outstanding, tags reused after the drain) and top-level test ``reset_instance`` (a reset of the instance alone with media reads and writes outstanding, the backend model running on, and the blocks of cut-off writes checked). The testbench has one instance, so another instance's traffic beside the reset is not run.
   * - D15
     - A write described by tiny SGL segments needs more buffer lines than exist, because every returned beat takes a whole line.
     - medium
     - Partial beats are packed into full lines ahead of the buffer.
     - Unit test ``dmov_hpack_unit`` packs streams of 1-byte to 4 KiB segments at any address, with stalls and error closes, against a model of the packed lines. Top-level tests ``sgl_segments`` and ``sgl_small_blocks`` write through Data Blocks that start and end inside 64-byte lines and read the data back.
   * - D16
     - In a namespace without atomic boundaries, a large Read split into several pieces can return half of an atomic Write that lands between its pieces.
     - high
     - A granule-spanning atomic write never runs alongside a multi-piece command in such a namespace. The later of the two waits, in arrival order, before it takes buffer credit.
     - Top-level tests ``atomic_unit8`` and ``atomic_unit16``: a four-piece Read beside an atomic Write of LBA 4 to 11 in a namespace without boundaries, with the returned data checked for tearing, and ``random_atomic``. Tracker unit test ``track_unit`` fails when the rule is disabled.
   * - D17
     - First halves of fused pairs fill a tenant's slot quota, so their second halves can never be fetched and the tenant hangs.
     - high
     - Each tenant has one reserved slot, outside its quota but within the 512, that may be used only to fetch the entry after a held first fused command.
     - Unit test ``fetch_hif_s1`` (the reserve with the slot pool full) and top-level test ``fused`` (formed pairs that fill the tenant's quota).
   * - D18
     - A Copy is charged before its size is known, so it escapes Hard limits. A very large Verify never fits the admission window.
     - high
     - Copy descriptors are fetched before admission and the summed length is charged. Only pieces in progress count against the window, and the weighted choice is applied per piece.
     - Replaced by per-piece admission (D19). Top-level tests ``copy_isolation`` (a Hard-limited 128-range Copy charged piece by piece beside another tenant's Copy) and ``verify``.

Review of the changes
---------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D19
     - A 64 MiB Copy charged its summed length at admission leaves a debt of 75 windows at a 2 GB/s ceiling, so the Copy either runs far above the ceiling or freezes its tenant for 15 million cycles. One 128 KiB command is already 14% of that window.
     - high
     - Every piece is charged and counted against the admission window when it is admitted, so a bucket's debt is at most one piece. The tracker requests each piece of a namespace in command order, and the specification states the error bound with the ceilings and sizes of the runs.
     - Unit test ``rate_unit`` (Hard byte and command ceilings, command shares of multi-piece commands against its model, zero-slack pieces, exact refill) and the top-level runs ``hard_bytes`` and ``hard_commands`` at 1 GB/s and 8 GB/s with 4 KiB and 128 KiB commands, reads, writes and a mix. A 256 MiB Verify or 64 MiB Copy beside a small command under a shortage is not written.
   * - D20
     - A Type 1 Write with PRACT set on a 4 KiB + 8 B format: the PI rode the metadata lane of beat 0 of the media packet, but its Guard covers data up to beat 63, which leaves later. Replacing the PI when the metadata is larger than the PI fails the same way.
     - high
     - A block's metadata travels on the metadata lanes of its last M/8 beats on both media streams and in the buffer, so the PI always follows the bytes it covers.
     - Top-level tests ``pi_pract`` (PRACT set with 16 bytes of metadata and an 8-byte PI, and with 64 bytes and a 16-byte PI, media contents checked) and ``pi_types``, the protection engine tests ``pi_sweep`` and ``pi_gaps``, and the sequential runs with Type 1 PI.
   * - D21
     - A Write's acquire passes the barrier gate in the cycle a Write Zeroes raises the barrier. No lock is held yet, so the Write Zeroes runs and both reach the media together.
     - high
     - A piece counts against its namespace from the cycle its acquire passes the gate until its release. The gate and the raise are decided in one place in one cycle, and the barrier waits for the count.
     - Lock pipeline model in ``make model``, with a reduced run that counts late and fails. Lock table test ``track_barrier_race`` (an acquire in the cycle of the raise).
   * - D22
     - One instance enters reset while the backend offers a read beat and a response. Neither may be withdrawn, so a drain that accepts nothing never ends.
     - high
     - During the drain the read stream and response port accept and discard. The acknowledge follows the instance's last old beat and response.
     - Unit test ``media_unit`` (a reset with a read beat and a response offered, packets cut short, a reset during a drain, and a reset while the old acknowledge is still high) and top-level test ``reset_instance`` (a reset with a read beat and a response on offer, a held-back acknowledge, and a reset in the middle of a drain).
   * - D23
     - A Hard-limited tenant's 128-range Copy holds a shared descriptor store for its whole rate-limited life, so other tenants' Copies can't start.
     - high
     - Descriptors are kept in the data buffer under the Copy's own tenant credit cap, and the engine serves any Copy with an admitted piece.
     - Top-level test ``copy_isolation``: a Hard-limited 128-range Copy of one tenant beside another tenant's one-range Copy, which must finish within 10,000 cycles.
   * - D24
     - A 64 KiB fused Compare-and-Write needs about 3,300 of the 4,096 buffer lines, and an ACWU set apart from the granule lets a pair span three granules under one lock.
     - medium
     - A pair larger than ACWU + 1 blocks or touching more than two granules completes with Atomic Write Unit Exceeded, and firmware keeps ACWU within the limits of the specification. A pair is one piece under one or two locks.
     - Decode unit test ``decode_unit`` (pairs past ACWU and across three granules) and top-level test ``caw`` (a pair past ACWU). Top-level test ``caw_acwu_writer``: pairs of 64 KiB across a granule edge beside a sequential writer, in 512 + 8 byte and 4 KiB formats, checked by the atomicity scoreboard.
   * - D25
     - A Dataset Management range of more than 65,536 blocks can't be carried by one media request.
     - medium
     - Long ranges are split into several media requests.
     - Top-level test ``dsm_large`` (a range of 200,000 blocks sent as four requests, the largest of 65,536 blocks), and ``space_bringup_dsm``.
   * - D26
     - Copy reads each source granule under its own lock, so it can store a torn image of a granule-spanning atomic Write.
     - medium
     - Copy's source reads fall under the rule of D16.
     - Top-level test ``copy_atomic_overlap``: a Copy whose source overlaps a granule-spanning atomic Write, in 12 rounds with either first, with the destination checked for tearing.

Review of the changes of this release
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R21
     - Tenant B floods Write Zeroes with PRACT set on a Type 1 namespace while tenant A sends 4 KiB Writes at queue depth 1. A zero piece takes no buffer credit and makes no host read, so only the 1 MiB admission window limits it, and 16 zero pieces of 64 KiB send their media writes at once. A's write then waits behind about 15,000 cycles of zero data on the write stream, over 7 times its solo latency.
     - high
     - Each tenant has at most one zero piece from its request to the rate limiter to the last beat of its data on the media write stream. The splitter keeps a bit per tenant and leaves a namespace whose command is a Write Zeroes with PRACT out of the request round robin while its tenant's bit is set, so nothing shared is held. A write of another tenant waits behind at most one zero piece of each tenant.
     - Top-level run ``victim_zeroes_flood``: the victim's 99th percentile was 3,055 against 2,066 cycles alone (1.48 times), with at most one zero piece of the flood tenant seen between write request and last beat. On the design before the change, a run of 50 samples gave 18,449 cycles (8.93 times) with up to 7 zero pieces of the flood tenant at the media ports. Top-level test ``zeroes_pract_turns`` (two namespaces of one tenant and one of another), which saw 5 zero pieces of one tenant at once on the design before the change. The same test deletes the SQ of a Write Zeroes with PRACT whose piece waits for Hard tokens, and checks that the tenant's next zero piece is requested soon after the abort (127 cycles) and that the stale grant, dropped later, frees nothing.
   * - Q1
     - A granule-spanning atomic Write overlaps a Write Zeroes with PRACT of several pieces. If the zeroes were not counted as a multi-piece command, its two pieces could run on either side of the Write and leave it half overwritten.
     - question
     - No design change was needed. The queue stage already marks such a command as multi-piece, or as atomic when it is one piece that spans two granules, and the specification and design guide now say so.
     - Top-level test ``zeroes_pract_turns``: 12 rounds of an 8-block Write with PRACT across a granule edge inside a 64-block Write Zeroes with PRACT, in either order, each Write found whole, and 8 rounds of the reverse, each Write Zeroes found whole.
   * - R25
     - A tenant with CREDIT_CAP 4 keeps the 9-chunk list of a 128-range Copy, and a second list piece of the same tenant (a Copy or a deallocate in another namespace) reaches the credit stage. It is granted only when the tenant holds no chunks, which never happens while the first Copy needs a piece granted behind it, so every tenant hangs. A deallocate list held back the same way behind a Hard-limited command waits for a command token of up to about a million cycles.
     - high
     - A list piece over the cap is granted as soon as its tenant holds nothing but kept lists, like every other piece. A tenant can then keep up to 11 chunks of lists beyond its cap for each of its Copies and deallocates in flight.
     - Top-level test ``copy_cap_two_ns``: two 128-range Copies of one tenant at CREDIT_CAP 4 in two namespaces beside 32 Reads of another tenant. It hung on the design before the change (no command completed), and passes after it, each Copy in about 89,000 cycles. The same test then runs a Copy beside a 256-range deallocate of the tenant, which completes in 10,583 cycles (not run on the design before the change). The wait of a deallocate list behind a Hard-limited command has no test of its own.
   * - R26
     - A Dataset Management command whose list has already been read waits for a command token when its SQ is deleted. The specification said the list is read ahead of admission, while a command that is not admitted must touch no host memory.
     - low
     - No design change was needed. The list piece is the first issued piece of a Copy or Dataset Management command, so such a command is admitted, runs to its end and waits for its token, as SQ deletion and Controller enable now say. A list that fails to land or fails its checks is given back when the command completes.
     - Not covered by a test of its own.
   * - Q2
     - One tenant's back-to-back deallocates could keep all 15 spare media tags, so that another tenant's 256-range list runs one request at a time.
     - question
     - No design change was needed. The spares form one pool, and each spare that comes back goes to the next namespace with a request ready in round robin, whatever its tenant, beside the request every namespace keeps on its own tag. The specification now says so.
     - Not measured with two deallocating tenants.
   * - R22
     - Tenant B floods 4 KiB Reads, each piece one turn, while tenant A sends 64 KiB Reads at queue depth 1, each one piece of 16 turns. The review read the 16-entry turn queue as lying in front of the port, so that B could fill it while A's turn ran and A would get about one turn in 16, near 5 times its solo latency.
     - high
     - No change to the round robin. A picked turn waits in a register of one entry, the port takes it only after the previous turn has ended, and the 16-entry queue holds only the segment order of turns the port has started. A held tenant is offered again as soon as its turn ends, so at most one turn of each other tenant goes ahead of its next turn. The specification now gives the bound with that register. The victim still misses the target of 2 times beside such a flood, for a reason not yet found.
     - Unit test ``dmov_hsched_unit_gate`` (the port model takes one held turn at a time, and a tenant whose turn is out counts as waiting): no tenant passed twice over 3,000 pieces and 4,580 pauses. Top-level test ``victim_64k_beside_4k_flood``, known failing: 14,042 against 4,427 cycles alone, 3.17 times. Of its mean of 10,213 cycles, 7,857 come after its media request against about 3,690 alone, and what holds it there was not found.
   * - R23
     - A flood tenant with lowered CREDIT_CAP and READ_CAP sends 4 KiB Writes, and its granted pieces hold host-in ahead of a victim's Write for about 7,000 cycles.
     - high
     - Not built. Host-in and the credit stage still serve pieces in grant order (known issue 4).
     - No Write-flood victim run with the lowered caps.
   * - R24
     - Tenant B's 64 KiB Reads have a PRP list entry with a bad offset for the last page, so every walker summary fails and each piece writes its first 60 KiB as one turn.
     - medium
     - No design change. A piece whose host segments failed is served as one turn up to its failing segment and then drains without host writes, and the specification now counts those bytes in the wait bound in place of one turn.
     - Unit tests ``dmov_hsched_unit`` and ``dmov_hsched_unit_gate`` (a failed piece is never resumed, and host-out asserts it). No victim run beside such pieces.
   * - Q3
     - A pause adds a host write for a line shared by two turns. If completion counted a Read's writes ahead, its CQE could be written before the last response.
     - question
     - No design change was needed. Completion counts each host write of a slot as it is issued and each response as it returns, and writes the CQE only when the count is zero. The specification now says so.
     - The host memory model fails any CQE issued before a data write of its command has its response. Top-level test ``victim_64k_beside_4k_flood`` starts every other victim Read 32 bytes into its page, so its paused pieces write shared lines twice. Its run reported no CQE ahead of a response (it fails only its latency figure).

Review of the per-tenant shared stages
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R27
     - Tenant 1 floods 64 KiB Writes over 64 SQs with SLOT_QUOTA 192, CREDIT_CAP 64 chunks and READ_CAP 8 KiB, so one flood piece is granted at a time and each takes about 5,600 cycles. Admission sees no credit state and admits flood pieces until the 1 MiB window holds 16 of them, 15 of which wait in tenant 1's credit list. A 4 KiB Read of tenant 0 then waits up to about 11,200 cycles for admission, against a solo latency of about 2,490 cycles.
     - high
     - A tenant whose credit list holds two pieces or more is held at admission. The allocator sends the rate limiter a registered bit per tenant (``tenant_hold``), and the rate limiter treats the namespaces of a held tenant as not admissible, as if they had no tokens. The specification bounds a tenant's waiting pieces, and the window bytes and media tags they hold, by 14 pieces. That bound is derived from the pipeline and not checked by an assertion.
     - Top-level run ``victim_write_flood_64k_small_caps`` (the review's case: 64 KiB Writes, CREDIT_CAP 64, READ_CAP 8 KiB): the victim's 99th percentile was 2,504 against 2,498 cycles alone (1.00 times), with the flood at 11.5 bytes a cycle. It was not run on the design without the hold.
   * - R28
     - Tenant 1 runs a Copy whose destination is one 64 KiB piece with 128 one-block sources, read one after another for at least 115,200 cycles, while tenant 2 floods 4 KiB Reads. Once the grants after the Copy piece have used the rest of the ring of virtual chunk positions, no piece of any tenant fits, and tenant 0's Read waits until the Copy piece is written, up to about 110,000 cycles. The bound W hid this in R.
     - high
     - Not fixed. The specification now gives the ring's size (two positions per chunk), says that R covers the rest of the life of the oldest granted piece of any tenant, and names the Copy destination piece as the long-lived case. Releasing a Copy staging region's ring positions at grant, as kept lists do, or cutting Copy destination pieces after a fixed number of source reads, was not built.
     - Not covered. No run holds a Copy destination piece beside a flood. Listed in the README's known issues.
   * - R29
     - The resource order listed the media tag after region locks, while a piece gets its tag at admission and holds it in the credit list. No wait cycle follows, but the stated rule was false.
     - low
     - No design change was needed. The design guide now gives the order as command slot, admission with its media tag, buffer credit and read IDs, region locks, and says that a granted piece never waits for a tag.
     - Not covered by a test of its own.
   * - R30
     - Tenant 1 floods 64 KiB Writes of 16 PRP segments at READ_CAP 4 KiB, tenant 2 floods 4 KiB Writes, and tenant 0 sends 4 KiB Writes at queue depth 1. Host-in's take position comes round to a run of tenant 1's landing slots whose reads wait for its cap, and with "a segment is taken only while the slot at the ring's head is free" every later segment waits about 514 cycles a slot, about 8,200 cycles for the run.
     - high
     - The take position now steps over a busy slot, one slot a cycle, and a merge ends at the gap, so the slots of a capped tenant only make the ring smaller for the others. A tenant can still hold every slot (an SGL Write of 256 small Data Blocks), and the specification now states that, with the bound of one cycle a busy slot.
     - Unit test ``dmov_unit`` phase 7b: tenant 1 at one read in flight holds three 64 KiB pieces while tenant 0 sends 300 one-block Writes, and the bench requires that the take position met busy slots (49 in its run) and that tenant 0's Writes all landed before tenant 1's last piece. On a copy of the design whose take position waits at a busy slot, the phase failed, with 5,367 cycles of a segment waiting at a busy slot. No top-level victim run of this case.
   * - R31
     - A tenant's next reads are a PRP segment of 3,968 bytes and a whole page. Because a tenant kept its turn "while its reads in the turn total less than 4 KiB", the turn held 8,064 bytes, and the stated bound of one 4 KiB turn of every other tenant was low by up to two times.
     - low
     - A turn now ends before a read that would take it past 4 KiB, unless the turn is still empty, so a turn holds at most 4 KiB of reads or one read. The specification and design guide say so.
     - Assertion "turn holds more than 4 KiB of reads" in ``fxn_dmov_hrdq``, on in every unit and top-level test that runs host-in.
   * - R36
     - Every READ_CAP is at its reset value. Tenant 1 floods Writes that each make one 2 KiB host read and keeps the global window full with 20 of them, and tenant 0's head read needs 4 KiB. Each time a tenant 1 read ends, 2 KiB of global room frees and tenant 1's next head fits and is picked within three cycles, so tenant 0's head never fits the global room and is passed over for as long as the flood lasts.
     - high
     - Host-in no longer checks the global READ_CAP and passes over a tenant only for its own cap, its 24 reads in flight or the two-cycle hold. The host read port applies the global cap to the picked reads in pick order, so a read that does not fit waits in the port's register and every read picked after it waits behind it, and room for it frees as the reads in flight return. The specification states this and adds the wait for global room to the bound.
     - Unit test ``dmov_unit`` (its phases run unchanged with the global check removed from host-in) and the top-level runs ``victim_write_flood`` and ``smoke`` after the change. The top-level run ``victim_write_beside_2k_writes`` (global READ_CAP 12 KiB, 2 KiB Writes of tenant 1 beside 4 KiB Writes of tenant 0), written from the specification on another branch, was run once on this host-in in a scratch merge and gave 3.77 times the solo 99th percentile (7,817 against 2,071 cycles), still above the target of 2 times. Where the rest of the wait goes was not measured. On the current design, with the landing credit of row R37 and the registered inputs of the credit stage, it gives 1.45 times (3,009 against 2,081 cycles) in the last CI run.
   * - R37
     - Tenant 1 has SLOT_QUOTA 480, CREDIT_CAP 300 and READ_CAP 4 KiB and floods aligned one-block 512-byte Writes, each one chunk and one segment. Its first 256 segments take every landing slot, and its slots retire about one per 57 cycles as its reads go 8 at a time. The take position finds no free slot, and a victim Write granted behind 44 more of its segments waits about 2,500 cycles (about 14,600 with CREDIT_CAP 512) against about 2,070 alone.
     - medium
     - The credit stage now keeps, per tenant, a count of the landing slots that its granted host-data pieces can take (rows R47 and R48). The count rises at the credit pick of a Write, Compare, Compare-and-Write or list piece by the piece's charge and falls by the same charge when host-in hands the piece's landing event to the event merge, which happens exactly once for every such piece, also when a host read or a walker segment of it fails or its command is cut. While a tenant's oldest waiting piece reads host data and its count plus that piece's charge would exceed LANDING_CAP (384, three quarters of the ring of 512 slots), the tenant is not ready and takes no chunk reservation. The hold is part of the registered ready bits, and the count reads neither the pick's index nor its grant. Assertions in ``fxn_dmov_credit`` check that a count never goes below zero or out of its register, that a release never exceeds the count, and that no pick takes a tenant past the cap. An instance reset clears the counts. Host-in's ring was doubled from 256 to 512 slots, with its tables by slot in RAM, so that one tenant's sequential Writes keep line rate under the cap (row R47).
     - Unit test ``dmov_unit`` phase 10: tenant 0 floods 250 one-block Writes of two segments each at one 64-byte read in flight, with each of its reads answered 100 cycles after the request, and tenant 1 sends four 4 KiB Writes. In the run on 512 slots tenant 0's count reached 384, it held at most 384 slots, and the slowest tenant 1 Write landed 497 cycles after its grant against the derived limit of 1,595 (on 256 slots at the cap of 192, 192 slots and 140 cycles against 1,147). The same phase on a copy of the 256-slot design before the cap, with the count checks taken out, failed: tenant 0 held all 256 slots and a tenant 1 Write landed 2,737 cycles after its grant. Top-level runs ``victim_write_beside_512_capped`` (15 samples, 1.06 times the solo 99th percentile on 512 slots, 1.03 on 256 slots at the cap of 192, 1.70 before the cap) and ``victim_write_beside_512_long`` (60 samples, 1.07 times on 512 slots, 1.02 on 256 slots, 4.43 times before the cap).
   * - R47
     - A later review of the fix of R37 as first planned, which counted pieces. Landing slots are taken per segment, not per piece. A one-block 512 B + 8 B Write with separate metadata and PRP1 at page offset 3,840 is one chunk and one piece but takes 3 slots (2 data segments and 1 metadata segment), and an SGL Write of four 128-byte Data Blocks takes 4. 128 such pieces fill the ring of 256 slots again.
     - high
     - The count is in landing slots. Each host-data piece is charged at its grant with a bound of the slots it can take, from its data and metadata offsets and lengths, the SGL flags and the page offsets of PRP1 and MPTR, which the allocator's slot table now keeps from the context broadcast. PRP data and MPTR metadata are charged the host pages they touch, and SGL bytes one slot for every 512 bytes plus one. A fused pair is one piece with one landing event and is charged once, its Write region by the SGL rule because the Write's data pointer is not kept. The whole charge is released at the landing event. The cap was first set at 192 slots, three quarters of the ring of 256, from the review's estimate that the sequential 512 B + 8 B Writes need about 115 to 150 slots in flight at 2 slots a piece. Measured, such a piece keeps its charge for about 1,120 cycles from its grant to its landing event, so a tenant alone needs about 260 charged slots, and the sequential Write target was missed. Host-in's ring is now 512 slots and LANDING_CAP is 384, still three quarters of it, so one tenant keeps the charge it needs at line rate and another always finds 128 free slots. Every width and table that the slot count sets follows ``DMOV_LAND_SLOTS``, and host-in's tables by slot sit in RAM, because the successor table alone would pass the 4,096 bits that synthesis keeps in registers. Verify pieces never enter the credit lists. SGL Data Blocks smaller than 512 bytes, and Data Blocks that cross a 4 KiB boundary less than 512 bytes from an end, can take more slots than the charge, which the specification states.
     - Unit test ``dmov_unit``: in every phase (formats with extended, separate and side-table metadata, random page offsets, Compare and Compare-and-Write pairs, walker and host read errors) the testbench fails if a tenant holds more slots than its count, and after every phase each count must be zero. Its walker model gives PRP segments only, so no test checks the SGL charge against the slots taken. Top-level runs at the cap of 384 on 512 slots: ``perf_seq_512`` reaches 97.1% of the host port for Writes and 92.7% for Reads, and ``perf_seq_4k`` 96.5% for Writes and 100.0% for Reads, against targets of 90%. On the ring of 256 slots ``perf_seq_512`` fell from 96.8% to 67.6% for Writes with the cap at 192 (72.4% at 224 and 86.3% at 256, on copies of the design with only the cap changed).
   * - R48
     - The bound sentence of the plan, "a tenant whose count has reached LANDING_CAP is not eligible", lets a tenant at LANDING_CAP - 1 be granted a piece of several slots, so the slots it holds can pass the cap, and the stated bound on the busy slots that another tenant's segment steps over was not exact.
     - low
     - A tenant is held while its count plus the charge of its head would exceed LANDING_CAP, unless its count is zero, so a piece whose charge alone is larger still goes. The specification states that a tenant's slots held plus the slots its granted pieces can still take are at most LANDING_CAP (384), so with one flooding tenant a segment of another finds a free slot after stepping over at most 511 busy slots, and waits for capped reads only when the slots charged over all tenants exceed 511.
     - Assertion "picked past its landing cap" in ``fxn_dmov_credit``, on in every test that runs the data mover, and the testbench check of ``dmov_unit`` that no count exceeds 384.
   * - R32
     - Tenant 1 floods 512-byte Reads, so the data mover writes the media port's protection table in most cycles, while tenant 2 runs Copies and tenant 3 sends a Verify. The Copy engine's source read settings are a third writer of that table. If they took the free cycle that a Verify slot makes, the Verify could lose every time, and a Copy source read kept an unbounded wait while holding its shared lock and staging region.
     - question
     - The space engine now decides every free table cycle for both Verify and Copy settings, in turn when both wait, and either of them asks the data mover for a slot. A waiting setting is written within 16 cycles, and the specification gives that bound for both. The hold never drops a piece that the allocator already sees, because ``copy_many`` tripped the allocator's check of the presented piece when it did.
     - Assertions in ``fxn_cvs_space_verify`` (each Verify and Copy setting written within 16 cycles, the requested cycle free of the data mover), run in the top-level tests ``verify`` and ``copy_128``. No test floods read grants beside a Verify or a Copy.
   * - R33
     - Tenant 1 has CREDIT_CAP 8 and sends one Write of 512 one-block pieces. The pieces are admitted while the window has room and wait for credit holding their media tags, so tenant 1 holds nearly all 512 tags and every other tenant's admitted piece waits for a tag. The media tag row claimed a bound of one tag per chunk of CREDIT_CAP.
     - medium
     - Not fixed in this change. The media side takes no tag of its own, but neither admission nor the media side limits a tenant's tags, and the row now says so. A bound needs admission to stop a tenant whose pieces wait for credit (review row R27).
     - No test. Listed as a known issue.
   * - R34
     - Tenant 0 has 128 KiB of its own Reads outstanding and sends a 4 KiB Read. With the stated service order its data follows its own earlier requests too, up to 2,048 cycles past the bound, which counted only the other tenants.
     - low
     - The bound now sums the larger of MEDIA_CAP and 64 KiB over every tenant, its own included, and gives the sum over the other tenants only for a request whose tenant has nothing else outstanding.
     - Specification change only.
   * - R35
     - The resource order listed the media tag last, after region locks, while a piece takes its tag at admission, so the rule that a holder waits only for later resources was false as written.
     - low
     - The order is now command slot, admission with its media tag, buffer credit and read IDs, region locks, MEDIA_CAP, and a piece that holds buffer credit never waits for a tag.
     - Specification change only.

Review of controller stop and SQ deletion under load
----------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R40
     - CC.EN clears, or the SQ is deleted, after the list piece of a Dataset Management command with one range of 2^32 - 1 blocks has been issued. Its deallocate piece ran to its end, 65,536 requests at most 16 at a time, so CSTS.RDY stayed set far past the stop bound and the progress check fired on a legal command.
     - high
     - The space engine keeps each command's SQ, and a deallocation whose SQ is deleting (which includes every SQ during a controller stop) stops between its requests once its ranges have been checked, as after a failed response. It waits for the requests already sent and ends with Command Aborted due to SQ Deletion.
     - Top-level test ``stop_dsm``: the SQ of a deallocate of 256 ranges of 65,536 blocks, at 2,000 cycles a media request, is deleted once its first request is out. The command ends with Command Aborted due to SQ Deletion after 2 of its 256 requests, and the delete ends 2,137 cycles after it was written. On the design before the change all 256 requests were sent, the command succeeded and the delete took 32,487 cycles. ``cvs_ctrl_reset`` and ``dsm_dealloc`` pass with the change.
   * - R41
     - One 256 KiB Write in 512 one-block pieces on a namespace of one lock bucket is fully issued when CC.EN clears, and the media answers each write in 4,000 cycles. The pieces take the lock in turn and end after about 2.05 million cycles, past the stated 2^20.
     - medium
     - The bound is now derived from the issued work and stated as 2^21 cycles, with the host and the media answering within 1,024 cycles. The progress checks fire at 2^21.
     - The progress checks run in every top-level test. Top-level test ``stop_hard`` deletes an SQ whose commands wait behind another SQ's commands in a namespace held to one 4 KiB piece in about a million cycles (the delete ends in 149 cycles), then clears CC.EN with a Verify of 2,048 blocks on a second such namespace (CSTS.RDY clears in 38 cycles). On the design before the change its delete did not end within the 400,000 cycles of the test. No test builds the serialized worst case.
   * - R42
     - CC.EN is written back to 1 twenty cycles after it cleared. If the stop followed the register bit, a command of another SQ waiting behind a Hard-limited one would no longer be scrubbed and the stop would wait for tokens.
     - medium
     - No design change was needed. ``ctrl_stop`` follows the controller's own enable state, which stays low from CC.EN clear until the controller is enabled again after CSTS.RDY cleared. The design guide now says so.
     - Unit test ``regs_unit``: CC.EN is written back to 1 while the stop waits for commands, and the stop output stays high until the controller has been enabled again.
   * - R43
     - A shutdown or an SQ delete waits for a completion parked on a full CQ that the host frees after 1.1 million cycles, or an instance reset's drain acknowledge is held. The progress checks would fire although the specification sets no time for either.
     - medium
     - The checks do not count cycles in which a completion is parked on a full CQ or the media drain asks.
     - ``shutdown_stages`` and ``sq_delete_stages`` hold a CQ full during the stop and pass. No test holds it past the bound.
   * - R44
     - ``shutdown_stages`` expects commands written after SHST = 10b to succeed, and the stage tests expect commands in flight to keep their own status or to be whole.
     - low
     - Commands are stopped only while SHST is 01b, so commands fetched after shutdown complete run normally. ``shutdown_stages``, ``sq_delete_stages`` and ``cvs_ctrl_reset`` now accept Command Aborted due to SQ Deletion for a command in flight, with written blocks that run from its first block.
     - ``shutdown_stages`` (19 commands aborted), ``sq_delete_stages``, ``cvs_ctrl_reset`` (the Copy of 64 ranges cut after 16 of 256 blocks) and ``ctrl_reset_stages`` pass.
   * - R45
     - Command A's last piece is requested and not granted, command B of another SQ has a live request, and A's SQ is deleted. A free admission could take B's entry uncharged.
     - low
     - No design change was needed. The splitter loads the next command of a namespace only after the current one has ended, which for a live command is after its last grant, and makes no request while any is stale. The design guide now states it, and the splitter asserts that no live request is made while its namespace is admitted free.
     - Unit tests ``track_unit_delete`` (14 grants free, 14 dropped) and ``rate_unit`` (its free phase checks that no free piece is charged to a bucket or the window).
   * - R46
     - SQ 2 starts deleting while a rotation started for SQ 1 has already passed a command of SQ 2. If the mark were cleared at the end of the rotation, that command would wait for the head.
     - low
     - No design change was needed. The mark is cleared when the scrub takes the namespace, so a mark set during the rotation causes a second one. The design guide now says so.
     - Unit test ``track_unit_delete`` takes 51 commands out of their queues and checks that the 526 commands loaded from the namespace queues keep their arrival order, but does not aim at a deletion during a rotation.

Review of the namespace barrier raise
-------------------------------------

This review took the change that raises the namespace barrier at the tracker's issue stage and admits a deallocate only after its list has landed. It confirmed that the change keeps every piece of a later command of the namespace behind the barrier, and found no deadlock from the new raise point.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R49
     - With the range check run under the raised barrier, tenant V submits a deallocate of 256 one-block ranges in namespace 0 with a one-block Read behind it, while tenant G keeps a deallocate of 256 ranges running in each of namespaces 1 to 31. The engine's one range reader serves the namespaces in turn, so each of V's check fetches waits behind up to 31 of G's, and V's Read is held at the gate for about 57,000 cycles more, because of another tenant's load. The documents said that the check waited only for its turn at the read port and that barriers of other namespaces never slow a namespace.
     - medium
     - The space engine checks the ranges as soon as the list has landed, with no barrier up, and reports the result to the splitter, which requests the deallocate piece only then. A list that fails the check gives a piece of one block that raises no barrier. The barrier is up only for the clear and the deallocation pass, as before the change. The shared reader still slows a deallocation pass under its barrier while other namespaces check or deallocate, and the specification now states this, at about 11 cycles a range read for each such namespace.
     - Unit test ``track_unit``: in its barrier phase the deallocate piece must come after its check, one check in six fails, and no piece of a later command may be granted a lock from the barrier command's admission until the lower. Top-level tests ``barrier_dsm_write``, ``barrier_reads_writes`` and ``barrier_matrix``. No test measures a barrier beside the deallocations of other namespaces.
   * - R50
     - Tenant G's barrier in namespace 1 holds a granted 4 KiB Read at the gate, while G's 64 KiB Reads in namespace 2 take the rest of the ring of chunk positions. Once the ring has wrapped round to the held Read, no piece of any tenant is granted credit until G's barrier lowers, and tenant V's queue-depth-1 Reads wait about 1,000 cycles more with the check under the barrier, and about 10,000 at the media's 1,024-cycle limit. The credit bound named only Copy destination pieces as long-lived.
     - medium
     - With the check before the raise the barrier lasts as long as before the change. The coupling itself is left. The specification now names a piece held at a barrier as a long-lived piece in the credit bound, with about 7,200 cycles for a deallocation of 256 one-block ranges with the testbench models, and the design guide states it under Barrier raise.
     - Not covered. No test holds a granted piece at a barrier while the ring wraps.
   * - R51
     - A Copy with source range 0 at LBA 0 and source range 1 at LBA 64, in one destination piece, is followed by a deallocate of LBA 0 to 127 in one doorbell. The barrier is raised while source read 0 is at the media. Source read 1 is then held, the deallocate runs, and source read 1 reads LBA 64 to 67 as deallocated, so the destination holds old data in its first four blocks and READ_PATTERN in the next four. This was so before the change too.
     - medium
     - None in this change. The specification now says, in Namespace barrier and in the ordering table, that each source read of a Copy counts as a piece for the barrier, so a barrier command can run between two source reads of one destination piece. A fix would count the destination piece against its namespace's barrier from its first source acquire to its last source release, so that the clear waits for the whole piece.
     - Not covered. No test raises a barrier between two source reads of one Copy piece.
   * - R52
     - The Controller enable table, the SQ deletion text and table and the design guide's stop text said that a Dataset Management command whose list piece was issued always goes on to its deallocate piece and ends with Command Aborted due to SQ Deletion. With the change, a list that fails to land ends the command with the landing status and no deallocate piece.
     - low
     - The four places now give the outcomes of the final design: a list that fails to land ends the command with the landing status, a range past NSZE with LBA Out of Range, both without a media request or a barrier, and otherwise the deallocate piece is issued without tokens and cut between its requests. A deallocate piece requested after a delete has begun is admitted free.
     - ``space_errors`` (list read errors and ranges past NSZE) and ``stop_dsm`` (a delete during the deallocation). No test deletes an SQ while a list read fails.

Review of read answers longer than a segment ring
-------------------------------------------------

This review took the change that lets a Read piece's walker answer of any length stream through the data and metadata segment rings of host-out. It confirmed that the change ends the hang of a piece with more than 512 segments and found no wait cycle while blocks land without error.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R59
     - A streaming piece's turn waits for the walker while it holds the host write port. Tenant 0's 64 KiB PRP Read is granted just before tenant 1's Read of 1,024 Data Blocks of 8 bytes, with the host answering in 450 cycles. The second turn of the long Read needs 512 more segments, about 30 descriptor reads, and lasts about 13,000 cycles, and a list with 2^20 zero-length Data Blocks in the middle holds the port for about 29.5 million cycles. With block 0 uncorrectable and 8,192 Data Blocks of 8 bytes, the gate drains the piece and waits about 230,000 cycles at its end for the summary, and forever if the drained blocks leave their segments in the rings, because the walker then waits for room that only the builders free.
     - high
     - A streaming piece is always held. Its gate compares where the next block ends in each list with the byte counts of the rings, and ends the turn before a block that is not covered, unless a ring is full. The turn report gives the bytes that block needs, and the scheduler keeps the tenant out of the round robin until the rings hold them, a ring is full or the summary is in. A block drained while the summary is pending takes its segments through the builders, which drop its bytes. A stopped streaming piece may be paused, and its stop is kept with its tenant's head. A builder paused after it met a failed segment hands it back as its rest. Another tenant's ready piece now waits, beyond its turns, at most for the walk of the rest of one block whose segments fill a ring.
     - Unit test ``dmov_unit`` phase 11: 16 pieces of up to 8,192 segments taken before their summaries, among them four with an uncorrectable block (block 0, 1 or 3) and three whose walker takes three or six cycles more a segment than host-out. The phase requires turns that end before an uncovered block (77 in the run with seed 1) and failed pieces that resume (8), and failed with 4 pieces hung when drained blocks took no segments. Top-level tests ``sgl_long_uncorr`` and ``sgl_long_meta_uncorr`` (block 1 or 0 uncorrectable, Unrecovered Read Error from the model, tenant 1's Read done in 5,175 and 5,411 cycles) both fail on the design whose drained blocks take no segments. No run measures another tenant's wait beside a streaming piece.
   * - R60
     - The stated wait of the pieces granted after a streaming piece left out that they also wait for the walk of all its descriptors (about 29,000 cycles for the issue's list at a 450-cycle host, unbounded with zero-length Data Blocks) and for the landing of its blocks behind its tenant's media backlog, and that the 64 KiB leaves out up to 8 KiB of metadata. The same wait holds for the Writes, Compares and lists granted after it.
     - medium
     - No design change. The specification (Host writes of Read data) and the design guide now give the wait: the walk, the landing and the host writes of the piece up to its last 512 segments of each list (at most 64 KiB of data and 8 KiB of metadata), with no bound in time, for pieces of every kind and tenant.
     - Top-level tests ``sgl_long_read``, ``sgl_long_read_16`` and ``sgl_long_meta`` complete tenant 1's Read 5,110, 12,866 and 5,427 cycles after its doorbell. No test checks a bound.
   * - R61
     - The stop bound's derivation assumes one host transfer of at most 1,024 beats a piece. A streaming 64 KiB Read of 8,192 Data Blocks of 8 bytes needs 512 descriptor reads one after another and 8,192 host writes, and such pieces are walked one after another, so four of them at the reset CREDIT_CAP take 2^21 cycles alone.
     - low
     - No design change. The specification now lists, as a condition of the bound, that no issued piece needs more host reads or writes than the derivation counts, and names SGLs of many small Data Blocks as the case that breaks it. The bound is unchanged.
     - None.
   * - R62
     - A 64 KiB Read of 512 + 8 byte blocks with 1,024 one-byte metadata Data Blocks and a data SGL that fails after block 9 is taken early. The gate gates blocks 10 to 63 before the summary comes, the data builder drops their data, and their metadata reaches the host, which the new specification text denied.
     - low
     - No design change. The specification and the design guide now say that the other list is written for the blocks started before the failure was known, and that those bytes are undefined.
     - Unit test ``dmov_unit`` phase 11 reads pieces whose data fails at segment 700, 800 or 900 and whose metadata fails at segment 10, 300 or 400, one of them in both lists, and checks their statuses, the data failure first.
   * - R63
     - The specification still said that a piece whose host segments failed is served as one turn from its first block, and row R24 covers the rule with a host-out assertion that a failed piece is never resumed. A streaming piece that fails after a pause is resumed legally.
     - low
     - The specification now says the rule holds from the turn in which the failure is known, with the exception of streaming pieces. The assertion in ``fxn_dmov_hout`` now allows a resumed turn with a failed summary when the summary came after the piece was taken, and a resumed turn may start stopped.
     - Unit test ``dmov_unit`` phase 11 resumes failed pieces (8 turns in the run with seed 1) with the assertion on.
   * - R64
     - The specification made a streaming piece ready only when no segment of an earlier piece is left in either ring, and the design guide said that both rings hold only its entries. The design checks only the rings that the piece uses, so a piece without metadata streams while another tenant's piece still has entries in the metadata ring.
     - low
     - No design change. The specification and the design guide now name the rings that the piece uses, and say that pieces in the round robin may hold entries in the other ring.
     - No test aims at it.

Review of the reset timing
--------------------------

This review took the change that requires ``rst_n`` to fall on a clock edge and times the reset's assertion and release in the synthesis and layout constraints. It confirmed that leaving flop and RAM inputs out of the assertion's paths is sound, that the constraints keep paths through clear pins timed through every step of the layout flow, and that recovery and removal inside a unit now make ``drain_state`` and ``drain_discard`` of ``fxn_media`` leave reset at the same edge, as long as the reset reaches the unit within its budget.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R53
     - The block's ``rst_n`` may fall 600 ps after the edge. The clear of the synchronizer and the top-level reset net then add their delay before a unit's ``rst_n`` falls, while the layouts of ``fxn_media`` and ``fxn_dmov_mout`` took that fall to come within 650 ps of the edge, so a media handshake could still be falling at the next edge, where the running backend samples it.
     - high
     - The specification now requires the block's ``rst_n`` to fall 40 ps to 250 ps after the edge. A unit's ``rst_n`` takes 300 ps to 650 ps, and the implementation guide gives the top-level reset net 260 ps to 400 ps for the fall, less the clock's delay between the two ``clk`` pins, and 300 ps to 650 ps for the rise, so the budgets add up.
     - The layouts of ``fxn_media``, ``fxn_dmov_mout`` and ``fxn_regs`` meet the fall of ``rst_n`` at 650 ps on their outputs to running peers with 281.3, 261.2 and 300.8 ps to spare at the slow corner. No run checks the top-level reset net, which is not laid out.
   * - R54
     - The layout tables and the README gave the layouts made under the false path from ``rst_n``, with no recovery or removal figure, and called them passing, while the new check fails every one of them.
     - medium
     - Every unit and part was laid out again under the committed constraints, and the tables give recovery and removal at both corners and name the tree of each layout.
     - ``make pnr`` of 20 units and parts and ``make pnr-report``: every one passes. ``fxn_dmov_drain`` passes since its Compare engine dispatches from a stage of flops.
   * - R55
     - With IRQ_MASK bit 0 set and an event queued, ``fw_irq`` is high when a reset is launched. The fall of ``rst_n`` to unit outputs was cut, so ``fw_irq`` could still be high or falling at the next edge, where firmware that keeps running samples it.
     - medium
     - The assertion is timed to ``fw_irq`` in ``fxn_regs`` as to the media handshakes. ``fw_irq`` is already a flop with a reset, so the RTL is unchanged. The specification lists the peers that are cleared at the same edge (PCIe controller, host memory side and MSI-X target) and those that keep running (media backend and firmware).
     - Layout of ``fxn_regs``: the fall of ``rst_n`` reaches ``fw_irq`` with 300.8 ps to spare at the slow corner.
   * - R56
     - The release where the units meet is checked in no run. If the reset reached ``fxn_media`` past the recovery limit of some of its flops, ``drain_discard`` could leave reset one edge before ``drain_state``, and no report would show it.
     - medium
     - The implementation guide gives the budget of the top-level reset net, and README known issue 10 says that no run checks it because the top is not laid out. The guide no longer says that no budget between units is set.
     - Not covered. Recovery and removal are met inside every unit at both corners. The whole-design synthesis estimate times the release from the synchronizer to every flop, at the slow corner with ideal clocks only.
   * - R57
     - At the top, paths from the synchronizer's second flop through the clear pins into flop inputs and to the outputs were timed in synthesis, while the implementation guide said that they were not.
     - low
     - The constraints cut the paths from the synchronizer's flops to the outputs and to the inputs of other flops, so only recovery and removal are timed from them, and the guide's table of false paths says so.
     - ``make synth`` with the final constraints, and a small design with the synchronizer and one unit, synthesized and timed by both tools, which report the same paths.
   * - R58
     - The specification said that every output takes its reset value before the next edge, while 17 of the block's 32 payload outputs hold unknown bits after reset.
     - low
     - It now says that every valid and ready output, ``med_drain_req`` and ``fw_irq`` fall, and that payload outputs are not defined while their valid is low.
     - ``make gate-reset``: none of the 19 control outputs is unknown after reset, and 17 of 32 payload outputs hold unknown bits.

Review of the kept walker lines
-------------------------------

This review took the change that lets an SGL walker context keep a list's lines and place from one request to the next, in its first form, with one next-request register per context and the dependence between contexts kept. It confirmed that answers keep their request order, that a new command in a slot finds no context still walking its old list, and that a reset clears every held list, and found the faults below. The design was changed before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R65
     - A 128 KiB Read of page-sized Data Blocks in 4 KiB pieces, granted a few cycles apart. The first request takes context A, the second waits in A's register, the third finds it full and takes B, and the fourth and fifth take C and D, each waiting for the context before. Every later request reads its lines again, so the command still walks one piece per host latency.
     - high
     - No two contexts hold one list. Every request of a list goes to the context that holds it, and while that context's register is full the request waits at the walker's input. The dependence between contexts is gone.
     - Unit test ``walk_sgl_unit``: four lists asked for in turn read each burst of a segment once (2 or 3 reads for 32 descriptors, against 32 before), with an assertion that no list is held twice. Top-level runs ``perf_seq_sgl_read``, ``perf_seq_sgl_write`` and ``perf_seq_sgl_meta``.
   * - R66
     - Two idle contexts hold one list, one of them where the next request starts. One rule gives the request to that context, another sends a request of a list held by more than one context to a free context with a new read, and nothing says which wins, nor what happens to a request whose only holder ended elsewhere.
     - medium
     - The design guide defines busy, idle and free contexts, keeps each list in at most one, and gives a request whose holder ended elsewhere to that holder, which walks it again from SGL1 from the lines it holds.
     - Unit test ``walk_sgl_unit``: two lists asked for one piece at a time go on in their parked contexts. No test aims at a request that starts elsewhere than its holder ended.
   * - R67
     - With the dependence kept, a request waiting in B for every context of its list, and a later one in C waiting for A and B, can wait for each other once C also holds the list.
     - medium
     - The dependence is gone with R65.
     - Assertions in ``fxn_walk_sgl`` that a request queued in a busy context is of its list and that no list is held twice, in every run.
   * - R68
     - A metadata part fails while the next part of its list waits in the same context. Read one way, the context goes on from the failing descriptor, while the specification says that later parts are walked again from SGL1.
     - medium
     - A request that fails drops its lines, and its list unless the next request of the list is already queued. The next request walks the list again from SGL1 and reads its lines again.
     - Top-level test ``sgl_errors`` ends lists on each check of the specification. ``sgl_fail_queued`` fails ten multi-piece Reads and Writes in a middle or later piece (reserved and Offset descriptor types, data and metadata lists that end early, a bad segment link, read errors on descriptor lines) beside other commands of two tenants, so that the next piece of the list is queued as it fails, though the ports don't show that it was.
   * - R69
     - The new sentence of the specification made kept lines depend on whether pieces were walked one after the other, which a testbench can't see, and a line read twice with an error response once and OKAY once could end the piece with either status.
     - low
     - The specification says that whether a line is read again is free, and that the read from which the walker takes a descriptor decides whether it meets an error response.
     - None.
   * - R70
     - A request that ends on the first line of a four-line burst could leave the other three lines in flight after its context went idle, and hand them to the next command's walk.
     - low
     - No design change. A context takes a burst's lines only once all of them have arrived, which the design guide now says.
     - Assertion in ``fxn_walk_sgl_ctx`` that a descriptor line arrives only while its context has a read in flight.
   * - R71
     - The design guide did not say when a new command's drop takes effect, nor what the resets do to held lists and next-request registers.
     - low
     - The drop happens at the new command, before any of its requests reaches the walker. An instance reset clears every context, and a controller reset or an SQ deletion drops nothing, since the next command in each slot drops the old lists.
     - Assertions in ``fxn_walk_sgl`` that a context goes on only with its slot's current command and that no request of a slot is still walked when the slot takes a new command, in every run. ``sgl_delete_held``, ``sgl_reset_held`` and ``sgl_slot_churn`` delete the SQ, reset the controller and then the instance while multi-segment lists are walked, and put new commands with new lists at the same addresses into the same slots.
   * - R72
     - The design guide said that a list of page-sized Data Blocks walked one 4 KiB piece per host latency, which holds only for one-block granules of 4 KiB blocks.
     - low
     - It now says one piece per host latency.
     - None.
   * - R73
     - The old paragraph's last sentences were joined to the new paragraph on one line.
     - low
     - They have a paragraph of their own.
     - None.


Review of the descriptor line store
-----------------------------------

This review took the design of the line store that the SGL walker's four contexts share, in its form without read-ahead, with bursts that run to the end of the segment or the page. It recomputed the budget of the tested case, five 128 KiB Reads or Writes of 4 KiB + 8 B blocks in 4 KiB pieces, with segments within about 600 bytes of a page start, and found that the walker answers a command in about 1,800 to 1,900 cycles, under the 2,276 cycles that 90% of the port allows. It found the faults below outside that case. The design was changed before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R74
     - A 4 KiB segment at byte FF8h of page P, so that descriptor 0 crosses the page. The first burst reads line 63 of P, which returns an error, and sets the error bit of entry 63. The second burst reads lines 0 to 63 of page P+1, which return OKAY, and clears it. Descriptor 0 then meets no error and is used as a Data Block, built from an error beat. If instead only line 63 of P+1 returns an error, descriptor 0 fails with Data Transfer Error although none of its bytes is in that line. A list taken up again from the cursor table at byte FF8h fails in the same way.
     - high
     - Each view register keeps its line address and error bit, and a descriptor checks the bits kept in the view, never those of the store. The window and both view registers are emptied together. The design guide says that the burst for the upper half starts at the next page's first line.
     - Unit test ``walk_sgl_unit``: eight commands with such a segment of 256 Data Blocks, with an error on the lower half's line, on the upper half's line, on line 63 of P+1 or on none, walked in 16 pieces or for the first 8 Data Blocks only, against the reference model. A design that ignores the upper half's error bit fails it in three commands.
   * - R75
     - A take that follows a one-line burst, such as a segment of one descriptor inside one line, or a resume whose next descriptor is in the segment's last line. The design did not say when a context takes its lines against the RAM write of the last beat, and the RAM returns the old word of an entry that is read and written in the same cycle. With the write staged a cycle, the view could load a line of an earlier window, or an entry never written.
     - high if the write is staged
     - Beats wait a cycle in one beat register, and a context takes a burst's lines in the cycle after the write of its last beat. An assertion in ``fxn_walk_sgl_store`` fails a store read in the cycle of a write of its entry, and one in ``fxn_walk_sgl_ctx`` fails a beat written to an entry of the context's window, now that an early read of the next page is written while the walk reads the window.
     - Unit test ``walk_sgl_unit``: 24 commands each with one descriptor in line 1 of its own page, so that the entries are reused with other contents, and a list taken up again in its segment's last line (one read of one line). A design that takes the lines when the last beat arrives fails the store's assertion in the first phase with segments.
   * - R76
     - Sequential 128 KiB Writes of 512-byte Data Blocks in 64 KiB pieces (lock granules of 16 blocks or more), whose 4 KiB segment starts in the last 10 lines of a page, for example at byte FC0h. At most two such pieces are in flight under LANDING_CAP, so piece 1 of command N+1 is granted when piece 1 of command N lands. It reads the page's last line, walks 4 Data Blocks and waits a host round trip for the next burst, while the port holds only piece 2 of command N. The port idles about 420 - 20n cycles per command, where n is the number of the segment's lines in its first page, and a timed model gives 82% at n = 1, 87% at n = 8 and 89% at n = 10, against 97% for aligned segments.
     - medium
     - A context that takes a burst ending at a page's last line, while its segment goes on, reads the next page at once, up to the segment's last line or the line before its window's first line, and takes those lines when the walk reaches them. One read per ID stays outstanding, and a read whose lines were dropped is counted to its last beat before the next read. This only partly fixes the case, because the next page's read can be sent only once the first line has arrived, so the first piece still waits a host round trip. The rest of the loss lies outside the walker, as the same run with the segments at a page start shows.
     - Top-level tests ``perf_seq_sgl_edge_write`` and ``perf_seq_sgl_edge_read`` (64 KiB pieces, segments at byte FC0h), both listed as failing: Writes use 65.32% of the port (62.23% before, 74.05% with the segments at a page start), and Reads 89.09% (72.60% before the host write builders loaded a piece's next segment in the step that ends the one before, and the same at a page start). Unit test ``walk_sgl_unit``: the early read with the walk's output held, and a failure, a walk from SGL1 and a new command in the slot with that read in flight, with the host checking one read per ID.
   * - R77
     - Any SGL command after the change. The host memory model failed every descriptor read of more than 4 lines. The specification said that each read is 1 to 4 lines, that a straddled half is kept at the fourth line, and that the walker reads descriptors only as far as the transfer needs them. The design guide said that a walk from SGL1 takes descriptors from the lines the context holds, as row R66 made it, while the new design empties the window, which costs one more round trip for a request that starts elsewhere than its list ended.
     - low
     - The specification (Scatter gather lists, Host transfers), the design guide (SGL walker) and the host model's check allow reads of 1 to 64 whole lines within the segment and the page. The design guide says that a walk from SGL1 empties the window and reads the list's lines again, which replaces the fix of R66.
     - Every top-level SGL test, with the host model's check. The host of ``walk_sgl_unit`` fails reads of more than 64 lines, reads that are not line aligned and reads that cross a page, and the test checks one read per page for four segments of 75 to 129 lines.
   * - R78
     - More than four lists in rotation, for example five tenants with sequential SGL Writes of 512-byte Data Blocks in 4 KiB pieces and 4 KiB segments, each request finding its list dropped. Each retake from the cursor table read to the page end, about 32 lines and up to 64, for a piece that needs 2, so about a third of the read channel's beats, which these Writes share with their data, went to lines that are never used.
     - low
     - The first burst after a retake from the cursor table, or after a walk from SGL1 (or MPTR) for a request that does not start where its list ended, reads at most 4 lines. A list walked on in its own window, or from SGL1 after a cursor miss, reads to the page or segment end.
     - Unit test ``walk_sgl_unit``: a list evicted by four others is retaken (one read of 4 lines, then 12 to its segment end), retaken in its segment's last line (1 line) and walked again from SGL1 (4 lines), with an assertion in ``fxn_walk_sgl_ctx`` on the length of that first read. No run measures the read channel with five lists in rotation.

Review of the write segment queues
----------------------------------

This review read the order in which the landing stage's write segment queues take a
run's walker answers against the order in which host-in takes them, while a plan for
answering the walker's requests out of grant order was being drawn up. The fault
below was then shown by a test and fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R79
     - A Write of 8 blocks on a namespace of 512-byte blocks with 8 bytes of metadata at MPTR, its data in 512 Data Blocks of 8 bytes. Its one-block pieces form one run, which asks the walker for all its data and then for its metadata. Host-in takes the first piece's data and then waits for its metadata, while the data of the other seven pieces, 448 segments, fills the data queue of 64 entries, so the walker's metadata answer never arrives and the Write never completes.
     - high
     - The walker request stage keeps an SGL flag per slot and forms runs only of pieces whose data is in PRPs, which have at most two data segments each, or that have no separate metadata.
     - Top-level test ``sgl_run_small_blocks``: that Write and one of 16 blocks in 64-byte Data Blocks, read back through PRPs. It hung on the design before the fix.
