Flaxen-NVMe design guide
========================

This guide describes how the block is built: its units, how a command travels
through them, and the rules that the units share. The behaviour seen at the ports
is specified in the interface specification (``interface.rst``), and the lock
protocol of the ordering tracker in ``ordering.rst``.

Units
-----

Every unit is pipelined and takes a new command, piece or beat while earlier ones
are in flight. Units talk through valid/ready channels whose payloads are the
structs of ``fxn_pkg``, passed to each unit as type parameters. One configuration
struct (``fxn_cfg_t``) sets the sizes. The full build and a reduced build for formal
proofs (3 queue pairs, 8 commands, 2 namespaces, 4 lock buckets) share the RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Register block
     - ``fxn_regs``
     - AXI4-Lite slave, controller registers, doorbell forwarding, MSI-X table and
       PBA, firmware window, event queue, admin mailbox and its data RAM, enable and
       disable sequence
   * - Queue context
     - ``fxn_qctx``
     - 129 SQ and CQ contexts, doorbell checks, fetch grants, CQ entry reservation,
       per-SQ outstanding counts, queue create and delete
   * - Arbiter and SQ fetch
     - ``fxn_fetch``
     - admin, urgent and weighted round robin with tenant-first order, bursts of up
       to 8 entries, 16 fetches in flight, slot free list and tenant quotas
   * - Host interface
     - ``fxn_hif``
     - host AXI4 master, read ID pools, read-byte caps, write ordering and the
       write-response reports that completion counts
   * - Decode and validation
     - ``fxn_decode``
     - field, namespace, range and transfer checks, fused hold, context broadcast
   * - Rate limiter
     - ``fxn_rate``
     - command intake, per-piece admission, token buckets with Hard and Soft
       limits, admission window, deficit round robin on normalized cost
   * - Ordering tracker
     - ``fxn_track``
     - command table, piece splitting at lock granules, tags, region locks and the
       namespace barrier, merged status,
       exactly one completion per command
   * - PRP and SGL walker
     - ``fxn_walk``
     - PRP1, PRP2 and PRP lists, SGL segments in four contexts, metadata pointer
       and metadata SGL, page-bounded host segments answered in request order
   * - Data mover
     - ``fxn_dmov``
     - 256 KiB buffer in 16 banks, chunk allocation, host and media streams,
       aligner, interleave and de-interleave of metadata, tenant round robin of
       read data toward the host
   * - Backend port
     - ``fxn_media``
     - media requests, write order, read packet routing, media status mapping,
       deallocated and uncorrectable blocks, backend drain after reset
   * - Copy engine
     - ``fxn_cvs``
     - Copy list checks, source reads into staging under shared locks, cut and
       write of each destination piece
   * - Verify and space management
     - ``fxn_cvs_space``
     - Verify protection settings and lock requests, the namespace barrier, media
       requests of Write Zeroes, Write Uncorrectable and Dataset Management
   * - Completion and interrupt
     - ``fxn_cpl``
     - write-response counting, CQE assembly, CQ-full parking, coalescing, MSI-X

Command flow
------------

A doorbell write reaches the queue context, which checks it and moves the SQ tail.
The fetch arbiter picks an eligible SQ and asks the queue context for a grant of up
to 8 entries. The grant stops at the tail, at the queue end and at every 64-entry
boundary, so no SQ burst crosses a 4 KiB page. Each fetched entry takes a command
slot, which it keeps until its CQE has been written. The SQ head that CQEs carry
moves past a burst only once all of its entries have arrived, in grant order, so
the host never refills an entry that is still being read.

Decode writes the command's fields once into the per-slot tables of the units that
need them (the context broadcast) and then sends the command to exactly one place:
completion (a failed check), the admin mailbox, or the rate limiter's intake.
A first fused command waits in decode for the next entry of its SQ.

Decode's I/O commands pass through the rate limiter's intake into the tracker's
namespace queues in arrival order. The tracker splits each namespace's oldest
command into pieces that each lie inside one lock granule and hold at most 64 KiB,
and asks the rate limiter to admit every piece. An admitted piece gets a media tag
and goes to the data mover, which queues it by tenant until it is granted buffer
credit and then reports the grant back to the tracker.

A write piece asks the walker for its host segments, reads them into the buffer,
and reports that its data has landed. Up to eight consecutive one-block 512-byte
Writes of one command, whose host bytes follow each other, share one walker request
for their data and one for their metadata, and the answer is cut back into pieces
before it lands. Writes whose data is in an SGL form such a run only when they have
no separate metadata, because the run's data answer comes before its metadata and
its Data Blocks could outnumber the queue that holds the first piece's data until
its metadata comes. The tracker then sends the media write, and
the data mover streams the piece to the media in media format. A read piece sends
its media read at once. Its blocks land in the buffer by block index. Once the first
block is there, the piece waits for its tenant's turn at the host write port, and
its blocks then leave in order as they land. A command completes when all its pieces
are done. Completion waits for every data write response of the command, reserves
a CQ entry, writes the CQE, and frees the slot on the CQE's write response.

Admin data
----------

The admin data RAM (``fxn_regs_move``) holds 128 lines of 64 bytes in one
one-read one-write RAM. Its lines are laid out like host memory lines, because a
move requires the RAM offset and the host address to agree in bits 5:0, so no
byte rotation is needed on either side. A move is split into bursts at host page
boundaries, and every burst of a move may be in flight at once.

Reads return on data read IDs of the host interface, which marks each ID taken by
the mailbox and routes its beats back by that mark. The burst's first RAM line
rides in the read's tag, so a beat lands at that line plus its beat index. A beat
whose line is the first or last of the move and only partly inside it reads the old
line and writes the merged one a cycle later. Each line is landed once per move,
so the read and the write never meet on one line.

Writes go through the host interface's write arbiter as a third client beside the
data mover and the CQEs, on ID 0. Their responses return on a port of their own,
so the completion unit's per-slot write counts never see them. Instead, a posted
admin completion is held in the register block until no move is busy, which
orders the CQE behind the responses of every earlier move.

A firmware window write into the RAM is a read-modify-write of one line over two
cycles. Firmware accesses to the RAM are held while a move is busy, so the RAM
ports need no arbitration beyond a fixed choice.

Admission and rate limiting
---------------------------

Rate limits are applied to pieces, not commands. Each piece is charged to its
namespace's token buckets and counted against the admission window when it is
admitted, so a bucket's debt never exceeds one piece and the window holds only
pieces in progress. A 128 KiB command or a long Copy therefore advances at its
tenant's rate instead of leaving a debt of the whole command.

The rate limiter and the tracker meet on two channels. The tracker keeps one
command per namespace in its splitter and sizes that command's pieces ahead of
issue. It sends a piece request for each piece, in command order, and may have at
most two requests of a namespace that are not yet granted. The rate limiter
answers with grants that name only a namespace. On a grant the splitter gives the
oldest requested piece of that namespace a tag and issues it, so the pieces of a
namespace are admitted in command order. A grant that the splitter can't take at
once is held in a register at the tracker's edge, and the tracker's grant ready is
low while that register is full, so the ready comes from a register. When a piece
finishes, the tracker returns its bytes to the window.

.. list-table:: Piece request (``piece_req_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ns``
     - namespace whose buckets the piece charges
   * - ``bytes``
     - data bytes of the piece, at most 64 KiB, zero for a Flush
   * - ``is_write``
     - the piece writes the media
   * - ``first``
     - first piece of its command
   * - ``fused``
     - the piece is a fused Compare-and-Write pair
   * - ``command_blocks``
     - blocks of the whole command (for a Copy, the sum of its source range lengths)
   * - ``left_before``
     - blocks of the command from the piece's first block to the command's end
   * - ``left_after``
     - blocks of the command after the piece
   * - ``copy``
     - a Copy destination piece, sent with ``is_write`` set, whose bytes are charged
       as both read and written

The command charge is spread over the pieces by the blocks left before and after
each piece. A request with ``left_before`` equal to ``command_blocks`` and
``left_after`` zero carries the whole command charge. Fused pairs are sent that
way, and so are Write Zeroes, Write Uncorrectable and Dataset Management, as one
request with ``is_write`` set and no bytes. A Write Zeroes with PRACT set on a
namespace with PI is requested piece by piece like a Write.

The request channel has no ready. The tracker's two-request limit per namespace
bounds what the rate limiter must hold, and the rate limiter keeps exactly two
request entries per namespace. The grant channel is valid/ready, and the rate
limiter admits a piece only when its grant can be queued.

A request passes a five-stage cost pipeline before it enters its namespace's
entries. The pipeline multiplies the bytes by WRBWR and the reciprocal of the
bandwidth limit, and the command charge by the reciprocal of the IOPS limit, so no
multiply is left in the admission loop. The reciprocals of the limits come from a
sequential divider that runs when firmware changes a limit.

The command share of a piece needs the reciprocal of the command's length once per
piece, so it comes from a table instead. The length is normalized to 1.f x 2^e,
and a 64-entry table indexed by the six bits of f gives 1 / 1.f, rounded up. The
blocks left before and after the piece are each multiplied by it and shifted by e
into 2^-15 command, rounded up and capped at one command. The piece is charged the
difference, so the rounding moves charge between the pieces of a command but never
changes its sum. The same scaling with WRIOPSR gives the total commands charge.
The larger of the two costs is taken as the entry is written, which keeps the
compare out of the pipeline's last stage.

Each namespace has four buckets: total bytes, write bytes, total commands and
write commands. Every 32 cycles each bucket gains the tokens of those 32 cycles at
its configured rate, one namespace a cycle in turn. Bucket units are chosen so that this refill is the
register value itself (1/32 byte and 2^-15 command), which makes the refill exact.
A refill stops at the bucket depth, and the headroom is computed one cycle ahead of
the add, which is safe because a charge in between can only widen it.

Admission runs in three stages:

1. Eligibility is a registered bit per namespace. It needs a waiting request, a
   positive deficit, and either tokens or the Soft rule. It is clear in the cycle
   after the namespace's own admission.
2. A 32-way round robin picks one eligible namespace whose piece fits the window.
   The head entry's charges and cost are registered and the next entry moves up.
3. The buckets and the deficit of that namespace are charged, the piece's bytes
   are added to the window, its grant enters a four-entry queue toward the tracker,
   and its eligibility is computed again from the charged values.

A namespace can thus be admitted every other cycle, and all namespaces together
once a cycle. The window check uses a registered room figure. While more than three
64 KiB pieces fit, admissions run every cycle. Below that, the round robin keeps its
turn on the chosen namespace until its piece fits, and an admission waits until the
previous two are in the room figure, so the window is never overrun and a large
piece can't be passed over for good by small ones.

Deficit round robin refills only when no namespace with credit is waiting. A
namespace whose entries ran out in the last 63 cycles still counts as waiting,
because its next request is on the way, and a refill in that gap would skew the
shares. Costs carry eight fraction bits of a cycle for the same reason.

Flush commands and the fetch of a Copy or Dataset Management range list charge
nothing, so the splitter steps them without a request, as it does the end of a
cancelled command once its requested pieces have been granted.

A command whose SQ is being deleted is stopped by the splitter, as is every command
while ``ctrl_stop`` is high (CC.EN clear, or a shutdown in progress). The splitter
sees the stop in the cycle after the SQ's deleting bit, and then cancels the command
and ends it at once, with the count of pieces it has issued and a flag that makes
the command table complete it with Command Aborted due to SQ Deletion once those
pieces are done. Two states are left alone. A Copy whose list is in the engine's
check waits for its ``copy_go``, because the engine keeps the list until it answers.
A Dataset Management command whose list piece is issued waits for its list to land
and be checked, and then goes on to its deallocate piece, because the space engine
holds its list until that piece comes. A list that fails to land ends its command
with the landing status and no deallocate piece. The space
engine keeps the SQ of each command, and a deallocation whose SQ is deleting stops
between its requests as after a failed response, with the status Command Aborted due
to SQ Deletion, so a long list can't hold the stop.

The requests of an ended command still in the rate limiter become stale and count
toward the two-request limit, and no new request of the namespace is made while any
is stale. The splitter drives ``free_ns``, one bit per namespace, while the
namespace has stale requests or its command is being stopped. The rate limiter
registers these bits, takes the head entry of such a namespace ahead of its round
robin, one a cycle, without looking at tokens, and charges nothing: no bucket, no
deficit and no window bytes. No other request of the namespace can be in the rate
limiter while its bit is high, because the splitter loads the next command of a
namespace only once the current one has ended (for a live command, after its last
piece is granted), and makes no request while any is stale. A free admission
therefore never reaches a live piece. A bit that falls a cycle late in the rate
limiter is safe, because a new request spends five cycles in the cost pipeline.

A grant carries a ``free`` flag. Grants of a namespace arrive in request order, so
the stale ones come first, and the splitter drops each of them as it arrives. A
stale grant that was charged, because it was admitted before the bit rose, returns
its bytes to the window from a two-entry queue per namespace that holds the bytes of
the requests in flight, and a free one returns nothing. A drop is reported in a
cycle without a tag free, so the window release stays one value a cycle. The longest
path is the charge in stage 3 (a 32-way read of the bucket, one three-input add and
the eligibility logic).

Commands of a deleted SQ that wait behind the active command of their namespace are
taken out by a scrub in the namespace queues. When an SQ starts deleting or
``ctrl_stop`` rises, every namespace with waiting commands is marked, and so is a
namespace that later takes in a command of a deleting SQ. The mark is cleared when
the scrub takes the namespace, so a mark set during a rotation causes another one.
The scrub takes one marked namespace at a time and rotates its list once. It pops
each waiting command from the head, aborts it if its SQ is deleting, and otherwise
appends it at the tail again, so the survivors keep their order. New commands wait
at the tracker's intake, and the splitter loads nothing from that namespace, while
the rotation runs. Each command takes three cycles (the pop, the read of its context
and next link, and the decision), so a full table of 512 commands is scrubbed in
about 1,600 cycles. An aborted command leaves through the splitter's end queue with
a count of zero.

Buffer
------

The buffer holds 4096 lines of 64 data bytes and 8 metadata bytes, in 16
single-port banks interleaved by line. It is allocated in chunks of 8 lines. Each
granted piece takes a run of consecutive virtual chunks, starting at its virtual
base, and a chunk map translates every virtual chunk to a physical one. Host read
data lands one full line a beat in host alignment at an address fixed when the read
is issued, so responses may come back in any order. Media data is kept in media
format, with a block's metadata in the metadata lanes of its last lines.

Credit for a whole piece, all its regions included, is reserved at grant. The
allocator (``fxn_dmov_alloc``) takes every piece the tracker offers, sizes it in
four pipeline stages and queues it by tenant until the credit stage grants it (see
Credit order). Granted pieces enter the host-in and host-out queues one cycle after
the grant. Only the media landing table is written in the grant cycle itself.

A command with PRACT set whose metadata is exactly the PI (8 bytes, or 16 with a
32-bit guard) moves no metadata with the host. The allocator keeps this flag per
slot beside the host alignment and sizes the host side of such a piece as a format
without metadata. The first sizing stage reads the flag, so every piece is queued
with its host side already sized. Its media region is unchanged, because the PI
still travels in the metadata lanes.

A Write whose command has PRP1 on a 64-byte line lands without a spare line, so an
aligned one-block 512-byte write takes one chunk. Its 8 metadata bytes go to the
side table instead of the buffer when they lie within one 64-byte line of host
memory. Compare and Compare-and-Write host regions always keep the spare line.

Host landing places each segment's bytes right after the bytes of the segment
before it, so a region holds its bytes packed from the offset of its first segment
and uses no more lines than its byte count and that offset need. Each returned
beat is rotated by the distance between its host offset and its place in the
region (bits 5:0) and cut into its shares of two lines. The packing stage
(``fxn_dmov_hpack``) keeps a line that is not yet whole in one of 16 entries,
found by its virtual line, and sends it to the buffer once every byte it needs has
arrived. The needed bytes are all 64 except in the region's first and last line,
whose bounds come with the beat that holds the first or last byte. A PRP segment
and a segment that fills whole lines pass in one cycle a beat without taking an
entry. While its read is in flight, a segment that shares a line can keep open at
most three lines (its first line, the line it is filling and its last line), or as
many lines as it touches if that is fewer. Host landing counts that many entries as
credit for each such read and keeps the sum within 15, which leaves one entry for
the line that waits for the next segment, so the stage never runs out of entries.
An error segment closes its region's last open line by giving its upper bound, and
it is taken only after the close, so the next piece can't open a second waiting
line first.

A line is counted for the read slot that holds its first byte (or the region's
first byte), and a slot retires once all the lines it owns are written. The slots
of one tenant retire in the order they were taken, so a piece's landing event
still follows the last byte of both of its regions. Slots of different tenants
retire independently (see Host-in order).

Freed ranges return their credit in the cycle they are taken, one range a cycle
from any stream. The chunks then reach the free list at one a cycle. A piece can
end before the map holds all its chunks (a Write that fails at its first segment,
for example), so the release walk waits at any chunk that the map has not reached
yet.

A piece holds one to three regions, placed one after another from its virtual
base:

.. list-table::
   :header-rows: 1

   * - Piece
     - Region 0
     - Region 1
     - Region 2
   * - Read
     - media blocks
     -
     -
   * - Write
     - host data
     -
     -
   * - Compare
     - host compare data
     - media blocks
     -
   * - Compare-and-Write
     - host compare data (first command)
     - media blocks
     - host write data (second command)

A host region holds the data area and, for separate metadata, a metadata area
that starts at the chunk after the data area. Both host regions of a
Compare-and-Write have the same size. When the Write of the pair strips the PI
(PRACT set and metadata of exactly the PI), the walker request stage
(``fxn_dmov_wreq``) asks for the write region's data alone, which for extended
blocks is the compare length less the metadata bytes, and the media write
stream's table takes that region's landed record as a format without metadata.
The stage keeps a strip flag per slot from the context broadcast and one per tag
for the landed record. The write region keeps the size of the compare region. A media region holds one block per 8 lines
(512-byte blocks) or per 64 lines (4 KiB blocks), by block index. The sizes are
fixed at grant in ``dmov_layout_t`` (``host_chunks``, ``media_chunks``), and
``fxn_dmov_pkg`` gives the first chunk of each region (``dmov_region_first``), its
first virtual line (``dmov_region_vline``) and the piece's total
(``dmov_piece_chunks``). Use these functions rather than your own offsets, so the
layout stays defined in one place. Media landing finds a piece's media region
through its table, which is written at grant with the region's first virtual chunk.

Host landing reads both host regions of a Compare-and-Write through the walker, the
compare data with ``piece.slot`` and the write data with ``piece.second_slot``, and
sends one ``PEV_WR_LANDED`` with the merged status. It reports Compare and
Compare-and-Write pieces to the Compare engine as follows:

.. list-table::
   :header-rows: 1

   * - Signal in ``fxn_dmov``
     - Meaning
   * - ``cmp_write_en``, ``cmp_write_tag``, ``cmp_write_data``
     - Table write by tag of the ``dmov_cmp_landed_t`` record, when the last segment
       of the compare region is taken. It holds the compare region as landed (the
       ``dmov_landed_t`` record that the media write stream reads for a Write), the
       first virtual chunk and size of the media region, and whether the piece is a
       Compare-and-Write.
   * - ``cmp_landed_en``, ``cmp_landed_tag``, ``cmp_landed_status``
     - Strobe by tag when every line of both host regions is in the buffer, with the
       merged host status (success or the first failure).
   * - ``free_valid[3]``, ``free_ready[3]``, ``free_start[3]``, ``free_count[3]``,
       ``free_tenant[3]``
     - Free source of the Compare engine.

For a Compare-and-Write, the landed record that the media write stream reads at
write go describes the write region, so the stream sends region 2 without knowing
the piece kind, and frees it as it goes.

Host landing never frees the chunks of a Compare or Compare-and-Write piece, even
when a host read fails. The Compare engine frees them with the range that
``dmov_cmp_free`` gives, once it has the landing strobe and, for a piece that
landed, the media outcome and every media line. After a successful
Compare-and-Write compare it keeps the write region. On a miscompare, a media error
or a host landing error, it frees every region of the piece.

A Compare or Compare-and-Write piece whose host landing fails gets no media read.
The tracker takes no lock for it and waits for the engine's ``PEV_CMP_DONE``, which
carries the landing status. The engine starts such a piece on the landing strobe
alone and frees it without comparing. The piece's tag therefore stays in use until
the engine is done with it, so a reused tag never meets an old record in the
engine.

The media port sends a copy of the media outcome to the engine for every read whose
op is ``POP_COMPARE`` or ``POP_CAW``, so the tracker sends those ops, not
``POP_READ``, with the media reads of such pieces.

The settings of the write half of a Compare-and-Write come from the Write's slot
(``piece.second_slot``). When such a piece is taken, the next piece is held back
for one cycle while the slot table is read again. The media port gets only the
Compare's settings, and the media write stream gets the Write's.

Credit order
~~~~~~~~~~~~

Pieces wait for buffer credit in one list per tenant (``fxn_dmov_credit``), so a
piece that waits for its own tenant's cap holds back only that tenant. When a piece leaves the sizing stages,
its sized record (the granted piece without its virtual base, and its walker
request) is written into a RAM by tag, and the piece is linked to the tail of its
tenant's list. A second RAM by tag holds each piece's successor together with the
successor's chunk count, turn count, Copy flag and landing charge, so a head that
leaves is replaced with one read. The heads, tails and lengths of the 32 lists are
registers, and nothing is searched.

A tenant is ready when its head is loaded and fits:

- its chunks are within the free count and the ring's free positions, less the
  chunks of a reservation held by another tenant;
- the tenant rule of the interface specification holds (the tenant holds nothing
  but kept lists, or its chunks plus the piece's stay within CREDIT_CAP);
- a head that reads host data fits the tenant's landing count (its charged landing
  slots plus the head's charge stay within LANDING_CAP, or the count is zero);
- a Copy destination head also needs room for the Copy engine's notice.

The ready bits are computed a cycle ahead from the next values of the counters and
the head registers, so the pick reads only flops. Every grant also needs room in
the data mover's piece queues and in the tracker's read lock queue.

The pick is a deficit round robin in turns of 4 KiB. A piece costs one turn for
every 4 KiB of its data, counted as one block of 4 KiB, eight blocks of 512 bytes
or 4,096 list bytes, and at least one turn, so a 64 KiB piece costs sixteen. A
tenant is granted at most once a round, and a grant leaves it with a debt of its
piece's turns less one, which it pays at one turn a round. A tenant with debt takes
no part in the round. The round ends when no ready tenant is left that has no debt
and has not been served, and the next round starts in the same cycle, so a tenant
alone is granted as soon as its head is loaded. A tenant that has not been served
and whose next head is being read keeps the round open, because a tenant with
several pieces waiting is ready only every third cycle. If every ready tenant has
debt and no head is being read, the cycle only ends the round.

The landing charge of a piece is worked out in the last sizing stage
(``dmov_land_charge`` in ``fxn_dmov_pkg``) from its data and metadata offsets and
lengths, the side table flag and the slot's entry in the allocator's slot table,
which the context broadcast fills with the SGL flags and the page offsets of PRP1
and MPTR. The charge travels with the piece into its list and its successor entry,
and a third RAM by tag keeps it with the tenant until the landing event. Each
tenant's count is a register. It adds the charge of a pick in the read step, from
a copy of the head's charge taken at the pick, and subtracts a released charge in
the cycle after the landing event reads that RAM. The landing check is registered
with the other ready bits and reads neither the pick's index nor its grant. A
tenant picked in a cycle keeps a head only when a piece joins its list of one in
that cycle, so where that happens the check requires both outcomes to fit, with
and without the pick's charge. A tenant held by its landing count takes no
reservation. Its count only falls, and every counted piece lands without another
grant, so the hold always ends.

A head that meets its tenant rule but finds too few free chunks or ring positions
takes the reservation, if no other tenant holds it (in round robin among such
tenants). While it is held, every other tenant's head must fit beside the reserved
chunks, so small pieces of other tenants can't keep a large piece out for good. The
reservation ends when its head is granted, or when its tenant rule no longer holds
after a cap is rewritten.

The stage runs in three steps, and picks one piece a cycle:

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - Pick
     - Round robin over the ready tenants. The free count, the ring head, the
       tenant's chunk count, the round and the reservation are updated.
   * - Read
     - The picked tag reads its record and its successor.
   * - Grant
     - The grant and the walker request are sent with the virtual base kept from
       the pick. The credit report goes to the tracker, and the tenant's next head
       is loaded from the successor.

A tenant is ready again in the cycle after its next head is loaded, so a tenant
with several pieces waiting is granted at most once every three cycles, and all
tenants together once a cycle. A piece that joins a list as its only piece becomes
the head at once.
A piece that fits is granted seven cycles after the tracker offers it to an empty
list. No piece is granted on sight any more.

The credit report (``credit_valid``, ``credit`` of type ``piece_credit_t``) carries
the tag, tenant and op of each grant. The tracker keeps the shared lock request of
each read piece in a RAM by tag, written when it offers the piece, and pushes it to
its read lock queue in the cycle after the report. That queue holds eight entries,
and ``credit_room`` is low while it holds more than four, the most that the three
steps and the RAM read can still push.

A tenant whose list holds two pieces or more is held at admission. The allocator
sends the rate limiter one registered bit per tenant (``tenant_hold``), and the
rate limiter treats every namespace of a held tenant as one that may not be
admitted, as if it had no tokens. This keeps a tenant that waits at its cap from
filling the shared admission window and the media tags with waiting pieces. A held
tenant's list drains without any further admission of its own, because each of its
pieces is granted once its tenant's granted pieces end, as the tenant rule allows.

The virtual ring has two positions for every chunk (1,024 in the full build), and
its tail passes only released positions. A granted piece that lives long, such as
a Copy destination piece while it reads its sources one after another, therefore
stops the grants of every tenant once the ring has wrapped round to it. The lists
don't remove this coupling.

An instance reset clears the lists, counters, landing counts, rounds and
reservation. The RAMs by tag are not cleared, because an entry is read only after
it has been written. A controller reset or SQ deletion removes nothing from the
lists. Every piece in them has been issued, so its command runs to its end, and the
piece is granted in its turn as usual.

Host-out order
~~~~~~~~~~~~~~

Read pieces are sent to the host in turns of 4 KiB, by tenant in round robin
(``fxn_dmov_hsched``). A read piece enters the round robin when its walker summary
is in (or earlier, see Answers longer than a ring), and is linked by tag into its
tenant's list in grant order. The list heads
and tails are registers, the piece record sits in a RAM by tag, and a second RAM
holds each tag's successor. A tenant takes part while its head piece has its first
block in the buffer. The data mover sets a bit per tag when the last beat of block
0 is taken from the media and clears it when the tag is granted. A piece reads its
bit as it becomes a head, and a landing compares its tag with the 32 heads, so
nothing is searched.

Each pick hands host-out one turn of the head piece: the piece record, the block
it starts at and whether the piece is held. A piece with at most 4 KiB left is not
held, so its pick takes it off the list at once, as before, and the tenant's next
piece can be picked in the following cycles. A piece with more left is held. Its
tenant sits out until host-out reports the turn's end, and the scheduler keeps the
next block of every tenant's head in a register.

The host-out gate (``fxn_dmov_hout``) walks a held piece's blocks as before. At
each 4 KiB boundary it looks at ``others_waiting``, which is set while another
tenant is eligible or a picked turn waits for the gate. If it is set, the gate
puts a pause token in place of the next block and reports the next block to the
scheduler, which makes the tenant eligible again. If not, the piece runs on with
no gap. The gate never pauses a piece that has stopped on a failed block or whose
walker summary failed, so a resumed turn starts with no failure behind it, unless
the piece was paused before its summary came (see Answers longer than a ring).

A pause reaches both host write builders (``fxn_dmov_hwb``) as an end chunk with
``pause`` set. The builder writes the line it holds with the strobes of the bytes
it has, closes the burst, and hands its segment ring the rest of the segment it
has loaded (the next byte address, the bytes left, and the bucket and last flags).
It loads nothing more in that cycle. Host writes of one piece therefore stay in
transfer order, and a line shared by two turns is written twice with disjoint
strobes.

The host write builders pair each piece's chunks with its walker answer, so the
host segments must follow the same order. Two segment rings (``fxn_dmov_sring``)
of 512 entries, one for data and one for metadata, take the place of the read
segment FIFOs. Each ring notes in a table by tag where every answer starts. A pick
pushes the turn (tag, tenant, and whether it resumes a piece) into the ring's
order queue and its turn queue. The ring reads that answer, one segment a cycle,
into a four-entry output queue. Entries are freed when the builder takes them, and
the tail moves over freed entries one a cycle. An answer whose piece has not landed
therefore holds back the reuse of every entry written after it. A ring that fills
stalls the walker. Every answer older than the one being written belongs to a
piece that has entered the round robin and will land and be served, so the tail
moves on.

At a pause the ring takes the turn at the head of its turn queue as the paused
one. It stops reading that answer, drops the segments of it that are still queued
(they stay in the ring), moves the answer's start to the entry after the last one
the builder took, and keeps the builder's rest in a table by tenant. A resumed turn
is looked up only once every turn looked up before it has ended at the builder.
The lookup then puts the kept rest at the front of the output queue, ahead of the
answer's next entries. The turn queue holds 16 turns, and the scheduler picks only
while both rings have room.

With one tenant, a piece is never paused, and the order is the grant order, as
before. Under a flood of another tenant, a landed victim piece whose answer is in
waits for at most one turn of every other tenant and for the blocks that host-out
has already gated, which its token queue limits to four.

Answers longer than a ring
^^^^^^^^^^^^^^^^^^^^^^^^^^

An answer may hold more segments than its ring. Its piece is then served while the
walker is still answering it, and the rest of the answer is written as the builder
frees entries. The scheduler takes a read piece into its tenant's list before its
walker summary is in when both of these hold:

- one of the piece's rings is full and holds nothing but the piece's answer, and
  that answer has not ended;
- each ring that the piece uses (the data ring, and the metadata ring if the piece
  has separate metadata) holds the piece's answer and nothing older.

Each ring keeps the first entry, the tag and the byte count of its newest answer,
and whether that answer has ended, in registers, and the scheduler compares the tag
with the piece at its input. Only that piece can meet the conditions, because the
walker answers in request order and the summaries of all older pieces are in. Until
the piece's last segment the walker answers nothing else, so each ring that the
piece uses holds nothing but this piece's entries while it streams. Every entry
that the builder frees is at the tail and goes to the same piece, so the piece
never waits for room that another piece holds. The reader of a ring stops at the
write position, and the builder takes each segment as the walker writes it. Before
the piece is taken, a full ring waits for the pieces of its older answers, as for
any answer, and those pieces never wait for it.

Host-out needs a block's data segments as it reads the block's lines, and the
block's metadata segments as it reads the block's last line. If a piece's data
answer came before its metadata answer and were longer than the data ring, the
metadata of the first blocks would wait behind the rest of the data answer, and
the data answer would wait for room that only the data builder frees, which waits
for that metadata. The data mover therefore asks the walker for a read piece with
separate metadata in parts, metadata first (``fxn_dmov_wreq``): the metadata of as
many whole blocks as fit in 512 bytes (64 / MD8 blocks, rounded down, where MD8 is
MD_BYTES / 8), then the data of the same blocks, and so on to the end of the piece.
A piece of 512-byte blocks with 8 bytes of metadata is asked for in parts of
32 KiB, and one of 4 KiB blocks with 8 bytes in one part. A Read with PRACT set
whose metadata is exactly the PI moves no metadata with the host, so it is asked
for in one part. Each segment holds at least one byte, so a metadata part has at
most 512 segments and fits in its ring once the blocks before it are taken. When
the walker writes a data part, the metadata of all its blocks is already in the
ring. When it writes a metadata part, every earlier part is complete, so the
builders can take the blocks before it and free the entries that it needs.

The landing stage (``fxn_dmov_land``) clears the end flag of every part but the
last of each list, so each ring sees one answer per piece, and it merges the
summary of the parts. A part that ends with a failed segment ends its list, and
the landing stage drops the segments of the later parts of that list. The walker
still answers those parts, and walks each of them again from SGL1 (or from the
descriptor at MPTR), because its place in the list no longer matches, so it may
read descriptors past a failure that a second read would not meet. Their failures
don't change the summary, which keeps the first failure of the data parts ahead of
any failure of the metadata parts, as the interface specification requires,
although the metadata is walked first.

A streaming piece is always held, so each of its turns ends with a report. The gate
follows, for the piece's current block, where the block ends in each list's bytes,
and compares the end of the next block with the byte counts of the rings. Before
a block that is not covered in both lists, and with neither ring full, the gate
ends the turn as at a 4 KiB boundary, whether or not another tenant waits. The turn
report gives the bytes that the next block needs in each list, and the scheduler
keeps the piece's tenant out of the round robin until the rings hold them, a ring
is full, or the summary has come. A list whose answer has ended counts as covered.
When a ring is full and the next block is still not covered, its segments don't
fit in the ring beside those of the blocks before it, and the builder takes them
as the walker writes them. So a streaming piece holds the host write port while it
waits for the walker only within one block whose segments fill a ring. Other
tenants' ready pieces wait, beyond their turns, at most for the walk of the rest
of such a block.

A piece taken early carries its summary as pending. The scheduler keeps the
piece's record in a register, and when the summary arrives it rewrites the piece's
entry and holds the summary (tag, failure flag and status) in registers that the
gate reads. A turn picked while the summary was pending keeps it pending in the
gate, and the gate takes the held summary when its tag matches. The gate ends the
piece only once it has the summary. A block that the gate drains while the summary
is pending (after an uncorrectable block, for example) still takes its segments:
host-out walks its lines without reading the buffer, and hands the builders chunks
with ``drop`` set, which they take like bit bucket bytes after writing the line
that they hold. Without this the answer would never end, because the walker
would wait for room that only the builders free. The gate may pause a streaming
piece that has stopped on a failed block. The stop is then kept with its tenant's
head, and the next turn starts stopped. If the summary failed, the gate drains the
blocks that it has not gated yet without host writes and ends the piece with the
failing status. A builder that meets the failed segment drops the bytes that follow
it in its list for the blocks that were gated before the failure was known, so no
host byte of that list is written past the failed segment. A builder that is paused
after it met the failed segment hands its ring that segment as its rest, so the
next turn meets it again. The other list is still
written for those blocks: after a failed data segment, the metadata of the blocks
that were gated before the summary came reaches the host, and after a failed
metadata segment their data. A later turn of a failed piece can start with the
failure known.

While a piece streams, the pieces granted after it, of every tenant (reads,
writes, Compares and lists alike), wait for its answer at the walker, as every
answer waits for the walks of the requests before it. They enter the round robin,
or start their host reads, once its last segment is written, which is when the
piece has at most 512 segments of each list left to write. They therefore wait for
the walk of all its descriptors, for the landing of its blocks, and for its host
writes up to that point (its data, at most 64 KiB, and its separate metadata, at
most 8 KiB more). The walk has no bound in time: zero-length Data Blocks take
descriptor reads and describe no bytes. While the piece streams, it pauses at
4 KiB boundaries for pieces already in the round robin. Those hold no entries in
the piece's rings, but may hold entries in the other ring and a kept rest of any
length. Answers of up to 512 segments are whole before their pieces are taken, as
before.

An instance reset clears the rings, the pending piece, the held summary and the
kept stops. A controller reset or an SQ deletion removes nothing. A streaming
piece has been issued, so it runs to its end and the walker ends its answer.

Host-in order
~~~~~~~~~~~~~

Host-in (``fxn_dmov_hin``) takes the walker's segments in grant order into a ring
of 512 landing slots (``DMOV_LAND_SLOTS``), and merges block reads as before.
Because the credit stage charges each host-data piece for the slots it can take
and holds a tenant at LANDING_CAP (384), one tenant whose reads wait for its
READ_CAP leaves at least 128 slots to the others, and the segments granted behind
its pieces are not held up by them. The ring is sized for one tenant's sequential
512 B + 8 B Writes at line rate, which take two slots a piece and keep each charge
for about 1,120 cycles from the grant to the landing event. A finished read is not sent
at once. It is linked into its tenant's read list (``fxn_dmov_hrdq``), keyed by its
first slot, which stays unique until the read's slots retire. A RAM by slot holds
the read (address, length and tag), and a second RAM by slot holds the successor's
slot and length. The heads, tails and head lengths of the 32 lists are registers,
so the length of every tenant's head read is known without a RAM read.

Each tenant has its own count of data-read bytes in flight. A read counts from the
cycle it is picked until its last beat is taken. A tenant is eligible when its
list is not empty, it was not picked in the two cycles before, it has fewer than
24 reads in flight, and its head read fits its READ_CAP (or nothing of the tenant
is in flight). Eligibility is registered, and the
two-cycle hold covers both the staleness of that register and the RAM read that
fetches the next head. The pick takes turns of 4 KiB in round robin. The tenant
that owns the turn keeps it while its head read still fits in the turn and it is
eligible or only held. Otherwise the next eligible tenant after it takes a
new turn. A turn ends before a read that would take it past 4 KiB, unless the turn
is still empty, so a turn never holds more than 4 KiB of reads. A picked read is read from the RAM and placed in a four-entry output
queue toward the host read port, and the pick waits while that queue and the reads
being fetched could overfill it. Host landing is by the line address fixed at
issue, so the order in which reads land is free.

The host read port still checks both caps as before, with mailbox reads in the
global count. Its per-tenant check can't fail on a read that host-in let through,
because host-in counts a read earlier and releases it at the same beat. The global
READ_CAP is checked only there, on the picked reads in pick order, so a read that
does not fit the global room waits in the port's one request register and the
reads picked after it wait behind it. Host-in does not pass over a tenant whose
head does not fit the global room, because the smaller reads of other tenants
could then take every byte as it is freed and pass that head for good.

Each take writes the slot's fixed fields into three one-read one-write RAMs by
slot, each read at most once a cycle. Each host read beat waits
a cycle in a register while the first RAM gives its landing line, beat count,
shift, byte bounds, stream ends, packing credit and tenant. The second holds the
tag and line offset that the side table needs, and is read one slot ahead of the
unpacking of a metadata beat. The third is read at the retire pick (see below).
Only the busy bit, the count of lines still to land, the read error bit and the
open merge bit of each slot are registers, because beats and commits of any slot
update them and every tenant's head reads them in every cycle.

Slots retire by tenant. Each take links the slot into its tenant's retire list (a
successor RAM by slot, and a head and tail per tenant). A slot is done when
all the lines it owns are written and its read is closed. A register per tenant
holds whether its head slot is done, and a round robin picks one slot a cycle
among the tenants whose head is done. The picked slot is held in a register for a
cycle and retires from there, once a final slot has room for its event and free
range, so the landing outputs start at a register. The fields that only the
retire stage reads (the segment status and error flag, the first virtual chunk,
the chunk count, the tag, the tenant, and whether the slot is final, Compare or
list) are kept in the third RAM, which the pick reads together with the successor
RAM, so both arrive with the held slot. A slot that was its tenant's last when
picked can be given a successor while it is held, after that read, and that link
is kept in a register beside the held slot. A slot is written only at its take and is busy
until it retires, so no pick reads a slot in the cycle it is written. A tenant
sits out while its head is held and in the cycle after it retires, because its done register still
describes the old head, so one tenant retires at most one slot in three cycles.
The status of a piece is
gathered per tenant over its slots, and its final slot sends the landing event and,
for a failed piece, the free range as before. A slot is busy from its take until
it retires. When the slot at the take position is busy, the position steps over it,
one slot a cycle, so the slots of a tenant whose reads wait for its cap only make
the ring smaller for the others. Slots are still taken in ring order, and a merged
read still covers slots at a fixed stride, because a step over a busy slot breaks
the stride and closes the merge.

Every list, count and busy bit is reset by ``rst_n``. A piece in host-in is never
cancelled. An SQ deletion or a controller stop lets every piece that host-in holds
run to its landing event, because its reads need only the tenant's own reads in
flight to end.

Region locks
------------

Pieces take region locks in the tracker, as ``ordering.rst`` specifies. A read
locks its buckets shared once the data mover reports its credit grant, and a write locks them
exclusive once its data has landed. Each sends its media command on the grant and
releases at its media response, so a lock covers the media access and nothing
longer. Compare pieces lock shared like reads, and a fused Compare-and-Write holds
one exclusive lock from its media read to the end of its media write. A piece that
already holds the lock of its first granule passes a raised namespace barrier with
the request for its second, because the barrier waits for that piece to release.

In a namespace without atomic boundaries, a Write that spans two granules and is
within the atomic write unit never runs alongside a multi-piece command of its
namespace. The splitter keeps two counts per namespace, the pieces in flight of
such Writes and of multi-piece commands, and holds a command of one kind while the
other count is not zero, before it takes buffer credit. Commands of a namespace
are split in arrival order, so a large Read can't return half of such a Write. The
counts don't look at the ranges, so the rule also holds commands that don't
overlap. Each change between the two kinds in one namespace costs the time for the
other kind's pieces to finish, about one media access (900 cycles for a read and
450 for a write with the test models), and the namespace's later commands wait
behind it. Other namespaces, and namespaces whose commands are all of one kind, are
not slowed.

A Write Zeroes with PRACT set on a namespace with PI is classed like a Write. The
queue stage marks one of a single piece that spans two granules as atomic and one
of several pieces as multi-piece, so the rule keeps it apart from atomic Writes in
both cases.

Media issue
-----------

Media commands reach the backend port (``fxn_media``) from four sources that the
tracker's issue stage merges: the media command queue of lock grants and
compare ends, flushes, the space engine's barrier requests and the Copy engine's
source reads. Every command carries the tenant of its piece (``med_cmd_t.tenant``).
The port never refuses a command once its drain has ended. It links each command by
tag into its tenant's list and sends the lists to the request port in tenant round
robin, one request a turn, as MEDIA_CAP allows.

A media tag is in at most one media command at a time, because every source waits
for a tag's response before it makes the tag's next command. The lists therefore
need no space of their own beyond one entry per tag. The command itself sits in a
RAM by tag (``u_cmd``), and a second RAM by tag (``u_next``) holds each entry's
successor together with the successor's cost and whether it is a write. The heads,
tails and lengths of the 32 lists are registers, and so are the cost and write flag
of every head, so the pick reads no RAM.

The cost of a command is its data bytes on a media stream, in units of 512 bytes:
(nlb + 1) times 1 or 8, by the namespace's block size, for reads (Read, Verify,
Compare and Compare-and-Write) and writes, and zero for flushes and the requests of
Write Zeroes, Write Uncorrectable and deallocate. Every command with data is one
piece, so its cost is at most 128 units. Each tenant has a counter of the units it
has outstanding. A pick adds the head's cost, and the response of the tag takes it
off again, read from a third RAM by tag (``u_sent``) that the pick writes.

A command is registered as it arrives (``fxn_media_queue``) and linked in the next
cycle, and the pick then runs in three stages:

#. Fit. Each tenant's fit bit is registered: its head is loaded, and its counter is
   zero or the counter plus the head's cost is at most MEDIA_CAP in whole units. A
   tenant picked in the cycle before sits out one cycle, so a registered bit is
   never used after the pick that made it stale. A response only lowers a counter,
   so a bit that is one cycle old is never too generous.
#. Pick. A round robin over the 32 fit bits, masked by write room, picks one
   tenant while the output queue has room. The tenant's counter grows by the head's
   cost, and the list loses its head.
#. Read and load. The head's tag addresses ``u_cmd`` and ``u_next`` and is written
   into ``u_sent``. A cycle later the command enters a four-entry output queue,
   which loads the request register as before, and the successor becomes the
   tenant's head.

A tenant's list is therefore picked at most every fourth cycle, and the port sends
up to one request a cycle when several tenants wait. A command that reaches an
empty list can be picked three cycles after it arrives. A command linked in the
cycle its list's last entry is picked is found by the successor read a cycle later,
so it needs no bypass.

A media write must be followed by its data in request order, so every write also
needs an entry in the write order queue (``wr_go``) toward the data mover. The pick
counts the writes between the pick and the request port, and a write head takes
part only while the queue has room for it and those writes. A write therefore never
waits at the request register, and a read of another tenant never waits behind a
write.

After a reset the heads, lengths, counters and fit bits are cleared, and the drain
of the media drain section runs before the first pick. SQ deletion and a
controller reset remove nothing from the lists, because a piece that has reached
the media side runs to its end.

Compare holds
~~~~~~~~~~~~~

The port takes every command, so the media command queue in the tracker
(``fxn_track_event_out``, 16 entries) drains at least one entry every fourth cycle
whatever the backend does, and nothing ahead of it waits for the data mover. Lock
grants and media events both wait for go room (at most 13 entries in use), and no
entry is claimed any longer for a fused pair between its grant and the end of its
compare. The write of a passing compare is pushed like any other go entry and waits
in its tenant's list. One tenant's open pairs therefore pause no grant of another
tenant, and a grant waits for go room for at most 16 cycles.

Verify settings
~~~~~~~~~~~~~~~

The media port's protection table has one write port, which three writers share:
the data mover's read pieces, the space engine's Verify pieces and the Copy
engine's source reads. The data mover's settings can't wait. The other two take the
cycles it leaves free, in turn when both wait, and the space engine
(``fxn_cvs_space_verify``) decides each free cycle. When a Verify or Copy setting
waits and the data mover fills the cycle, the space engine asks for a slot. The
data mover's settings stage (``fxn_dmov_pictl``) then takes no piece from the
tracker for one cycle, which leaves a free write cycle three cycles later. A piece
that the allocator already sees must stay valid, so the stage holds the next piece
instead, or finds a cycle without a take while the allocator sizes the piece, and
the free cycle comes three or four cycles after the request. The space engine asks
again only after that, so a waiting setting is written within 16 cycles, the other
writer's turn included. Each slot delays the data mover's piece intake by at most
one cycle. The
lock request of a Verify piece is sent after its setting is written, from a queue
that no longer waits for the table.

Resource order
--------------

Resources are taken in one order: command slot, admission with its media tag,
buffer credit and read IDs, region locks, MEDIA_CAP. A holder waits only for
resources later in that order or for port responses, so no wait cycle can form, and
a granted piece never waits for a tag. A piece in a credit list holds its command
slot, its admission bytes and its media tag, and no buffer chunk. Only pieces of its
own tenant are ahead of it in the list, and the credit stage never waits on a later
resource, so the lists add no wait cycle. A piece waits for its tenant's MEDIA_CAP
only for responses of requests already at the backend, whose data never waits for
anything behind it, because a write is sent to the media only once its data is in
the buffer. A first fused command holds a
slot while it waits for the next entry of its SQ. Each tenant has one slot in
reserve for that entry, outside its quota, so first fused commands that fill a
quota can't keep their second halves out.

A raised namespace barrier holds the lock requests of its namespace, so the pieces
it holds keep everything that comes before locks in this order. A barrier command
therefore takes all such resources before its barrier goes up. Once it is up, the
command waits only for the lock table's clear, the buffer read port, the list port,
the media request port and backend responses, none of which a held piece can keep
(see Barrier raise).

Host lists
----------

Some commands carry a list in host memory rather than data: the source ranges of a
Copy, and the ranges of Dataset Management. Such a list is fetched by a list piece
(``POP_LIST``), which the splitter steps like a Flush, without a rate limiter
request, when the command starts and ahead of every other piece of the command.
Both kinds go through the same step, and a command's other pieces are requested
only once its list piece has been stepped. A Dataset Management list is stepped
only after the barrier command before it in its namespace has left the space
engine, because both would use the engine's one context of that namespace. The
deallocate piece of the command is requested from the rate limiter only once the
space engine has checked the list, so the list is in the buffer and its ranges are
known to be good before the command is admitted and raises its barrier. The list
piece's ``nblk`` field holds the list length in bytes. The data mover sizes it as a host region of a Write without metadata, and
host landing fills it through the walker's normal segment request, so PRP and SGL
lists land alike. The tracker records the landing event (``PEV_WR_LANDED``) of a
list piece and starts nothing. The data mover's list reader (``fxn_dmov_list``)
keeps each list's region by tag and gives the engine that owns the command these
ports:

.. list-table::
   :header-rows: 1

   * - Port of ``fxn_dmov``
     - Meaning
   * - ``list_landed_valid``, ``list_landed_ready``, ``list_landed``
     - one notice per list piece, with its tag, slot, landing status and the byte
       offset of the list in its first line (``list_landed_t``)
   * - ``list_req_valid``, ``list_req_ready``, ``list_req``
     - a line read by tag and line index, or, with ``is_end`` set, the end of the
       list, which frees it or, with ``keep`` set, keeps it for its slot. With
       ``detached`` set, a line read or an end names a kept list by ``slot``
       (``list_req_t``)
   * - ``list_data_valid``, ``list_data_ready``, ``list_data``
     - the lines read, in request order

Line reads take a third turn on the read port that host-out and the Compare engine
share. An end request frees the region and sends the list piece's
``PEV_LIST_DONE`` with the status that the engine gives, which the tracker takes
as the end of that piece. The engine must end every list, including one whose
landing failed, because host landing never frees a list region. The credit is
taken under the command's own tenant cap, so a list never holds a store that other
tenants share.

Behind admission, the credit stage, host-in and host-out serve tenants in round
robin, and a list waits for credit only behind the pieces of its own tenant.
Host-in takes the walker's answers in grant order, but issues their reads and
retires their slots by tenant (see Host-in order).

An end with ``keep`` set also sends ``PEV_LIST_DONE``, but detaches the region
instead of freeing it. Copy and Dataset Management lists are both detached. The allocator walks the region's ring positions as it walks
a freed range, marks them released so the ring's tail can pass them, and hands
each physical chunk back to the list reader instead of to the free list, without
returning its credit. The list reader gathers the chunks and writes them as one
word of a table by slot (16 chunk numbers a word, of which a list uses at most 11),
and later reads the kept list's
lines at those chunks, without the chunk map. Reads of a kept list and reads
through the map wait for each other at the buffer port, so lines come back in
request order. A kept read, and the give-back of a kept list, wait while any detach
is still being numbered, because the chunk word of that list may not be written
yet. The Dataset Management engine detaches a list in the cycle after its landing
notice and reads it at once, so it meets this wait on every list. A
detached end with ``is_end`` set gives the chunks back one a cycle through the
allocator's loose free port, which puts them on the free list and returns their
credit to the tenant. The allocator counts each tenant's kept chunks, so that a
tenant holding only kept lists still gets one piece over its cap. List pieces get
that grant too. When a list had to wait for its tenant to hold nothing, a second
list of a tenant with a small cap stopped the credit channel for good, because the
first list's Copy needed a piece granted behind it before it could give its list
back.

The ring's tail moves only over released positions, so a region held for a long
time would stop every grant once the ring wrapped round to it. Detaching was
chosen over fetching each piece's descriptors again from the host, because the
allocator already walks released ranges chunk by chunk through its release map,
so a detach costs a flag on that walk, while a second fetch would need the
descriptor offsets of every piece, which only a scan of the list can give.

Copy engine
-----------

The Copy engine (``fxn_cvs``) runs every Copy from its list to its completion. It
has four parts: the list check (``fxn_cvs``), the source walk
(``fxn_cvs_walk``), the descriptor fetch (``fxn_cvs_desc``), and the sequencer
that sets up each source read and hands each staged piece on (``fxn_cvs_seq``).

A Copy enters its namespace queue like a Write. The splitter first steps its list
piece and then holds the Copy until the engine has checked the list, one list at
a time. The check compares the range sizes with MSSRL, their sum with MCL, and the
destination and each source with NSZE. A list that fails is ended with the
Copy's status and freed, and the engine tells the splitter to end the Copy with
no destination piece. Otherwise the list is kept, the walk gets the Copy's
settings, and the splitter gets the number of destination blocks to run (the
blocks of the ranges ahead of the first range past NSZE). The splitter then cuts
the destination into pieces like a Write's, and requests each from the rate
limiter as a write piece (``POP_COPY_WRITE``).

A destination piece takes staging credit for its blocks in media format and moves
nothing with the host. The data mover tells the walk where the region starts
(``copy_piece_t``). The walk keeps one record per command slot, holding the
Copy's settings, its place in the list (range index and blocks used) and the
piece being staged. It is a pipeline of six stages that takes one event a cycle
from any Copy: a granted piece, a parsed descriptor, or a lock grant or media
response that the tracker passes on for a piece in its source phase. Each event
moves one Copy one step, so a Copy that waits for tokens or the media holds up no
other.

The event stage takes an event only while every output queue of the walk has room
for all events in flight. It never takes an event of a Copy while an earlier
event of the same Copy is in one of the four stages ahead of the record write,
because the new event would read the walk record before the earlier one has
written it back. The arbiter compares the slot of the waiting walk start, piece
and descriptor with those stages and holds a match for at most four cycles, while
it goes on taking one event a cycle for other Copies. Notes are not compared,
because a note answers a command that its Copy pushed from the last stage. A
waiting walk start is taken ahead of every piece, so a piece granted while the
stage was closed can't find the record of the slot's previous Copy.

The engine meets the other units on these channels, each a valid/ready pair
unless the table says otherwise:

.. list-table::
   :header-rows: 1

   * - Channel
     - Between
     - Meaning
   * - ``copy_go`` (``copy_go_t``, no ready)
     - engine to splitter
     - the destination blocks of a checked Copy (zero ends it), or the end of a
       piece's walk, after which the next piece may be requested
   * - ``copy_piece`` (``copy_piece_t``, no ready), ``copy_piece_room``
     - data mover to engine
     - a granted destination piece and its staging region. The allocator grants a
       Copy piece only while the engine showed room in the cycle before.
   * - ``copy_stage`` (``copy_stage_t``)
     - engine to data mover
     - the landing place of the next source read, the write record of a staged
       piece, or a staging region freed unwritten
   * - ``copy_pi`` (``pi_set_t``)
     - engine to media port
     - the read-side and write-side checks of a source read, written by tag in a
       cycle the data mover leaves free
   * - ``copy_acq``, ``copy_rel``, ``copy_cmd``
     - engine to tracker
     - the shared lock, its release and the media read of a source read
   * - ``copy_note`` (``copy_note_t``)
     - tracker to engine
     - the lock grant or media response of a source read
   * - ``copy_step`` (``copy_step_t``)
     - engine to tracker
     - a staged piece with its cut, failing status and source ranges

For each source read the walk takes the part of the current range that lies
inside the piece and inside one source granule. It points the data mover's
landing table for the piece's tag at the read's first staging block, writes the
read's checks into the media port's table by tag (the PRINFOR checks of the range
and the PRINFOW checks of the destination blocks), and only then asks for a shared
lock on the source granule with the piece's own tag. On the grant it sends the
media read, and at the read's response it releases the lock before it does
anything else. The reads of one piece therefore use one tag one after another,
each under its own lock. The media port runs its landing blocks through a second
protection engine with the PRINFOW settings, in step with the first.

When the piece is staged, or a read fails, the walk writes the piece's write
record into the media write stream's table (the staged lines in media format, sent
with their own metadata lanes) and then hands the tracker the piece with its cut,
which is the first block of the failing range in the piece. The data mover takes
the record only once every media beat it took before the request has been written
into the buffer, so the write never streams a line that is still landing. The
tracker takes the exclusive lock of the destination and sends one write of the
blocks ahead of the cut, or, when the cut is 0, ends the piece while the walk
frees its region. A piece therefore never holds two locks, and never waits for a
lock while it holds one, which keeps the resource order below.

A piece that ends its walk without a failure lets the splitter request the next
piece of its Copy, so the pieces of one Copy read their sources one after another
and always find their place in the list in the walk record. The last piece
carries the status of a range past NSZE, at the end of the run, so a failure in an
earlier piece wins. The table of completions keeps the failing range beside the
lowest failing block and gives it in DW0. When the Copy completes, the engine gives
its kept list back.

Copy counts as a multi-piece command for the rule that keeps granule-spanning
atomic Writes apart, so a Copy whose sources are read one granule at a time can't
store a torn image of such a Write.

Verify and space management
---------------------------

Verify is split, admitted and charged like a Read, but its pieces never enter the
data mover. The tracker's issue stage hands them to the space engine
(``fxn_cvs_space``) together with the lock request it has already sized. The
engine looks up the piece's protection settings with its own copy of the data
mover's settings unit (``fxn_dmov_pictl``), writes them into the media port's table
by tag in a cycle when the data mover does not, and only then sends the shared lock
request. The media read therefore always finds its settings in place. The media
port runs Verify blocks through its protection engine and failure record like the
blocks of any read and drops them at its output, so the response still waits for
every block and reports the lowest failing one. A Verify piece is done at its media
response and takes no buffer credit.

Write Zeroes, Write Uncorrectable and Dataset Management are one piece each, of
zero bytes, and also go to the engine. The tracker's issue stage raises the
barrier of the piece's namespace in the cycle it hands the piece over (see Barrier
raise below). The engine keeps one context per namespace and walks it through
three steps: wait for the clear, send the media requests, and lower the barrier.
Every step is chosen by a round robin over the namespaces, so a barrier that waits
for long reads in one namespace never holds up another namespace. The engine marks
the media tag of each such piece, takes the responses to marked tags off the media
event stream, and sends the tracker one ``PEV_MEDIA_DONE`` with the merged status
once the barrier is lowered. The splitter requests no second barrier command of a
namespace until the engine reports the first one finished, which is why one context
per namespace is enough.

A Write Zeroes with PRACT set on a namespace with PI is not a barrier command.
Decode keeps its PRINFO, and the tracker gives it a kind of its own that is split,
admitted, charged and locked like a Write, with ``POP_ZEROES_PI`` pieces. The data
mover takes these pieces after the protection settings lookup, which makes them
PI_INSERT with the command's tags, and hands them to a small intake
(``fxn_dmov_zero``) instead of the allocator. The intake writes a landed record
with the ``zero`` flag into the media write stream's table and reports the piece
as landed, so the tracker takes the exclusive lock and sends a media write as for
any Write. At write go the stream emits zero beats without a buffer read, and the
protection engine inserts the PI. The intake delays each piece by the three
cycles of the settings lookup before it reports it, so the settings are always in
the table before the write go that reads them.

Zero pieces are limited per tenant in the splitter, because nothing behind
admission holds them back. The splitter keeps one bit per tenant, set when it
requests a zero piece and cleared when the tracker sees the piece's
``PEV_WR_SENT``. When the splitter ends a command for SQ deletion while its zero
piece is still requested, it clears the bit at that end and marks the request so
that its later dropped grant clears nothing, and a grant dropped before the end
clears the bit itself. A namespace whose command is a Write Zeroes with PRACT takes
no part in the request round robin while its tenant's bit is set, so the wait costs
other namespaces nothing. The tenant is kept per namespace at the request, and a
per-request flag beside the requested bytes marks which grant of a namespace
belongs to a zero piece. Clearing the bit at the end of the data rather than at the
media response keeps the gap between one tenant's zero pieces to the time of the
request, admission, issue and lock path. In a run of 1 MiB commands in one
namespace, the write requests of successive 64 KiB zero pieces were accepted 1,082
cycles apart, 58 cycles more than their 1,024 data beats.

A Dataset Management command with the deallocate attribute has a second piece,
the list piece of Host lists, which the splitter steps ahead of the command's own
piece. The engine sits in front of the Copy engine on the data mover's list port.
It takes the landing notices of Dataset Management slots and passes the others on,
and it shares the line reads with a record of which engine asked for each line.
A list that lands is detached at once, so it never holds the allocator's ring, and
its list piece ends there. The engine then reads every range once to check it
against NSZE, in the context of the command's namespace and with no barrier up,
and reports the result to the splitter (``space_go``, with the namespace, the slot
and whether every range passed). Only then does the splitter request the command's
deallocate piece. After a check that passed, the piece carries the list length in
bytes and raises the barrier at the issue stage. After a check that failed, it
carries one block, like a command with AD clear, and raises none, and the engine
gives the list back and reports LBA Out of Range without a media request. A list
that failed to land is freed at once, which ends its list piece with the landing
status, and the splitter then ends the command without requesting its deallocate
piece, so the engine's context is not used. Such a command holds neither the
splitter's rule of one barrier command per namespace nor the wait of the
namespace's next Dataset Management list, because both start only when a
deallocate piece is requested, and the namespace's next command is loaded once the
splitter has ended it. A deallocate piece therefore always finds its
list kept and checked, and the engine pairs the two by command slot.

The range reader fetches one 16-byte range at a time, from one line or two when
the range crosses a line, for the namespaces in turn. A fetch takes 7 cycles from
one line and 8 from two, and back-to-back fetches of one namespace start about 11
cycles apart (up to 20 were seen while Copy line reads used the list port). Once
the clear has come, the engine reads each range again and deallocates it in
requests of at most 65,536 blocks. It fetches the next range
while earlier requests are out, and keeps up to 16 requests of a command at the
media. The first goes on the piece's own tag and the others on spare tags that the
tracker lends from its tag pool, in cycles when the splitter takes no tag, and that
the engine gives back after their responses. The engine asks for spares only
while a command is deallocating, and it holds at most 15, so the pool loses
little. No command waits for a spare, because its own tag always lets it go on, so
spares add no wait to the resource order. The first failing response stops the
sending, the engine waits for the requests still out, and then it gives the kept
list back and reports the command with that status.

A command with AD clear has no list and raises no barrier, and the engine reports
it at once.

A list of 256 ranges of 3 blocks, every fifth of them empty
(``space_bringup_dsm``), completes 9,280 cycles after its doorbell, against 100,218
with one request at a time. At the media model's 450 cycles a request, its 205
requests 16 at a time take about 5,800 of those cycles.

Synthesized alone at the slow corner, ``fxn_cvs_space`` is 72,162 cells with
13,154 registers and meets 2,222 ps with 72 ps to spare by the synthesis estimate.
Its longest path runs from the step of one namespace's context through the request
choice into the media request register. Each namespace sizes its own next request,
so the request choice only enables that update. Most of the registers are the 32
namespace contexts and the per-tag and per-slot marks.

Barrier raise
~~~~~~~~~~~~~

The barrier goes up at the tracker's issue stage (``fxn_track_issue``). A Write
Zeroes or Write Uncorrectable piece, or the deallocate piece of a Dataset
Management command whose list passed its check, waits at the head of the stage
until the space engine's input register is empty. The stage then offers the raise
to the lock table (``barrier_raise``) and passes the piece to the engine in the
cycle the raise is accepted. Every piece behind it waits meanwhile. The lock table refuses a raise
only while the namespace's barrier is up. The engine lowers a barrier in the same
cycle as it releases the command to the splitter, and the next barrier command of
the namespace is requested, admitted and stepped after that release, so it reaches
the stage after the barrier has dropped and its raise is taken at once. Nothing is
stored for the raise beyond the lock table's own state. The engine keeps, per
namespace, whether its command raised a barrier and whether the clear has come.

While a barrier piece waits at the head, the stage goes on merging media commands,
which do not pass through the head. Only a Verify piece keeps the engine's input
register full, while the Verify part's four-entry intake has no room. An entry
leaves the intake when its protection setting has been written, each within 16
cycles, and its lock request has been taken, so the wait lasts at most about 64
cycles, of which the wait for the register to empty is at most one.

The order holds because of where the raise is made. Pieces leave the issue stage
in the order the splitter steps them, and the splitter steps the pieces of a
namespace in command order. A piece asks for its lock only after it is issued: a
Read at its credit grant, a Write, Compare or fused pair once its data has landed,
a Verify piece from the space engine, a Copy destination after it is staged and a
Copy source read under its destination piece's tag. Every piece of a later command
of the namespace therefore meets the raised barrier at the gate, however its
tokens, credit or data are timed, and waits there until the barrier is lowered.
Pieces of earlier commands that hold no lock at the raise are held too.

A piece held at the gate keeps its command slot, its admission bytes, its media
tag and its buffer chunks with their ring positions. Pieces of its tenant can then
wait for credit behind it, and two of them hold the tenant at admission. The
barrier command needs none of these after the raise:

* Its slot, admission bytes (zero) and media tag were its own before the raise.
* Its list, for a Dataset Management command, has landed, been detached and been
  checked before the deallocate piece is requested, so the list's credit under
  CREDIT_CAP, its landing slots, its host reads, its walker answer and the check's
  range reads are all behind it. Credit alone would not be enough, because the
  walker answers in request order, and an answer can wait behind earlier ones whose
  host segments leave host-out only as Read data reaches the host, after media
  accesses that the barrier may hold.
* The range reads of the deallocation take the range reader in turn with other
  namespaces and one turn in three on the buffer read port beside host-out and the
  Compare engine, and the give-back of the list uses the list port and the
  allocator's loose free port. None of these waits for a lock.
* The clear waits only for pieces that hold a lock. Such a piece needs only its
  media access, which waits for nothing later in the resource order.
* Its media requests cost nothing against MEDIA_CAP, the port takes every request
  once its drain has ended, and no request waits for a spare tag, because the
  command's own tag always lets it go on.

Before the raise the barrier command waits as any piece does, for its list's
credit, landing and check and for its own admission, and no barrier of its
namespace is up then. A barrier of another namespace holds pieces only until its own command ends,
which needs nothing that waits, so the waits before a raise end too.

With no other piece of the namespace in flight, the clear comes two cycles after
the raise, and a Write Zeroes sends its request at once. With every media tag,
every command slot, the whole admission window and all of its tenant's credit held
by pieces of the namespace at the gate, the barrier command still runs to its end,
because it uses none of them.

A barrier is up from the raise to the lower, which takes the wait for the pieces
that already hold a lock and then the command's media requests. For a deallocate
that is one range read for each range and ceil(L / 65536) requests for a range of
L blocks, 16 at a time. With the testbench models, 256 one-block ranges take about
7,200 cycles, which the requests set. The range reader serves the namespaces in
turn, so while k namespaces check or deallocate, each range read can wait for k - 1
others, about 11 cycles each, and a deallocate of 256 ranges beside 31 others can
take about 90,000 cycles for its range reads alone. The pieces held at the gate keep
their ring positions all that time. Once the ring has wrapped round to them, no
piece of any tenant is granted credit until the barrier lowers, as with any other
long-lived piece (see Buffer credit order in the interface specification).

The deallocate piece's admission follows the landing and the check of its list, so
the later commands of the namespace start that much later than they would beside
them. The check of 256 ranges takes about 2,800 cycles alone, and its range reads
take their turns at the range reader like any other.

An instance reset clears the barrier states, the held requests and the engine's
contexts together. An SQ deletion or a controller stop cuts a deallocate between
its requests, and its barrier is lowered once the requests already sent, at most
16, have been answered. A command whose list is still landing or being checked
finishes that first, with no barrier up, and its deallocate piece is then admitted
without tokens and cut before its first request, or, after a failed check, ends
with LBA Out of Range. The held pieces are issued pieces, so they run to their end after
the lower, as for any cut command, and the stop bound holds.

Reset and controller stop
-------------------------

The whole block is one reset domain. ``rst_n`` passes through one synchronizer
(``fxn_lib_rst_sync``) and every unit takes the synchronized reset. The synchronizer
clears its two flops as soon as ``rst_n`` falls, so the assertion reaches the
asynchronous clear of every flop without waiting for a clock. The specification
requires ``rst_n`` to fall on a clock edge, so this path is timed like one from a
data input, through the clear of the synchronizer and the clear or set pin of each
flop, to every output. Each output then changes only after the edge that launched
the reset and has its reset value before the next one, and a media backend or
firmware that keeps running never samples a handshake output or ``fw_irq`` in
transition. The paths that go on from those pins into flop and RAM inputs are not
timed, because a flop with a reset is still held at its reset value at the next
edge, and no flop without a reset and no RAM word is relied on across a reset, since
they start unknown at power-up. The release leaves the synchronizer's second flop on
a clock edge and is timed as recovery and removal at the clear or set pin of every
flop, so all flops leave reset at the same edge. Skid buffers and FIFOs hold their
input ready low until the cycle after the release, and a skid buffer takes a beat
only on a full handshake, so a beat offered across the release is taken exactly
once.

The media port is the one edge whose peer keeps running through the reset. After
the release, ``fxn_media`` steps through a small drain sequence before it opens the
port:

.. list-table::
   :header-rows: 1

   * - State
     - Read stream and response port
     - Request port
     - Leaves when
   * - ``DRAIN_START``
     - not ready (reset values)
     - closed
     - the first cycle after the release
   * - ``DRAIN_SETTLE``
     - ready, input dropped
     - closed
     - ``med_drain_ack`` is low, then ``med_drain_req`` rises
   * - ``DRAIN_ASK``
     - ready, input dropped
     - closed
     - ``med_drain_ack`` is high, then ``med_drain_req`` falls
   * - ``DRAIN_DONE``
     - into the skid buffer and response FIFO
     - open
     - never, until the next reset

Dropped beats and responses never reach the skid buffer, the response FIFO or the
sequence count that orders responses behind their beats, so the pipeline starts
from its reset state. The media write stream needs no gate, because the data mover
sends write data only after a write request has left the port.

A controller reset (CC.EN cleared) is run by ``fxn_regs_ctrl``. Clearing
``ctrl_en`` stops fetch at once and makes the completion unit discard completions,
release parked ones and drop the MSI-X coalescing state. The register block also
drives ``ctrl_stop`` from its own state, not from the CC.EN bit. It is high from
the cycle CC.EN clears until the controller has been enabled again after CSTS.RDY
cleared, and while CSTS.SHST is 01b. At the top
level it marks every SQ as deleting at the rate limiter's intake and in the
tracker, so every command is aborted or cut as on SQ deletion (see Admission and
rate limiting), and no piece waits for tokens. The stop sequence waits for
``ctrl_idle``, which is the fetch unit's idle (every slot free and no fetch in
flight) and the MSI-X sender's idle (no message on the bus and none owed to an
unmasked vector), then deletes the queues. The same ``ctrl_idle`` decides when
shutdown reaches SHST = 10b.

Three progress checks in ``fxn_regs_ctrl`` stand for the stop bound of the
interface specification. Each counts the cycles of one wait and asserts an error
when the count reaches 2^21: the stop sequence from CC.EN clear to CSTS.RDY clear,
a shutdown from SHST = 01b to 10b, and a queue command from its request to its
answer, which covers an SQ delete. Cycles in which a completion is parked on a
full CQ (``cq_parked`` from the completion unit) or the media drain asks
(``med_drain_req``) are not counted, because the host and the backend set their
length. They are simulation checks only.

SGL walker
----------

The walker sends each SGL request to one of four contexts, each with its own
descriptor read ID, so a segment fetch of one command does not hold back another.
A context reads a segment in bursts of up to 64 lines, each running from the line
that the walk needs to the end of the segment or of the 4 KiB page, and keeps the
lines in a line store that the four contexts share. A line of four descriptors
describes only 2 KiB of 512-byte Data Blocks, so with one read per ID and short
bursts a list of such blocks would wait a host round trip for every few KiB of
data. A context keeps its place in the list per slot and list (data or metadata)
in a cursor table, and resumes there when the next request starts where the last
one ended. Any other request walks the list again from SGL1. Two requests of one
list run one after the other, and an order queue returns every answer, PRP or SGL,
in request order.

A context holds one list (a slot's data or metadata list) from the request it
takes until it takes a request of another list, and keeps that list's lines and
place between requests, because otherwise every piece of a list would wait a host
round trip before its first descriptor, and a list of page-sized Data Blocks would
walk one piece per host latency. No two contexts hold one list. A context is busy
while it walks a request, idle while it holds a list and has no request, and free
while it holds none.

.. list-table:: Context state for a list held
   :header-rows: 1

   * - Register
     - Contents
   * - List
     - Slot and list of the last request taken, and whether the context still
       holds it
   * - Next request
     - Tag, offset and length of one request of the list held. The command fields
       are those of the request being walked.
   * - Place
     - The next descriptor, the descriptors left in its segment, and the
       descriptor being cut
   * - Window
     - First line and line count of the lines that the walk reads, whether they
       are in the store, and whether the next burst is limited to four lines
   * - Burst
     - First line and line count of the last read, the beats of it that have
       arrived, whether beats are still due, whether the walk still wants its
       lines, and whether it was limited to four lines
   * - View
     - Two descriptor lines, each with its line address, a valid bit and its
       error bit
   * - Use order
     - For each pair of contexts, which one was given a request last

A request of a list that an idle context holds goes to that context. If the
request starts where the context's last request ended, and that request did not
fail, the context goes on from its place with the lines of its window and view.
Otherwise it walks the request from SGL1 (or MPTR) without a cursor read, because
the cursor table holds the same place as the context, and it empties its window
and reads the list's lines again. A request of a list that a busy context holds
waits in that context's next-request register, and the context takes it in the
same way when it ends its request. While that register is full, the next request
of the list waits at the walker's input, and the requests behind it wait too.
Their answers come after its own in any case, so only their walks start later. A
request of a list that no context holds takes a free context, or else the idle
context that was given a request least recently, which drops its list. It reads
the cursor table, and waits at the input while every context is busy. A context
answers its requests in the order it takes them, through one output queue, so the
order queue names the same context for a request that waits in a next-request
register.

A context still writes its place to the cursor table at the end of every request, so
a list that is dropped loses only its lines. A request that fails drops its lines,
and also its list unless the next request of the list is already queued, so the next
request of the list starts again from SGL1 and reads its lines again. A context
takes a burst's lines only once all of them are in the store. The next page's burst
that a context asks for early (see Bursts) can still be in flight when the context
ends its request, fails it, drops its list or takes another list, and the context
does not wait for it. It counts the beats of that burst and writes them to its own
entries in every case. If its window was emptied meanwhile, those lines are never
used, and its next burst waits until the last of their beats has been written,
because a context has at most one read outstanding. A new command in a slot drops
both of the slot's lists from every context that holds them, before any request of
the command reaches the walker. An instance reset clears every context. A controller
reset and an SQ deletion drop nothing, and the next command in each slot drops the
old lists. As long as no more than four lists are walked at a time, the pieces of a
list asked for in order read each line of a segment once.

The data mover asks for a read piece with separate metadata in parts, metadata
first, and each part resumes where the last part of its list ended (see Answers
longer than a ring). The host write builder cuts its byte stream at
every segment end, so host writes take SGL segments of any size, and it consumes
bit bucket bytes without a write.

Line store
~~~~~~~~~~

The four contexts share one line store in ``fxn_walk_sgl_store``, a
``fxn_lib_ram_1r1w`` of 256 entries of 512 bits (16 register-file macros). Each
context owns 64 entries, and a line is kept at the entry given by its context and
bits 11:6 of its address. The error bit of each entry (a response other than OKAY)
is kept in flops beside the RAM. Host read beats of IDs 20 to 23 wait a cycle in
one beat register, and are then written to the store with their error bits, one a
cycle.

A context's window holds the lines of a burst that the walk has taken. A burst
lies within one page, so its lines take distinct entries, and a next-page burst
asked for early takes entries below those of the window, so the walk reads the
window while that burst is written. The context takes the lines in the
cycle in which the last beat is written, not when that beat arrives, so its first
store read comes a cycle after that write. This is needed because the RAM returns
the old word of an entry that is read and written in the same cycle. An assertion
in ``fxn_walk_sgl_store`` checks that no store read meets a write of its entry.

Bursts
~~~~~~

A context asks for a burst when the walk needs a line that neither its view nor
its window holds. The burst starts at that line and ends at the line that holds
the segment's last byte or at the last line of the 4 KiB page, whichever comes
first. It is therefore 1 to 64 lines long and never runs past the segment. The new
burst replaces the window, whose lines then lie behind the walk. A descriptor
whose lower half is in the window's last line takes its upper half from a burst
that starts at the line after it.

When a context takes a burst that ends at the last line of a page, and its segment
goes on into the next page, it asks at once for the next page's lines. That early
burst runs from the next page's first line to the segment's last line or to the line
before the window's first line, whichever comes first, so it writes no entry that
the walk may still read. No early burst is asked for when the window starts at a
page's first line. The context asks for it before it walks the lines just taken,
which costs the walk the cycle or two of the grant. The walk goes on in its window
while the early burst is in flight. When the walk needs the next page's first line,
it takes the early burst's lines as its window once their last beat is written, or
waits for that write. The rest of a 4 KiB segment that starts on a line boundary
fits in the early burst. Lines of a segment past the early burst are read when the
walk needs them, such as the last line of a 4 KiB segment that starts inside a line,
because that line takes the entry of the segment's first line.

.. list-table:: Bursts of a 4 KiB segment walked from its first descriptor
   :header-rows: 1

   * - Segment start
     - Bursts
   * - Byte 000h of a page
     - 64 lines
   * - Byte F00h
     - 4 lines, then 60 lines of the next page at once
   * - Byte FC0h
     - 1 line, then 63 lines of the next page at once
   * - Byte FC8h
     - 1 line, then 63 lines of the next page at once, then the next page's last
       line when the walk needs it

The first burst after a request that does not go on in the context's own window
reads at most four lines, such as a resume from the cursor table or a walk from
SGL1 (or MPTR) for a request that does not start where the list's last request
ended. Such a request is often one piece of a list that more than four lists in
turn drop again before its next piece, and a longer burst would fill the read
channel with lines that are never used. A list that goes on in its own window
reads to the page or segment end, and so does a walk from SGL1 after a cursor miss
(the list's first walk in its command, or a walk after a failed request dropped
the list). An early burst asked for when such a first burst of four lines is taken
reads at most four lines too.

View
~~~~

The walk decodes descriptors from a view of two line registers, which hold the
line of the next descriptor and the line after it. A line goes into the register
given by bit 6 of its address, so the walk steps into the next line without a
copy. Each register keeps its line address and the line's error bit. The registers
are filled through the store's one read port, which the contexts share in round
robin, one line a cycle with the data in the next cycle. A context reads the line
of its next descriptor first and then the line after it, each only when it lies
in the window. A descriptor that crosses a line takes its upper half from the
second register.

A descriptor that crosses a page keeps its lower half in the view while the walk
takes the next page's burst for its upper half. An early burst leaves the entry of
the lower line alone, but a burst asked for when the walk needs the upper half
starts at the next page's first line and can run to the page end, and then rewrites
that entry, error bit included. The descriptor therefore checks the error bits kept
in the view registers, never those of the store. Only a descriptor with bytes in a
line that returned an error fails, with Data Transfer Error.

The window and both view registers are emptied when the walk enters a segment
through a Segment or Last Segment descriptor, when a request fails, and whenever a
context starts a request other than by going on from its own place (a walk from SGL1
or MPTR, a resume from the cursor table, or a new list). The lines of an early burst
that the walk has not taken are dropped with them, whether or not its beats have all
arrived. An instance reset empties them too, and clears the count of beats due,
because the host side is reset on the same edge. The store itself is not reset, and
an entry is read only after a beat has been written to it.

Walker throughput
~~~~~~~~~~~~~~~~~

At 64 bytes a cycle a 512-byte Data Block lasts 8 cycles on the host port, so a
128 KiB transfer of 256 such blocks in one 4 KiB segment lasts 2,048 cycles, and
the walker must answer it within about 2,276 cycles to keep 90% of the port. The
walk takes 2 cycles for each Data Block (a load, and a cut that also drops the
descriptor it uses up) and 2 for each piece (cursor write and resume), about 580
cycles with 4 KiB pieces. A Data Block or Bit Bucket of length zero takes a load
and a drop. Each burst takes about 456 + n cycles for n lines at a host latency of
450 cycles. A segment that starts on a line boundary spans 64 lines and is read in
one burst, or in two if it crosses a page, the second sent as soon as the first has
arrived. That makes at most about 1,560 cycles. A segment that starts inside a line
spans 65 lines, and if it crosses a page its last line is read in a third burst
when the walk reaches it, which makes at most about 2,010 cycles. The sequential
runs of such transfers in 4 KiB pieces use 100.0% of the port for Reads and 97.28%
for Writes.

A list chained in 4 KiB segments adds one round trip per segment, because a
segment's address is in the last descriptor of the segment before. A segment that
starts in the last lines of a page adds a round trip to the first piece that
reaches it, because the next page's burst can be sent only once the first page's
lines have arrived. The early burst saves only the time that the walk spends on
the first page's lines. With 64 KiB pieces and the segment at byte FC0h,
sequential 128 KiB Writes use 65.32% of the port (74.05% with the segment at a
page start), because the first piece of each command waits for the second burst
while the port holds only the rest of the command before, and Reads use 72.60%
with the segment at either place, because their media reads limit them (see Review
of the descriptor line store in the design review). The descriptor lines take 65
of every 2,113 beats on the host read channel, which Writes share with their data.
