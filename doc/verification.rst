Flaxen-NVMe verification
========================

The block is verified by a top-level testbench with a transaction-level reference
model, by testbenches of single units, and by deliberate one-line faults that show
the tests catch real mistakes. The reference model and the top-level tests are
written from the interface specification alone. Where the model and the design
disagree, the specification decides which one is fixed.

Top-level testbench
-------------------

The testbench (``dv/tb/``) instantiates ``fxn_top`` and surrounds it with models of
the parts that are outside the block:

- an AXI4-Lite driver for the PCIe side and a firmware model that configures
  namespaces, tenants, queues and vectors, and serves the admin mailbox;
- a host memory model with 450 cycles of read latency, responses of different IDs
  returned out of order and interleaved by beat, random backpressure, error
  injection by address range, and checks of every AXI rule of the specification;
- a media backend model that keeps blocks per namespace, returns read packets in
  random order, keeps write order, applies aborts, reports deallocated and
  uncorrectable blocks, injects errors, can cap its rate (shortage mode), and can
  hold its request ready low in stretches of 5 cycles up to a length that the test
  sets, and can hold its drain acknowledge high for a set number of cycles after
  the drain request falls;
- an MSI-X sink that checks every message against the programmed table and
  against the CQEs written on its vector before it. A test can make it delay each
  write response by a random number of cycles, and it then also checks that no
  address is offered before the previous message's response has been taken.

By default the media model starts the next read packet from a read picked at
random among those whose data is ready, which the media port allows. The wait bound
of media issue in the interface specification assumes instead that the packets of
the earliest accepted ready read go first. With ``+media_order=oldest`` the model
serves ready reads in that order, and with ``+media_order=seed`` it draws one of
the two orders from the test's seed. In both orders the blocks of one read come in
an order drawn from the seed, and ``+media_read_jitter=N`` adds to each read's
ready time a draw of 0 to N cycles that does not depend on any other request,
which the assumed order also allows. ``+media_write_jitter=N`` adds such a draw to
each write response, and ``+host_read_jitter=N`` adds one of 0 to N cycles to the
latency of each host read. The runs that measure the media bound use
``+media_order=oldest``, and every other run keeps the random order, so that the
block sees packets of several reads interleaved.

The reference model (``fxn_tb_pkg.sv``) predicts each command's CQE (status, DNR,
CID, SQ number, DW0) and its effects on media and host memory, and accepts any
outcome that the specification leaves free, such as the block order of
overlapping commands. Protection information is predicted with the bitwise CRC
and PI model of ``fxn_tb_pi_ref.sv``. The scoreboard checks that every fetched
command completes exactly once and that the SQ head in CQEs never goes backwards
and never passes an entry whose fetch read has not yet returned its data.
A cycle watchdog fails a test that does not finish within its budget. The
testbench holds a budget for each test, and a ``+max_cycles=N`` on the test's line
of ``dv/tests.list`` replaces it. The log ends with the cycles the test ran and
its budget.

The media model records which Write left each version of every block. At the end
of a test the scoreboard takes every atomic subrange of a successful Write (a Write
of at most AWUN + 1 blocks inside one granule, or each subrange between boundaries
in Multiple Atomicity Mode) and every command that was alive beside it. A Read must
have returned the subrange all from before the Write or all from it or later, and
another Write must have landed before it on every block of the overlap or after it
on every block. A Compare-and-Write that wrote must have compared against the
version it replaced, and one that failed must have written nothing.

A Read or Compare is predicted from the blocks as they stand at its submission.
When a Write overlaps it and their order is free, its CQE is also accepted with
any status that the blocks could give at block granularity: each block as it
stood at submission or as a Write that ran beside it left it (one that has
completed with an error is left out), and the status of the first block that
fails, while every block before it can pass. Only commands that such a Write overlapped are widened, fused Compares are
not, and the status and the returned data are each checked against these
versions but not against the same version of a block.

SGL transfers are built by ``fxn_tb_sgl.svh``, which cuts a host buffer into Data
Block and Bit Bucket descriptors at scattered addresses and chains them through
Segment and Last Segment descriptors. The reference model does not use the
builder's list. It walks the descriptors in host memory as the specification
orders its checks (``fxn_tb_sgl_model.svh``), and predicts the status, the host
bytes a Read may write and the bytes a Write sends. Bytes of a Read that fall in a
bit bucket must not be written to the host.

The packing stage of host landing has a unit bench of its own
(``dv/unit/dmov/tb_dmov_hpack.sv``). It cuts streams into segments of 1 byte to
4 KiB at random host addresses, returns the beats of up to 15 lines of credit of
reads in random order, and ends some streams with an error segment and its close.
A model of the packed stream gives the bytes and the owning read of every line,
and each line must leave exactly once.

The media model can keep running while the block alone is reset. It then keeps
offering a read beat or a response that was on offer when the reset began,
answers ``med_drain_req`` after dropping the instance's cut-off writes and, at
random, its unfinished reads, and checks that the block takes every old beat and
response and sends nothing new until the drain ends. The ports are connected when
the testbench is built with ``FXN_MEDIA_DRAIN`` defined.

Every bench asserts a reset that it applies during a run just after a rising edge
of ``clk``, as a reset launched from a ``clk`` flop would fall, and releases it at
any time. The top-level benches lower ``rst_n`` 0.3 ns after the edge, and the unit
benches with the nonblocking updates of the edge. The reset at the start of a
simulation run is asserted before the clock's first rising edge, so that no edge
clocks the design from its unknown start state. The gate reset bench, which first
counts the outputs that are unknown before any reset, lowers ``rst_n`` 1 ns after
the clock's first rising edge.

A second top-level testbench (``fxn_tb_quad.f``, top ``fxn_tb_quad``) places four
instances on one media backend. Each instance has its own host memory, MSI-X sink,
AXI-Lite driver and reference model, and the backend (``fxn_tb_media_shared.sv``)
keeps a media model with its own queues and return path for each instance, takes
one request a cycle over all of them in round robin, and keeps running through
their resets. Odd instances use 4 KiB blocks with 8 bytes of separate metadata and
even ones 512-byte blocks. Each instance runs rounds of eight Reads and Writes on
separate ranges. The instances beside a reset keep up their rounds until the reset
ones have recovered, and stop after the round in progress. An instance is reset once the backend holds its requests, and
in the cycle its reset rises it is offered an AXI-Lite read of VS or a write of
IRQ_MASK, which must be answered normally. Until its drain ends, no media request
or write beat, host transfer or MSI-X message may start, and the media read and
response ready must be low in the first cycle after the release, which ends at
the third clock edge after the rise, and high from the cycle after. The
Writes that the reset cut must then hold old or new data on every block, and the
instance must take commands again. The watchdog of this bench is the
``+max_cycles=N`` plusarg. The backend does not share bandwidth between the
instances beyond the request port, so contention on the data streams is not
exercised.

Copy, Verify and the space management commands have their own part of the model
(``fxn_tb_cvs_model.svh``, included in ``fxn_tb_pkg.sv``), which the environment
asks before its own rules. It predicts the status and DW0 of each such command from
the list and the blocks as they stand at submission, and checks every media request
against the command it belongs to (operation, range, FUA, LR and DEAC). At
completion it checks the blocks: zeroed, uncorrectable or deallocated for the space
commands, and for a Copy, that every destination block of the ranges ahead of the
failing range holds its source data, that the failing piece from its cut onwards
kept its old data, and that every other block holds one of the two. The media model
also fails a barrier request (write zeroes, write uncorrectable or deallocate) that
meets another outstanding request of its namespace, except that deallocate requests
may meet each other, up to 16 at a time. It can't tell which command a deallocate
belongs to, so two Dataset Management commands of one namespace at the media
together would pass this check.

The barrier tests also watch the media port for the order that Namespace barrier
in the interface specification gives, and ``+media_order_check`` turns the same
watch on in any test. Each read or write request is tied to the commands that it
can belong to, and it fails when every one of them was submitted after a barrier
command of its namespace in the same SQ that has not finished, or when it is sent
between a barrier command's first request and its last response. A barrier command
has finished once every request that it sends has had its response. For a Dataset
Management command that is one request per 65,536 blocks of each range, or none
when the model predicts that a range fails the NSZE check, so such a command is
not taken as a barrier. The first request of a barrier command fails while a read
or write of its namespace has no response, or while an earlier barrier command of
the namespace that has not finished was submitted ahead of it in its SQ. The
arrival order of commands of different SQs at their namespace is not known to the
testbench, so only the second rule applies between them. These tests also predict
each command from the media as the commands ahead of it in its SQ leave it, and
once all have completed they compare every media block with that order.

A Write Zeroes with PRACT set on a PI namespace is predicted by the same model. It
accepts a write request (op 2) that is exactly one of the command's pieces, or the
whole command when it is within AWUN on a namespace without boundaries, with the
command's FUA, LR and DEAC. At completion it checks that every block holds zero
data with the PI that the PI reference model generates for its LBA and LBAT. The
block images are built only when they are checked, so a flood of such commands
keeps none of them. Where another command that writes the block ran beside it, as
in ``zeroes_pract_turns``, the block is not checked, and the round's own check
decides whether the Write is whole.

You run one test with ``make test TEST=smoke``. Each test prints its progress and
ends with ``TEST PASSED`` or ``TEST FAILED``. Target runs print a line
``FIGURE name value unit target``. A missed target fails the test with the error
``figure missed: name is value unit, target target``, which is written after the
drain and the final checks, so that any other error of the run comes first.

A test that fails on the design as it stands is listed in ``dv/known_failing.list``
with a pattern and its reason. The pattern is an extended regular expression that
the first error line of the test's log must match, such as the ``figure missed``
line of its target. ``make test`` reports such a run as KNOWN-FAIL and does not
count it as failed. A listed test that fails in any other way, runs out of time or
ends without ``TEST PASSED`` fails, and its report line gives both the pattern and
what the run showed. A listed test that passes is reported as passed, with a note
to take it off the list. A malformed line of the list stops the run before any
test starts.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
   * - Data path
     - ``smoke``, ``prp2``, ``prp_list``, ``first_offset``, ``formats``, ``nlb_zero``, ``lba_range`` (a range ending at NSZE - 1 and one block past it), ``media_reorder``, ``overlap``, ``write_burst`` (16 Writes of 4 blocks behind one doorbell on three formats), ``small_limits`` (an admission window, buffer credit and read caps far below one command, then a 64 KiB piece at RATE_BW 1 and a fused pair at RATE_IOPS 1 with WRIOPSR 255 on a Soft namespace, whose costs saturate the cost register), ``admit_window_reads``, ``admit_window_writes``, ``admit_window_three`` (an ADMIT_WINDOW of 8 KiB, below one piece of 16 KiB in granules of four 4 KiB blocks, with two Reads, two Writes or three Reads of one piece each behind one doorbell, each in a granule of its own. No media request of a piece may be sent while the request of another piece has no response, because that piece is not yet finished)
   * - Command checks
     - ``validation`` (every row of the validation table), ``fused``
   * - Queues
     - ``doorbell_errors``, ``cq_wrap_full``, ``sq_fetch_boundary``, ``sq_fetch_error``, ``sq_delete``, ``admin``, ``ctrl_disable``
   * - Transfer errors
     - ``data_write_error``, ``data_read_error``, ``media_errors``, ``dealloc``
   * - Interrupts
     - ``msix_mask``, ``coalescing``
   * - Registers and reset
     - ``lite_responses``, ``reset_traffic`` (reset with every kind of transfer outstanding, then an access in the first cycle after release)
   * - Region locks
     - ``atomic_unit1``, ``atomic_unit8``, ``atomic_unit16`` (atomic write units of 1, 8 and 16 blocks, and a four-piece Read beside an atomic Write across a granule edge), ``atomic_boundary_mam``, ``atomic_boundary_single``, ``locks_namespaces`` (two namespaces with the same bucket layout, one of them on slow media)
   * - Compare and protection
     - ``compare``, ``caw`` (matching, miscomparing, past ACWU, and beside overlapping Writes), ``random_compare``, ``pi_type1``, ``pi_pract``, ``pi_pract_type3`` (Type 3 PI inserted with PRACT on four formats, each media block checked against the PI that the specification gives, with the reference tag held for every block, then read back with and without PRACT, with a wrong application tag, with the refused reference tag check, and with the disable values inserted), ``pi_types``, ``pi_pieces``, ``pi_edges``, ``random_pi``
   * - Copy, Verify and space management
     - ``copy_fail_pi``, ``copy_fail_read``, ``copy_fail_nsze``, ``copy_fail_write`` (a Copy of 8 ranges failing at range 3, with the ranges in one destination granule and then spread over four), ``copy_128``, ``copy_128_f1`` (128 ranges in formats 0h and 1h with every read check, read back with every check), ``copy_pi``, ``copy_limits`` (MSRC, MSSRL and MCL each exceeded by one, the destination at NSZE, a bad format and list pointer), ``copy_isolation`` (a Hard-limited 128-range Copy of one tenant beside another tenant's one-range Copy, which must finish within 10,000 cycles, while the Hard-limited one takes the time that its destination bytes are charged), ``copy_sources`` (deallocated, uncorrectable and overlapping sources, range 0 past NSZE, a host error on the list, a list over three pages, and a block failing both its read and its write check), ``copy_small_cap`` (a 128-range Copy of a tenant whose CREDIT_CAP is 12, then 4, then 1 chunk, below its list and one piece together), ``copy_cap_two_ns`` (two 128-range Copies of one tenant at CREDIT_CAP 4 in two namespaces, each keeping its list while the other needs credit, then a Copy beside a 256-range deallocate of the same tenant, all beside Reads of another tenant, and every command must complete), ``copy_atomic_overlap`` (a Copy whose source overlaps a granule-spanning atomic Write, with the destination checked for tearing), ``verify`` (watches the host data ports), ``write_zeroes``, ``write_uncorr``, ``dsm_dealloc``, ``space_errors`` (Dataset Management ranges at and past NSZE, list pointer and list read errors, a write fault on the second of three ranges, after which the third must be deallocated exactly when its request was sent, aborted and internal media responses, and Verify on Type 2 with the 32b Guard), ``space_charges`` (under a Hard byte limit the barrier commands pass freely and a Verify is charged its bytes, and under a command limit each Write Zeroes is charged WRIOPSR), ``dsm_large`` (200,000 blocks in requests of at most 65,536), ``dsm_ring`` (a deallocate of 32 ranges on a namespace whose media answers after 40,000 cycles, beside another tenant's 128 Reads of 4 KiB, which pass the whole buffer twice and must end within 40,000 cycles, before the deallocate), ``barrier_order`` (Write Uncorrectable, Write Zeroes and deallocate of overlapping blocks behind one doorbell, beside Reads of another namespace), ``barrier_write_dealloc`` (a Write of LBA 4 to 11 and a deallocate of LBA 0 to 15 on granules of 8 blocks, started up to 96 cycles apart either way, and one cycle at a time within 16 cycles of each other), ``barrier_dsm_write`` (a deallocate of 256 ranges whose last covers LBA 1500 to 1507, and a one-block Write of LBA 1500 behind it in one doorbell, which must leave the Write's data in block 1500, then a deallocate with a range past NSZE and a Read of its first range behind it, of which only the statuses and the media are checked), ``barrier_reads_writes`` (three Reads, a Write Zeroes, Write Uncorrectable or deallocate of LBA 540 to 547, then two Reads and three Writes of 4 blocks from LBA 1000, all in one doorbell, and the same with a deallocate that has a range past NSZE and a Read of LBA 540 to 547 behind it), ``barrier_matrix`` (each of Write Zeroes, Write Uncorrectable and a deallocate of 64 ranges, with a Read, a Write, a Verify or a Write Zeroes with PRACT behind it in one doorbell, on blocks that overlap the barrier command's and on blocks apart, on a Type 1 namespace with DULBE set), ``copy_many`` (150 Reads, Writes and Copies of 8 to 126 ranges on four tenants with four formats, among them Type 1 with format 0h and Type 2 with the 32b Guard and format 1h, up to 30 Copies alive at once, host backpressure and the media ready at 0 to 5% for stretches of 1,500 to 6,000 cycles, with uncorrectable and spoiled source blocks so that some Copies fail at a range), ``copy_read_backlog`` (16 one-range Copies submitted while the media takes no requests for 8,000 cycles, so the Copy engine's event stage stops taking events with Copies still arriving, then every destination read back), ``copy_read_shortage`` (16 Copies of 12 four-block ranges on granules of 64 blocks, each Copy with its own lock buckets and a read latency of 1,200 cycles, then a media shortage of one block of requests per 1,000 cycles for 6,000 cycles once every Copy is walking, so the source reads fill the engine's media command queue, then every destination read back), ``wz_pract`` (Write Zeroes with PRACT on six formats covering Types 1 to 3, both Guards, metadata equal to and larger than the PI, extended and separate, with DEAC, FUA and LR, read back and verified with every check, and a write fault on the second piece. A tenant's zero pieces must reach the media write stream one at a time, each request after the last beat of the one before), ``caw_write_pract`` (24 fused pairs whose Write has PRACT set on 8 B Type 1 metadata, separate and extended, matching and miscomparing, with the Compare's PRCHK at random)
   * - Random
     - ``random_1`` to ``random_3`` (600 commands each of mixed traffic, errors, backpressure and shortage mode), ``random_init`` (200 commands started from random two-state values), ``random_pi`` (2,000 commands over six PI formats), ``random_atomic`` (1,200 overlapping commands on four namespaces), ``random_compare`` (about 1,100 commands of Compare, Compare-and-Write, Read and Write)
   * - SGL
     - ``sgl_segments`` (SGL1 alone, one last segment, chains of segments, data blocks inside 64-byte beats, zero-length blocks, 4 KiB blocks), ``sgl_bit_bucket``, ``sgl_metadata`` (PSDT 01b and 10b, metadata lists over several segments, extended blocks split across descriptors), ``sgl_errors`` (each descriptor check and its status, segment read errors, faults past the end of the transfer, a last segment and a metadata SGL 8 bytes off a 16-byte boundary), ``sgl_small_blocks`` (64 KiB in 8-byte data blocks both ways), ``sgl_pi``, ``sgl_behind_meta``, ``sgl_behind_data``, ``sgl_behind_pieces`` (a list that goes on in the line before the one that holds its Last Segment descriptor, with that descriptor at byte 78h of a line and its segment at byte 38h of the line before, so that the segment's first descriptor crosses into the line of the Last Segment descriptor: at MPTR of a one-block Read on Type 1 metadata, reached from a Segment in SGL1 for the data, and at MPTR of a 14-block Read whose first piece of 11 blocks takes the first of two Data Blocks. Each shape runs at line 0 of its page and at three other lines, and every Read must succeed with no host byte written outside its Data Blocks), ``sgl_long_read``, ``sgl_long_read_16``, ``sgl_long_meta`` (a one-piece Read whose data SGL has 1,024 Data Blocks of 8 bytes, or 2,048 of 16 bytes, or whose metadata SGL has 1,024 Data Blocks of one byte, each Data Block at a random offset of a 64-byte line of its own and the list in segments of 255 Data Blocks and a link, after a Read of 512 such Data Blocks of 8 bytes alone. Tenant 1 submits a one-block PRP Read 3,000 cycles after the long Read, and both must complete with their data, tenant 1's Read within 20,000 cycles), ``sgl_long_uncorr`` and ``sgl_long_meta_uncorr`` (the same Reads of 1,024 Data Blocks with block 1, or block 0, uncorrectable, which must end with Unrecovered Read Error while tenant 1's Read completes, then the Read again with no bad block), ``sgl_fail_queued`` (ten Reads and Writes of 4 to 16 pieces of one list, each failing in a middle or later piece on a reserved or Offset descriptor type, a data or metadata list that ends early, a bad segment link or read errors on a descriptor line, beside SGL and PRP commands of the same and another tenant, then a clean round), ``sgl_delete_held`` (the SQ deleted while two rounds of six commands walk lists of several segments under a Hard byte limit, each ending with Command Aborted due to SQ Deletion, then new commands in the same slots with new lists at the same addresses), ``sgl_reset_held`` (the same across a controller reset and then an instance reset, with new SGL commands rung in the first register write after their SQ exists), ``sgl_slot_churn`` (16 rounds of four short SGL commands of random shapes in the same four slots and segment regions, the slots reached again with Flushes to NSID 0 in between)
   * - Admin data, resets and deletion
     - ``admin_data`` (Identify and a PRP-list log page to the host, an image download, move checks, a held ADM_DATA read, host errors, CQE order), ``ctrl_reset_stages`` and ``shutdown_stages`` (CC.EN cleared or CC.SHN set with commands in every stage), ``reset_instance`` (an instance reset with a read beat and a response on offer, a held drain acknowledge with a Read waiting, and a reset during a drain), ``sq_delete_stages`` (including a doorbell to the SQ being deleted), ``sq_fetch_error_recreate``, ``cvs_ctrl_reset`` (CC.EN cleared while a Verify, a Copy of 64 ranges, Write Zeroes, a deallocate of 16 ranges and Writes run on namespaces of their own, and while a Hard command limit holds a Verify, a Write Zeroes and a Write with no piece issued. Each command must have changed all of its blocks or none, or for a Write or a Copy cut by the stop a run of blocks from its first, the held ones none, and the controller is enabled again with the access that follows the CSTS read that shows RDY clear). In the stage tests a command of a deleted SQ, or any command in flight at a shutdown, may end with Command Aborted due to SQ Deletion, and its written blocks must run from its first block. ``stop_hard`` (an SQ deleted while its Write, Verify and Read wait behind another SQ's commands in a namespace held to one 4 KiB piece in about a million cycles, then CC.EN cleared with a Verify of 2,048 blocks on a second such namespace. The deleted commands must end with Command Aborted due to SQ Deletion, the other SQ's commands must still wait, and the delete and the stop must end within the stop bound of 2^21 cycles), ``stop_dsm`` (the SQ of a deallocate of 256 ranges of 65,536 blocks deleted once 16 media requests are out and the next waits for a spare tag. The command must end with Command Aborted due to SQ Deletion with fewer than 256 requests sent, and exactly the ranges of the requests sent must be deallocated), ``stop_reset_hard`` and ``stop_shutdown_hard`` (CC.EN cleared, or CC.SHN set, while a Verify of 65,536 blocks and a Write Zeroes with PRACT of 4,096 blocks have each issued a piece on namespaces Hard-limited to 256 bytes per 1024 cycles, with CSTS.RDY or CSTS.SHST polled until it changes or 2^20 cycles have passed), ``stop_delete_hard`` (SQ 2 deleted while its Verify has issued a piece at that Hard rate and its Write waits behind a Read of SQ 1 in the namespace's queue. The delete must end within 2^20 cycles, and the Read must reach the media within 16,384 + 1,056 + 2,000 cycles of the Verify's first piece, which it can only if the Verify's requested pieces were not charged), ``copy_mcl_limit`` (MCL written past 131,071 and a Copy of 131,072 blocks), ``quad_reset_one``, ``quad_reset_two`` and ``quad_first_access`` (the four-instance bench: one instance reset in mid-traffic, two reset in the same cycle, and one reset twice with a read beat or response on offer, each beside the others' traffic)
   * - Rarely taken paths
     - ``registers_readback`` (AQA, ASQ, ACQ, an MSI-X address high word, the move, queue command and admin completion registers and VEC_CFG written and read back, an enable with a one-entry admin CQ and one with a one-entry admin SQ, which must leave CSTS.RDY clear and raise no CTRL_READY, SQ creates with a size of one entry and with base bits 11:0 of 800h, reads of the write-only firmware words and of ADM_SQE with and without an admin command waiting, unmapped words past namespace word 2Ch, past tenant 31 and past vector 128, whose neighbours must keep their values, and ADM_DATA writes inside and outside a running move, which must be held until it ends, then a queue operation written 0 to 15 cycles after CC.EN clears, which must end with status 8), ``fused_paths`` (a fused pair whose Compare runs past NSZE and one whose Write has PRP1 bits 1:0 set, a matching pair whose write gets WRITE_FAULT, second halves fetched one entry at a time from the reserve slot of a tenant at a SLOT_QUOTA of 2, a read error on the fetch of such a second half with the SQ deleted while another SQ sends Invalid Command Opcode entries, and the reserve used again after the SQ is created anew, then six SQ deletes of a first half whose second half failed its fetch, stepped one cycle apart while another SQ sends Invalid Command Opcode entries, each of which must end the first half with Missing Fused Command), ``transfer_paths`` (a Read whose PRP list starts at byte FF0h of its page, once with the link to the next list page off by 100h and once with a read error on that page, a last segment that starts 8 bytes before the end of a line with a read error on either of the two lines its first descriptor spans, 64 KiB Reads and Writes through PRP lists on one SQ beside SGLs of chained segments on another, and Writes, Reads and fused pairs across block 2^17 and block 2^31 of namespaces whose lock granules are that large), ``stop_paths`` (a read error on a fetch burst of three admin entries beside I/O, CC.EN cleared while the host write port holds six Flush CQEs back, with no-change doorbells written until CSTS.RDY clears, then a tenant at a SLOT_QUOTA of 16 that must have 16 Reads at the media at once, and queue commands issued as CC.EN clears and after CSTS.RDY clears, the latter ending with status 8, a controller reset with the event queue full, which must drop CTRL_STOPPED and CTRL_CLEARED and set the overflow bit, and an enable and reset among doorbell events, which must raise CTRL_READY, CTRL_STOPPED and CTRL_CLEARED once each and in that order), ``completion_events`` (MSI-X write responses 0 to 20 cycles after each message, with no address offered before the response and every CQE followed by a message, then 32 rounds in which every message fails and every CQE write of another CQ fails, with responses 0 to 3 cycles late, which must raise exactly one MSIX_WRITE_ERROR or CQ_WRITE_ERROR each and free every slot, then a CQ of 4 entries holding one parked completion whose head doorbell is rung at 24 offsets one cycle apart around the arrival of the next completion, and SQ deletes beside SQ doorbells past the queue's entries and CQ creates beside doorbells to queues 129 and up, each of whose events must be raised), ``space_paths`` (a Copy on a Type 3 namespace with the Guard and Application Tag checked at the destination, Copies on Type 3 and Type 1 whose spoiled source Guard only the destination check sees, which must fail with range 1 in DW0, Write Zeroes, Write Uncorrectable and deallocates of three SQs on one namespace beside Reads of two others while the media request port stalls for up to 50 cycles at a time, a Copy of 12 ranges in format 1h and a deallocate of 64 ranges under the same stalls, barrier commands submitted as the one before them completes with Writes queued between, and Writes, Reads and Copies on a namespace that holds all 1024 lock buckets), ``failure_paths`` (pieces with two failures each: a Read with an UNRECOVERED_READ response, an uncorrectable block 2 and a deallocated block 5 under DULBE, a Write with a host read error and a WRITE_FAULT response, and a Compare with a difference in block 3 and an uncorrectable block 1. The Read and the Compare must end with the status of their lowest failing block, which the model does not check. Then two Reads with an uncorrectable block and a host write error on another block of the same piece, in both orders, with host write responses 200 cycles late, each allowed either status, then 64 one-block Writes on eight SQs answered together, Reads of 16 to 64 KiB while the media read stream has gaps, and a Write Zeroes with PRACT cut by an SQ delete while its next pieces wait for Hard tokens, which must leave a zeroed run from its first block and let the tenant's next one run), ``metadata_formats`` (two rounds of a Write, a Read and a Compare on each of 24 formats of 512 B and 4 KiB blocks with 8, 16, 24, 40, 56 and 64 bytes of metadata, extended and separate, with PI Types 0 to 3 and both Guards, PRACT at random and the host buffer at any 4-byte offset in its 64-byte line, then 8 Writes of 16 blocks to each 512-byte format with 40 bytes or more of separate metadata while the media write stream is ready one cycle in three), ``reserve_cut`` (an SQ deleted 76 to 96 cycles after the doorbell that makes a fused Write fetchable from the reserve slot of a tenant at a SLOT_QUOTA of 2, one cycle apart, then a pair fetched from the reserve to show it was given back), ``barrier_replay`` (a Write held behind the barrier of a Write Zeroes and an overlapping Write whose doorbell is rung so that it reaches the media side from 16 cycles before to 14 cycles after the barrier falls, in steps of 2, timed by a lone Write first), ``drain_ack_hold`` (an instance reset, then a second reset 0 to 9 cycles after ``med_drain_req`` falls while the backend holds ``med_drain_ack`` high for 20 more cycles, in which the instance must not raise its request again, then normal traffic, with queue commands written right after one release, a create of queue 0 that must end with status 1 and a create of CQ 7 that must end with status 8), ``queue_paths`` (SQ 1 deleted 44 to 86 cycles after the doorbell of 16 Reads, while six Reads of SQ 2 wait in the namespace queue behind an admission window of one 4 KiB piece, which must all succeed, then Reads of 200 and 300 blocks, a Write of 200 blocks and a Copy of 5, 7 and 11 blocks under a Soft command limit with WRIOPSR 1.5, and 12 admin commands rung while 504 slow one-block Reads hold all but 8 of the 512 command slots), ``compare_crowd`` (four rounds of 48 one-block Compares, fused pairs and Reads on four SQs and four formats at once, a third of the Compares and pairs miscomparing, with media reads landing 20 cycles after their request), ``guard_abort_race`` (six rounds of four Type 1 Writes with the Guard checked and one spoiled Guard each, answered by the media one cycle after their last beat, beside 12 Reads and Writes on three other SQs, each of which must end with End-to-end Guard Check Error), ``sgl_carry_error`` (a Read and a Write through a last segment of 16 descriptors that starts 8 bytes before the end of the first line of a page, with a read error on the fifth line, so that descriptor 12 takes its upper half from the failing line. Each must end with Data Transfer Error, and the same segment without the error with Success), ``space_write_contention`` (a deallocate of 6 ranges of 70,000 blocks, two media requests each, beside 24 Writes of another namespace on another SQ, a deallocate of 200 one-block ranges beside 96 one-block Writes on three SQs, and a deallocate of 256 ranges whose list starts 8 bytes into a line beside a Copy of 64 ranges, then the written blocks read back)
   * - Targets
     - ``perf_random_read``, ``perf_seq_4k``, ``perf_seq_512``, ``perf_seq_sgl_read``, ``perf_seq_sgl_write``, ``perf_seq_sgl_meta``, ``perf_seq_sgl_small_read``, ``perf_seq_sgl_small_write``, ``perf_seq_sgl_edge_read`` (the Reads of ``perf_seq_sgl_small_read`` in 64 KiB pieces at GRANULE_SHIFT 4, with each data segment placed at byte FC0h of a page, so that only its first line lies in that page), ``perf_seq_sgl_edge_write`` (the same for Writes), ``perf_seq_sgl_small_meta_read`` (the Reads of ``perf_seq_sgl_small_read`` with the metadata behind a list of one Data Block a block), ``perf_seq_512_long_read`` and ``perf_seq_512_long_write`` (40 commands of ``perf_seq_512`` in one direction, each rung with its own SQ tail doorbell, measured from the 11th completion to the 39th), ``perf_seq_sgl_small_long_read`` (the same for the Reads of ``perf_seq_sgl_small_read``), ``hard_bytes``, ``hard_commands``
   * - Isolation
     - ``soft_share_bytes``, ``soft_share_commands``, ``victim_read_flood``, ``victim_write_flood``, ``victim_zeroes_flood``, ``zeroes_pract_turns``, ``hard_caw``, ``caw_acwu_writer`` (see below)
   * - Units
     - ``lib_ram``, ``lib_fifo``, ``regs_unit`` (with MCL writes around its ceiling of 131,071), ``qctx_unit``, ``fetch_hif_s1``, ``fetch_hif_s7``, ``decode_unit``, ``rate_unit`` (with a phase in which a Hard namespace deep in debt has its pieces admitted free, checked against no bucket charge and no window bytes), ``track_unit``, ``track_unit_delete`` (SQs deleted in turn under traffic, counting commands cut after a piece, taken out of a queue by the scrub, and grants dropped or admitted free, and checking that every namespace loads its commands in arrival order less those taken out), ``track_unit_reduced``, ``walk_unit``, ``dmov_unit``, ``dmov_unit_seed7`` (phase 11 reads pieces whose segments are cut at 1 to 8 bytes, up to 8,192 data segments and two metadata parts of 512 segments, beside one-block reads of other tenants, with failed data and metadata segments and uncorrectable blocks that the pieces meet while their answers are still being written, and with a walker slower than host-out, so that turns end before blocks whose segments are not in and failed pieces are resumed. Every long piece must be taken before its summary, and some turns must end early and some failed pieces resume), ``dmov_credit_unit`` (the credit stage alone against the testbench's chunk counters: a tenant of 64 KiB pieces beside one of 4 KiB pieces must get one grant for every 14 to 18 of the other's, three tenants of 4 KiB pieces must never see one granted twice in a row while all wait, a tenant at a cap of 4 chunks and a 64 KiB piece in a 140-chunk buffer must keep being granted beside a tenant that fills it, and each tenant's grants must keep their offer order), ``dmov_buf_unit``, ``dmov_cmp_unit``, ``dmov_hsched_unit`` and ``dmov_hsched_unit_backlog``, ``dmov_hsched_unit_gate`` (the host-out round robin against a model, with 3,000 pieces over seven tenants, or two tenants with first blocks landing up to 1,500 cycles after grant. The testbench plays host-out and both builders: it pauses two in three held turns of pieces that did not fail, reports each turn's end 1 to 30 cycles after it took the turn, takes some of the piece's segments, and hands back a random remainder of the last one it took, so the checks cover the resumed start block, the hold flag and every segment of a resumed turn, the rest first), ``dmov_hsched_unit_long`` and ``dmov_hsched_unit_long_gate`` (the same with one piece in seven, or in ten, whose data answer is longer than the testbench's rings of 32 segments and whose metadata comes first in parts that each fit. Such a piece must be taken before its summary, each of its turns must carry the pending flag until the summary is in, the held summary must match it a cycle after it is taken, and no piece with short answers may be taken early), ``media_unit`` (which also checks every
       media request against its tenant's order and MEDIA_CAP as Media issue counts it,
       with caps of 128 KiB, 8 KiB, 1 KiB and 100 bytes on four tenants, and times 150
       single commands of one tenant beside another tenant's backlog at a 4 KiB cap
       against a bound of 24 cycles from intake to request), ``cpl_unit``, and the lock table tests below

Cycle watchdogs
~~~~~~~~~~~~~~~

Every unit testbench instantiates ``fxn_tb_watchdog``, which fails the test once
it has run the cycles that ``+max_cycles`` gives (10 million when the line gives
none) and prints the cycles run at the end. Each unit test line gives about three
times the cycles that the test ran in the simulator, and at least 10,000. Only
``pi_ref_model`` has no watchdog, because it runs the PI reference model alone,
without a clock or any RTL. A test that hangs therefore fails after the same
simulated time on any machine, whatever its load. The wall-clock limits of the
test runner (1,800 CPU seconds, or the test's ``+timeout``) and of the mutant runs only stop a
simulator that no longer advances simulated time, and such a stop is a failure of
the run. A new test line must carry its ``+max_cycles``, or, for a top-level test,
the testbench's budget table must give it a budget. A simulation also ends at its first
error, so a fault that fails an assertion in every cycle can't slow its run past
these limits with messages.

Random tests
~~~~~~~~~~~~

Every random test runs on a fixed seed with host and media backpressure, and the
top-level random tests submit about 6,000 commands in all. Each one keeps its
traffic in a form where the reference model knows which blocks a command can see.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
   * - ``random_1`` to ``random_3``, ``random_init``
     - Reads, Writes and Flushes of three tenants on 512 B and 4 KiB formats with and without metadata. Writes go to fresh ranges, and Reads go to preloaded blocks or to fresh ranges. One command in four carries an error: a namespace of another tenant, a range past NSZE, a host error response, a media fault or a bad PSDT.
   * - ``random_pi``
     - The same traffic and errors on six namespaces, which cover Types 1 to 3, both Guards, extended and separate metadata, metadata larger than the PI, and reference tags that carry past 2^32 and 2^40 blocks. PRACT and the PRCHK bits are random, and one PRACT = 0 Write in four has one block with a wrong Guard, Application Tag or Reference Tag, or a wrong Guard under the disable value. Reads and Compares go to preloaded blocks or to the ranges of finished Writes, with the Write's own tags and now and then a wrong Application Tag.
   * - ``random_atomic``
     - Rounds of 16 overlapping Reads and Writes on four namespaces: granules of 8 blocks with AWUN 7, of 16 blocks of 4 KiB with boundaries and MAM, of 8 blocks with boundaries on a Type 1 format with PRACT and checked Writes, and of one block. One namespace in four is slowed each round, and one command in 30 has a host error response.
   * - ``random_cvs``
     - 300 commands on three namespaces (512 B, Type 1 with DULBE set, and 4 KiB extended with a read pattern): Reads, Writes, Write Zeroes with and without DEAC, Write Uncorrectable, Verify, Dataset Management with and without AD, and Copies of up to 6 ranges. Each command takes a free slot of 64 blocks for its whole life, so commands in flight never share blocks, and errors come from the blocks themselves (uncorrectable and deallocated blocks under a Read, Verify or Copy source).
   * - ``random_compare``
     - Rounds of 12 Compares, Compare-and-Write pairs, Writes and Reads on plain, Type 1 and Type 2 formats, with pairs that miscompare, that exceed ACWU, and that cross a boundary in MAM. A Compare that overlaps a Write of its round may see either version and the model accepts either outcome. The atomicity scoreboard still checks that a pair that wrote compared against the version it replaced.

Requirement corner cases
~~~~~~~~~~~~~~~~~~~~~~~~

The reference model counts each corner case of the requirements when a command
completes, from the command, its namespace and the CQE, and every test prints the
counts as ``COVER name hits`` lines before its verdict. A test named in the table
fails if it does not hit its own points, and ``make coverage`` sums the points
over all tests and fails if one is never hit.

.. list-table::
   :header-rows: 1

   * - Case
     - Cover point, counted when
     - Tests that must hit it
   * - NLB = 0
     - ``nlb_zero``: a Read, Write or Compare with NLB 0 completes with Success
     - ``nlb_zero``
   * - A range ending at NSZE - 1 next to one block past it
     - ``range_ends_at_nsze_minus_1``: a command whose last block is NSZE - 1 completes with Success. ``range_one_past_nsze``: a command whose last block is NSZE completes with LBA Out of Range
     - ``lba_range``
   * - A Copy failing at range 3 of 8
     - ``copy_fails_at_range_3_of_8``: a Copy of 8 ranges fails with 3 in DW0
     - ``copy_fail_pi``, ``copy_fail_read``, ``copy_fail_nsze``, ``copy_fail_write``
   * - A Type 1 reference mismatch on a later block
     - ``type1_ref_mismatch_later_block``: a command on a Type 1 namespace ends with Reference Tag Check Error, and its first failing block is not block 0
     - ``pi_type1`` (block 5 of 8, on a Write and on a Read)
   * - Application Tag FFFFh disabling checks
     - ``app_tag_ffff_skips_failing_check``: a checked Read or Write completes with Success, and one of its blocks carries the escape Application Tag and would fail a check with the command's own tag in its place
     - ``pi_type1`` (a wrong Guard under FFFFh)
   * - PRACT = 1 with metadata larger than the PI
     - ``pract_metadata_larger_than_pi``: a Read or Write with PRACT set completes with Success on a namespace whose metadata is larger than its PI
     - ``pi_pract`` (16 bytes with an 8-byte PI, 64 bytes with a 16-byte PI, media contents checked)
   * - A miscomparing Compare-and-Write
     - ``caw_miscompare``: the Compare of a fused pair ends with Compare Failure
     - ``caw``
   * - A CQ wrapping while full
     - ``cq_wraps_while_full``: a CQE is written at entry 0 of a CQ that the CQE before it left full, by the head that the host had rung when it arrived
     - ``cq_wrap_full`` (a CQ of 4 entries takes 10 CQEs, one freed entry at a time)

Isolation runs
~~~~~~~~~~~~~~

The isolation runs measure the requirement's sharing and latency targets at the
top level, and print their figures as ``FIGURE`` lines. The media bytes of each
namespace are counted as its requests are taken at the media request port. Every
namespace uses 4 KiB blocks without metadata and one-block lock granules, unless
the table says otherwise, so every piece is 4 KiB. Once its figures are taken, a
test waits for every command to complete, and nothing is measured in that drain.
In ``hard_caw`` the Hard limit is lifted for the drain after each window. In
``victim_write_flood_caps``, ``victim_write_flood_64k_caps``,
``victim_write_flood_64k_small_caps``, ``victim_write_beside_512_capped``,
``victim_write_beside_sgl_blocks`` and ``victim_write_beside_three_floods`` the
flood tenants get their reset caps back for the drain, which their lowered caps
would otherwise pace. In ``victim_copy_flood`` the host latency is shortened to
60 cycles and the media latencies to 120 cycles for reads and 80 for writes before
the drain, because each running Copy reads its ranges one after another.

.. list-table::
   :header-rows: 1

   * - Test
     - Setup and figure
   * - ``soft_share_bytes``
     - Three Soft tenants with RATE_BW 25,000, 16,667 and 8,333 (3 to 2 to 1) on pieces of 4, 16 and 8 KiB, 70% Reads, with the media in shortage mode at 8,192 bytes per 1,000 cycles and ADMIT_WINDOW at 64 KiB. The limits add up to about twice what the media takes, so every tenant holds tokens. The figure is the error of each tenant's share of the media bytes over 200,000 cycles against its share of the limits, within 5%.
   * - ``soft_share_commands``
     - Review case D10 scaled by six: two Soft tenants with RATE_IOPS 2,796 and 1,398 (1.2 million and 600,000 commands a second) on 4 KiB Reads and Writes, against a media that takes two 4 KiB requests per 1,000 cycles (900,000 a second). Same figure and target.
   * - ``victim_read_flood``, ``victim_write_flood``, ``victim_read_flood_caps``
     - The victim (tenant 0) sends one 4 KiB Read at a time, 100 times alone and then 100 times while tenant 1 keeps four one-block commands waiting in each of 64 SQs. Tenant 1 has 192 slots and the reset caps, or in ``victim_read_flood_caps`` 256 chunks of buffer and 20 KiB of host reads (plusarg ``+flood_caps``). RATE_EN is clear on both namespaces. A latency runs from the doorbell write's response to the CQE in host memory. The figures are the 99th percentile alone, under the flood, and their ratio, which must stay under 2.
   * - ``victim_zeroes_flood``
     - The same victim and flood queues, but the victim sends 4 KiB Writes, and tenant 1 keeps four 64 KiB Write Zeroes with PRACT set waiting in each SQ, on a Type 1 namespace of 4 KiB + 8 B blocks in granules of 16 blocks with 512 lock buckets. Half of the zero commands start in the middle of a granule, so they are two pieces, and DEAC is set at random. A monitor at the media ports counts each tenant's zero pieces from their write request to their last data beat. The figures are the victim's 99th percentile alone and under the flood, their ratio, which must stay under 2, the flood's bytes a cycle, and the most zero pieces of one tenant seen at once, which must be 1.
   * - ``zeroes_pract_turns``
     - Three 1 MiB Write Zeroes with PRACT set, two in namespaces of tenant 0 and one in a namespace of tenant 1, all at once. The same monitor must see at most one zero piece of a tenant at a time, and one of each tenant side by side. Then 12 rounds of a 64-block Write Zeroes with PRACT (four pieces) and an 8-block Write with PRACT set across one of its granule edges, within AWUN, submitted in either order up to 400 cycles apart. Each Write must be found whole afterwards, either all its own data or all zeroed. Then 8 rounds of the reverse: an 8-block Write Zeroes with PRACT across a granule edge inside a 64-block Write with PRACT, where the zeroed blocks must be all or none. Last, a 64 KiB Write empties the Hard byte bucket of namespace 2 (RATE_BW 8,192), a Write Zeroes with PRACT there waits for tokens, and its SQ is deleted. It must end with Command Aborted due to SQ Deletion and write nothing, and a 1 MiB Write Zeroes with PRACT of the same tenant in namespace 1 must be requested within 2,000 cycles of the start of the delete, long before the stale grant is dropped. The monitor must still see at most one zero piece of the tenant at a time while that grant is dropped.
   * - ``hard_caw``
     - One-block fused pairs on a Hard namespace at RATE_IOPS 4,551 with WRIOPSR 2, then beside 4 KiB Writes at RATE_BW 18,204 with WRBWR 1.5. A pair's media read and write are charged 1 and WRIOPSR commands, or its bytes once and WRBWR times, which adds up to the pair's charge in the specification. The figure is the error of the charge against the ceiling over 200,000 cycles, within 3%, and every pair must complete with success.
   * - ``victim_read_flood_64k``, ``victim_write_flood_64k``
     - The victim runs above, with the flood tenant sending 64 KiB Reads or Writes on a namespace whose lock granule is 16 blocks of 4 KiB, so every flood command is one 64 KiB piece. Each flood command reuses one of 160 host buffers of 16 pages behind a PRP list, so at most 160 flood commands are outstanding. Same figures and target, 50 samples alone and beside the flood.
   * - ``victim_write_flood_64k_small_caps``
     - ``victim_write_flood_64k`` with the flood tenant at CREDIT_CAP 64 chunks and READ_CAP 8 KiB (plusargs ``+flood_caps +flood_credit_cap=64 +flood_read_cap=8192``), so every flood piece is over its tenant's cap and is granted only when the piece before it has ended. It shows whether the waiting flood pieces keep the victim out at admission. Same figures and target, 50 samples alone and beside the flood.
   * - ``victim_64k_beside_4k_flood``
     - The victim and flood queues of ``victim_read_flood``, with tenant 0 sending 64 KiB Reads at queue depth 1 on a namespace whose lock granule is 16 blocks of 4 KiB, so each is one piece held over 16 turns. Every other victim Read starts 32 bytes into its first page, so its paused turns share host lines. Same figures and target, and the victim's mean time before its media request, with 50 samples alone and beside the flood.
   * - ``victim_write_flood_caps``
     - The victim and flood queues of ``victim_read_flood``, with the victim sending 4 KiB Writes and tenant 1 flooding 4 KiB Writes at CREDIT_CAP 64 chunks and READ_CAP 8 KiB (review row R23). The victim runs 20 times alone and 60 times beside the flood. Same figures and target, and the victim's mean time before its media write.
   * - ``victim_caw_flood``
     - The victim's 4 KiB Reads beside tenant 1's one-block fused Compare-and-Write pairs, two waiting in each of the 64 SQs, each pair on a block of its own among 4,096 preloaded blocks and matching the media as it stands, so every pair must write. Same figures and target.
   * - ``victim_copy_flood``
     - The victim's 4 KiB Reads beside tenant 1's Copies of 128 one-block ranges in format 0h or 1h, one Copy at a time in each of four namespaces with lock granules of 16 blocks, so each destination piece stages 64 KiB through 16 source reads. Every Copy must succeed. Same figures and target, 20 samples alone and beside the flood.
   * - ``victim_512_beside_64k_writes``
     - The flood of ``victim_write_flood_64k``, with the victim on a namespace of 512-byte blocks sending one-block Reads. Same figures and target, 20 samples alone and 60 beside the flood.
   * - ``victim_write_flood_64k_caps``
     - The victim's 4 KiB Reads beside tenant 1's 64 KiB Writes, 20 outstanding over the 64 SQs, with tenant 1 at CREDIT_CAP 64 chunks and READ_CAP 8 KiB, so that every flood piece is over the cap and tenant 1 holds one piece of credit at a time (review row R27). Same figures and target, 20 samples alone and 12 beside the flood.
   * - ``victim_write_beside_2k_writes``
     - The victim's 4 KiB Writes beside tenant 1's Writes of four 512-byte blocks (one 2 KiB host read each), four waiting in each of the 64 SQs, with the global READ_CAP lowered to 12 KiB, so that six flood reads fill it (review row R36). Same figures and target, 30 samples beside the flood.
   * - ``victim_write_beside_512_capped``
     - The victim's 4 KiB Writes beside tenant 1's aligned one-block 512-byte Writes, four waiting in each of the 64 SQs, with tenant 1 at 400 slots, the reset CREDIT_CAP and READ_CAP 4 KiB, so that it could hold more waiting one-chunk pieces than the 256 landing slots that host-in had (review row R37). With 512 slots its 400 pieces no longer outnumber the ring, but they still pass LANDING_CAP (384). Same figures and target, 15 samples beside the flood.
   * - ``victim_write_beside_sgl_blocks``
     - The victim's 4 KiB Writes beside tenant 1's one-block 512-byte Writes, four waiting in each of the 64 SQs, with tenant 1 at 400 slots, the reset CREDIT_CAP and READ_CAP 4 KiB. Each flood Write's data is an SGL of four 128-byte Data Blocks behind a Last Segment descriptor. The blocks start on 64-byte line boundaries with one to three unused lines before each, so no two blocks share a host line, and every piece makes four host reads, each with a landing slot of its own. Same figures and target, 30 samples beside the flood.
   * - ``victim_write_beside_three_floods``
     - The victim's 4 KiB Writes beside aligned one-block 512-byte PRP Writes of tenants 1, 2 and 3, each on a namespace of its own, with the 64 flood SQs dealt out among them in turn (22, 21 and 21) and four Writes waiting in each. Each flood tenant has 160 slots, the reset CREDIT_CAP and READ_CAP 4 KiB. The test fails unless the four tenants' slot quotas, with one reserve slot each, fit in the 512 command slots (500 here). Same figures and target, 30 samples beside the flood.
   * - ``victim_write_beside_packing``
     - The victim's 4 KiB Writes beside tenant 1's one-block 512-byte Writes at the reset caps, four waiting in each of the 64 SQs. Each flood Write's data is one Data Block in SGL1 that starts 4 bytes into a 64-byte host line, so every flood read is a packed read that takes three of the 15 packing entries. Same figures and target, 30 samples beside the flood.
   * - ``sgl_walk_beside_read``, ``sgl_walk_beside_write``
     - Tenant 0 reads LBA 0 to 127 of a namespace of 512-byte blocks at GRANULE_SHIFT 7 (one 64 KiB piece) through an SGL of 8,192 Data Blocks of 8 bytes, each in its own host line at a random offset, in 33 segments chained by Segment descriptors and ended by a Last Segment descriptor. At cycle 3,000 tenant 1 sends a one-block PRP Read (or Write) of its own namespace. Host reads take 20 to 120 cycles (``+host_read_jitter=100``) at 80% ready, and media accesses 30 to 200 cycles. The figure is tenant 1's latency beside the walk over its mean of five runs alone, under 2. Both commands' data are checked.
   * - ``sgl_walk_zero_blocks``
     - As ``sgl_walk_beside_read``, with tenant 0's 64 KiB in eight Data Blocks of 8 KiB, each behind 4,096 Data Blocks of length zero, in 129 segments. The zero-length blocks point into a page that no command owns, so a host write there fails the test.
   * - ``victim_64k_beside_4k_oldest``
     - ``victim_64k_beside_4k_flood`` with the media model serving ready reads oldest first (``+media_order=oldest``), the order that the media issue bound assumes, with 100 samples alone and beside the flood.
   * - ``verify_big_shortage``, ``copy_big_shortage``
     - Tenant 0 sends 40 queue-depth-1 4 KiB Reads alone and then beside tenant 1's Verify of 65,536 blocks of 4 KiB (256 MiB), or beside its Copies of 256 KiB (64 MiB in all, fed eight at a time), on a namespace with lock granules of 64 KiB. The media is in shortage mode at 8,192 bytes per 1,000 cycles with the excess of a large request carried into the next window, ADMIT_WINDOW is 64 KiB, and tenant 1 is Hard at RATE_BW 6,144. Every victim Read must see at most A + 2 pieces of tenant 1 reach the media while it waits, with A = 155 from Sharing in the interface specification, and end within A + 2 times the shortage time of a 64 KiB piece plus 1,400 cycles. Tenant 1's charge over the window must stay within the Hard bound R x T + D + P. The large command is then ended early: the shortage ends, and an uncorrectable block in the Verify's next piece ends it with Unrecovered Read Error, or SQ 2 is deleted so that the Copies not yet admitted end with Command Aborted due to SQ Deletion and the running one finishes.
   * - ``copy_hard``
     - Tenant 1 runs 64 KiB Copies of four ranges (64 MiB planned) on a Hard namespace at RATE_BW 2,276 with WRBWR 1.5 and one-block lock granules, so every destination piece is 4 KiB and charges 2.5 times its bytes. The figure is the error of the read bytes plus 1.5 times the written bytes against the ceiling over 200,000 cycles, within 3%. SQ 2 is then deleted to end the Copies that have not started.
   * - ``caw_acwu_writer``
     - Pairs of ACWU + 1 blocks (128 blocks of 512 + 8 bytes, then 16 of 4 KiB) that cross a granule edge near a writer of 8-block (or 2-block) Writes on the same namespace, from a quarter granule behind it, where its Writes are in flight, to 1.25 granules ahead, with one-piece Reads inside each pair's range. A pair may miscompare when the writer reaches its range first. Every pair must complete, and the atomicity scoreboard checks that no pair's range is torn and that a pair that wrote compared against the data it replaced. The test fails its own stimulus unless some pairs wrote and some met an overlapping Write.

Lock table unit testbench
-------------------------

The testbench ``dv/unit/track/tb_track_lock.sv`` drives ``fxn_track_lock`` alone,
at the full size with ``tb_track_lock.f`` and at the reduced size (4 buckets, 8
tags, 2 namespaces) with ``tb_track_lock_reduced.f``. The plusarg ``+test=NAME``
selects a test, and ``+trace`` prints every handshake as it is seen. The
testbench waits for ``acq_ready`` after reset, which takes 1,024 cycles at the full
size. It uses no concurrent assertions, so it also runs in Verilator:

.. code-block:: text

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -f dv/unit/track/tb_track_lock.f --top-module tb_track_lock
   obj_dir/Vtb_track_lock +test=track_directed +verilator+error+limit+1000

The reference model (``tb_track_lock_model.sv``) is written from ``ordering.rst``
and the lock table's port contract. It keeps the holders and the FIFO of first
requests of every bucket, and the barrier state and held list of every namespace,
and checks each event at the ports against them:

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Exclusion
     - A grant never conflicts with a piece that holds the bucket and whose release has not been taken.
   * - FIFO order
     - A grant never passes an earlier first request of its bucket. An earlier two-bucket piece with a compatible mode may be passed, and is then taken to hold its first bucket.
   * - Grant target
     - The tag has an acquire taken, not yet granted, and not held by a barrier.
   * - Progress
     - A waiter is granted within 120 cycles plus 4 per live piece once no conflicting piece can be ahead of it, and no waiter is left that long in a namespace where no piece holds a lock.
   * - Barrier clear
     - A clear comes only for a raised barrier, while no piece of the namespace is granted or known to hold its first bucket, and within 400 cycles of the namespace's last grant or release.
   * - Held acquires
     - An acquire taken after the raise, or still waiting at the clear, is granted only after the lower, and held acquires of one bucket keep their arrival order.
   * - Ports
     - Acquires, releases and raises are taken within 200 cycles, and no handshake output is unknown.

The ports do not show when the second request of a two-bucket piece reaches its
bucket, so the model does not order that request against other requests of the
same bucket. ``track_second_bucket_order`` checks that order in a case where it is
known. Nor do they show whether an acquire taken in or just before the raise cycle
passed the gate. The model accepts either outcome, but a piece granted before the
clear counts against the barrier, and one still waiting at the clear must stay
held until the lower.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``track_barrier_second_lock``
     - Rule 6 with the doc example (buckets 3 and 7), with the second bucket free and held, and the clear within 10 cycles of the write's release. Without rule 6 this is the deadlock of the protocol model.
   * - ``track_barrier_held_order``
     - Held readers are granted in arrival order before a reader that comes with the lower. Held writers and readers on one bucket keep FIFO order. A raise in an idle namespace clears within 10 cycles, and a second raise waits for the lower.
   * - ``track_barrier_race``
     - An acquire taken from 4 cycles before to 3 cycles after the raise, on a free bucket, a held bucket and two buckets (review finding R14).
   * - ``track_forward_two_cycles``
     - Two acquires of one bucket 1 to 4 cycles apart, with a bubble, an acquire or a release of another bucket between them, in mixed modes, and a release two cycles ahead of an acquire.
   * - ``track_forward_back_to_back``
     - Acquire, release and acquire on consecutive cycles, a release and an acquire in one cycle, a tag reused in the cycle after its release.
   * - ``track_reader_batch``
     - Three readers behind a writer are granted on consecutive passes while a writer behind them waits, also in three buckets at once.
   * - ``track_fifo_no_starvation``
     - A writer waits behind a reader while new readers keep coming, and is granted first.
   * - ``track_two_granules_one_lock``
     - A piece whose granules share a bucket takes and frees exactly one lock.
   * - ``track_fused_hold``
     - An exclusive hold of 3,000 cycles with waiters and traffic on another bucket, then a release right after the grant.
   * - ``track_namespaces_apart``
     - Matching bucket offsets in two namespaces, and a barrier and a replay in one namespace, do not slow the other.
   * - ``track_namespaces_two_replays``
     - Two namespaces replay 11 and 6 held acquires while a third namespace acquires (listed as failing).
   * - ``track_second_bucket_order``
     - Requests that come after a two-bucket piece has queued on its second bucket stay behind it.
   * - ``track_reset_midway``
     - Reset with acquires, grants and a barrier in flight, then normal operation.
   * - ``track_lock_random_*``
     - Random traffic at fixed seeds with back-to-back operations, random hold times and random barriers, also narrowed to one namespace or one bucket, with 120 tags, and at the reduced size.

The lock table tests run on Verilator models with the rest of the list (see
Verilator runs and coverage).

Formal proofs
-------------

``make formal`` proves properties of single units at small sizes with SymbiYosys.
Each job is a folder of ``formal/`` that holds a ``.sby`` file and a harness
module. The harness drives the unit from free inputs, states the environment as
assumptions taken from the unit's own port contract, and states the properties as
clocked assertions of one expression each, over helper registers where a
property spans cycles. Where the harness needs a unit's internal state (for an
induction lemma), it names it by hierarchical reference. Reset is asserted in
the first cycle only, and registers that reset does not set start from any value.
``formal/run.sh`` runs every task of every job (or those named in
``FORMAL_JOBS``, for example ``make formal FORMAL_JOBS=lock:order``) and prints
one line a task with its mode, its depth or ``unbounded``, its result and its
time. A result other than ``PASS`` fails the target, and its log is kept in
``build/formal/``.

An unbounded proof by k-induction (engine ``smtbmc``) holds for every reachable
state. Its lemmas are asserted as well, so they are proved with the property. A
bounded proof (``abc bmc3``) shows only that no input sequence of the stated
number of cycles from reset breaks the property.
A cover task searches from reset for a trace that reaches each stated case
within the stated number of cycles, which shows that the environment of the
proof allows that case. A case left unreached fails the task.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit and size
     - Engine
     - Depth
     - Result
     - Time
     - Task
   * - Every slot is held in exactly one place (fresh, in the free list, in the look-ahead FIFO, or with a user), so no slot is taken twice or lost
     - ``fxn_fetch_slot_pool``, 8 slots
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 22 s
     - ``slots``
   * - A slot is never offered while in use, and a free slot is offered within 2 cycles
     - ``fxn_fetch_slot_pool``, 8 slots
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - (same task)
     - ``slots``
   * - No token bucket falls below minus the charge of the last piece charged to it
     - ``fxn_rate``, reduced build (2 namespaces)
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 16 s
     - ``rate``
   * - A Hard namespace is admitted only while its next piece holds tokens
     - ``fxn_rate``, reduced build
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - (same task)
     - ``rate``
   * - Every completion that the command table owes is held exactly once in its pipeline and completion FIFO, a completion names only a slot that owes one, and the Compare of a fused pair leaves before its Write
     - ``fxn_track_table``, 4 slots, up to 3 pieces a command
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 16 s
     - ``table``
   * - A namespace whose next piece holds tokens is admitted before the other namespace is admitted A times (A is 5 here, and the lemmas give at most 3)
     - ``fxn_rate``, reduced build (2 namespaces), every piece at a cost of 2^20
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 11 s
     - ``admit``
   * - Two tags that hold the same bucket at the ports are both shared, and a grant goes only to a tag that waits
     - ``fxn_track_lock_pipe``, 4 tags, 2 buckets
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 29 s
     - ``lock:exclusive``
   * - Of two requests for the same first bucket, the later one is never granted first when the earlier one takes a single bucket or either is exclusive
     - ``fxn_track_lock_pipe``, 4 tags, 2 buckets
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 36 s
     - ``lock:order``
   * - A waiting request is granted within 16 cycles once no conflicting piece asks for or holds its buckets
     - ``fxn_track_lock_pipe``, 4 tags, 2 buckets
     - abc bmc3
     - 26 cycles
     - PASS
     - 13 s
     - ``lock:bound``
   * - No acquire passes the gate while its namespace's barrier is raised, and a barrier is reported clear only when its namespace holds no lock
     - ``fxn_track_lock_gate``, 4 tags, 2 namespaces
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 3 s
     - ``barrier``
   * - Every completion that the unit accepts is held in exactly one stage until its slot is freed, a slot is freed only while its completion is in the unit, and a completion gets at most one CQE write
     - ``fxn_cpl``, reduced build (8 slots, 3 CQs), CQs of 3 entries
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 80 s
     - ``cpl:prove``
   * - A slot freed without its CQE written and answered saw the controller disabled after its completion was accepted, and while the controller has stayed enabled, the CQEs of a CQ fill its entries in order with the phase of each pass
     - ``fxn_cpl``, reduced build (8 slots, 3 CQs), CQs of 3 entries
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - (same task)
     - ``cpl:prove``
   * - Reached: a completion parked on a full CQ and written after the CQ's tail wrapped, an append to a list while its head is popped, a retry refused again, and a parked completion discarded while the controller is disabled
     - ``fxn_cpl``, reduced build (8 slots, 3 CQs), CQs of 3 entries
     - smtbmc bitwuzla
     - cover, 16 cycles
     - PASS
     - 96 s
     - ``cpl:cover``
   * - Every command that decode takes is held in exactly one place until one output takes it, every output names a command that decode holds, a fused pair names two different slots, and two outputs of one cycle never name one slot
     - ``fxn_decode``, reduced build (3 SQs, 2 namespaces), 8 slots
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 28 s
     - ``decode:prove``
   * - Decode broadcasts a command's context once, before any output takes the command, and a command that failed a check never reaches admission
     - ``fxn_decode``, reduced build, 8 slots
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - (same task)
     - ``decode:prove``
   * - Reached: a fused pair admitted, a held first dropped, the second half of a failed pair completed, all three outputs taken in one cycle, and a full completion FIFO
     - ``fxn_decode``, reduced build, 8 slots
     - smtbmc bitwuzla
     - cover, 13 cycles
     - PASS
     - 15 s
     - ``decode:cover``

The times are user and system CPU seconds of each task in one whole ``make
formal`` run of the twelve tasks on a machine shared with other jobs, which used
368 s of CPU time and 365 s of wall time (250 s and 244 s in the last CI run). The
tasks run one at a time, so the target takes about six minutes on a machine of two
cores. The grant bound of the lock table is still proved to a bounded depth only.
PDR did not close on it within 10 minutes, and no inductive invariant of it is
written. The lock pipeline takes 3 cycles after reset to clear its buckets, so the
search covers about 23 cycles of traffic. A bound of 14 cycles is broken at this
size (a two-bucket request queued behind three others), so the stated bound of 16
is close to the real one.

The barrier proof counts a tag as held in the gate from the cycle the gate keeps
it to the cycle it leaves, so a tag that passes straight through can be offered
again at once. Its lemmas tie each namespace's raised and cleared bits and live
count to the harness's own, its held count to the tags held for it, and its held
list to those tags, walking the links from head to tail. The stored acquire of
every held tag names that tag and its namespace, the replay stage holds the head
of its namespace's list with the acquire and the next link of that head, and a
clear is sent only for a raised barrier whose namespace has no live piece.

The exclusive and order proofs of the lock table follow, in the harness, which
buckets each tag holds and which one it waits for, as the pipeline's middle stage
decides each operation. The lemmas tie every bucket's state, as it stands once the
operation in the last stage is written, to that record. The writer bit is set
exactly when one exclusive holder exists, the reader count equals the shared
holders, and a waiting bucket's head and tail are waiters of that bucket. Walking
the links from the head reaches the tail after exactly as many tags as wait for
the bucket, and every waiter that is not the tail links to another waiter with
that waiter's mode. The entry that the middle stage reads equals the bucket's
state after forwarding. Every operation in flight, every entry of the second
bucket queue and every grant leaving the pipeline belongs to a tag in the matching
state, a tag is in the second bucket queue at most once, and every tag that asked
is at the middle stage, waits, or holds its first bucket. For the order proof,
while the first watched tag is ahead of the second, the first waits for or holds
the shared bucket, the second stands behind it in that bucket's queue or is about
to join it, and the second holds the bucket only while the first one's grant is
already leaving the pipeline.

The slot pool proof counts, for every slot, the copies of it in the pool's RAM
between its pointers, in the read register, in the look-ahead FIFO, among the
fresh slots and among the slots in use, and asserts that the count is one. The
rate proof assumes that the namespace table does not change during the run and
that the tracker keeps at most two pieces of a namespace asked and not granted.
Its lemmas state that a piece charged with tokens finds every bucket it charges
at zero or above, that the above-zero bits agree with the levels, and that a
refill never takes a bucket past its depth. It proves the debt bound for every
bucket, Soft ones included, because a piece admitted without tokens is not
charged.

The table proof follows every slot at the ports of the command table. A slot owes
a completion once the split has ended its command and every piece is done, or at
once for a command that is aborted, and both slots of a fused pair owe one at the
same time. The harness counts the copies of each owed completion in the table's
read and update stages and in its completion FIFO, and asserts that the count is
one for a slot that owes a completion and zero for any other, so no completion is
lost or sent twice. Its lemmas tie each entry of the table RAM, together with the
operations still in the pipeline, to the counts seen at the ports, and tie each
FIFO entry to the slots that owe it. The harness assumes what the neighbouring
units guarantee. A slot is admitted only while it has no open command and owes no
completion, the split ends a command once and with at least as many pieces as are
already done, and a piece is reported done only for an open command and never past
its count. The table asserts each of these in simulation.

The completion proof follows every slot at the ports of ``fxn_cpl``, from the
cycle a source hands over its completion to the cycle the slot is freed. It
counts the copies of each completion in the pending bits, the launch stage, the
reservation register and FIFO, the parked lists, the CQE FIFO and output
register, the CQE writes waiting for their response, the response stage and the
free output, and asserts that the count is one while the completion is in the
unit and zero otherwise. A parked completion out on its retry sits at the head of
its list and in the retry's stage, and is counted once. The harness keeps a
shadow of the parked lists, with the CQ and the place of every parked slot, and
its lemmas tie the heads, tails, next links and parked bits of
``fxn_cpl_park`` to that shadow, allow one retry at a time and only for the head
of the busy list, and tie the harness's queue of unanswered reservations to the
reservation FIFO. The harness also models the queue context's side of every CQ:
the tail with its phase, the next entry to be written, and the entries not yet
consumed by the host. Its lemmas state that the CQEs waiting in the unit hold
consecutive entries of their CQ from the next one to be written.

The completion harness assumes only the following, each of which its neighbours
guarantee:

- Decode, the tracker and the admin mailbox hand over a completion only for a
  slot whose context decode has broadcast and which has no completion in the
  unit, because a slot carries one command until it is freed.
- Decode broadcasts a context only for a slot without a completion in the unit,
  and names an existing CQ.
- The queue context answers reservations one at a time in request order, each
  for the CQ requested, one or more cycles after the request. It grants an entry
  exactly when the CQ is not full, as Completion and interrupts in the interface
  specification defines full, and a granted entry carries the address and phase
  of the CQ's tail. Its request
  ready and its full flags are free, so a retry may find the CQ full again.
- The host answers a data write of a slot only while one is outstanding, and a
  CQE write only after it was taken. It consumes only entries that hold a
  written CQE, at any time.

The controller enable, the CQE write ready and every data field are free. Each
slot has at most two data writes outstanding, which is enough, because the unit
tests only whether the count is zero. The MSI-X and event logic feed no slot
state, so the proof leaves them out. The CQ order is asserted only while the
controller has been enabled since reset, because a disable drops CQEs whose
entries were already reserved. The proof shows that no completion is lost or
duplicated inside the unit and that each leaves only through its free. That a
held completion is eventually written and freed depends on the host answering
and consuming, and is not proved. A bound on its stay, with every neighbour
answering at once, was tried with ``abc pdr`` at 4 slots and 2 CQs and did not
close in 10 minutes.

The decode proof follows every slot from the entry that decode takes to the
output that takes it: the completion FIFO, the admin FIFO or the admission FIFO,
where a fused pair takes both slots. The harness counts the copies of each
command in the four check stages, the route stage, the held firsts of the SQs and
the three output FIFOs, and asserts that the count is one while decode holds the
command and zero otherwise. Its lemmas tie each held first's slot in the key
table to the slot table, tie the key that the route stage reads to its SQ's entry,
and tie the drop stage's slot to its SQ's entry. It also records whether each
command failed a check as it enters the route stage. The only assumption is that
fetch passes a slot that decode does not hold, from an existing SQ. The
namespace table, the SQ deletions, the controller enable, the output readies and
every field of the entry are free, so every check result and both fused paths are
included.

Both proofs were run once against faults planted by hand in copies of the units,
outside ``make formal``. In the completion unit, a refused retry that still pops
its list and a credit check that lets a fifth reservation through each broke a
lemma in a trace from reset (bounded search to 15 cycles), and a launch append
that ignores a refused grant's append broke the copy count in the induction
step. In decode, a route stage that leaves without its admission push and a drop
of a held first while its SQ's next entry is in the route stage each broke the
copy count in a trace from reset (12 cycles).

A command's slot is covered in parts, which compose as follows. The slot pool
proof shows that fetch takes a slot only while it is free, given that completion
frees only a slot in use. The decode proof shows that every command that decode
takes is passed on exactly once, to completion, to the admin mailbox or to
admission, after its context, and that a command that failed a check goes to
completion only. The table proof shows that every command admitted to the table
is completed exactly once, given that a slot is admitted only after its last
completion has left. The completion proof shows that every completion that the
unit accepts is held once until it frees the slot, and that a slot is freed only
while its completion is in the unit, given that a source hands over a completion
only for a slot with a broadcast context and none in the unit. The decode and
table proofs give that for decode and the tracker. The rate limiter's intake
between decode and the table, and the admin mailbox between decode and
completion, are not proved formally. That the intake passes every command that
decode admits to the table once is checked only by the scoreboard, which checks
that every fetched command completes exactly once, and the mailbox relies on
firmware posting each admin slot once. The proofs run at reduced sizes, so the
full sizes are checked by the assertions of each unit in simulation.

The admission proof gives every piece a cost of 2^20, which is the cost of a 4 KiB
piece of a namespace with RATE_EN clear, or of a piece whose limits give the same
cost. With c and m both 2^20 and two namespaces, A of the interface specification
(Sharing) is 5. The namespace table, the limits and the buckets are free and held
steady, as in the rate proof, so Hard and Soft namespaces and pieces without tokens
are included. The lemmas bound every deficit, less a charge still on its way, to
more than minus one cost and at most 2^20. While the waiting namespace has no
credit, 2^20 times the admissions it has seen plus the other namespace's deficit
less its own stays below 2^21, and once it has credit, no refill can come before
its turn. Together these allow at most 3 admissions of the other namespace, which
the harness also asserts. Other costs and more namespaces are not proved. In
simulation, ``fxn_rate`` checks every wait against A computed from the cost of the
namespace's previous piece and the cheapest piece of another namespace admitted
during the wait.

Each property also exists as a concurrent assertion in the unit, so every
simulation checks it at the full size. The grant bound of the lock table is the
exception, because its harness compares every pair of tags. The copy counts of
the completion and decode proofs become a count of the completions or commands in
the unit's stages, checked against those taken in and not yet passed on. The CQ
order of the completion proof becomes the check that granted entries leave the
CQE FIFO in grant order, each with its own grant's address and phase, because the
unit does not know the size of a CQ:

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Slot offered only when not in use, returned only when in use, offered within 2 cycles
     - ``fxn_fetch_slot_pool``
   * - Bucket debt at most one piece, and Hard admission only with tokens
     - ``fxn_rate_bucket`` and ``fxn_rate``
   * - No acquire past a raised barrier, and no clear while the namespace holds a lock
     - ``fxn_track_lock_gate``
   * - No grant of a bucket that a conflicting holder keeps
     - ``fxn_track_lock``
   * - Grants of a bucket in the order its requests reached it
     - ``fxn_track_lock_pipe``
   * - A finished command completes exactly once, only for a slot that owes a completion and never ahead of its Compare, and a slot is admitted again only after its completion has left
     - ``fxn_track_table``
   * - A namespace with tokens waits fewer than A admissions of others, with A from the costs of the wait
     - ``fxn_rate``
   * - A slot completes once between its free and its next use, is freed only while its completion is in the unit, gets at most one CQE and only while it completes, and is freed without an answered CQE only after the controller was disabled. Every accepted completion is counted in exactly one stage, and granted entries leave in grant order with their own address and phase
     - ``fxn_cpl``
   * - Every command taken is counted in exactly one place until one output takes it, outputs name only held commands with their context broadcast, never one slot twice, and admission never gets a command that failed a check
     - ``fxn_decode``

The mutant proofs of ``formal/mutants/`` are run one row at a time by
``formal/mutants/prove.sh ROW`` and are not part of ``make formal``. Rows m34
and m46 are proved by a property of the original unit rather than by a miter.
The property states that the register the mutant changes is never read while its
value could differ from the original's, and the row's README lists the readers
that this rests on. Row m71 of the media port's failure record changes ``<`` to
``<=`` in the test for a lower failing block, so the two differ only when a block
index of a request is recorded twice. Its proof runs the original and the mutant
side by side at 8 tags, with a symbolic tag and block index that the media
contract lets arrive only once between two requests of the tag, and proves by
k-induction that the two never disagree first on that block. Because this holds
for every tag and block, no run that keeps the contract makes them disagree.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line faults drawn at
random across the units, half of them in control logic, each with the test that
must catch it. ``make mutants`` applies each one to a copy of the tree and runs its
test. The table now holds 78 rows, and every unit's rows run in ``make mutants``.
Rows m66 to m75 were drawn by ``dv/mutants/draw.sh`` in the units that the
per-tenant stages and the controller stop changed, and m79 to m82 in the fetch
unit, the data mover and the media port after their edge changes, each committed
before its first run. m80 and m82 are caught by ``dmov_unit``, and m79 and m81
survived it and are proved equivalent (see their READMEs in
``formal/mutants/``). Rows m83 to m86 were drawn over the walker, the rate
limiter, the Copy and space engine, the tracker and the data mover after the SGL
line, admission window, barrier and streaming ring changes, and committed before
their first run. ``dmov_unit`` catches m84 and m85. m83, which resets the command table's ``forward_valid``
to 1, survived ``track_unit`` and is proved equivalent, because the flag is read
only behind ``work_valid``, which is low in the first cycle after reset. m86,
which resets the allocator's ``push_detach`` to 1, survived ``dmov_unit`` and is
proved equivalent, because the flag is read only behind ``release_push``, which
is low in the first cycle after reset. Row m47 left the table with its line when
the walker took its line store, and m87 and m88 were drawn over the walker after
it. They ran once against ``walk_sgl_unit`` before the table with them was
committed, and the rows were not changed after that run. ``walk_sgl_unit`` catches m87. m88, which
starts the loop of the walker's context picks at ``NUM_CTX + 1``, survived it and
is proved equivalent, because the two extra passes read bits past the end of
four-bit vectors. Their unknown value fails the ``if``, so the picks are unchanged,
and the proof takes every unknown constant as zero, as the ``if`` does.
In the last full run, on 61 rows, 52 were caught, 7 were proved equivalent to the design (the
proofs are in ``formal/mutants/``), 2 are waived with the reason given in the
table, and none survived. Row m49, which stops the write bytes bucket from being
charged, had survived the run before, because that bucket only binds when WRBWR
is below one, so ``rate_unit`` gained a Hard phase of writes at WRBWR 0.5 whose
ceiling is checked on that bucket. Rows were dropped only where their lines were rewritten.
Rows m56 and m60 were placed by hand on new lines rather than drawn. Row m60's
line, the kept-list rule of the allocator, went when the credit stage moved to
lists by tenant, and m76 was placed by hand on the same rule in its new place.
Row m76 was caught by ``dmov_unit`` (a capped tenant granted over its cap), and
left the table when the landing cap rewrote that line. In the last ``.ci/run``,
on all 78 rows, 62 were caught, 14 proved equivalent and 2 waived, and none
survived.

Each row runs with a limit of twenty times its test's recorded seconds in
``dv/test_times.list``, and at least 900 CPU seconds, with ten times as long in
wall time as a last stop, so a mutant that hangs its test is ended by the test's
cycle watchdog, which counts as a kill. A row that reaches either limit instead is
a failure of the run and never a kill.
``make mutants MUTANTS="m37 m50"`` runs chosen rows. Row m37 (the tracker's lock
request valid inverted), which had run ``track_unit`` past the old limit of 300 s
on a loaded machine, was caught in 27 CPU seconds by the lock table's assertion
``bucket out of range``.

Every row compiles the whole design in the simulator again. Its compiled image is
kept per design, not per module, so a cache shared by the copies and warmed on the
unmutated tree gave a mutated copy no gain: ``smoke`` cut short after 20 cycles took
3.6 CPU seconds with the shared cache and 3.9 with an empty one. The copies
therefore keep their own caches, which are removed with them.

The seven rows of the Copy and space engine were last run on their own with
``dv/mutants/run.sh``. Six were caught and m46 counted as proved. Row m45 removes
the room checks of the walk's output queues whenever its resume queue has room,
and it is caught by ``copy_read_backlog``, where the stopped media lets the media
command queue overflow (assertion "output queue overflow"). That test passes on
the design only since the event stage holds back an event of a Copy whose earlier
event is still ahead of the walk record write.

Verilator runs and coverage
---------------------------

Every test of ``dv/tests.list`` also runs on Verilator models, and line and branch
coverage is measured on them. ``make test-verilator-all`` builds one model for
each file list of the test list (23 models) under one make, so that translation
and C++ compilation share the ``JOBS`` slots, and then runs the tests through the
same runner as ``make test``. A model that fails to build fails only its own tests.
The pass rule is the same, and ``dv/verilator/run_model.sh`` also fails a test on
any ``%Error`` line of the model, such as a failed assertion.
``make test-verilator TEST=name`` builds only the model that the test needs. The
C++ is compiled at -O1, and the code that runs once at -O0. Each model runs on one
thread, because the runner runs the tests side by side.

The time limit of a test is counted in CPU seconds of its model: 600, or the
test's ``+timeout``. The runner's own limit is raised to 5,400 CPU seconds for
these runs, so it stops only a model that waits without running. On a shared
machine the wall time of a test can be several times its CPU time, and a wall
clock limit then fails long tests that are not stuck. The tests are started
longest first, by the times of the last run in the build folder, or of
``dv/verilator/test_times.list`` in a clean build.

The known failures of these runs are those of ``dv/known_failing.list`` and those
of ``dv/verilator/known_failing.list``, which holds the tests that fail on their
Verilator models alone, in the same form. A ``%Error`` line of a model, such as a
failed assertion, counts as an error line there.

Keeping the testbench portable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator copies the body of a module task into every call site unless the task
carries ``/*verilator no_inline_task*/``. Without it, the main process of the
top-level testbench had grown into one coroutine of 527,712 lines, which the C++
compiler had not finished after 21 CPU minutes. Every task of the files that
``fxn_tb.sv`` includes now carries it, and so do the test tasks of
``tb_track_lock`` and ``tb_pi``. The tasks of ``fxn_tb.sv`` itself stay inline,
because its watchdog, an ``always`` block, calls ``finish_test``.
``dv/verilator/bench.vlt`` waives Verilator's IMPURE error for these files. This is
safe only for a task that is called from processes that wait on time (initial
blocks and their forks), because Verilator schedules the writes of such a process
through a call but not those of an ``always`` block. You should give a new test
task the same metacomment and keep such a task out of ``always`` blocks. The build
log of each model gives its size and its longest generated function, so a task
that is copied again shows up there.

The same waiver covers ``model_walk`` of the SGL walker bench, which Verilator
keeps out of line because of its ``ref`` arguments. It only reads the bench's host
tables.

For ``random_init`` the model is started with ``+verilator+rand+reset+2``, which
randomizes the whole model and not only ``fxn_top``. Verilator gives a variable
that starts at 0 no falling edge, so when the output flop of the reset synchronizer
starts low, the flops behind it keep their random values up to the first clock
edge, where their reset branch runs. The design's assertions at that edge would
check values from before any reset, so the testbench turns them off for that one
edge in Verilator builds (``$assertoff`` on ``dut``). The design is not at fault,
because an asynchronous reset acts on its level.

A string literal in a conditional (``direction ? "write" : "read"``) is a packed
vector in Verilator, padded with spaces to the longer arm. Cast both arms to
``string`` where the result names a figure or a file.

Last full run
~~~~~~~~~~~~~

The last ``make test-verilator-all JOBS=4`` started from a clean build folder, on
the 8-core machine while other jobs held its load average between 30 and 70. It
took 4,555 s of wall time and 2,836 CPU seconds, and it still used a wall clock
limit of 600 s a test.

.. list-table::
   :header-rows: 1

   * - Part
     - Result
   * - Models
     - 23 built, in 1,423 CPU seconds. The largest are the top-level testbench (336), ``tb_decode`` (236), ``tb_dmov`` (102) and ``tb_track`` (75).
   * - Tests
     - 148 passed and 9 failed. The 150 tests that ran to their end used 1,388 CPU seconds, and the longest were ``random_atomic_s35`` (126), ``random_atomic_s17`` (114), ``random_atomic_s10`` (109), ``random_atomic`` (105) and ``copy_bringup_mix`` (80).
   * - ``random_init``
     - Failed on the RAM wrappers' address assertions at the first clock edge, from the random start described above. It passes with the assertions turned off for that edge.
   * - ``perf_seq_512``
     - The Writes reached 89.80% of the host port against the target of 90%, and the Reads 91.61%. In the simulator the same test gives 94.17% and 91.98%. Both runs are deterministic, but the host and media models pick the order of their read responses with the simulator's own random numbers, so the two simulators measure different traffic. The test is listed in ``dv/verilator/known_failing.list``.
   * - Timed out
     - ``hard_bytes`` and ``hard_commands`` (after 1,800 s), ``victim_read_flood``, ``victim_write_flood``, ``victim_read_flood_caps``, ``hard_caw`` and ``caw_acwu_writer`` (after 600 s) were stopped by the wall clock while the machine ran several times more jobs than it has cores. This is why the limit now counts CPU seconds. Run again under the CPU limit, all seven passed: ``hard_bytes`` in 386 CPU seconds, ``hard_commands`` in 307, ``victim_read_flood`` in 200 (ratio 1.48), ``victim_read_flood_caps`` in 188 (ratio 1.24), ``victim_write_flood`` in 144 (ratio 1.19), ``caw_acwu_writer`` in 102 and ``hard_caw`` in 90.
   * - Known failures
     - ``random_atomic_s17``, which runs out of time in the simulator, passed on its model in 114 CPU seconds. ``soft_share_commands`` passed, so the rate limiter assertion of the README's known issues was not seen in this run.

With those seven, the whole list takes 2,805 CPU seconds of tests and 1,423 of
builds, 4,228 in all, which is 529 s on 8 cores if they are kept busy. The run is
at least as long as the top-level model's build followed by ``hard_bytes`` (386
CPU seconds). That model built in 138 s of wall time in a run at a lower load,
because its C++ files compile side by side. A clean build with ``JOBS=8`` on an
idle machine has not been measured, so it is not known whether it ends within ten
minutes.

Coverage
~~~~~~~~

``make coverage`` runs in CI on the tests named in
``dv/verilator/coverage.list``, and builds models with ``--coverage-line`` (toggle
coverage stays off) only for their benches. ``make test`` still runs every test in
the simulator. The top-level tests of the list are 48 chosen greedily by
``dv/verilator/coverage_pick.py``, by the points each adds per CPU second, from the coverage files of one ``make coverage`` of a longer
list: the 118 top-level tests less the long target, isolation, Copy and random runs
and ``perf_seq_512``. Together they hit every line point, branch point and cover
point that those 118 hit, in 345 CPU seconds against 1,208 for the 118 in that run.
A line that only a left-out test reaches would show as missed, and the list is then
chosen again. The unit tests ``dmov_unit``, ``dmov_hsched_unit_gate``,
``dmov_buf_unit``, ``lib_ram``, ``walk_sgl_unit``, ``dmov_cmp_unit`` and
``track_unit_delete`` stay in the list, because each reaches lines or branches of its
unit that no top-level test reaches. The other unit benches are left out to save the
CPU time of their models. Sorting of the unhit points below gives what each test was
measured to reach. With this list the coverage target builds 8 models instead of 23. The target merges the
results with
``verilator_coverage`` into ``build/coverage/merged.dat``, annotates the sources in
``build/coverage/annotated/`` and writes the summary per unit to
``build/coverage/summary.txt``. Each run writes its own coverage file, named by
bench, test, seed and plusargs. A line counts when a line or branch point of
Verilator covers it, which leaves out declarations and continuous assignments,
and it is hit when any instance hits it. Branches are the arms of ``if`` and
``else`` and of the conditional operator. The summary also sums the ``COVER``
lines of every test log.

The target fails when a model does not build, a test does not pass, a cover point
is never hit, or the lines or branches of all units together fall below 90%. The
summary also fails on a line of the coverage file or a ``COVER`` line that it can't
read, on a file without line or branch points, and on a cover point of the
testbench's list (``cover_names`` in ``dv/tb/fxn_tb_cover.svh``) that no test
printed.

Exclusions
^^^^^^^^^^

Points that are not counted are listed in ``dv/verilator/coverage_exclusions.txt``,
one stanza per entry, each with a class and a reason. Two entries take out whole
groups: the simulation models of the PDK memory macros (``rtl/lib/macro/*``), which
are not taped out from this source, and checker code between ```ifndef SYNTHESIS``
and its ```endif``, which only feeds assertions. Every other entry claims that no
stimulus at the block's ports can reach its points, and its reason must name the
guard that makes this so.

An entry names its files by path or glob (``file``) and its first line by a short
text that occurs exactly once in those files (``at``). Where that line's own text is
not unique, ``from`` gives a text to search for from the anchor on. The entry then
takes a count of lines or the ``begin``-``end`` block or case item that opens there
(``span``), and can be limited to one kind of point on those lines (``arm``, such as
``cond_then`` for the first choice of a conditional operator). A line range
(``lines``) is accepted where no anchor fits. Anchors keep an entry in place when
edits move lines, and a glob such as ``rtl/track/fxn_track_split*.sv`` keeps it
valid when a file is split into several.

The summary prints the line and branch points that each entry takes out, and their
sums per class. It fails when an entry that names lines takes out a point that a
test hit, because its reason is then wrong, and when an entry is stale: its anchor
is missing or occurs more than once, or it matches no coverage point, or every
point it matches is still counted through another point.

An ``interface`` entry holds for the integrated design. A unit bench that drives its
unit outside what the neighbouring units guarantee can hit such a point, and the
summary then fails. Check the ``interface`` entries of a unit before you add its
unit test to the coverage list. ``qctx_unit``, for example, rings a doorbell of
queue 200 straight into ``fxn_qctx`` and hits the entry of ``fxn_qctx_sq``.

.. list-table:: Exclusion classes
   :header-rows: 1

   * - Class
     - Meaning
   * - ``not-taped-out``
     - Simulation models of the memory macros
   * - ``checker``
     - Code between ```ifndef SYNTHESIS`` and its ```endif``
   * - ``fixed-state``
     - Default arm of a case over a state register that is reset to a named state and
       only ever written with named states
   * - ``configuration``
     - A branch that a parameter of the full build can never take
   * - ``earlier-check``
     - An error path that an earlier check in the same unit always takes first
   * - ``bounded-wait``
     - A wait that a bound on another handshake of the same unit always ends first
   * - ``stream-order``
     - An arm of a window search over buffer lines that the order in which a stream
       loads its lines rules out
   * - ``interface``
     - A point that only a fault of another unit could reach, such as a piece that
       breaks a limit which the sending unit guarantees and asserts

Run of the whole list
^^^^^^^^^^^^^^^^^^^^^

The last coverage run of the whole list went from start to end on the final RTL,
when the target still took every test: ``make coverage`` built the 23 coverage
models and ran the whole list in 2,321 s of wall time with
``JOBS=7``, beside a CI run on the same 8 cores. It reached 99.0% of the lines and
98.8% of the branches, every unit at 95.9% or more, and every cover point was hit.
It ended with 170 tests passed and 4 known-failing, the three 64 KiB victim runs
and, on Verilator only, ``perf_seq_512``.

.. list-table:: Coverage of all tests of ``dv/tests.list``, merged
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
   * - ``rtl/cpl/``
     - 292 of 299 (97.7%)
     - 98 of 100 (98.0%)
   * - ``rtl/cvs/``
     - 843 of 845 (99.8%)
     - 273 of 274 (99.6%)
   * - ``rtl/decode/``
     - 316 of 316 (100.0%)
     - 79 of 80 (98.8%)
   * - ``rtl/dmov/``
     - 2,469 of 2,479 (99.6%)
     - 821 of 825 (99.5%)
   * - ``rtl/fetch/``
     - 464 of 464 (100.0%)
     - 182 of 182 (100.0%)
   * - ``rtl/hif/``
     - 203 of 203 (100.0%)
     - 66 of 66 (100.0%)
   * - ``rtl/lib/``
     - 117 of 117 (100.0%)
     - 70 of 70 (100.0%)
   * - ``rtl/media/``
     - 170 of 172 (98.8%)
     - 64 of 64 (100.0%)
   * - ``rtl/pi/``
     - 116 of 116 (100.0%)
     - 60 of 60 (100.0%)
   * - ``rtl/qctx/``
     - 409 of 413 (99.0%)
     - 133 of 136 (97.8%)
   * - ``rtl/rate/``
     - 413 of 420 (98.3%)
     - 114 of 116 (98.3%)
   * - ``rtl/regs/``
     - 676 of 697 (97.0%)
     - 236 of 246 (95.9%)
   * - ``rtl/top/``
     - 3 of 3 (100.0%)
     - 6 of 6 (100.0%)
   * - ``rtl/track/``
     - 1,201 of 1,204 (99.8%)
     - 404 of 406 (99.5%)
   * - ``rtl/walk/``
     - 581 of 587 (99.0%)
     - 170 of 170 (100.0%)
   * - All
     - 7,684 of 7,758 (99.0%)
     - 2,602 of 2,634 (98.8%)

.. list-table:: Cover points, hits summed over all tests
   :header-rows: 1

   * - Point
     - Hits
     - Tests that hit it
   * - ``nlb_zero``
     - 32,470
     - ``atomic_boundary_mam``, ``atomic_boundary_single``, ``atomic_unit1``, ``atomic_unit16`` and 52 more
   * - ``range_ends_at_nsze_minus_1``
     - 16
     - ``lba_range``, ``pi_edges``, ``space_charges``, ``verify``
   * - ``range_one_past_nsze``
     - 246
     - ``lba_range``, ``pi_edges``, ``random_1``, ``random_2`` and 8 more
   * - ``copy_fails_at_range_3_of_8``
     - 7
     - ``copy_fail_nsze``, ``copy_fail_pi``, ``copy_fail_read``, ``copy_fail_write``
   * - ``type1_ref_mismatch_later_block``
     - 10
     - ``pi_type1``, ``random_pi``, ``random_pi_s19``, ``verify``
   * - ``app_tag_ffff_skips_failing_check``
     - 26
     - ``pi_type1``, ``pi_types``, ``random_pi``, ``random_pi_s19``
   * - ``pract_metadata_larger_than_pi``
     - 626
     - ``compare``, ``pi_edges``, ``pi_pract``, ``pi_types`` and 4 more
   * - ``caw_miscompare``
     - 106
     - ``caw``, ``caw_acwu_writer``, ``caw_write_pract``, ``fused`` and 3 more
   * - ``cq_wraps_while_full``
     - 2
     - ``cq_wrap_full``

The lines and branches that no test hit are listed in ``build/coverage/missed.txt``
after a run.

Sorting of the unhit points
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first ``make coverage`` run after the merge of the data mover's credit stage
and host-in, the RAMs of the completion unit and the register block, and the
tracker's edge register ran the 119 tests of the list and passed them all. It
reached 8,287 of 8,303 lines (99.8%) and 2,776 of 2,793 branches (99.4%), hit every
cover point, and left 16 line points and 17 branch points unhit. Each of them was
read in the RTL and sorted as the table gives.

.. list-table:: Unhit points of the first run after the merge, sorted
   :header-rows: 1

   * - Outcome
     - Line points
     - Branch points
   * - Excluded as unreachable (six new entries)
     - 8
     - 4
   * - Hit by tests of the list that gained a round for them
     - 1
     - 7
   * - Hit by ``media_unit``, left out of the coverage list
     - 0
     - 1
   * - Reachable, no test hits them
     - 7
     - 4
   * - Path from the ports not traced in full
     - 0
     - 1
   * - Total
     - 16
     - 17

``space_write_contention`` joined the list in that run. Its deallocate of 200
one-block ranges beside 96 one-block Writes from three SQs makes a space request
wait for the media port three times on its Verilator model, when the tracker's
round robin grants a Write in the same cycle.

The tests of the next table gained a round or a sweep for the points it names. Each
change was checked first in the simulator with a temporary monitor of the point's
signals, which was not kept, and then in the run of the list below.

.. list-table:: Points reached by extended tests
   :header-rows: 1

   * - Point
     - Test
     - Stimulus
   * - Forward of the head link of a parked list, ``fxn_cpl_park``
     - ``completion_events``
     - The CQ head doorbell is stepped over 24 single cycles around a Flush's arrival,
       with the head rung up to date first so that exactly one Flush parks. Two of
       the offsets in the simulator, and one on the Verilator model, meet the
       retry's pop in the cycle the next Flush parks.
   * - Drop of a held first half that waits for a completion of the route stage,
       ``fxn_decode_route``
     - ``fused_paths``
     - SQ 3, whose second half failed its fetch, is deleted at six offsets while 24
       commands of SQ 2 fail in decode, one every third cycle.
   * - Second line of a range that arrives late, ``fxn_cvs_space_range``
     - ``space_write_contention``
     - A deallocate of 256 ranges whose list starts 8 bytes into a line, so that every
       fourth range ends in the next line, beside a Copy of 64 ranges whose list
       reads take the shared list port between the two line reads.
   * - Free step of metadata chunks that waits for room, ``fxn_dmov_mout``
     - ``metadata_formats``
     - 8 Writes of 16 blocks to each 512-byte format with more than 32 bytes of
       separate metadata, whose metadata fills two chunks, with the media write
       stream ready one cycle in three.
   * - Clamps of the byte cost and the command cost, ``fxn_rate_cost``
     - ``small_limits``
     - A 64 KiB piece on a Soft namespace at RATE_BW 1, and a fused pair at RATE_IOPS 1
       with WRIOPSR 255.
   * - Wait of a queue operation for the queue port, ``fxn_regs_ctrl``
     - ``registers_readback``
     - A queue operation written 0 to 15 cycles after CC.EN clears, which meets the
       clear of the queue contexts.
   * - Stop of a deallocate while its next request waits to be sent,
       ``fxn_cvs_space_barrier``
     - ``stop_dsm``
     - The SQ is deleted once 16 requests are out, while the next waits 2,000 cycles
       for a spare tag. The first run hit this point once, by the timing of the
       delete after the first request.

The six new exclusions are described with the others below. ``media_unit`` hits the
stall of the response stage of ``fxn_media_record``. Its model and run would add
about 72 CPU seconds to the target, so it stays out of the list and the point stays
unhit in ``make coverage``. The clamp of the byte cost, which only ``rate_unit`` hit
before, is now reached by ``small_limits``.

These points can be reached by the RTL, and no test of the list hits them:

- The wait of the Copy engine's list end in STATE_END of ``fxn_cvs`` for the walk
  or the list port, and a Verify setting written in ``fxn_cvs_space_verify`` while
  a Copy setting waits (2 lines). The list hit both in the run before the merge,
  by the timing of its Copy runs, which the new RTL has moved. A round of Verifies
  beside a Copy that checks the Guard, tried in the simulator in ``space_paths``,
  did not meet the second either.
- The link of a new segment to the slot that the retire stage of
  ``fxn_dmov_hin`` holds (1 branch and 2 lines). It needs the staged slot to be its
  tenant's last and to wait for room in the event, free or list notice queues while
  the tenant's next segment is taken.
- CTRL_CLEARED of ``fxn_regs_ctrl`` with the CTRL_STOPPED event still pending. The
  queue clear can end 5 cycles after that event is raised, and the event queue
  takes it within 6, so the wait needs the other five event sources pending in the
  same cycles.
- The drop of a zero piece's grant in ``fxn_track_split_request`` that arrives after
  the delete of its command and before the command ends (1 branch and 1 line).
- A PRP list read and an SGL segment read that ask for the host read port of
  ``fxn_walk`` in the same cycle (2 lines). ``transfer_paths`` runs both kinds
  together, and a trial that stepped the SGL doorbell over 12 cycles after the PRP
  one did not meet it.

They are listed with their reasons in known issue 9 of the README. The path from
the ports was not traced in full for the gate of ``fxn_dmov_hout`` that waits in
GATE_LOOK for the chunk map to cover the block it looks at. Credit comes back before
released chunks reach the free list, so a map can lag behind its piece, but whether
the host-out scheduler can serve a piece before its map covers a later block was
not worked out.

The run before the merge, the first with the tests of the group Rarely taken paths,
left 19 line points and 19 branch points unhit, and its sorting added
``dmov_cmp_unit``, ``track_unit_delete`` and ``sgl_carry_error`` to the list. The
run before that left 101 line points and 52 branch points unhit, and its sorting
gave the older exclusions.

The ``fixed-state`` entries are the default arms of five state machines whose
registers are reset to a named state and only ever written with named states. The
``interface`` entries are points that only a fault of another unit could reach: a
list piece of zero bytes or a data piece of zero blocks in ``fxn_dmov_alloc``, a
piece of more than 16 turns of 4 KiB, which the splitter's 64 KiB cap rules out, an
SQ operation on a queue number of 129 or more in ``fxn_qctx_sq``, a step of a
command of no kind in ``fxn_track_split``, and a first beat of ``fxn_dmov_hpack``
that lands past the end of its line, which can't happen because host-in places the
first segment of a stream at its own host offset. The ``bounded-wait`` entry is
the wait of CTRL_READY for a pending controller event in ``fxn_regs_ctrl``, which
the event queue's round robin ends within 6 cycles, while the path from
CTRL_CLEARED to CTRL_ANNOUNCE takes at least 11. The four
``stream-order`` entries are arms of the window searches of ``fxn_dmov_mout``:
metadata found in the previous register alone, an unshifted data line already
loaded at its output line, a shifted pair loaded before its first line is emitted,
and a metadata step that loads no data. Lines are loaded in stream order, and the
metadata and data of each block start at or after the last line loaded for the
block before. The ``earlier-check`` entry is the wait of a
QCMD_DONE event for a pending one in ``fxn_regs_ctrl``, because the write stage
holds a QCMD_OP write until the last QCMD_DONE has been taken. No entry is of class
``configuration`` at present. No dead code was deleted from the RTL.

The functions ``share`` in ``fxn_rate_cost`` and ``merge`` in ``fxn_track_event``
returned from inside their ``if`` arms, and Verilator's line coverage counted none
of those arms. The run counted the final ``return`` of ``merge`` on every call,
which can't happen if the arms before it had never been taken, so the counts were
wrong rather than the arms untested. A small module built with the same Verilator
(5.052) shows the same: an arm that ends in ``return`` is never counted, and an arm
that assigns the function's result is. Avoid ``return`` inside a branch of RTL
functions for this reason. Both functions now assign their result in every
arm and compute the same values. A coverage model of the changed RTL, run on 12
tests of the coverage list that exercise failing pieces and rate sharing
(``media_errors``, ``data_read_error``, ``data_write_error``, ``copy_fail_read``,
``copy_fail_write``, ``copy_fail_pi``, ``caw``, ``compare``, ``write_uncorr``,
``soft_share_commands``, ``pi_type1`` and ``random_pi``), hits 13 of those 17 line
points and the branch point. Of the two arms that it missed, a data check error
recorded after a media failure of the same write is hit by ``track_unit_delete``,
and a command share rounded up is hit by the coverage list.

Last run of the coverage list
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The last ``make coverage``, in the ``.ci/run`` of the current tree, ran the 55
tests of the present list (48 top-level and 7 unit tests) and passed them all, in
268 s of wall time and 1,665 CPU seconds with the model builds, and hit every cover
point. It left 13 line points and 10 branch points unhit (table below). Against the
run of the longer list on the tree before the early PRP list read, from whose
coverage files the list was chosen, the branch at line 354 of
``fxn_cvs_space_barrier`` and three points of ``fxn_track_lock_gate`` (lines 201
to 203) are now unhit, and seven points of ``fxn_dmov_land`` that were unhit then
are hit. The changed RTL moves the timing of every test, and whether the tests
left out of the list reach those four points on the current tree was not run. The
sorting above covers seven line points and six branch points of the present set,
the rows reachable and not traced and the point of ``media_unit``, and the other
six line points and four branch points are not sorted. README's known issue on coverage names them.

.. list-table:: Coverage of the tests of the coverage list, merged
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
   * - ``rtl/cpl/``
     - 350 of 350 (100.0%)
     - 110 of 110 (100.0%)
   * - ``rtl/cvs/``
     - 843 of 845 (99.8%)
     - 272 of 274 (99.3%)
   * - ``rtl/decode/``
     - 316 of 316 (100.0%)
     - 80 of 80 (100.0%)
   * - ``rtl/dmov/``
     - 2,498 of 2,504 (99.8%)
     - 827 of 829 (99.8%)
   * - ``rtl/fetch/``
     - 464 of 464 (100.0%)
     - 182 of 182 (100.0%)
   * - ``rtl/hif/``
     - 203 of 203 (100.0%)
     - 66 of 66 (100.0%)
   * - ``rtl/lib/``
     - 117 of 117 (100.0%)
     - 70 of 70 (100.0%)
   * - ``rtl/media/``
     - 257 of 257 (100.0%)
     - 99 of 100 (99.0%)
   * - ``rtl/pi/``
     - 116 of 116 (100.0%)
     - 60 of 60 (100.0%)
   * - ``rtl/qctx/``
     - 412 of 412 (100.0%)
     - 135 of 135 (100.0%)
   * - ``rtl/rate/``
     - 449 of 449 (100.0%)
     - 124 of 124 (100.0%)
   * - ``rtl/regs/``
     - 708 of 708 (100.0%)
     - 247 of 248 (99.6%)
   * - ``rtl/top/``
     - 3 of 3 (100.0%)
     - 6 of 6 (100.0%)
   * - ``rtl/track/``
     - 1,201 of 1,204 (99.8%)
     - 404 of 406 (99.5%)
   * - ``rtl/walk/``
     - 728 of 730 (99.7%)
     - 244 of 246 (99.2%)
   * - All
     - 8,665 of 8,678 (99.9%)
     - 2,926 of 2,936 (99.7%)

Continuous integration
----------------------

``make ci`` runs ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and
``mutants``, in that order. ``.ci/run`` installs the packages that they use, checks
every command, and runs each target to its end even when one before it failed. It
prints the wall time and CPU time of each target and of the whole run, and ends with
one line ``N passed, N failed`` that counts the tests of ``make test`` and each
other target as one check. CPU time is the user and system time of every finished
child, from the shell's ``times``, because on a shared machine the wall time says
more about the other jobs than about the run. CI must end within two hours on a
machine that may have only two cores, so a run should stay below about three hours
of CPU time in all, and it aims at two. The test runner prints each test's CPU
seconds beside its wall seconds. ``dv/test_times.list`` keeps the recorded
seconds of each test, so that the longest tests start first, and its header says
which runs they come from.

``make test`` leaves out the nine tests of ``dv/release_tests.list``, to save CPU
time. Each of them is another seed or another setting of a test that ``make test``
keeps (three more seeds of ``random_atomic``, one of ``random_pi`` and one of
``dmov_unit``, and the isolation runs at low caps, with more samples or with the
media model serving ready reads oldest first). CI therefore does not show that they
still pass. On the current tree they passed in a run of their own, in 925 CPU
seconds with eight at a time. ``make test-full`` runs every test of the list, and a release runs it.

.. list-table:: CPU time of the CI targets
   :header-rows: 1

   * - Target
     - CPU time
     - Wall time
     - Result
   * - ``lint``
     - 51 s
     - 50 s
     - passed
   * - ``test``
     - 6,950 s
     - 880 s
     - 234 passed, 7 known-failing
   * - ``elab``
     - 3 s
     - 3 s
     - passed
   * - ``coverage``
     - 1,665 s
     - 268 s
     - 99.9% of lines, 99.7% of branches, every cover point hit
   * - ``formal``
     - 234 s
     - 225 s
     - 12 tasks passed
   * - ``mutants``
     - 670 s
     - 87 s
     - 62 caught, 14 proved equivalent, 2 waived

The figures are from the ``.ci/run`` of the current tree in a fresh clone with an
empty HOME, on the 8-core machine with no other job, which passed in 1,519 s of
wall time and 9,578 s of CPU time (160 minutes), within both aims of half an hour
and about three hours. The run before the coverage list was cut and the release
set left to ``make test-full``, on the tree before the early PRP list read, took
2,446 s and 16,467 s, with ``make test`` at 1,515 s and 11,960 CPU seconds and
``make coverage`` at 389 s and 2,842. The CPU time of one test moves far with the
machine's state. ``sgl_fail_queued`` took 66.5 CPU seconds in that run, 21.9
alone on the same machine and 84.9 beside one other test on two cores pinned
with ``taskset``, so the totals are not a measure of the work alone, and no whole
run on two cores was made. At 9,578 CPU seconds a two-core machine would take
about 80 minutes if the CPU time stayed the same there. A simulation ends at its
first error, so a mutant that fails an assertion in every cycle ends at once
instead of running to its limit. Of the mutant rows, m50 with ``hard_caw`` takes
the most CPU time, and it survives ``rate_unit``, so it keeps ``hard_caw``.

What is not run yet
-------------------

The lock table's grant bound is proved only to a bounded depth (see Formal
proofs). The admission bound of the rate limiter is proved at one cost and
two namespaces only. The path of a slot from fetch to its free is proved at the
slot pool, decode, the command table and the completion unit, but not at the rate
limiter's intake or the admin mailbox, and that a completion held in the
completion unit is eventually written and freed is not proved. Beyond these, the lock protocol is
checked in the lock table's own unit testbench and in the Murphi models of
``make model``.
No test checks the fairness of weighted round robin at the top level (the unit test
``fetch_hif_s1`` measures it).

The sequential and random read targets run with Type 1 PI checked on every block.

Only ``victim_64k_beside_4k_oldest`` runs with the media model serving ready reads
oldest first. The other target and isolation runs keep the random order, and have
not been run in the order that the media issue bound assumes.
``victim_write_flood_64k_caps`` runs the case of review row R27 on a credit stage
that still grants in the tracker's order, and ``victim_write_beside_2k_writes`` the
case of row R36 on a host-in that still issues its reads in grant order.
``victim_write_beside_512_capped`` gave one tenant more waiting reads than there
were landing slots (review rows R30 and R37) on the same host-in with 256 slots,
and with 512 slots it gives that tenant more than LANDING_CAP.
``victim_write_beside_sgl_blocks``, ``victim_write_beside_three_floods`` and
``victim_write_beside_packing`` run the same victim where one tenant's small Data
Blocks, several tenants together, or one tenant's packed reads could take the
landing slots or packing entries that the victim's read needs. On 512 landing
slots with LANDING_CAP, ``victim_write_beside_sgl_blocks`` misses the target at
11.67 times, where each flood piece takes four slots against a charge of two,
and ``victim_write_beside_packing`` passes at 1.11 times.
``victim_write_beside_three_floods`` passes at 1.10 times, but its tenants hold
160 command slots each, so their one-slot pieces charge at most 480 landing slots
together and never fill the ring. Several tenants near LANDING_CAP are not run at
the top level.

In the data mover's unit testbench (``dmov_unit``) the media returns the host
compare data of a Compare or Compare-and-Write piece in media format, with one
byte changed in a chosen block for about 40% of them, and sends the engine its
media outcome once every block is in. The testbench checks each ``PEV_CMP_DONE``,
sends write go only for a Compare-and-Write that matched, and checks the engine's
frees against its credit model. The tracker's unit testbench models the data
mover's side of the Compare contract, so a Compare that fails to land gets its
``PEV_CMP_DONE`` there from the model.

The tracker's unit testbench also plays the data mover's credit stage. It takes
each piece and reports its credit grant later, picking a waiting piece at random
and then the oldest waiting piece of the same tenant, so grants pass other tenants'
older pieces while each tenant's stay in order. It fails unless every piece gets
one report and some report passes another tenant's piece. ``dmov_unit`` starts a
Read's media blocks on its credit report, checks that each report matches the
grant of that cycle, and in its back-to-back phase expects 32 one-block pieces to
be granted within the larger of 32 cycles and three cycles for each piece of the
busiest tenant, plus two. Its full-buffer phase expects the two pieces that don't
fit to wait in their tenant's credit list.
The data mover's unit testbench has no host read port, so host-in's own caps are
the only ones on its reads. The testbench checks every host read against its
tenant's READ_CAP (a read may go over it only when nothing of the tenant is in
flight). In phase 7a tenant 1 may have one 64-byte read in flight while it holds
two 64 KiB Writes, and tenant 0 sends 4 KiB Writes at queue depth 1. The worst
time from a tenant 0 grant to its landing event must stay within 700 cycles,
which is one 4 KiB turn of tenant 1, the four reads in host-in's output queue and
tenant 0's own two reads at the host model's 70% beat rate, with about 100 cycles
for the walker and landing. In phase 7b tenant 1 holds three 64 KiB Writes at the
same cap while tenant 0 sends 278 one-block Writes, (DMOV_LAND_SLOTS + 44) / 2,
whose block starts 256 bytes before a host page boundary. Each takes two slots, so
tenant 0 takes more slots than the ring holds. Host-in's take position must
step over tenant 1's busy slots, and tenant 0's Writes must all land before
tenant 1's last piece.

In every phase the testbench counts the landing slots each tenant holds in host-in,
from its takes and retires, and fails if they ever exceed the tenant's landing
count at the credit stage or the count exceeds LANDING_CAP (384). After each
phase every count must be back at zero. In phase 10 tenant 0 floods 250
one-block 512-byte Writes whose block starts 256 bytes before a host page
boundary, so each takes two landing slots and one chunk, at one 64-byte read in
flight, and the host model answers each of its reads no sooner than 100 cycles
after the request. Tenant 1 then sends four 4 KiB Writes at queue depth 1. Tenant
0's count must reach at least 383, the slots it holds must stay within 384, and
each tenant 1 Write must land within 1,595 cycles of its grant: the 700 cycles of
phase 7a, plus LANDING_CAP older segments taken and 511 busy slots stepped over
at one a cycle (see Host reads of Write data in the interface specification).

Phase 9 of ``dmov_unit`` sends ``POP_ZEROES_PI`` pieces of every format
with metadata, on namespaces of Types 1 to 3 with both Guard sizes, and
Compare-and-Write pairs whose Write has PRACT set on formats of 8 bytes of
metadata, extended and separate, beside ordinary pieces. The expected media beats
come from the PI reference model (``fxn_tb_pi_ref.sv``): zero data, or the Write's
own host data, and metadata that is zero ahead of the PI with the Guard,
application tag and reference tag of each block generated over it. A run in which
the testbench left the Write's namespace out of its context, so the data mover
saw no strip flag, failed on the second block of extended 4 KiB pairs, which shows
that the phase reaches the stripped path.

Test plan for parts not built
-----------------------------

These cases are to be tested when their parts are built. The rules they check are
in the design guide and in ``ordering.rst``.

.. list-table::
   :header-rows: 1

   * - Part
     - Case
   * - Copy and Verify admission
     - A Copy of 128 ranges under a Hard limit is charged its summed length, and a Verify larger than the admission window completes.
   * - SGL
     - A 64 KiB Write described by 8,192 segments of 8 bytes completes, and its buffer use stays bounded by its byte count.
   * - Media drain
     - Resetting one of several instances sharing a backend, with media reads and writes outstanding, leaves the other instances running and the restarted one receiving no old packet.
