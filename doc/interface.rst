Flaxen-NVMe interface specification
===================================

Flaxen-NVMe is an NVMe I/O command and data-path controller for one host function
group. It fetches submission queue entries (SQEs) from host memory, checks them,
moves their data between host memory and a media backend through an on-chip buffer,
and writes completion queue entries (CQEs) and MSI-X messages back to the host.
Admin commands are handed to firmware through a mailbox. Each namespace belongs to
one tenant, and no tenant's commands may touch another tenant's namespaces.

This document specifies everything that can be seen at the block's ports and
registers. A testbench that follows it can predict every CQE, every byte written
to host memory and every block written to the media. Where two requests meet on
one address or resource, the outcome is given, or the order is stated to be free.

The command semantics follow the NVM Command Set Specification 1.3 (sections 2.1,
3.3 and 5.3). Queue mechanics, arbitration and PRPs follow the NVM Express Base
Specification. Where this document and those differ, this document describes the
block.

Clock and reset
---------------

The block runs on one clock (``clk``, 450 MHz) and has one active-low reset
(``rst_n``). There is no other clock or reset domain inside the block, so a reset
always resets the whole block.

``rst_n`` must be asserted synchronously to ``clk``. Its fall must be launched by a
flop on the rising edge of ``clk`` and reach the block's ``rst_n`` pin between 40 ps
and 250 ps after that edge reaches the block's ``clk`` pin, at every corner, and
``rst_n`` must then stay low for at least one clock cycle. Its release may come at
any time. It is synchronized inside the block and takes effect at the second or
third rising edge of ``clk`` after ``rst_n`` rises, depending on where the rise
falls against the edge. ``rst_n`` may also be low from power-up, before ``clk``
runs. Every flop of the block is then cleared without a clock, and the ports are
in reset from power-up. ``clk`` must be running when ``rst_n`` rises, and the
release then starts the media drain as after any other reset.

The peers of the block fall into two groups:

.. list-table::
   :header-rows: 1

   * - Peer
     - At a reset of the block
   * - PCIe controller (AXI4-Lite slave port), host memory side (host AXI4 port)
       and MSI-X target
     - Synchronous to ``clk`` and reset by the same assertion, so that they are
       cleared at the same clock edge as the block. A reset ends every outstanding
       transaction on these ports.
   * - Media backend
     - Synchronous to ``clk``, shared by several instances, and keeps running
       through the reset of one of them. The media drain described under `Media
       drain`_ keeps the old requests of the instance apart from its new ones. A
       backend that is reset with the block sees the same drain and can
       acknowledge it at once.
   * - Firmware that takes ``fw_irq``
     - Keeps running through the reset.

The edge that launches the fall of ``rst_n`` is the last edge before the reset. A
transfer that completes at that edge or earlier counts as done on both sides, and
what the block took at that edge is then dropped with the rest of its state. Before
the next edge, every valid and ready output, ``med_drain_req`` and ``fw_irq`` fall
within the output delays, so at that edge and after it no port accepts or starts a
transfer. Payload outputs are not defined while their valid is low. The ports
behave as follows in the cycle of the assertion:

.. list-table::
   :header-rows: 1

   * - Port
     - Cycle of the assertion
   * - AXI4-Lite slave
     - Ready and valid outputs fall. A request taken at the last edge gets no
       response.
   * - Host AXI4 master and MSI-X master
     - Valid and ready outputs fall. A burst that the host took at the last edge or
       earlier stays incomplete, because the host is reset with the block.
   * - Media request port and write stream
     - ``med_req_valid`` and ``med_wr_tvalid`` fall. A request or write beat that the
       backend took at the last edge was sent before the reset, so a write whose
       last beat it took then is carried out in full (see `Media drain`_).
   * - Media read stream and response port
     - ``med_rd_tready`` and ``med_rsp_ready`` fall. A beat or response taken at the
       last edge is discarded, and the backend counts it as taken.
   * - ``med_drain_req``
     - Falls, and the drain in progress, if any, is abandoned.
   * - ``fw_irq``
     - Falls, so firmware sampling it at the next edge sees it low.

While the block is in reset, every ready and valid output is low and
``med_drain_req`` is low, so no port accepts or starts a transfer. A backend that
offered a read beat or a response before the reset must keep offering it. After the
release, the ports behave as follows:

.. list-table::
   :header-rows: 1

   * - Port
     - First cycle after the release
   * - AXI4-Lite slave
     - A transfer offered in the first cycle that ready can be high is accepted
       normally. Registers read their reset values (CC.EN = 0, CSTS.RDY = 0, every
       queue deleted, every namespace invalid, every MSI-X vector masked).
   * - Host AXI4 master and MSI-X master
     - Nothing is started until the controller is enabled. Read data or a write
       response that arrives is a host protocol error, because nothing is
       outstanding.
   * - Media read stream and response port
     - Ready is low in the first cycle after the release, because the drain state is
       registered, so a beat or response offered then waits one cycle. Ready is high
       from the second cycle until the drain ends, and every beat and response taken
       in that time is discarded.
   * - Media request port and write stream
     - Valid stays low until the drain ends.

Configuration sizes
-------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Full build
     - Reduced build (formal)
   * - Queue pairs (admin pair is queue 0)
     - 129
     - 3
   * - Namespaces (NSID 1 to N)
     - 32
     - 2
   * - Tenants
     - 32
     - 2
   * - Commands in flight (slots)
     - 512
     - 8
   * - Media tags
     - 512
     - 8
   * - Fetches in flight
     - 16
     - 2
   * - Admin commands held
     - 16
     - 6
   * - Buffer
     - 256 KiB data plus 32 KiB metadata
     - 16 KiB

Ports
-----

AXI4-Lite slave
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``s_axil_aw{valid,ready,addr,prot}``
     - in/out
     - addr 17, prot 3
     - write address
   * - ``s_axil_w{valid,ready,data,strb}``
     - in/out
     - data 32, strb 4
     - write data
   * - ``s_axil_b{valid,ready,resp}``
     - out/in
     - resp 2
     - write response
   * - ``s_axil_ar{valid,ready,addr,prot}``
     - in/out
     - addr 17, prot 3
     - read address
   * - ``s_axil_r{valid,ready,data,resp}``
     - out/in
     - data 32, resp 2
     - read data

Every access is one 32-bit word. Address bits 1:0 are ignored. A 64-bit register
is two words, low word first in the address map. Byte lanes whose strobe is low
keep their old value. The block accepts one write and one read at a time. When a
write and a read are both waiting, the write is taken first, so a read issued
together with a write to the same register returns the written value.

.. list-table:: Response codes
   :header-rows: 1

   * - Address range
     - Response
   * - 0x0_0000 to 0x0_3FFF (host window)
     - OKAY. Unmapped words read 0 and ignore writes.
   * - 0x0_4000 to 0x0_FFFF
     - DECERR, no effect, read data 0
   * - 0x1_0000 to 0x1_FFFF (firmware window), AxPROT[1] = 0
     - OKAY for mapped words, SLVERR for unmapped ones
   * - firmware window with AxPROT[1] = 1
     - SLVERR, no effect, read data 0

Host AXI4 master
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``m_axi_aw{id,addr,len,size,burst,valid,ready}``
     - out/in
     - id 6, addr 64, len 8, size 3, burst 2
   * - ``m_axi_w{data,strb,last,valid,ready}``
     - out/in
     - data 512, strb 64
   * - ``m_axi_b{id,resp,valid,ready}``
     - in/out
     - id 6, resp 2
   * - ``m_axi_ar{id,addr,len,size,burst,valid,ready}``
     - out/in
     - id 6, addr 64, len 8, size 3, burst 2
   * - ``m_axi_r{id,data,resp,last,valid,ready}``
     - in/out
     - id 6, data 512, resp 2

Every burst is INCR with AxSIZE = 6 (64 bytes a beat), is at most 64 beats long and
never crosses a 4 KiB address boundary. AxADDR may be unaligned only in bits 5:0 of
the first beat, and write strobes then mark the bytes that are written. Write
strobes are never all zero on a beat that carries data.

All writes use ID 0, so they reach the host in issue order and their responses
return in that order. Reads use IDs by purpose: 0 to 15 for SQ fetch, 16 to 19 for
PRP list fetch, 20 to 23 for SGL segment fetch, and 24 to 63 for data and metadata,
including the reads of the admin data mailbox. The host may return read data
of different IDs in any order and interleaved at beat granularity. Data of one ID
returns in request order. At most one read per ID is outstanding, so at most 64
reads are outstanding. A response with an ID that has no outstanding request is a
host protocol error.

The block keeps ``m_axi_rready`` and ``m_axi_bready`` high except for short
internal stalls, and never makes acceptance of a read response wait for a write
handshake.

MSI-X write master
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``msix_aw{valid,ready,addr}``
     - out/in
     - addr 64
   * - ``msix_w{valid,ready,data,strb}``
     - out/in
     - data 32, strb 4 (always 0xF)
   * - ``msix_b{valid,ready,resp}``
     - in/out
     - resp 2
   * - ``msix_enable``, ``msix_function_mask``
     - in
     - MSI-X Enable and Function Mask of the MSI-X capability

Each message is one single-beat write of the vector's Message Data to its Message
Address. At most one message is outstanding. An error response raises the
MSIX_WRITE_ERROR event and is otherwise ignored.

Media ports
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``med_req_valid``, ``med_req_ready``
     - out/in
     - 1
     - request handshake
   * - ``med_req_tag``
     - out
     - 9
     - unique among outstanding requests
   * - ``med_req_op``
     - out
     - 4
     - 1 read, 2 write, 3 flush, 4 write zeroes, 5 write uncorrectable, 6 deallocate
   * - ``med_req_ns``
     - out
     - 5
     - namespace index (NSID - 1)
   * - ``med_req_slba``, ``med_req_nlb``
     - out
     - 64, 16
     - first block, block count minus one
   * - ``med_req_fua``, ``med_req_lr``, ``med_req_deac``
     - out
     - 1 each
     - Force Unit Access, Limited Retry, deallocate
   * - ``med_rsp_valid``, ``med_rsp_ready``, ``med_rsp_tag``, ``med_rsp_status``
     - in/out
     - tag 9, status 4
     - one response per request
   * - ``med_wr_t{valid,ready,data,meta,id,last,user_abort}``
     - out/in
     - data 512, meta 64, id 9
     - write data stream
   * - ``med_rd_t{valid,ready,data,meta,id,last}``
     - in/out
     - data 512, meta 64, id 9
     - read data stream
   * - ``med_rd_tuser_blk``, ``med_rd_tuser_dealloc``, ``med_rd_tuser_uncorr``
     - in
     - 16, 1, 1
     - block index within the request and per-block flags
   * - ``med_drain_req``, ``med_drain_ack``
     - out/in
     - 1 each
     - drain of this instance's old requests after a reset

The media keeps blocks in media format. A logical block of B data bytes and M
metadata bytes travels as one packet of B/64 beats (8 beats for 512-byte blocks, 64
for 4 KiB blocks). Beat k of a packet carries data bytes 64k to 64k+63. The
metadata rides the metadata lanes of the last M/8 beats, so that protection
information sits next to the end of the data it covers. With n = B/64 beats, beat
k carries metadata bytes 8(k - n + M/8) to 8(k - n + M/8) + 7 for k >= n - M/8,
and the metadata lane of every earlier beat is zero. For example, a 512-byte block
with 8 bytes of metadata carries them on beat 7, and a 4 KiB block with 16 bytes
carries bytes 0 to 7 on beat 62 and bytes 8 to 15 on beat 63. ``tlast`` marks the last beat of a packet on the read stream
and the last beat of a request on the write stream.

A write request's data follows on the write stream, requests' data in the order in
which the requests were accepted on the request port, each exactly (nlb + 1)
packets long, with TID equal to the tag. When ``tuser_abort`` is set on the last
beat, the backend discards the whole request, leaves the blocks unchanged, and
responds with status ABORTED. The block sets it on a piece that failed a
protection check, and that abort is its own request, so the command completes with
the protection status rather than Internal Error.

A read request is answered by nlb + 1 packets on the read stream, in any order and
interleaved with other requests' packets at packet boundaries, each with TID equal
to the tag and ``tuser_blk`` giving its block index (0 to nlb). The flags are
constant over a packet. ``dealloc`` marks a block that was deallocated or never
written (its data is zero). ``uncorr`` marks a block written uncorrectable (its
data is undefined). The response follows the last packet of its request.

The wait bound of Media issue assumes a backend that serves one instance in the
order of acceptance. A read's data must become ready a time after its acceptance
that does not depend on the instance's other requests, and among the reads whose
data is ready, the read stream must start the packets of the earliest accepted one
first. Write data is taken in request order at up to one beat a cycle, as above. A
backend that serves in another order still gets correct requests and data, but
then the wait bound does not hold.

Flush, write zeroes, write uncorrectable and deallocate requests carry no data and
are answered by a response only. What a later read of their blocks returns is given
under Write Zeroes, Write Uncorrectable and Dataset Management.

.. list-table:: Media response status
   :header-rows: 1

   * - Code
     - Name
     - Completion status of the command
   * - 0
     - OK
     - none
   * - 1
     - WRITE_FAULT
     - Write Fault (media error, 80h)
   * - 2
     - UNRECOVERED_READ
     - Unrecovered Read Error (media error, 81h)
   * - 3
     - ABORTED
     - Internal Error (generic, 06h), unless the abort was requested by the block
   * - 4
     - INTERNAL
     - Internal Error (generic, 06h)

Media drain
~~~~~~~~~~~

Several instances can share one media backend, and each instance's reset leaves the
backend running. After every reset, the instance asks the backend to drain what it
still holds of the instance's earlier requests before new requests are sent. The
backend must keep a separate return path (read stream and response port) for each
instance, so that one instance's drain never waits on another's traffic.

``med_drain_req`` and ``med_drain_ack`` form a four-phase handshake:

1. From the second cycle after the release of reset, the instance holds the read
   stream's and the response port's ready high. Every beat and response taken
   from then until the end of the drain is discarded.
2. Once ``med_drain_ack`` is low, the instance raises ``med_drain_req``.
3. The backend raises ``med_drain_ack`` when nothing of the instance's earlier
   requests is left in it. Every earlier request has then either taken effect on the
   media or been discarded, every read beat and response of those requests that the
   backend will ever send has been taken by the instance, and the backend holds no
   partly received write data.
4. In the cycle after the instance sees ``med_drain_ack`` high, it lowers
   ``med_drain_req``. From that cycle the read stream and the response port work
   normally, and the request port and write stream may send again.
5. The backend lowers ``med_drain_ack`` after it sees ``med_drain_req`` low.

The instance does not raise ``med_drain_req`` while ``med_drain_ack`` is still high
from an earlier drain. If the instance is reset again during a drain,
``med_drain_req`` falls in the cycle of the assertion, and the next drain must again cover every request
sent before either reset. The drain takes place after every reset, the first one
included.

A backend that sees ``med_drain_req`` rise treats the earlier requests of the
instance as follows:

.. list-table::
   :header-rows: 1

   * - Earlier request
     - Backend action
   * - Write whose last beat it took before the reset
     - Carried out in full, with a response that the instance discards
   * - Write whose data was cut off by the reset, or whose data never started
     - Discarded, leaving every block of the request unchanged
   * - Flush, write zeroes, write uncorrectable or deallocate
     - Carried out in full
   * - Read
     - Beats and the response may be sent or dropped

A beat or response that was offered when the reset began can't be withdrawn, so the
backend keeps offering it and the instance takes it after the release. The backend
may end a read packet early during the drain, without ``tlast``, because the
discarded beats are not checked. After the drain, the first read beat taken is the
first beat of a packet. A media write therefore changes either every block of its
request or none of them, whatever the moment of the reset.

A reset clears every tenant's count of outstanding media bytes (see Media issue),
because the drain discards the responses that would have lowered it, and it drops
every media command that was waiting in the instance.

The acknowledge may come at any time after the request, including in the next cycle
when the backend holds nothing of the instance. If the backend never acknowledges,
the instance sends no media request, so its commands wait and its controller
reset, if one is started, does not end.

Firmware interrupt
~~~~~~~~~~~~~~~~~~

``fw_irq`` is a level output. It is high while the event queue is not empty and
IRQ_MASK bit 0 is set, while the admin mailbox is not empty and IRQ_MASK bit 1 is
set, or while MOVE_STATUS bit 16 (move done) is set and IRQ_MASK bit 2 is set.

Host window registers
---------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x0000
     - CAP (low)
     - RO
     - MQES 15:0 = FFFFh, CQR 16 = 1, AMS 18:17 = 01b, TO 31:24 = 28h
   * - 0x0004
     - CAP (high)
     - RO
     - DSTRD 3:0 = 0, CSS 12:5 = 01h, MPSMIN 19:16 = 0, MPSMAX 23:20 = 0
   * - 0x0008
     - VS
     - RO
     - 0001_0400h
   * - 0x000C, 0x0010
     - INTMS, INTMC
     - RO
     - 0 (MSI-X only)
   * - 0x0014
     - CC
     - RW
     - EN 0, CSS 6:4, MPS 10:7, AMS 13:11, SHN 15:14, IOSQES 19:16, IOCQES 23:20
   * - 0x001C
     - CSTS
     - RO
     - RDY 0, CFS 1 = 0, SHST 3:2
   * - 0x0024
     - AQA
     - RW
     - ASQS 11:0, ACQS 27:16 (entries minus one)
   * - 0x0028, 0x002C
     - ASQ
     - RW
     - admin SQ base, bits 11:0 read 0
   * - 0x0030, 0x0034
     - ACQ
     - RW
     - admin CQ base, bits 11:0 read 0
   * - 0x1000 + 8q
     - SQ q tail doorbell
     - WO
     - bits 15:0
   * - 0x1004 + 8q
     - CQ q head doorbell
     - WO
     - bits 15:0
   * - 0x2000 + 16v
     - MSI-X table entry v
     - RW
     - +0 address low, +4 address high, +8 data, +12 vector control (bit 0 mask)
   * - 0x3000 + 4i
     - MSI-X PBA
     - RO
     - pending bit of vector 32i + b in bit b

Doorbell words read 0. MSI-X table entries reset to address 0, data 0 and mask 1.
There are 129 vectors, one per queue pair. Table entries past the last vector and
PBA bits past the last vector read 0. In the firmware window, words of a namespace
entry past +0x2C are unmapped.

Controller enable
~~~~~~~~~~~~~~~~~

Writing CC.EN from 0 to 1 creates the admin queue pair (queue 0) from AQA, ASQ and
ACQ, with vector 0 and interrupts enabled, then sets CSTS.RDY. The admin SQ belongs
to no tenant and is never held by a slot quota. CC.AMS = 001b selects weighted
round robin with urgent priority class, and any other value selects round robin.
CC.MPS must be 0 (4 KiB pages).

Writing CC.EN from 1 to 0 starts a controller reset. Fetching stops at once, and
every command fetched earlier is stopped as far as its stage allows. A command that
has issued no piece is aborted before any transfer of its own. A command that has
issued pieces is cut: its pieces that were issued run to their end, and no further
piece is issued. Completions of all these commands are discarded rather than
written. The table gives the outcome by stage.

.. list-table::
   :header-rows: 1

   * - Stage of the command when CC.EN clears
     - Outcome
   * - SQ entry read still outstanding on the host port
     - The read completes, and its entries are decoded and handled as below
   * - In decode, or decoded and not yet queued in the tracker
     - Aborted, with no host or media transfer. A command that fails a check in
       decode gets its error completion instead, which is discarded
   * - First fused command held for its second half
     - Dropped, with no host or media transfer
   * - Queued in the tracker, no piece issued yet
     - Aborted, with no host or media transfer
   * - Some piece issued, other pieces not yet issued (any command kind)
     - Cut. The issued pieces run to their end, every other piece is dropped
   * - Dataset Management command whose list piece has been issued
     - Once its list has landed and its ranges have been checked, its one
       deallocate piece is still issued, without waiting for tokens. It sends no
       further deallocate request, waits for those already sent, and ends with
       Command Aborted due to SQ Deletion, or with the status of a request that
       failed first. The requests sent keep their effect. A list that fails to
       land ends the command with the landing status, and a range past NSZE with
       LBA Out of Range, both without a media request
   * - Copy whose list is being checked
     - Cut once the check ends. A Copy whose list fails ends with the status of
       the check
   * - Holding region locks, in a host transfer or in a media transfer
     - The piece runs to its end. Every media write it sends is carried out
   * - Completion parked on a full CQ
     - Discarded, without waiting for CQ space
   * - CQE written, MSI-X message not yet sent (coalescing or masked)
     - The message is dropped

An aborted or cut command ends with Command Aborted due to SQ Deletion (generic
08h, DNR clear). This is the status the NVM Express Base Specification gives to
the commands still outstanding when the host deletes the I/O SQs, which its
shutdown and reset procedures do. A cut command gets this status even when one of
its issued pieces failed. A cut Write or Copy may have written the blocks of its
issued pieces to the media, and a cut Read may have written them to host memory.
Pieces are issued in block order, so these blocks run from the first block of the
command, and no later block is touched. The piece requests that the tracker had already sent to the
rate limiter for a cut or aborted command are admitted without tokens, ahead of
every other namespace, and are not charged to any bucket or to the admission
window (see Admission and isolation).

At the ports, this means:

- SQ entry reads that the block queued for the host port before CC.EN clears are
  still issued, even when the port or the read IDs hold them back for some cycles,
  and no other is. There are at most 16 of them, one per fetch buffer. PRP list
  reads, host data reads and writes, and media requests of the issued pieces may
  continue until CSTS.RDY clears. Every media write request sent has all of its
  data sent.
- A CQE or an MSI-X message already on its way when CC.EN clears is still written.
  Which commands that end in the cycles around the CC write still get their CQE is
  free. Later completions are never written.
- From the cycle CC.EN clears, the coalescing counts and timers and the pending
  bits (PBA) of every vector are cleared, and no new MSI-X message is chosen for
  sending until the controller is enabled again.
- When no command is left and no MSI-X message is outstanding, firmware sees
  CTRL_STOPPED. Every queue is then deleted, firmware sees CTRL_CLEARED, and
  CSTS.RDY clears.
- After CSTS.RDY clears, no host AXI4, MSI-X or media transfer starts, and none is
  outstanding.

Doorbells written while CSTS.RDY is still 1 are checked as usual and update the
queue, but no entry is fetched. Writing CC.EN back to 1 before CSTS.RDY clears has
no effect until it does. If the admin queue can't be created at enable (for example
ASQS = 0), CSTS.RDY stays 0, and clearing CC.EN runs the normal reset sequence.

Writing CC.SHN with a nonzero value while the controller is enabled sets CSTS.SHST
to 01b (shutdown in progress). Fetching goes on, but while SHST is 01b every I/O
command is stopped as at a controller reset. It is aborted or cut as the table
above gives, and ends with Command Aborted due to SQ Deletion. Nothing is
discarded, so these commands complete with their CQEs and MSI-X messages. Admin
commands are not affected. CSTS.SHST becomes 10b (shutdown complete) once no
command and no MSI-X message is outstanding. A completion parked on a full CQ keeps
its command outstanding, so the host must free CQ entries for the shutdown to
complete. A message still coalescing when SHST becomes 10b is sent when it falls
due. SHST then stays 10b until SHN is cleared, even if the host rings more
doorbells, which the NVMe base specification leaves undefined, and the commands
fetched after that run normally. Clearing SHN sets SHST back to 00b. SHST changes
only while the controller is enabled, so a controller reset started during a
shutdown leaves it as it was until SHN is cleared.

Stop bound
^^^^^^^^^^

Neither a controller reset nor a shutdown waits for tokens, so its length does not
depend on the rate limits. It is bounded by the work of the pieces already issued
and by the latency of the host and the media. CSTS.RDY clears, and CSTS.SHST
reaches 10b, within 2^21 cycles (about 4.66 ms) of the CC write that starts them,
provided that:

- the host answers every read and write, and the media every request, within
  1,024 cycles of the cycle in which the block offers it,
- no completion waits for space in a full CQ, and the media drain after an
  instance reset has ended,
- no SQ tail doorbell is written after SHN (for a shutdown),
- no issued piece needs more host reads or writes than the derivation below counts
  for it. A Read or Write whose SGL has many small Data Blocks breaks this: a Read
  piece of 8,192 Data Blocks of 8 bytes takes at least 32 descriptor reads one
  after another and 8,192 host writes, and such pieces are walked one after
  another.

The bound follows from the work that can be left when the stop starts. At most
512 pieces are issued. Even when all of them take one lock bucket in turn, each
holds it for at most one media request and one host transfer of at most 1,024
beats, which is 512 x 2,048 = 2^20 cycles. A Copy piece adds at most 128 source
reads, one after another, and a Dataset Management piece at most 16 deallocate
requests already sent, together less than 2^18 cycles. The range checks of
Dataset Management commands whose lists have landed, at most 32 of 256 ranges,
share one range reader and take at most 8,192 range reads, less than 2^18 cycles
at the 20 cycles that one range read was seen to take at most. The free admission
of the
requested pieces, the queue scrub of at most 512 commands and the completions
take less than 2^13 cycles.

The bound is far below CAP.TO (20 s). The block checks it in simulation: the
register block asserts an error when the stop sequence or a shutdown in progress
lasts 2^21 cycles, not counting the cycles in which a completion waits for CQ room
or the media drain runs. The bound is not proved.

Doorbells
~~~~~~~~~

A doorbell write takes bits 15:0 of the data. It is checked in this order, and the
first failing check decides the event:

1. The controller is not ready (CSTS.RDY = 0) or the queue number q is 129 or more:
   DB_INVALID_REG.
2. The strobes do not cover bits 15:0 (wstrb[0] or wstrb[1] low): DB_INVALID_VALUE.
3. The queue does not exist or is being deleted: DB_INVALID_REG.
4. The value is not below the queue's number of entries: DB_INVALID_VALUE.
5. For a CQ head doorbell, the new head must lie on the way from the current head
   to the CQ tail, the tail being the next entry the block will reserve, both ends
   included. A value outside that range raises DB_INVALID_VALUE.

A failing write is ignored. The event's argument is the doorbell word index (offset
minus 0x1000, over 4, which is 2q for an SQ and 2q + 1 for a CQ).

A valid SQ tail doorbell sets the tail. Entries between the fetch head and the
tail are then fetched. A valid CQ head doorbell sets the head, which frees CQ
entries. Doorbells to one queue take effect in the order of their AXI-Lite writes.
The SQ is empty when its tail equals its fetch head. Writing the tail to a value
that makes the SQ hold more than its size minus one entries is a host error that
the block can't detect.

Firmware window registers
-------------------------

Offsets are from 0x1_0000. Bits that a row does not name read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - FW_VERSION
     - RO
     - 0001_0000h
     - block version
   * - 0x0004
     - CTRL_STATE
     - RO
     - 0
     - 0 not ready, 1 ready, 2 stopping or clearing
   * - 0x0008
     - EVT_STATUS
     - RO/W1C
     - 0
     - 4:0 events queued, 8 event overflow (W1C), 16 admin command waiting
   * - 0x000C
     - IRQ_MASK
     - RW
     - 0
     - 0 event interrupt enable, 1 admin interrupt enable, 2 move interrupt enable
   * - 0x0010
     - EVT_POP
     - RO
     - 0
     - reading pops the oldest event: 31 valid, 23:16 code, 15:0 argument
   * - 0x0014
     - IO_CFG
     - RW
     - 6
     - 3:0 MDTS. The largest transfer is 4 KiB times 2 to the power MDTS (MDTS = 0 allows 4 KiB)
   * - 0x0018
     - ADMIT_WINDOW
     - RW
     - 0010_0000h
     - data bytes of pieces admitted and not yet finished, at most. A write applies to the admissions made from the fourth cycle after its write response on
   * - 0x001C
     - READ_CAP
     - RW
     - 40960
     - 19:0 data-read bytes in flight on the host port, at most
   * - 0x0020
     - COAL_TICK
     - RW
     - 45000
     - 19:0 clock cycles per coalescing time unit
   * - 0x0024
     - ARB
     - RW
     - 3
     - AB 2:0, LPW 15:8, MPW 23:16, HPW 31:24
   * - 0x0100
     - QCMD_QID
     - RW
     - 0
     - 7:0 queue number
   * - 0x0104
     - QCMD_SIZE
     - RW
     - 0
     - 15:0 entries minus one
   * - 0x0108, 0x010C
     - QCMD_BASE
     - RW
     - 0
     - queue base address, bits 11:0 must be 0
   * - 0x0110
     - QCMD_ATTR
     - RW
     - 0
     - 7:0 CQ of the SQ, 12:8 tenant of the SQ, 17:16 QPRIO of the SQ, 18 interrupt enable of the CQ, 31:24 vector of the CQ
   * - 0x0114
     - QCMD_OP
     - WO
     - none
     - 2:0 operation: 1 create SQ, 2 create CQ, 3 delete SQ, 4 delete CQ
   * - 0x0118
     - QCMD_STATUS
     - RO
     - 0
     - 31 busy, 10:8 last operation, 3:0 last status
   * - 0x0200
     - ADM_STATUS
     - RO
     - 0
     - 4:0 entries waiting, 24:16 slot of the oldest, 31 oldest valid
   * - 0x0204
     - ADM_POP
     - WO
     - none
     - any write removes the oldest entry
   * - 0x0208
     - ADM_CPL_DW0
     - RW
     - 0
     - DW0 of the next posted completion
   * - 0x020C
     - ADM_CPL_POST
     - WO
     - none
     - 14:0 status (CQE DW3 bits 31:17), 24:16 slot. The write posts the completion
   * - 0x0240 + 4i
     - ADM_SQE
     - RO
     - 0
     - dword i (0 to 15) of the oldest admin SQE
   * - 0x0280, 0x0284
     - MOVE_HOST
     - RW
     - 0
     - host byte address of the next move
   * - 0x0288
     - MOVE_RAM
     - RW
     - 0
     - 12:0 data RAM byte offset of the next move
   * - 0x028C
     - MOVE_LEN
     - RW
     - 0
     - 13:0 byte count of the next move
   * - 0x0290
     - MOVE_CTRL
     - WO
     - none
     - 0 direction (0 host to RAM, 1 RAM to host). The write starts the move
   * - 0x0294
     - MOVE_STATUS
     - RO/W1C
     - 0
     - 31 busy, 16 done (W1C), 2:0 result of the last move
   * - 0x4000 + 4i
     - ADM_DATA
     - RW
     - undefined
     - bytes 4i to 4i + 3 of the data RAM (i = 0 to 2047)
   * - 0x1000 + 64n
     - namespace n
     - RW
     - 0
     - see below (n = NSID - 1)
   * - 0x1800 + 16t
     - tenant t
     - RW
     - see below
     - see below
   * - 0x2000 + 4v
     - VEC_CFG v
     - RW
     - 0
     - 7:0 aggregation threshold (zero-based), 15:8 aggregation time, 16 coalescing disable

Queue management
~~~~~~~~~~~~~~~~

Firmware creates and deletes I/O queues (1 to 128) by filling QCMD_QID, QCMD_SIZE,
QCMD_BASE and QCMD_ATTR and writing QCMD_OP. QCMD_STATUS shows busy until the
operation ends, and the end raises QCMD_DONE with argument
{status[3:0], 0, op[2:0], qid[7:0]}. A write to QCMD_OP while busy, or with an
operation code other than 1 to 4, is ignored. Queue 0 can't be created or deleted
this way. When several statuses apply, status 1 wins, then 8, then the lowest of 2
to 7.

.. list-table:: Queue operation status
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - done
   * - 1
     - queue number is 0 or past the last queue
   * - 2
     - the queue already exists
   * - 3
     - the queue does not exist
   * - 4
     - delete CQ while an SQ still uses it
   * - 5
     - create SQ whose CQ does not exist
   * - 6
     - size below 1 (two entries)
   * - 7
     - base address bits 11:0 not zero
   * - 8
     - controller not ready

Every queue is physically contiguous. Deleting a CQ discards nothing, because no SQ
can still use it.

SQ deletion
^^^^^^^^^^^

Deleting an SQ stops its fetch. Entry reads of the SQ that the block queued for the
host port before the QCMD_OP write took effect are still issued, at most 16, their
entries are handled as the table below gives, and no other read is issued. The
delete waits until every command fetched from the SQ has completed and its CQE
write response has returned, then ends with SQ_DELETED (argument qid) followed by
QCMD_DONE. Entries not yet fetched are never fetched and never complete.

Every command of the SQ is stopped as at a controller reset (see Controller
enable). A command that has issued no piece completes with Command Aborted due to
SQ Deletion (generic 08h, DNR clear) and touches neither the media nor host memory.
A command that has issued pieces is cut: those pieces run to their end, no other
piece is issued, and the command completes with Command Aborted due to SQ Deletion
once they have ended. For a Copy and for a Dataset Management command with AD set,
the first piece is the list piece, which reads the list from host memory. A
Dataset Management command whose list piece has been issued still issues its
deallocate piece once its list has landed and its ranges have been checked, sends
no further deallocate request, and completes with Command Aborted due to SQ
Deletion, unless a request had failed first, whose status it then gives. If its
list fails to land it completes with the landing status, and if a range is past
NSZE with LBA Out of Range, in both cases without a media request. Where a command stands when the
delete starts can't be seen at the ports, so for a command in flight any outcome of
the table below is allowed, except that a command never completes successfully
after a piece was dropped.

.. list-table::
   :header-rows: 1

   * - Where the command is when the delete starts
     - Outcome
   * - in a fetch burst that had a read error, or an entry not yet fetched
     - dropped, no CQE
   * - in decode, failing a check of the validation table
     - the status of that check
   * - first fused command held in decode
     - Missing Fused Command (DNR clear)
   * - waiting in the rate limiter's intake or in its namespace's queue in the
       tracker, at the head or behind commands of other SQs
     - Command Aborted due to SQ Deletion
   * - first piece requested from the rate limiter and not yet granted
     - Command Aborted due to SQ Deletion
   * - some piece issued
     - cut, Command Aborted due to SQ Deletion
   * - Dataset Management with its list piece issued
     - cut between its deallocate requests, Command Aborted due to SQ Deletion,
       or, without a media request, the landing status when the list fails to
       land and LBA Out of Range when a range is past NSZE
   * - every piece issued
     - runs to its end, its own status
   * - completion waiting for an entry of a full CQ
     - written when the CQ has room, and the delete waits for it

A command of the SQ never waits for tokens. The pieces that the tracker had already
requested for it are admitted at once without tokens and dropped, or, for a
Dataset Management piece after its list, issued. A deallocate piece that is
requested after the delete has begun is admitted the same way. They are not charged to their
namespace's buckets or to the admission window. A piece that the rate limiter had
admitted before the delete reached it is charged as usual and then dropped, and
its bytes are returned to the window. There are at most two such pieces per
namespace. A command of the deleted SQ that waits behind commands of other SQs in
its namespace's queue is taken out of the queue and aborted without waiting to
reach its head. The commands of other SQs keep their order.

A delete ends within 2^21 cycles of the QCMD_OP write under the conditions of the
stop bound in Controller enable, whatever the rate limits of the namespaces that
its commands use. The block checks this in simulation: the register block asserts
an error when a queue command waits 2^21 cycles for its answer, not counting the
cycles in which a completion waits for CQ room or the media drain runs. The bound
is not proved.

During the delete, a doorbell to the SQ raises DB_INVALID_REG and is ignored, and
the SQ is not eligible for fetch. An SQ that was stopped by a fetch read error is
deleted in the same way. Once the delete has ended, the same queue number can be
created again, and fetch starts from entry 0 of the new queue after its first
doorbell. No entry of the old queue reaches decode after the new queue is created.

Namespace table
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
   * - +0x00
     - 0
     - VALID
   * -
     - 1
     - EXTENDED: metadata interleaved with data in the host buffer (extended LBA)
   * -
     - 2
     - LBA4K: 4096-byte blocks, else 512-byte blocks
   * -
     - 3
     - BOUNDARY_EN: atomic boundaries of 2^GRANULE_SHIFT blocks from NABO
   * -
     - 5:4
     - PI_TYPE: 0 none, 1 to 3 Type 1 to 3
   * -
     - 6
     - GUARD32: 32b Guard (16-byte PI), else 16b Guard (8-byte PI)
   * -
     - 7
     - DULBE: report deallocated blocks as errors
   * -
     - 12:8
     - TENANT
   * -
     - 13
     - MAM: Multiple Atomicity Mode
   * -
     - 22:16
     - MD_BYTES: metadata bytes per block, a multiple of 8 up to 64
   * -
     - 28:24
     - GRANULE_SHIFT: lock granule of 2^GRANULE_SHIFT blocks
   * - +0x04, +0x08
     - 47:0
     - NSZE, namespace size in blocks
   * - +0x0C
     - 15:0, 31:16
     - NABO, AWUN (blocks minus one)
   * - +0x10
     - 15:0, 25:16, 31:28
     - ACWU (blocks minus one), BUCKET_BASE, BUCKET_SHIFT
   * - +0x14
     - 31:0
     - READ_PATTERN, returned for deallocated blocks when DULBE is clear
   * - +0x18
     - 0, 1, 15:8, 23:16
     - RATE_EN, RATE_HARD, WRBWR, WRIOPSR
   * - +0x1C
     - 23:0
     - RATE_BW, bytes per 1024 cycles
   * - +0x20
     - 23:0
     - RATE_IOPS, commands per 2^20 cycles
   * - +0x24
     - 15:0
     - AWUPF (blocks minus one)
   * - +0x28
     - 15:0, 23:16
     - MSSRL, largest source range of a Copy in blocks, and MSRC, most source ranges of a Copy (minus one)
   * - +0x2C
     - 16:0
     - MCL, largest Copy in blocks, at most 131,071

A namespace's format is usable when MD_BYTES is a multiple of 8 no greater than 64
and, with PI_TYPE 1 to 3, at least the size of the PI (8 bytes, or 16 with GUARD32).
Firmware changes
a namespace entry only while no command of that namespace is outstanding, or the
outcome for those commands is undefined.

Tenant table
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
     - Reset
   * - +0x0
     - 9:0
     - SLOT_QUOTA, command slots the tenant may hold
     - 16
   * - +0x4
     - 9:0
     - CREDIT_CAP, buffer chunks of 512 bytes the tenant may hold
     - 512
   * - +0x8
     - 19:0
     - READ_CAP, host data-read bytes in flight
     - 40960
   * - +0xC
     - 20:0
     - MEDIA_CAP, data bytes of the tenant's media requests outstanding, compared in
       whole 512-byte units (see Media issue)
     - 131072

Events
~~~~~~

Events wait in a 16-entry queue that firmware empties through EVT_POP. When the
queue is full a new event is dropped and EVT_STATUS bit 8 is set.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Argument
   * - 01h
     - DB_INVALID_REG
     - doorbell word index
   * - 02h
     - DB_INVALID_VALUE
     - doorbell word index
   * - 03h
     - SQ_FETCH_ERROR
     - SQ number
   * - 04h
     - CQ_WRITE_ERROR
     - CQ number
   * - 05h
     - QCMD_DONE
     - {status, 0, op, qid}
   * - 06h
     - SQ_DELETED
     - SQ number
   * - 08h
     - CTRL_STOPPED
     - 0
   * - 09h
     - CTRL_CLEARED
     - 0
   * - 0Ah
     - CTRL_READY
     - 0
   * - 0Bh
     - MSIX_WRITE_ERROR
     - vector

Admin mailbox
~~~~~~~~~~~~~

Admin SQEs are fetched like I/O ones and wait in the mailbox, which holds as many
as Admin commands held under Configuration sizes gives. Firmware reads
the oldest through ADM_STATUS and ADM_SQE and removes it with ADM_POP. It posts the
completion at any later time by writing ADM_CPL_DW0 and then ADM_CPL_POST with the
slot that ADM_STATUS gave. The block writes the CQE to the admin CQ as for any
command. Posting a slot that does not hold an admin command waiting for completion
is a firmware error with undefined result. While the mailbox is full, admin SQ
fetch waits.

Admin data
~~~~~~~~~~

The data of admin commands (Identify data, log pages, feature data and the like)
passes through an 8 KiB data RAM. Firmware reads and writes the RAM through the
ADM_DATA window, and the block moves bytes between the RAM and host memory on the
host AXI4 master. Firmware resolves the command's PRP1, PRP2 and PRP lists itself.
To read a PRP list, it moves the list page into the RAM and reads the entries
through ADM_DATA.

A typical command that returns data to the host is served like this:

1. Write the data into the RAM through ADM_DATA.
2. For each host page of the transfer, write MOVE_HOST, MOVE_RAM and MOVE_LEN, and
   write MOVE_CTRL with bit 0 set.
3. Wait until MOVE_STATUS shows the move done (bit 16), by polling or through
   ``fw_irq`` with IRQ_MASK bit 2 set. Read the result in bits 2:0 and clear the
   done bit by writing 1 to it.
4. Post the completion with ADM_CPL_DW0 and ADM_CPL_POST.

A command that sends data to the block uses MOVE_CTRL bit 0 clear and reads the RAM
once the move is done.

A move copies MOVE_LEN bytes between host addresses MOVE_HOST to MOVE_HOST +
MOVE_LEN - 1 and RAM bytes MOVE_RAM to MOVE_RAM + MOVE_LEN - 1, byte for byte in
address order. MOVE_RAM bits 5:0 must equal MOVE_HOST bits 5:0. Firmware meets this
by placing each command's data in the RAM at the offset of PRP1 within its 64-byte
line, because every later PRP page starts on a line boundary. No byte of the RAM or
of host memory outside the two ranges is changed. The registers are copied when
MOVE_CTRL is written, so firmware may set up the next move while one runs. A write
to MOVE_CTRL while MOVE_STATUS shows busy is ignored.

The block checks a move before it starts. A move that fails a check touches
nothing, and ends at once with its result code. Otherwise the move runs and
ends with code 0, or with code 1 if any of its host reads or writes received an
error response. A move that got an error response still runs to its end, so the RAM
or host bytes it covers are then undefined.

.. list-table:: Move result (MOVE_STATUS bits 2:0)
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - done
   * - 1
     - a host read or write response other than OKAY
   * - 2
     - MOVE_LEN is 0, or MOVE_RAM + MOVE_LEN is greater than 8192
   * - 3
     - MOVE_RAM bits 5:0 differ from MOVE_HOST bits 5:0

Code 2 is checked before code 3. MOVE_STATUS bit 31 is set from the write of
MOVE_CTRL until the move ends, and bit 16 is set when it ends. A write to MOVE_CTRL
that starts a move clears bit 16. A move ends when
every host read of it has landed in the RAM, or when every host write of it has had
its write response.

A move is split into host bursts at every 4 KiB host address boundary. Host reads
use data read IDs (24 to 63), take IDs from the same pool as data reads of I/O
commands, and count against READ_CAP of the firmware window but against no tenant's
READ_CAP. All the bursts of a move may be in flight together. Host writes use ID 0
like every other write.

The CQE of an admin command is written after the write responses of its data. A
completion posted through ADM_CPL_POST waits in the block until no move is busy, so
its CQE write is issued after the write responses of every move started before the
post. Firmware must not post a completion before it starts the moves of that
command, or the order is not kept. The posted status is written to the CQE as
firmware gave it, whatever the move results were.

ADM_DATA is a window of 32-bit words onto the RAM, byte 4i + j of the RAM in bits
8j + 7 to 8j of word i. Byte lanes whose strobe is low keep their old value. An
access to ADM_DATA while a move is busy is held until the move ends. A held write
also holds every later access, and a held read every later read, so poll
MOVE_STATUS, not ADM_DATA, while a move runs. The RAM is not cleared by
reset.

Command processing
------------------

Arbitration and fetch
~~~~~~~~~~~~~~~~~~~~~

An SQ is eligible when it exists, is not being deleted or stopped, is not empty,
and its tenant holds fewer slots than its SLOT_QUOTA. The admin SQ is served first
whenever it is eligible. With weighted round robin, the urgent class is served
next, then high, medium and low in the proportion HPW + 1, MPW + 1 and LPW + 1
commands. With round robin every I/O SQ is one class. Inside a class the block
takes tenants with eligible SQs in round robin, then that tenant's SQs in round
robin, so the SQ count of a tenant does not raise its share.

One fetch reads up to 2^AB entries (at most 8, and AB = 7 means 8) of one SQ in one
read burst, ending at the tail, at the end of the queue, and at every 64-entry
boundary of the queue (which is a 4 KiB address boundary). Up to 16 fetches are in
flight. Entries of one SQ reach decode in SQ order, and entries of different SQs
in any order. Exact interleaving across SQs is free within these rules.

A read error response on a fetch stops that SQ: the entries of that burst are
dropped without completions, no more entries are fetched from it, and SQ_FETCH_ERROR
is raised. Other queues go on. Firmware recovers by deleting the SQ.

Each fetched command holds a slot from the moment it is fetched until its CQE
write response has returned. The block keeps one slot per tenant in reserve for
the command that follows a held first fused command, so a tenant whose first
fused commands fill its quota can still fetch their second halves.

Validation
~~~~~~~~~~

Admin SQEs go to the mailbox unchecked. Decode checks each I/O command in the order
below. The first failing check gives the completion status, and the command then
touches nothing else. Every status in this table is generic (SCT 0) and has DNR
set, except where noted.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Status
   * - 1
     - FUSE = 11b, or FUSE = 01b with an opcode other than Compare (05h)
     - Invalid Field in Command (02h)
   * - 2
     - FUSE = 10b that does not pair with a held first command (see Fused commands)
     - Command Aborted due to Missing Fused Command (0Ah), DNR clear
   * - 3
     - opcode is not Flush (00h), Write (01h), Read (02h), Write Uncorrectable (04h),
       Compare (05h), Write Zeroes (08h), Dataset Management (09h), Verify (0Ch) or Copy (19h)
     - Invalid Command Opcode (01h)
   * - 4
     - Flush with NSID FFFFFFFFh: accepted. Otherwise NSID is 0, above 32, the namespace is not VALID, or it belongs to another tenant than the SQ's
     - Invalid Namespace or Format (0Bh)
   * - 5
     - the namespace's format is not usable (see Namespace table)
     - Invalid Namespace or Format (0Bh)
   * - 6
     - PSDT is 11b
     - Invalid Field in Command (02h)
   * - 7
     - on a namespace with PI_TYPE 1 to 3: a Compare or Verify with PRACT set, or a Read, Write, Compare or Verify that is a Type 3 command with the reference tag check set or a Type 1 command with the reference tag check set whose initial reference tag differs from SLBA (see Protection information)
     - Invalid Protection Information (command specific, SCT 1h, 81h)
   * - 8
     - Read, Write, Compare, Verify, Write Zeroes or Write Uncorrectable with SLBA + NLB + 1 greater than NSZE
     - LBA Out of Range (80h)
   * - 9
     - Read, Write or Compare transferring more than 4 KiB times 2^MDTS bytes with the host (data, plus metadata when EXTENDED and the metadata is transferred)
     - Invalid Field in Command (02h)
   * - 10
     - Read, Write or Compare, or Dataset Management with AD set, with PSDT 00b and PRP1 bits 1:0 not zero
     - PRP Offset Invalid (13h)
   * - 11
     - Read, Write or Compare that transfers separate metadata (MD_BYTES > 0, EXTENDED = 0) with MPTR bits 1:0 not zero, or with PSDT 10b and MPTR bits 2:0 not zero
     - Invalid Field in Command (02h)

NLB is zero-based, so NLB = 0 transfers one block. A range that ends at block
NSZE - 1 is accepted and one that ends one block further is not.

Verify, Write Zeroes and Write Uncorrectable move no data with the host, so checks
9 to 11 do not apply to them.

On a namespace with PI_TYPE = 0, PRINFO (CDW12 bits 29:26) and the tag fields in
CDW2, CDW3, CDW14 and CDW15 are ignored, as NVM Command Set 1.3 (section 5.3)
states for a namespace not formatted with protection information. A command with
PRACT set on a namespace whose MD_BYTES equals the PI size transfers no metadata
with the host, so its transfer size in check 9 is the data alone and check 11 does
not apply.

Fused commands
~~~~~~~~~~~~~~

A first fused command (FUSE = 01b, Compare) is held in decode, with its slot, until
the next entry of its SQ arrives. It pairs with that entry when the entry has
FUSE = 10b, opcode Write, and the same NSID, SLBA and NLB. Otherwise the held first
completes with Missing Fused Command (DNR clear) and the entry is checked on its
own, so an unpaired second command also completes with Missing Fused Command. A
first fused command that was the last entry before the tail when it was fetched
completes with Missing Fused Command at once. A held first command completes with
Missing Fused Command when its SQ is deleted, and is dropped without a CQE on a
controller reset.

Both commands of a formed pair are checked as in the validation table, and the
first row below that applies gives the outcome. A pair that passes goes to its
namespace's admission queue as one command, with the Compare's slot first and the
Write's slot second, and is counted once with the Write's bytes and blocks.

Each command of a pair transfers its own host bytes, as its own PRINFO and the
Actions table of Protection information give them. When only the Write has PRACT
set on a namespace whose metadata is exactly the PI, the Compare therefore reads
its data and metadata from the host, and the Write reads its data only. The
Compare's media blocks are checked as the Compare's PRCHK asks, and after a match
the Write's blocks reach the media with PI generated from the Write's own CDW15
application tag and reference tag fields, as for a Write with PRACT set, so a later
Read returns the Write's data with that PI. The pair's statuses, locks and charge
are those of any fused pair. A pair that an SQ delete, a controller reset or a
shutdown aborts or cuts is stopped as one command, so both of its CQEs carry
Command Aborted due to SQ Deletion.

.. list-table::
   :header-rows: 1

   * - Condition
     - Compare
     - Write
   * - the Compare fails a check
     - its own status
     - Command Aborted due to Failed Fused Command (09h), DNR clear
   * - the Write fails a check
     - Command Aborted due to Failed Fused Command (09h), DNR clear
     - its own status
   * - NLB is greater than ACWU, or the range touches more than two lock granules
     - Atomic Write Unit Exceeded (generic 14h), DNR set
     - Atomic Write Unit Exceeded (generic 14h), DNR set
   * - otherwise
     - admitted as one command
     - admitted with the Compare

NVM Command Set 1.3 (section 2.1.3) allows a controller to abort a Compare and
Write larger than ACWU, or one that crosses an atomic boundary, with Atomic Write
Unit Exceeded. The block does so when the pair holds more than ACWU + 1 blocks, and
when it touches more than two lock granules, because the pair holds at most two
region locks. Lock granules are 2^GRANULE_SHIFT blocks counted from NABO, so the
range touches more than two of them when ((SLBA - NABO) mod 2^GRANULE_SHIFT) + NLB
+ 1 is greater than 2^(GRANULE_SHIFT + 1), with SLBA taken modulo 2^32.

Flush, Read and Write
~~~~~~~~~~~~~~~~~~~~~

Flush sends one media flush request for its namespace, or, with NSID FFFFFFFFh, one
for every namespace of the SQ's tenant with VALID set, whether or not its format is
usable, and completes after all responses.

A Read or Write transfers (NLB + 1) blocks. With EXTENDED set, each block's data and
metadata are adjacent in the host buffer (block 0 data, block 0 metadata, block 1
data, and so on) and the buffer is described by the data pointer. With separate
metadata, the data buffer is described by the data pointer and the metadata of all
blocks lies packed and contiguous from MPTR, or in the metadata SGL with PSDT 10b. The data pointer holds PRP1 and PRP2 when PSDT is
00b and the first SGL descriptor otherwise (see Scatter gather lists).

PRP1 gives the first page and its offset. If the transfer ends within that page,
PRP2 is not used. If it ends within the next page, PRP2 is that page's address. If
it needs more, PRP2 points to a PRP list. Each list entry is 8 bytes and names one
page. When a list page is full and more entries are needed, its last entry points
to the next list page. A PRP2 page pointer or list entry whose bits 11:0 are not
zero ends the command with PRP Offset Invalid. A PRP list pointer's bits 2:0 must
be zero, or the command ends with PRP Offset Invalid. Pages are 4 KiB.

Force Unit Access (CDW12 bit 30) and Limited Retry (CDW12 bit 31) are copied to
``med_req_fua`` and ``med_req_lr`` of every media request of the command.

A Write reads its data from host memory and writes it to the media. A Read reads the
media and writes the data to host memory. Host writes of a command may be issued
in any order and in any split that keeps the AXI rules. The host buffer bytes
outside the transfer are never written.

Scatter gather lists
~~~~~~~~~~~~~~~~~~~~

With PSDT 01b or 10b the data buffer of a Read, Write or Compare is described by a
scatter gather list (SGL), as the NVM Express Base Specification defines it. The
same holds for the host lists that Copy and Dataset Management read. The data
pointer (CDW6 to CDW9) then holds the first descriptor, SGL1. With PSDT 01b the
metadata is one contiguous buffer at MPTR, exactly as for PRPs. With PSDT 10b MPTR
holds the address of a 16-byte descriptor that starts the metadata SGL, so the
metadata may be scattered.

Every descriptor is 16 bytes. Bytes 7:0 hold the address, bytes 11:8 the length in
bytes, and byte 15 the SGL identifier, with the descriptor type in bits 7:4 and
the sub type in bits 3:0. In SGL1, CDW6 and CDW7 hold the address, CDW8 the length
and CDW9 bits 31:24 the identifier.

.. list-table:: Descriptors accepted
   :header-rows: 1

   * - Type
     - Name
     - Meaning to the block
   * - 0h
     - Data Block
     - the next Length bytes of the transfer are at Address
   * - 1h
     - Bit Bucket
     - the next Length bytes of a Read are discarded and never written to the host
   * - 2h
     - Segment
     - the list goes on with Length / 16 descriptors at Address, the last of which is a Segment or Last Segment descriptor
   * - 3h
     - Last Segment
     - the list ends with Length / 16 descriptors at Address, none of which is a Segment or Last Segment descriptor

The sub type must be 0h (Address) for every type. The descriptors of a list describe
the bytes of the transfer in order, from SGL1 (or the descriptor at MPTR) through
each segment in turn. SGL1 and the descriptor at MPTR may be of any of the four
types. A Data Block or Bit Bucket of length zero describes no bytes and is skipped.

The walker uses descriptors only as far as the transfer needs them, although it
may read further within a segment (see Host transfers). An SGL that describes
more bytes than the transfer is accepted, and the bytes and descriptors past the
end of the transfer are never used, so a fault in them is never reported.
An SGL that describes fewer bytes than the transfer is an error.

Checks
^^^^^^

Each descriptor is checked when the walker reaches it, in the order below, and the
first failing check ends the command with its status. A descriptor that the walker
does not reach is not checked. Every status is generic (SCT 0h) with DNR set,
except Data Transfer Error, whose DNR is clear.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Status
   * - 1
     - the read of the descriptor's segment returned an error response
     - Data Transfer Error (04h)
   * - 2
     - the type is 4h or above, or the sub type is 2h or above
     - SGL Descriptor Type Invalid (11h)
   * - 3
     - the sub type is 1h (Offset), which needs in-capsule data that the block does not have
     - SGL Offset Invalid (16h)
   * - 4
     - a Bit Bucket in a transfer from the host (Write, Compare, a host list)
     - SGL Descriptor Type Invalid (11h)
   * - 5
     - a Segment or Last Segment descriptor that is not the last descriptor of its segment
     - Invalid Number of SGL Descriptors (0Eh)
   * - 6
     - a Segment or Last Segment descriptor in a segment that a Last Segment descriptor points to
     - Invalid SGL Segment Descriptor (0Dh)
   * - 7
     - a Segment or Last Segment descriptor whose length is zero or not a multiple of 16, or whose address bits 2:0 are not zero
     - Invalid SGL Segment Descriptor (0Dh)
   * - 8
     - a Data Block or Bit Bucket that is the last descriptor of a segment that a Segment descriptor points to
     - Invalid SGL Segment Descriptor (0Dh)
   * - 9
     - the list ends while bytes of the transfer are left (the last descriptor of a last segment, or a Data Block or Bit Bucket in SGL1 or at MPTR, is used up)
     - Data SGL Length Invalid (0Fh), or Metadata SGL Length Invalid (10h) for the metadata SGL

An SGL error is found during the transfer, like PRP Offset Invalid, so the rules of
Errors during data transfer apply. The command completes with the status of its
first failing piece in LBA order, and host bytes that earlier pieces of a Read wrote
stay written. Within one piece the first error of the data SGL wins over any error
of the metadata SGL.

Limits
^^^^^^

.. list-table::
   :header-rows: 1

   * - Item
     - Limit
   * - Data Block and Bit Bucket length
     - 0 to 2^32 - 1 bytes, at any byte address
   * - Descriptors in a segment
     - up to 2^28 (the largest Length field)
   * - Segments in a list
     - no limit
   * - Segment address, and MPTR with PSDT 10b
     - bits 2:0 zero (qword aligned). A descriptor may then cross a 64-byte line, and the walker joins its halves
   * - Descriptor types
     - Keyed Data Block, Transport Data Block and vendor specific descriptors are refused (check 2)

Host transfers
^^^^^^^^^^^^^^

Each Data Block is cut at every 4 KiB host address boundary and at piece edges. Each
part is one host read for a Write or Compare, or one or more write bursts for a Read,
with AxADDR and the strobes of the first and last beat marking exactly the described
bytes. Bytes of a Read that fall in a Bit Bucket are read from the media and checked
like every other byte, and no host write is made for them.

The data of a Write or Compare is packed into the buffer in transfer order, so a
Data Block may start and end at any byte address and have any length, down to one
byte. A host read whose bytes do not fill whole 64-byte lines of the transfer on
their own is a packed read: its Data Block part starts or ends inside a line of the
transfer (other than at the transfer's first or last byte), or its address and its
place in the transfer differ in bits 5:0. Each packed read counts the lines of the
transfer that its bytes fall in, up to three, and the counts of the packed reads
outstanding never exceed 15. So up to 15 reads of small Data Blocks, or five reads
that each span three lines or more, are in flight at once. Other reads, among them
every read of a PRP transfer and of Data Blocks that fill whole lines, are limited
only by the data read IDs, READ_CAP and the 24 data reads that one tenant may
have in flight. The metadata SGL is packed in the same way.

PRP list entries are read with IDs 16 to 19, one 64-byte line a read. The block
reads a line when the transfer first needs one of its entries, and while it takes
the entries of that line it may read the next line of the same list page, if the
command uses an entry of it or its chain entry. A list line may therefore be read
before the transfer reaches it, and read again later, but no line past the
command's last list entry is read, and a list page is read only after the chain
entry that points to it has been read.

Descriptors are fetched with IDs 20 to 23, one read per ID, so up to four SGLs
are walked at once and a segment fetch of one command does not hold back the
descriptors of another. Each read is a burst of 1 to 64 whole 64-byte lines. It
starts at the line holding the next descriptor that the walker needs, or at the
line after it for the upper half of a descriptor whose lower half ended the read
before. It ends at the line holding the segment's last byte or at the last line of
its 4 KiB page, whichever comes first, so no read crosses a 4 KiB boundary or runs
past its segment. The walker reads the next burst when it needs a line that it has
not read, and reads a segment only after it has taken the Segment or Last Segment
descriptor that points to it. When a read ends at the last line of a page and its
segment goes on into the next page, the walker reads the next page at once, from
its first line to the segment's last line or to the line before the first line of
that read, whichever comes first. The first read after the walker takes up a list
again without the lines it read before, either at its kept place or from SGL1 (or
MPTR) for a piece that does not start where the list's last piece ended, is at most
4 lines long, unless an earlier piece of the list failed, and so is a read of the
next page that follows it at once.

.. list-table:: Descriptor reads of one segment
   :header-rows: 1

   * - Segment
     - Reads
   * - 4 KiB at the start of a page, walked from its first descriptor
     - one read of 64 lines
   * - 4 KiB starting at byte FC0h of a page, walked from its first descriptor
     - one read of 1 line, then at once one read of 63 lines of the next page
   * - 4 KiB starting at byte FC8h of a page, walked from its first descriptor
     - one read of 1 line, then at once one read of 63 lines of the next page, then
       one read of the next page's last line
   * - One descriptor at byte 38h of a page
     - one read of 2 lines
   * - One descriptor at byte FF8h of a page
     - one read of 1 line, then one read of 1 line
   * - 32 descriptors at byte 800h of a page, of which the transfer uses the first
     - one read of 8 lines
   * - 4 KiB at the start of a page, taken up again at byte 400h without the lines
       read before
     - one read of 4 lines, then one read of 44 lines when the walk goes past them

A line may hold bytes outside the segment, which are read and ignored. Lines read
past the last descriptor that the transfer uses are never used. An error response
on a line is reported only when the walker reaches a descriptor with bytes in that
line. A descriptor whose halves come from two reads takes each half from its own
read, and the response of each read decides for the bytes of its half. The walker keeps
its place in each list between the pieces of a command, and may keep the lines it
has read. Whether it reads a line again when a piece starts is free, so a
descriptor line may be read more than once per command, and where a line is read
more than once, the read from which the walker takes a descriptor decides whether
that descriptor meets an error response. The order of descriptor reads among
commands is free. A Read piece with separate metadata is walked in parts, each the
metadata of as many whole blocks as fit in 512 bytes (512 / MD_BYTES blocks,
rounded down) followed by the data of the same blocks, so the descriptor reads of
its two lists interleave. A Read with PRACT set whose metadata is exactly the PI
moves no metadata and is walked in one part. When a part of a list fails, the later
parts of that list are still walked, each again from SGL1 (or from the descriptor
at MPTR). Their descriptor reads may go past a failure that a second read does not
meet, and neither their segments nor their failures have any effect.

Verify
~~~~~~

Verify (0Ch) reads SLBA to SLBA + NLB from the media and checks it, as NVM Command
Set 1.3 (section 3.3.5) states. It uses CDW12 (NLB 15:0, PRINFO 29:26, FUA 30,
LR 31) and, for the protection checks, CDW2, CDW3, CDW14 and CDW15 as a Read does.
No byte is read from or written to host memory for it, and PRP1, PRP2 and MPTR are
ignored.

The protection settings of a Verify piece, and those of a Copy source read, are
written into the media port's table at most 16 cycles after they are ready, and a
Verify piece's lock is requested after that. Each such setting holds back the data
mover's intake of pieces from the tracker for at most one cycle.

Verify is split into pieces exactly like a Read, at lock granules and at 64 KiB of
block data, and each piece is admitted on its own and charged like a Read piece.
Each piece takes a shared lock and sends one media read request (op 1) with the
piece's first block and count, and ``med_req_fua`` and ``med_req_lr`` from the
command. Pieces of one command are issued in LBA order. The data mover's buffer is
not used, so a Verify piece waits for no buffer credit.

Each landed block is handled as a Read handles it, and the command completes with
the status of its lowest failing block in LBA order, or success:

.. list-table::
   :header-rows: 1

   * - Block as it lands
     - Status
   * - flagged uncorrectable
     - Unrecovered Read Error (media error 81h)
   * - flagged deallocated, DULBE set
     - Deallocated or Unwritten Logical Block (media error 87h)
   * - flagged deallocated, DULBE clear
     - none, and the block is not checked
   * - fails a check that PRCHK asks for (PI_TYPE 1 to 3)
     - the Guard, Application Tag or Reference Tag error of Check errors
   * - otherwise
     - none

A media response other than OK maps to a status as in the media response table.
After a failure the pieces of the command that were not yet requested from the
rate limiter are not run, as for a Read.

Write Zeroes, Write Uncorrectable and Dataset Management
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These commands change blocks without moving data with the host. Each one raises
the namespace barrier, sends its media requests while no other piece of the
namespace is at the media, and lowers the barrier after the last response. The one
exception is a Write Zeroes that generates protection information, which runs as
a Write (see Write Zeroes with PRACT below). The fields that they use are the
following.

.. list-table::
   :header-rows: 1

   * - Command
     - Field
     - Use
   * - Write Zeroes (08h)
     - CDW10, CDW11
     - SLBA
   * -
     - CDW12 15:0, 25, 29:26, 30, 31
     - NLB, DEAC, PRINFO, FUA, LR
   * -
     - CDW14, CDW15, and CDW2 15:0 and CDW3 with the 32b Guard
     - ILBRT, LBAT and LBATM, used only with PRACT set (see Protection information)
   * - Write Uncorrectable (04h)
     - CDW10, CDW11
     - SLBA
   * -
     - CDW12 15:0
     - NLB
   * - Dataset Management (09h)
     - CDW10 7:0
     - NR, the number of ranges minus one
   * -
     - CDW11 0, 1, 2
     - IDR, IDW and AD (deallocate)
   * -
     - PRP1, PRP2
     - the range list, (NR + 1) x 16 bytes

Other bits of CDW10 to CDW15 are ignored. The media requests of each command are
these:

.. list-table::
   :header-rows: 1

   * - Command
     - Requests
     - ``op``
     - ``slba``, ``nlb``
     - ``fua``, ``lr``, ``deac``
   * - Write Zeroes, PRACT clear or PI_TYPE 0
     - one
     - 4
     - SLBA, NLB
     - FUA, LR and DEAC of CDW12
   * - Write Zeroes, PRACT set and PI_TYPE 1 to 3
     - one write (op 2) per piece
     - 2
     - the piece's blocks
     - FUA, LR and DEAC of CDW12
   * - Write Uncorrectable
     - one
     - 5
     - SLBA, NLB
     - 0, 0, 0
   * - Dataset Management with AD set
     - one per 65,536 blocks of each range, in range order
     - 6
     - see below
     - 0, 0, 0
   * - Dataset Management with AD clear
     - none
     -
     -
     -

A Write Zeroes with PRACT clear, or on a namespace with PI_TYPE 0, ignores PRCHK
and the tag fields, and its zeroed blocks get zero metadata, PI included.

Dataset Management reads its range list only when AD is set. IDR, IDW and the
context attributes of the ranges are hints, and the block ignores them, so with AD
clear the command completes with success at once. The list is read from PRP1 and,
when it crosses into the next page, PRP2 (a page pointer, never a list). As for a
Copy, the list is read by a list piece that is issued before the command's own
piece is requested from the rate limiter, and the own piece is requested only once
the list has landed in the buffer and its ranges have been checked. The list piece
is the command's first issued
piece (see SQ deletion), and the list stays in the buffer under the tenant's
CREDIT_CAP until the command completes. A command whose list fails to land or
fails its range checks gives the list back when it completes, without a media
request.
Each range is 16 bytes, fields least significant byte first:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 3:0
     - context attributes, ignored
   * - 7:4
     - LLB, length in blocks (one-based, 0 is an empty range)
   * - 15:8
     - SLBA

Every range is checked before the barrier is raised, and before the command's own
piece is requested. If any range has SLBA + LLB greater than NSZE (computed without
overflow), the command completes with LBA Out of Range (80h, DNR set), sends no
media request and raises no barrier. A host error while the list is read completes
it with Data Transfer Error, and a bad PRP2 offset with PRP Offset Invalid, also
without a media request and without a barrier. Otherwise range r
sends deallocate requests that start at its SLBA and each cover the next 65,536
blocks (``nlb`` = 65535) or what is left of the range, so a range of L blocks takes
ceil(L / 65536) requests, and an empty range takes none.

A Write Zeroes that runs under the barrier, and a Write Uncorrectable, send their
one request with the command's media tag. The deallocate requests of a Dataset Management command are sent in
range order, and up to 16 of them can be outstanding at once. Each has a tag of
its own: one is the command's media tag, and the others are spare media tags that
the block takes for one request and returns after its response. At most 15 spares
are held at once, in one pool for all namespaces. A namespace whose next request
is ready takes a free spare in round robin with the other namespaces that have one
ready, so while k namespaces deallocate, each gets about 15/k spares as they come
back, whatever its tenant. Every namespace can also keep one request out on the
command's own tag, so spares held by others never stop it. The backend may
answer them in any order, and the deallocate requests of one command may take
effect in any order, because no other piece of the namespace reaches the media
while they run.

Once a response other than OK has been taken, no further request of the command
is sent. The command waits for the responses of the requests already sent and
completes with the status of the first response other than OK, in the order in
which the responses were taken (media response table). Requests that were
answered OK keep their effect, so after a failure a range later in the list can
already be deallocated while an earlier one is not.

The backend must give a later read of the blocks the result below. A Write makes
a block written again and clears every flag.

.. list-table::
   :header-rows: 1

   * - Last request on the block
     - Media read of the block
     - Read command on the block
   * - Write zeroes
     - zero data and zero metadata, no flag
     - zero data, zero metadata. PI is checked as PRCHK asks against the zero PI, like any written block
   * - Write uncorrectable
     - ``uncorr`` set
     - Unrecovered Read Error (81h)
   * - Deallocate
     - ``dealloc`` set
     - READ_PATTERN and zero metadata with DULBE clear, Deallocated or Unwritten Logical Block (87h) with DULBE set

Note that a zeroed block's PI is all zero, so for example a Read with the Guard
check on a 32b Guard namespace fails with a Guard error, while with the 16b Guard
the zero Guard matches the zero data and a Reference Tag check fails unless the
block's reference tag is 0. DEAC is passed to the backend as a hint that it may
free the space, and changes nothing that a read returns.

Write Zeroes with PRACT
^^^^^^^^^^^^^^^^^^^^^^^

A Write Zeroes with PRACT set on a namespace with PI_TYPE 1 to 3 writes its blocks
with generated protection information, as NVM Command Set 1.3 (sections 3.3.8 and
5.3) asks. It raises no barrier and sends no write zeroes request. It runs as a
Write of SLBA to SLBA + NLB whose data comes from the block itself, so nothing is
read from or written to host memory, and PRP1, PRP2 and MPTR are ignored.

The command is split into pieces exactly like a Write, at lock granules and at
64 KiB of block data, and each piece is admitted and charged like a Write piece
(see Token buckets). A piece takes no buffer credit. It takes the exclusive lock of
its granules at once, and on the grant sends one media write request (op 2) with
the piece's first block and count, FUA, LR and DEAC of CDW12 in ``med_req_fua``,
``med_req_lr`` and ``med_req_deac``. Its data follows on the write stream like a
Write's, at one beat a cycle. Every block carries these bytes:

.. list-table::
   :header-rows: 1

   * - Bytes of the block
     - Value
   * - data
     - zero
   * - metadata ahead of the PI
     - zero
   * - Guard
     - the Guard of the zero data and the zero metadata ahead of the PI
   * - Application Tag
     - LBAT (CDW15 bits 15:0)
   * - Reference Tag
     - the reference tag of block i as for a Write (see Protection information on
       the data streams), so SLBA + i for Type 1, ILBRT + i for Type 2, and ILBRT
       for Type 3

PRCHK and LBATM are ignored, as for any Write with PRACT set. The command
completes after every piece's media response, with the status of its lowest
failing piece as for a Write, so a WRITE_FAULT response gives Write Fault and
leaves the blocks of that piece as the backend left them.

A zero piece needs neither host data nor buffer credit, so only the admission
window would limit how many of them wait on the media write stream, where data goes
in request order. To keep such a flood from delaying the writes of other tenants, a
tenant has at most one zero piece between its request to the rate limiter and the
last beat of its data on the write stream. The next zero piece of that tenant, in
any of its namespaces, is requested after that beat. When the command of the
earlier piece is aborted for SQ deletion before that piece is issued, the piece
never reaches the write stream, and the next one may be requested once the abort is
decided, without waiting for the rate limiter to admit and drop the earlier one. A
write piece of another tenant therefore waits on the write stream behind at most
one zero piece of each tenant, which is 1,024 beats for a 64 KiB piece. The rule
also runs the zero pieces of one tenant one at a time, so a Write Zeroes with PRACT
moves somewhat slower than the write stream, and a zero piece that waits for tokens
in a Hard namespace holds back the tenant's zero pieces in its other namespaces.

DEAC keeps its meaning as a hint. A backend that sees ``med_req_deac`` set on a
write request may store the blocks in any form, but a later read must return the
data and metadata written. A later Read of the blocks returns zero data, zero
metadata ahead of the PI and the PI above, and its checks pass for any PRCHK
whose fields agree with what was written (the same LBAT under the Read's mask,
and for Type 2 the same ILBRT, offset by the block's distance from SLBA).

Namespace barrier
^^^^^^^^^^^^^^^^^

A barrier command goes through its namespace's queue and admission like any other
command and is one piece. Once admitted, it raises the barrier of its namespace,
before any piece of a later command of the namespace starts. From then, no piece
of the namespace takes a lock until the barrier is lowered, pieces that already
hold a lock run to the end of their media access, and the command's media requests
are sent once no piece of the namespace holds a lock. The barrier is lowered after
the last response, and the pieces that were held then take their locks in the
order in which they asked.

A Dataset Management command with AD set is admitted only once its range list has
landed and every range has passed the NSZE check. One whose list fails to land or
fails the check raises no barrier, and neither does one with AD clear.

A piece asks for its lock when its media access is about to start: a Read once it
has buffer credit, a Verify piece shortly after it is issued, and a Write, Compare or fused
pair once its host data has landed. Commands that arrive after the barrier command
still start and take buffer credit, but their pieces wait for the barrier before
the media. A command that was submitted before the barrier command can therefore
reach the media after it, and one submitted after it can't reach the media before
it. Each piece of another command is seen by the barrier command whole or not at
all, and sees the barrier command whole or not at all. For this rule each source
read of a Copy is a piece of its own. A Copy destination piece reads its sources
one after another, each under its own lock, so a barrier command raised between
two of them runs between them, and the destination piece then holds the data of
some source blocks from before the barrier command and of others from after it.

A piece that spans two lock granules and holds its first lock when the barrier is
raised takes its second lock and finishes before the barrier command's requests.
For example, with granules of 8 blocks and no atomic boundaries, a Write of LBA 4
to 11 that holds the lock of LBA 0 to 7 when a deallocate raises the barrier
completes, and the deallocate runs after it.

A second barrier command of the same namespace is not admitted until the first has
lowered its barrier. A barrier of another namespace holds no piece of the
namespace. The range reads of every Dataset Management command, for its check and
for its deallocation, share one reader that serves the namespaces in turn, one
range each. A range read takes about 11 cycles, so while k namespaces check or
deallocate, each of their range reads can take up to about 11k cycles, and a
deallocation lasts that much longer under its barrier.

Protection information
~~~~~~~~~~~~~~~~~~~~~~

A namespace with PI_TYPE 1 to 3 keeps protection information (PI) in the last bytes
of each block's metadata: 8 bytes with the 16b Guard (GUARD32 = 0) and 16 bytes
with the 32b Guard. Any metadata ahead of the PI belongs to the host. Each field is
stored most significant byte first.

.. list-table:: PI layout
   :header-rows: 1

   * - Format
     - Bytes 0 to 1
     - Bytes 2 to 3
     - Bytes 4 to 5
     - Bytes 6 to 7
     - Bytes 8 to 15
   * - 16b Guard
     - Guard
     - Application Tag
     - Reference Tag (32 bits)
     - Reference Tag
     - not present
   * - 32b Guard
     - Guard (32 bits)
     - Guard
     - Application Tag
     - Reference Tag (80 bits)
     - Reference Tag

The 32b Guard format has no storage tag, so its 80-bit Storage and Reference Space
is all reference tag. The Guard covers the block's data bytes in order, followed by
the metadata bytes ahead of the PI.

.. list-table:: Guard
   :header-rows: 1

   * - Format
     - CRC
     - Polynomial
     - Initial value
     - Reflected
     - Final XOR
     - Check value of ASCII 123456789
   * - 16b Guard
     - CRC-16 T10-DIF
     - 8BB7h
     - 0000h
     - no
     - 0000h
     - D0DBh
   * - 32b Guard
     - CRC-32C
     - 1EDC6F41h
     - FFFFFFFFh
     - input and output
     - FFFFFFFFh
     - E3069283h

With the 32b Guard, 4 KiB of 00h gives 98F94189h and 4 KiB of FFh gives 25C1FE13h.

Command fields
^^^^^^^^^^^^^^

PRINFO is CDW12 bits 29:26: PRACT (bit 29), then the Guard check (28), the
Application Tag check (27) and the Reference Tag check (26). CDW15 holds the
application tag (bits 15:0) and its mask (bits 31:16). A mask bit of 0 leaves that
tag bit out of the check. The initial reference tag is CDW14 with the 16b Guard.
With the 32b Guard it is 80 bits wide, with CDW2 bits 15:0 as its most significant
16 bits, then CDW3, then CDW14 as its least significant 32 bits.

A Type 1 command with the reference tag check set must carry an initial reference
tag equal to SLBA bits 31:0 (16b Guard) or to SLBA extended with zeros to 80 bits
(32b Guard), or it fails check 7 of the validation table. A Type 3 command with the
reference tag check set always fails check 7, because Type 3 has no computed
reference tag.

The reference tag of block i of a command (i = 0 for SLBA) is the initial reference
tag plus i, modulo 2^32 or 2^80, for Types 1 and 2. For Type 3 it is not computed.
On a Write that generates PI, a Type 3 block is given the initial reference tag
unchanged.

Actions
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Command
     - PRACT
     - MD_BYTES
     - Host transfer
     - Action on each block
   * - Write
     - 0
     - any
     - data and metadata
     - the PI from the host is checked as PRCHK asks and written as received
   * - Write
     - 1
     - PI size
     - data only
     - PI is generated (Guard, CDW15 application tag, reference tag) and written, and PRCHK is ignored
   * - Write
     - 1
     - larger than PI
     - data and metadata
     - the PI part is replaced by generated PI without a check, and PRCHK is ignored
   * - Read
     - 0
     - any
     - data and metadata
     - the PI from the media is checked as PRCHK asks and returned
   * - Read
     - 1
     - PI size
     - data only
     - the PI from the media is checked as PRCHK asks and not returned
   * - Read
     - 1
     - larger than PI
     - data and metadata
     - the PI from the media is checked as PRCHK asks and returned
   * - Compare
     - 0
     - any
     - data and metadata
     - the PI from the media is checked as PRCHK asks. Metadata is compared without the PI
   * - Compare
     - 1
     - any
     - none
     - refused by check 7
   * - Verify
     - 0
     - any
     - none
     - the PI from the media is checked as PRCHK asks
   * - Write Zeroes
     - 0
     - any
     - none
     - zero metadata, PI included, is written and PRCHK is ignored
   * - Write Zeroes
     - 1
     - any
     - none
     - zero data and zero metadata ahead of the PI are written with generated PI (Guard, CDW15 application tag, reference tag), and PRCHK is ignored
   * - Copy
     - PRINFOR, PRINFOW
     - any
     - source descriptors only
     - the read part acts as a Read with PRINFOR, the write part as a Write with PRINFOW

Verify with PRACT set is refused by check 7, as for Compare. Copy is specified in
Copy.

The checks of a block are the following. The Guard check fails when the stored
Guard differs from the Guard computed over the block. The Application Tag check
fails when (stored application tag XOR CDW15 bits 15:0) AND CDW15 bits 31:16 is not
zero. The Reference Tag check fails, for Types 1 and 2 only, when the stored
reference tag differs from the block's reference tag (32 or 80 bits).

Every check of a block is off, whatever PRCHK says, when its stored application tag
is FFFFh and PI_TYPE is 1 or 2, or when its stored application tag is FFFFh, its
stored reference tag is all ones (32 or 80 bits) and PI_TYPE is 3.

Check errors
^^^^^^^^^^^^

A command with a failing block completes once, with the status of the lowest
failing block in LBA order. Within that block the Guard error is reported first,
then the Application Tag error, then the Reference Tag error. All three are media
and data integrity errors (SCT 2h) with DNR clear.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - Guard
     - End-to-end Guard Check Error (82h)
   * - Application Tag
     - End-to-end Application Tag Check Error (83h)
   * - Reference Tag
     - End-to-end Reference Tag Check Error (84h)

Data on a failing block
^^^^^^^^^^^^^^^^^^^^^^^

The bytes that reach the media on a failing Write, and the host on a failing Read
or Compare, are given here with the data mover's protection streams. Until then the
general rules of Errors during data transfer apply.

Protection engine
^^^^^^^^^^^^^^^^^

Each PI stream of the data mover passes through one protection engine
(``fxn_pi``). The engine sees logical blocks in media format, one block after
another with no gap needed. A block of B data bytes (512 or 4096, from
``lba_4k``) and M metadata bytes (``md_bytes``) takes n = B/64 beats. Beat k
carries data bytes 64k to 64k+63, byte i in bits 8i+7:8i. Its metadata lane
carries metadata bytes 8(k - n + M/8) to 8(k - n + M/8) + 7 for k of n - M/8 or
more, byte j in bits 8j+7:8j, and is zero on the other beats, so the metadata
rides the last M/8 beats and the PI follows the bytes it covers. Note that this
is not the packet format of the media port.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Notes
   * - ``in_valid``, ``in_ready``
     - in/out
     - 1
     - input handshake. ``in_ready`` is low in reset and in the first cycle after it
   * - ``in_data``, ``in_meta``
     - in
     - 512, 64
     - data beat and metadata lane
   * - ``in_first``, ``in_last``
     - in
     - 1 each
     - beat 0 and beat n - 1 of a block
   * - ``in_ctl``
     - in
     - ``pi_ctl_t``
     - settings of the block, constant over its beats
   * - ``in_user``
     - in
     - type parameter
     - carried to ``out_user`` unchanged
   * - ``out_valid``, ``out_ready``
     - out/in
     - 1
     - output handshake. ``out_ready`` may drop at any beat
   * - ``out_data``, ``out_meta``, ``out_first``, ``out_last``, ``out_user``
     - out
     - as the inputs
     - the beat after processing
   * - ``out_err``
     - out
     - ``pi_err_t``
     - guard, app and ref_tag flags, valid on a block's last beat and zero on the others

``in_ctl.mode`` selects one of three actions. PI_PASS sends every beat unchanged
with ``out_err`` zero. PI_INSERT replaces the PI bytes with the computed Guard,
``app_tag`` and ``ref_tag`` (its low 32 bits with the 16b Guard), leaves every other
byte unchanged and keeps ``out_err`` zero, which serves both insert and replace.
PI_CHECK sends every beat unchanged and sets the flags of ``out_err`` on the last
beat as the checks above state, with ``chk_guard``, ``chk_app`` and ``chk_ref`` as
PRCHK, ``app_tag`` and ``app_mask`` as CDW15, ``ref_tag`` as the block's reference
tag and ``pi_type`` as PI_TYPE. With PI_INSERT or PI_CHECK, ``md_bytes`` must hold
the PI.

The engine takes one beat a cycle, including back-to-back blocks of 512 + 64
bytes. A beat accepted in cycle t is presented on the output in cycle t + 6 when
``out_ready`` has stayed high. The exception is PI_INSERT with the 32b Guard,
whose PI starts on beat n - 2: that beat is presented no earlier than cycle
t_last + 5, where t_last is the cycle in which the block's last beat was accepted,
and the beats behind it wait with it. Assertions check both handshakes, the
position of ``in_first`` and ``in_last`` against the block length, settings that
stay constant over a block, and ``md_bytes`` against the PI size.

Synthesized alone at the slow corner, the engine is 20,842 cells with 4,424
registers and meets 2,222 ps with 142 ps to spare by the synthesis estimate. Its
longest path is the stall enable from ``out_ready`` to the stage registers.

Errors during data transfer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Completion status
   * - A PRP2 page pointer, list pointer or list entry with a bad offset
     - PRP Offset Invalid (generic 13h), DNR set
   * - Error response on a data, metadata or PRP list read, or on a data write
     - Data Transfer Error (generic 04h)
   * - Media response WRITE_FAULT or UNRECOVERED_READ
     - media error status as in the media status table
   * - A read block flagged uncorrectable
     - Unrecovered Read Error (media error 81h)
   * - A read block flagged deallocated, DULBE set
     - Deallocated or Unwritten Logical Block (media error 87h)
   * - A read block flagged deallocated, DULBE clear
     - none. Data byte i of the block is byte (i mod 4) of READ_PATTERN, counting from its least significant byte, and the block's metadata is zero

Data Transfer Error, the media statuses, Internal Error, and the abort statuses
(SQ Deletion, Failed Fused, Missing Fused) have DNR clear. After an error the rest
of the command is cancelled and the command completes
once, with the status of its first failing piece in LBA order. On a failed Read,
host bytes of blocks before the first failing block hold their data, and bytes of
the failing block and later blocks are undefined. On a failed Write, blocks of
pieces that were written hold new data and the others keep old data.

Protection information on the data streams
------------------------------------------

The data mover checks or generates PI on every media stream at full rate, with the
fields, checks and statuses of Protection information. Each block is given the
reference tag below, where i is the block's index in the command (0 for SLBA).

.. list-table::
   :header-rows: 1

   * - PI_TYPE
     - Reference tag of block i
   * - 1
     - SLBA + i, in as many low bits as the reference tag holds
   * - 2
     - the initial reference tag + i (CDW14, with CDW2 bits 15:0 and CDW3 above it
       for the 32b Guard)
   * - 3
     - the initial reference tag on a generating Write, and not checked otherwise

Writes
~~~~~~

With PRACT set, the block writes a Guard computed over the data and the metadata
ahead of the PI, the Application Tag and the Reference Tag into the PI of every
block, and ignores PRCHK. This inserts the PI when MD_BYTES equals the PI size,
because the host then transfers no metadata, and it replaces the PI that the host
sent when MD_BYTES is larger. With PRACT clear, the PI from the host is checked as
PRCHK asks and written unchanged.

A write piece whose blocks include one that fails a check is still streamed to the
media in full, with ``tuser_abort`` on its last beat, so the backend discards it
and every block of the piece keeps its old data. The command completes with the
status of its lowest failing block. Other pieces of the command follow the rules
of a failed Write.

Reads, Compare and Verify
~~~~~~~~~~~~~~~~~~~~~~~~~

Blocks are checked as PRCHK asks when they arrive from the media, whatever PRACT
says. A failing block is handled like a block flagged uncorrectable. Host bytes of
blocks before the lowest failing block of the command hold their data, and the
command completes with that block's status. A block flagged uncorrectable, or
deallocated with DULBE set, is not checked and reports its media status.

A deallocated block read with DULBE clear is not checked either. It was never
written with PI, so it has none to check: the block returns the read pattern and
zero metadata, exactly as in a namespace without PI. Checking it would turn every
read of unwritten space into a Guard error. A host that checks PI itself must
treat an all-zero PI as unwritten.

What reaches the host depends on PRACT and the metadata size. With PRACT set and
MD_BYTES equal to the PI size, the PI is stripped and no metadata is written to
the host. In every other case all metadata, PI included, is written to the host.

Compare
~~~~~~~

The data mover's Compare engine (``fxn_dmov_cmp``) ends every Compare and
Compare-and-Write piece. It starts a piece once host landing has reported the
piece's host regions and the media port has reported the outcome of its media
read, and once every media line taken before that outcome has been written to the
buffer. The media port sends the engine a copy of the PEV_MEDIA_DONE event of each
Compare and Compare-and-Write read (``cmp_evt``), and still sends the original to
the tracker.

The host compare region is streamed in media format by the media write aligner,
which takes write go and Compare starts in turn. The engine reads the media region
line by line on the host-out read port, which it shares with host-out in round
robin, and compares the two streams. Every data byte is compared, and every
metadata byte except the PI when PI_TYPE is not 0. Only the blocks ahead of the
lowest failing block of the media read are compared.

The engine then sends PEV_CMP_DONE with the first outcome that applies:

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
     - ``blk``
   * - the host landing failed
     - the host landing status
     - 0
   * - a compared block differs
     - Compare Failure (media error, 85h)
     - the first differing block
   * - the media read failed
     - the status of PEV_MEDIA_DONE
     - the block of PEV_MEDIA_DONE
   * - otherwise
     - success
     - 0

With the event, the engine frees the range that ``dmov_cmp_free`` gives. After a
matching Compare-and-Write it keeps the write region, which the media write stream
sends and frees at write go. A piece whose host landing failed has no media read.
The engine starts it on the landing strobe alone, compares nothing and reports the
landing status.

Synthesized alone at the slow corner, the engine is 24,122 cells with 6,226
registers and meets 2,222 ps with 17 ps to spare by the synthesis estimate. Its
longest path runs from the landing status table through the dispatch decision to
``go_valid``.

Copy
----

A Copy (opcode 19h) reads one or more source ranges of its namespace and writes
them, one after another in descriptor order, into one contiguous destination range
of the same namespace. The host describes the source ranges in a list in host
memory, which the block fetches through PRP1 and PRP2 like a Write's data.
Descriptor formats 0h and 1h are supported, with up to 128 source ranges.

Command fields
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - CDW10, CDW11
     - 63:0
     - SDLBA, the first destination block
   * - CDW12
     - 7:0
     - NR, the number of source ranges minus one
   * - CDW12
     - 11:8
     - DESFMT, the descriptor format (0h or 1h)
   * - CDW12
     - 15:12
     - PRINFOR, protection settings of the source reads (PRACT in bit 15, then the Guard, Application Tag and Reference Tag checks)
   * - CDW12
     - 29:26
     - PRINFOW, protection settings of the destination write, laid out as PRINFO of a Write
   * - CDW12
     - 30, 31
     - FUA and LR
   * - CDW14, CDW2, CDW3
     -
     - initial reference tag of the destination, as a Write's (CDW2 and CDW3 only with the 32b Guard)
   * - CDW15
     - 15:0, 31:16
     - application tag and mask of the destination
   * - PRP1, PRP2
     -
     - the source range list, (NR + 1) x 32 bytes with format 0h or (NR + 1) x 40 bytes with format 1h

Every other field (DTYPE, DSPEC, STCW, CDW13, MPTR) is ignored. PRINFOR bit 15
(PRACT) is also ignored, because the source data never reaches the host.

Each entry of the list holds one source range. Multi-byte fields are little endian,
except the 80-bit reference tag of format 1h, whose most significant byte is byte
26 and least significant byte is byte 35. Bytes that the table does not name are
ignored.

.. list-table:: Source range entry
   :header-rows: 1

   * - Field
     - Format 0h (32 bytes)
     - Format 1h (40 bytes)
   * - SLBA, first source block
     - bytes 15:8
     - bytes 15:8
   * - NLB, source blocks minus one
     - bytes 17:16
     - bytes 17:16
   * - ELBT, expected initial reference tag
     - bytes 27:24 (32 bits)
     - bytes 35:26 (80 bits)
   * - ELBAT, expected application tag
     - bytes 29:28
     - bytes 37:36
   * - ELBATM, expected application tag mask
     - bytes 31:30
     - bytes 39:38

Checks
~~~~~~

Decode makes checks 1 to 6 of the validation table on a Copy, then the checks
below in this order. Checks 8, 9 and 11 of that table do not apply to a Copy.
The first failing check gives the completion status, with DW0 = 0, and the Copy
then touches nothing else.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Status
   * - C1
     - DESFMT is not 0h or 1h, or PI_TYPE is 1 to 3 and DESFMT is not 0h with the 16b Guard or 1h with the 32b Guard
     - Invalid Field in Command (02h), DNR set
   * - C2
     - NR is greater than MSRC
     - Command Size Limit Exceeded (command specific, SCT 1h, 83h), DNR set
   * - C3
     - PI_TYPE is 1 to 3, and PRINFOR or PRINFOW sets the Reference Tag check with Type 3, or PRINFOW sets it with Type 1 and an initial reference tag that differs from SDLBA (as for a Write in check 7)
     - Invalid Protection Information (command specific, SCT 1h, 81h), DNR set
   * - C4
     - PRP1 bits 1:0 are not zero
     - PRP Offset Invalid (13h), DNR set

A Copy that passes decode fetches its list. A list fetch that fails completes the
Copy with the status of Errors during data transfer and DW0 = 0, and nothing is
read from or written to the media. The block then checks the fetched list in
this order, before any source is read:

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Status
     - DW0
   * - L1
     - some range has NLB + 1 greater than MSSRL
     - Command Size Limit Exceeded (SCT 1h, 83h), DNR set
     - 0
   * - L2
     - the sum of NLB + 1 over every range is greater than MCL
     - Command Size Limit Exceeded (SCT 1h, 83h), DNR set
     - 0
   * - L3
     - SDLBA plus that sum is greater than NSZE
     - LBA Out of Range (80h), DNR set
     - 0
   * - L4
     - range k, the lowest such, has SLBA + NLB + 1 greater than NSZE
     - LBA Out of Range (80h), DNR set, after ranges 0 to k - 1 are copied
     - k

L1 to L3 fail the whole Copy, and nothing is read or written, and so does L4 with
k = 0. A Copy that fails L4 with k greater than 0 runs as if its list ended before
range k and then completes with the status of L4, unless a range before k fails
first.
MSSRL and MCL are counts of blocks, so a namespace whose MSSRL or MCL is zero fails
every Copy with Command Size Limit Exceeded.
MCL holds at most 131,071 blocks, because a destination run must fit the
tracker's block counts. A write of a larger MCL stores 131,071, and the word reads
back the stored value, so check L2 fails every Copy of more than 131,071 blocks.

Pieces
~~~~~~

The destination range is split into destination pieces exactly like a Write that
covers it: each piece lies inside one lock granule and holds at most 64 KiB of
data. A Copy never counts as one atomic piece, even when the destination is one
piece, and it counts as a multi-piece command for the rule of Atomicity, so it
never runs alongside a granule-spanning atomic Write of its namespace. Each
destination piece runs these steps:

1. The piece is admitted by the rate limiter and charged as the Token buckets
   table gives for a Copy destination piece, which covers its source reads and its
   write, and it takes buffer credit for its blocks in media format.
2. Its source blocks are read into that credit with one media read per part of a
   source range that lies inside the piece and inside one lock granule of the
   source. The reads go in descriptor order, one at a time. Each read takes a
   shared lock on its source granule, sends its media read, and releases the lock
   at the read's response, before the next read takes its lock.
3. The source blocks are checked as they land, as a Read with PRINFOR would check
   them, with the reference and application tags given below. Each block is also
   checked as a Write with PRINFOW would check it at its destination, unless
   PRINFOW sets PRACT, so a failing block cuts the piece before anything is
   written.
4. When every source read of the piece has had its response, or one has failed,
   the piece takes an exclusive lock on its destination granule, sends one media
   write for the blocks ahead of its cut, streams the staged blocks, and releases
   the lock at the write's response. With PRACT set in PRINFOW, the PI of each
   block is generated on this stream as for a Write.

The reference tag of source block j of range k (j = 0 for SLBA) is SLBA + j in the
bits that the reference tag holds for Type 1, ELBT + j for Type 2, and is not
checked for Type 3. The application tag check of range k uses ELBAT and ELBATM as
a Read uses CDW15. The destination block i of the Copy (i = 0 for SDLBA) is
checked or given PI with reference tag SDLBA + i for Type 1 and the initial
reference tag + i for Type 2, and with CDW15, as block i of a Write. A deallocated
source block read with DULBE clear is staged as the read pattern with zero
metadata, as a Read returns it.

The list itself is one more piece, which the Copy runs before its first
destination piece. It charges nothing to the rate limiter and is not counted in
the admission window, and it is the Copy's first issued piece (see SQ deletion).
It takes buffer credit for the list bytes as a Write takes it for its data, under
the rule of Caps behind admission. A list that passes its checks keeps that credit
until the Copy completes, because the block reads the ranges from it as the
destination pieces need them. A list that fails to land or fails its checks is
given back at once, and the Copy completes with no destination piece.

The next destination piece of a Copy is requested from the rate limiter only once
every source read of the piece before it has had its response.

Media requests
~~~~~~~~~~~~~~

A Copy sends only media reads and media writes of its namespace. Each source read
is a read request (``med_req_op`` 1) with FUA clear and LR from CDW12, and each
destination write is a write request (``med_req_op`` 2) with FUA and LR from
CDW12. Their order obeys these rules, and any order within them is allowed:

- The reads of one destination piece appear in descriptor order, and each read's
  request follows the response of the read before it.
- The write of a destination piece follows the response of its last read.
- The first read of a destination piece follows the response of the last read of
  the piece before it in the same Copy. The write of a piece may still be in
  flight while the next piece reads.
- Requests of other commands interleave freely, within the lock rules.

Failures
~~~~~~~~

A source read can fail by a protection check of PRINFOR, a block flagged
uncorrectable, a block flagged deallocated with DULBE set, or a read response of
WRITE_FAULT, UNRECOVERED_READ, ABORTED or INTERNAL. The write side can fail by a
protection check of PRINFOW on a staged block. A block that fails both is
reported with the status of its PRINFOR check. In each case the failing source
range k is the range that holds the lowest failing block of the piece. The
piece's remaining source reads are not sent. The piece is cut before the first
block of range k that lies in the piece, the part ahead of the cut is written with
one media write under the piece's exclusive lock, and no write is sent when that
part is empty. The Copy completes with the failure's status as a Read or Write
would report it, and DW0 = k. A read response that fails is taken as failing at
the first block of that read.

A media write that fails (response WRITE_FAULT, ABORTED or INTERNAL) completes the
Copy with its status as for a Write, and DW0 is the lowest source range with a
block in that piece.

When several pieces of a Copy fail, the completion reports the failure of the
lowest destination block, so DW0 is the lowest failing range. Once a piece fails,
no later piece is requested. A media write fault can come after the next piece
was requested, and that piece still runs.

After a failure with DW0 = k, the media holds this:

- every destination block that comes from ranges 0 to k - 1 holds its source data,
- the destination blocks of the failing piece from its cut onwards keep their old data,
- other destination blocks from range k onwards may hold their source data or their
  old data, because later pieces may already have run,
- the sources are unchanged unless they overlap the destination.

Overlap and ordering
~~~~~~~~~~~~~~~~~~~~

The source ranges may overlap each other and the destination. Each destination
piece reads all its sources before it writes, so a piece never reads its own
output. A source block that lies in the destination range is read before or after
the piece that writes it, and the order between pieces is free. Toward other
commands, every source read is a read piece and every destination write is a
write piece under the rules of Ordering where requests meet.

Buffer and locks held
~~~~~~~~~~~~~~~~~~~~~

A Copy holds, all under its tenant's CREDIT_CAP, its list credit (the list bytes
rounded up to whole 64-byte lines plus one line, in chunks of 8 lines, at most 11
chunks) for its whole life, and the staging credit of each destination piece in
flight, at most 64 KiB of data with its metadata for each. Only one piece of a
Copy reads its sources at a time, and the pieces that wait for their writes are
bounded by the admission window and the tenant's CREDIT_CAP. A destination piece
holds at most one lock at any time, and it never waits for a lock while it holds
one. A Copy's progress is kept in a record of its own command slot, so a Copy held
back by a Hard limit keeps no other tenant's Copy from starting or running.

Completion and interrupts
-------------------------

A CQE is written only after every data and metadata write of its command has
had its write response. Its fields are DW0 command specific (0 unless stated), DW1
zero, DW2 SQ head (bits 15:0) and SQ number (bits 31:16), DW3 command identifier
(bits 15:0), phase (bit 16) and status (bits 31:17). The SQ head is the index
past the last entry of the SQ whose fetch data has arrived, when the CQE is
assembled. A fetch burst moves it once all of the burst's entries are held in the
fetch unit, in the order the bursts were granted, so a CQE never shows an entry as
consumed while its read is still in flight and the host can refill every entry
that the head has passed.

A CQ with N entries is full when its tail plus one equals its head, modulo N. While
a CQ is full, completions for it wait in the order they arrived and completions for
other CQs go on. The phase starts at 1 and flips each time the tail wraps to 0.

CQEs are written in the order their CQ entries were reserved. A slot is freed when
its CQE's write response returns and may be reused at once. An error response on a
CQE write raises CQ_WRITE_ERROR, the slot is still freed, and no message is sent
for that CQE.

Each CQ with interrupts enabled has a vector. For vectors other than 0 without
coalescing disable, a message is due when THRESHOLD + 1 CQEs have been posted on
the vector since its last message, or when TIME times COAL_TICK cycles have passed
since the first of them, whichever comes first. With TIME = 0, coalescing disable,
or vector 0, every posted CQE makes a message due. The time limit is counted in whole COAL_TICK periods of a free-running counter
shared by all vectors, so the message is due on the (TIME + 1)-th period boundary
after the first CQE. It is never early and at most one period late. A due message
is sent when
``msix_enable`` is set and neither ``msix_function_mask`` nor the vector's mask is
set, after the write response of the last CQE that it covers. The block registers
``msix_enable`` and ``msix_function_mask`` on entry, so a change of either takes
effect one cycle after it is seen at the port. A write to a vector's mask bit or to
COAL_TICK likewise takes effect one cycle after the register changes. While a message can't be
sent, the vector's PBA bit is set, and it is sent when the masks clear. A message
that falls due while its vector already owes one that has not started merges into
it. The block sends one message at a time.

Admission and isolation
-----------------------

Every I/O command that passes decode waits in its namespace's queue, and the
commands of one namespace start in arrival order. A command runs as pieces, each
inside one lock granule and at most 64 KiB, and every piece is admitted on its own.
A granule of more than 64 KiB of data is cut every 64 KiB, counted from the
command's first block in the granule.
A piece is admitted when its namespace's token buckets allow it, its bytes fit
the admission window, and its tenant has fewer than two pieces waiting for buffer
credit (see Buffer credit order). The window is the data bytes of pieces admitted and not yet
finished, plus the new piece's, at most ADMIT_WINDOW. A piece is always admitted
when no other piece is in progress. At most one piece is admitted a cycle, and a
namespace is never admitted in two consecutive cycles.

A command of an SQ that is being deleted, and every I/O command during a
controller reset or a shutdown, is aborted or cut (see Controller enable and SQ
deletion). Its piece requests are admitted ahead of every other namespace, at most
one a cycle, whether or not its buckets hold tokens, and they are charged to no
bucket, to no deficit and not to the window. Admissions of other namespaces pause
in those cycles.

Token buckets
~~~~~~~~~~~~~

Rate limits apply to namespaces with RATE_EN set. Each such namespace has four
buckets, and each piece charges some of them:

.. list-table:: Charges of one piece
   :header-rows: 1

   * - Piece
     - Total bytes
     - Write bytes
     - Total commands
     - Write commands
   * - Read, Compare or Verify
     - B
     - none
     - share of 1
     - none
   * - Write
     - B x WRBWR
     - B
     - share of WRIOPSR
     - share of 1
   * - Fused Compare-and-Write (always one piece)
     - B x (1 + WRBWR)
     - B
     - 1 + WRIOPSR
     - 1
   * - Copy destination piece, with its source reads
     - B x (1 + WRBWR)
     - B
     - share of WRIOPSR
     - share of 1
   * - Write Zeroes with PRACT set on a namespace with PI_TYPE 1 to 3
     - B x WRBWR
     - B
     - share of WRIOPSR
     - share of 1
   * - Write Zeroes otherwise, Write Uncorrectable or Dataset Management
     - none
     - none
     - WRIOPSR
     - 1
   * - Flush, or the fetch of a Copy or Dataset Management range list
     - none
     - none
     - none
     - none

B is the data bytes of the piece, without metadata, also for Verify, which moves
no host data. A Copy destination piece carries the bytes of its source reads, so
they are not charged again. WRBWR and WRIOPSR are unsigned numbers with four
fraction bits (16 means 1.0). Write Uncorrectable, Dataset Management and a Write
Zeroes that raises the barrier are charged once, as a whole command, whatever
their length. A Write Zeroes with PRACT set on a namespace with PI is charged
like a Write of its blocks, because its blocks cross the media write stream.

The command charge of a command of several pieces is spread over its pieces in
proportion to their blocks. A share of C is C x b / N, for a piece of b blocks of
a command of N blocks (for a Copy, N is the sum of its source range lengths). The
rounding of each share is chosen so that the pieces of a command together charge
exactly C. Once the first k blocks of a command are admitted, the command charge
taken so far is never more than C x k / N, and less than it by at most C / 60
plus 1/16384 of a command.

The two byte buckets are refilled at RATE_BW bytes per 1024 cycles and the two
command buckets at RATE_IOPS commands per 2^20 cycles. A limit of zero turns its
two buckets off, and a bucket that is off is never charged. Each bucket holds at
most the tokens of 1024 cycles at its rate, and all buckets start empty after
reset. The refill is exact, so over any interval a bucket gains its rate times the
interval to within the tokens of 32 cycles.

Hard and Soft limits
~~~~~~~~~~~~~~~~~~~~

A piece holds tokens when every bucket it charges is above zero. A namespace with
RATE_HARD set (Hard) is admitted only while its next piece holds tokens, and the
piece is then charged in full. A Hard bucket therefore never falls below minus one
piece's charge, which is the only debt it can hold.

Over any interval of T cycles, the charges of the pieces admitted to a Hard
namespace are at most R x T + D + P, where R is the rate, D the tokens of 1,056
cycles (the depth and one refill turn) and P the largest charge of one piece. A
Hard namespace that always has a piece waiting, and that nothing but its own
buckets holds back, is admitted at least R x T - D - P. Its error against the
ceiling over the interval is thus at most (D + P) / (R x T). When the charged
work is counted in whole commands as their blocks move (the way the target runs
count it), the lag of the command share adds C / 60 of one command.

The target is met when this error is within 3% over 200,000 cycles. It is
measured on one namespace of 4 KiB blocks with one-block lock granules, so every
piece is 4 KiB, with these runs:

.. list-table:: Hard limit runs
   :header-rows: 1

   * - Limit
     - Ceiling
     - Commands
     - Bound on the error
   * - RATE_BW 2276, WRBWR 1.5
     - 1 GB/s
     - 4 KiB Reads, and 128 KiB Writes
     - 1.5%, and 1.9%
   * - RATE_BW 18204, WRBWR 1.5
     - 8 GB/s
     - 128 KiB half Reads and half Writes, and 4 KiB Writes
     - 0.7%
   * - RATE_IOPS 569, WRIOPSR 2
     - 1 GB/s of 4 KiB commands
     - 4 KiB half Reads and half Writes
     - 2.4%
   * - RATE_IOPS 4551, WRIOPSR 2
     - 8 GB/s of 4 KiB commands
     - 4 KiB Writes
     - 0.8%
   * - RATE_IOPS 142
     - 8 GB/s of 128 KiB commands
     - 128 KiB Reads
     - 0.7%

A namespace with RATE_HARD clear (Soft) is admitted while its next piece holds
tokens, and also when no namespace whose next piece holds tokens is waiting. The
second condition is taken one cycle before the admission, so a Soft namespace
without tokens can still be admitted in the first cycle in which another waiting
piece holds tokens. A piece admitted without tokens is not charged, so a Soft
namespace that uses spare capacity builds no debt. A namespace with RATE_EN clear
always holds tokens.

Sharing
~~~~~~~

Among the namespaces that may be admitted, the choice is deficit round robin on
normalized cost. The cost of a piece is the larger of its byte charge times
2^20 / RATE_BW and its command charge times 2^20 / RATE_IOPS, using only limits
that are not zero, or its bytes when RATE_EN is clear. Costs are kept in 1/256
cycle, and every piece costs at least 16. When the window is the bottleneck (a
backend shortage), namespaces that hold tokens therefore share it in proportion to
their limits.

Each round of the deficit round robin gives every waiting namespace 2^18 of
credit, doubled on each round that follows another with no admission in between,
and a namespace banks at most 2^20. A namespace whose next piece holds tokens is
therefore admitted before other namespaces are admitted A times, where

   A = 31 x (1 + ceil(c / 2^18) x ceil(2^20 / m)),

c is the cost of the namespace's previous piece and m the smallest cost of a
piece of any other namespace. When every namespace has RATE_EN clear and pieces of
4 KiB (the isolation runs), c and m are 2^20 and A is 155. The rate limiter
asserts that no such wait reaches 1,024 admissions, so a configuration whose A is
larger is outside what the block is verified for.

A command of such a namespace completes within the sum, over its pieces, of that
wait, the time the window takes to free the piece's bytes, the wait for buffer
credit W (see Buffer credit order), the wait of the piece at media issue (see
Media issue), and the latency of one piece at the backend and the host. With the
testbench models and a 4 KiB piece,
that latency is about 1,400 cycles for a Read and 1,000 for a Write.

The tracker requests at most two pieces of a namespace ahead of their admission. If
a command fails, the pieces that were already requested still run, and no later
piece is requested. The pieces requested for a command that is aborted or cut are
admitted without charge and dropped (see SQ deletion).

Caps behind admission
~~~~~~~~~~~~~~~~~~~~~

Behind admission each tenant is bounded by CREDIT_CAP chunks of buffer and
READ_CAP bytes of host data reads in flight, and all tenants together by READ_CAP
of the firmware window. So that a cap smaller than one piece or one read can't
stop a tenant for good, a piece is granted buffer credit when its tenant holds no
chunks other than the kept lists of its Copies and Dataset Management commands,
and a data read is issued when no data read of that tenant (or, for the global
cap, of any tenant) is in flight. A data read waiting for its tenant's cap holds
back only that tenant's later reads (see Host reads of Write data).

List pieces follow the same rule. A list over the cap is granted as soon as its
tenant holds nothing but kept lists, because the pieces that would release its
credit may be queued behind it. A piece over the cap therefore waits at the head of
its tenant's credit list only until the pieces its tenant has in flight end, and
never for a list to be given back. The kept lists of one tenant can then exceed its
CREDIT_CAP by up to 11 chunks for each Copy or Dataset Management command it has
in flight.

Buffer credit order
~~~~~~~~~~~~~~~~~~~

Every piece that needs buffer credit (Read, Write, Compare, Compare-and-Write,
Copy destination and list pieces) waits in its tenant's credit list. The pieces of
one tenant are granted in the order the tracker issued them, and a piece is never
passed over by a later piece of its own tenant. Between tenants the order is free
within the rules below, so a piece that waits for its tenant's CREDIT_CAP holds
back no other tenant at the credit stage. The exception is the ring of virtual
chunk positions described below.

The credit stage grants at most one piece a cycle, and a tenant with several
pieces waiting at most one piece every three cycles. Among the tenants whose oldest piece fits (its chunks are free,
and the tenant rule above allows it), it takes turns in rounds. A piece costs one
turn for each 4 KiB of its data, at least one and at most sixteen (a 64 KiB piece
costs sixteen, a piece of one 512-byte block costs one). In each round every tenant
whose oldest piece fits is granted once, except that a tenant whose last granted
piece cost k turns sits out the k - 1 rounds that follow it.

A piece that its tenant rule allows but that finds too few free chunks reserves
them when no other tenant holds the reservation. While the reservation is held,
the pieces of other tenants are granted only where they fit beside the reserved
chunks. When the sum of the CREDIT_CAP values, plus 11 chunks for each Copy and
Dataset Management command in flight, stays below the buffer's 512 chunks less
those of the largest piece, a piece that its tenant rule allows finds its chunks
free unless the ring of virtual chunk positions is held up by a long-lived piece.
The ring has two positions for every chunk of the buffer, and a granted piece
keeps its positions until it ends, so R also covers the rest of the life of the
oldest granted piece of any tenant. For a Copy destination piece that is one media
read for each of its source ranges, up to 128, one after another. A piece held at a
namespace barrier lives until the barrier command's last response (see Namespace
barrier), which for a deallocation of 256 one-block ranges with the testbench
models is about 7,200 cycles.

A piece at the head of its tenant's list whose tenant rule allows it is therefore
granted within the following bound, in cycles:

   W = R + k x (T + 16) + 3,

where k is the turn cost of its tenant's previous piece (1 to 16), T is the number
of other tenants with a piece waiting for credit (at most 31), and R is the time
that pieces already granted take to free the chunks it needs, counted twice when
another tenant holds the reservation, and zero when its chunks are free. With 4 KiB
pieces and one other tenant, W is at most 20 cycles beyond R. A piece that fits is
granted seven cycles after the tracker issues it to an empty list.

A tenant with two pieces or more waiting for credit gets no piece admitted until
its list is shorter. Pieces admitted before the hold took effect still join the
list. The hold reaches admission three cycles after the list grows, and an admitted
piece reaches the list about ten cycles after its admission, with at most one
admission a cycle, so a tenant has at most P = 14 pieces waiting for credit. They
hold at most P x 64 KiB of the admission window and P media tags.

While a piece waits for credit it holds the resources below:

.. list-table::
   :header-rows: 1

   * - Resource
     - Held while waiting for credit
     - Bound per tenant
   * - Command slot
     - yes, its command's
     - SLOT_QUOTA, and one more for the second command of a fused pair
   * - Admission window
     - yes, its data bytes
     - the bytes of P pieces
   * - Media tag
     - yes, the piece's tag
     - P tags
   * - Buffer chunks
     - none
     - CREDIT_CAP, plus up to 11 chunks of kept lists per Copy or Dataset
       Management command
   * - Place in a credit list
     - yes
     - P entries

At an instance reset the lists are emptied with the rest of the block. A
controller reset (CC.EN cleared) and an SQ deletion remove nothing from the lists.
Every piece in a list has been issued, so its command runs to its end (see
Controller enable and SQ deletion) and the piece is granted in its turn.

Media issue
~~~~~~~~~~~

The media requests of one tenant are sent in the order in which the tracker makes
them. Among the tenants that have a request waiting, the request port takes one
request from each in round robin. Turns are counted in requests, not in bytes. A
tenant takes part while the data bytes of its outstanding requests, plus those of
its next request, are at most MEDIA_CAP, and also whenever it has no data bytes
outstanding, so that a cap below one piece can't stop it. A request is outstanding
from the cycle it is chosen, at least four cycles before ``med_req_valid``, until
its response is taken, so a check that counts from the request handshake never
sees more than the block counts.

The data bytes of a read or write request are nlb + 1 times the namespace's block
data size (512 or 4096 bytes, metadata not counted), and those of flush, write
zeroes, write uncorrectable and deallocate requests are zero. Both the bytes and
MEDIA_CAP are counted in whole 512-byte units, MEDIA_CAP rounded down, so a
MEDIA_CAP below 512 lets a tenant have one request with data outstanding at a
time. A change of MEDIA_CAP takes effect for the tenant's next request. Lowering
it below what is outstanding only holds the tenant until enough responses return.

A write request is chosen only while the data mover has room to follow it on the
write stream, so a waiting write never holds back another tenant's request.

A request whose tenant's cap allows it waits at the request port for at most one
request of every other tenant, plus five requests already chosen. With the service
order of Media ports, its data then waits for at most the data of the requests
accepted before it. That is at most the sum, over every tenant, its own included,
of the larger of MEDIA_CAP and 64 KiB, and for a request whose tenant has nothing
else outstanding the same sum over the other tenants. For example, beside one
tenant of 4 KiB Reads at the reset MEDIA_CAP, a queue-depth-1 64 KiB Read of
another tenant waits for at most 128 KiB of the flood's data, 2,048 cycles of the
read stream.

Every resource at the media side that a waiting piece holds is listed below with
its bound per tenant.

.. list-table::
   :header-rows: 1

   * - Resource
     - Held
     - Bound per tenant
   * - Media tag (512)
     - from the piece's admission to its end
     - None. A piece at the media side holds only the tag it took at admission, but
       neither admission nor the media side limits the tags of one tenant. Pieces
       that wait for buffer credit hold tags and no chunk, so a tenant with a small
       CREDIT_CAP and a long command of one-block pieces can hold nearly every tag,
       and another tenant's admitted piece then waits for a tag until one of those
       pieces ends.
   * - Entry of the tenant's media list
     - from the tracker's media command to its choice
     - One entry per tag, so no entry is shared and none can run out.
   * - Media command queue entry in the tracker (16)
     - from a lock grant or compare end to the port's intake
     - Not held by a waiting piece, because the port takes every command at once.
       A lock grant waits for room in this queue for at most 16 cycles, whatever
       the tenants' requests and fused pairs.
   * - Write order entry toward the data mover (4)
     - from the choice of a write request to the start of its data
     - The tenant's writes within its MEDIA_CAP. The data of each is in the buffer
       already, so an entry is held at most for the write stream's transfer of the
       writes ahead of it.
   * - Data outstanding at the backend
     - from the choice of the request to its response
     - MEDIA_CAP, or one request when the tenant has no data bytes outstanding.

A fused Compare and Write holds nothing shared between the end of its compare and
its write request beyond its tag, so one tenant's fused pairs never delay the lock
grants of another tenant.

Host writes of Read data
~~~~~~~~~~~~~~~~~~~~~~~~

Read data reaches the host write port in turns. A turn is the next 4 KiB of one
piece's data with the metadata of those blocks: one block of 4 KiB, or eight
blocks of 512 bytes, counted from the piece's first block. The last turn of a
piece may be shorter.

A piece becomes ready once the first block of its media data has landed in the
buffer and the walker has answered it in full (a piece with more segments than a
ring holds is ready earlier, see below), and it stays ready from its first turn
until its last. Each tenant offers its oldest unfinished piece, so the pieces of
one tenant go whole, one after the other, in the order they were granted buffer
credit. Among the tenants that offer a ready piece, the port takes one turn from
each in round robin. When a turn ends and no other tenant offers a ready piece, the
same piece goes on with its next turn without a break.

The host writes of one piece are issued in transfer order. A turn's writes end at
its last byte, so a 64-byte host line that holds bytes of two turns is written
twice, each time with the strobes of one turn's bytes, and writes of other tenants
may come between the two. Host writes of separate metadata follow the same turns.
A piece whose host segments failed is not paused once the failure is known. From
the turn in which the failure is known, it is served as one turn up to its failing
segment, and then drains its remaining blocks without host writes as they land. A
piece whose media data failed on a block is not paused after that block, for the
same reason. Both rules have the exception of a piece with more segments than a
ring holds, given below.

A picked turn waits in front of the port in a register of one entry, and the port
takes a turn from it only once the previous turn has ended. A tenant whose piece is
held over several turns is not offered again until its current turn has ended, so at
most one turn of another tenant can be picked ahead of its next turn. A tenant with
a ready piece therefore waits behind at most one turn of every other tenant, plus
the turn in that register and the blocks that the port had already started (at most
four blocks). A tenant whose piece has failed host segments counts here with the
bytes up to its failing segment in place of one turn (60 KiB when the last page of
a 64 KiB piece fails).

The host segments of Read pieces pass through two rings of 512 segments, one for
the data and one for separate metadata. A piece with more segments than that in
one of its lists is ready before the walker has answered it in full, once its first
block has landed, one of its rings is full of its segments, and no segment of an
earlier piece is left in the rings that it uses. Its host writes then follow the
walker, and it is held over turns even when it has 4 KiB or less left. A turn of
such a piece also ends before a block whose segments in either list are not all in
the rings, unless one of its rings is full, whether or not another tenant waits.
The piece is then not ready again until those segments are in, a ring is full, or
the walker has answered it in full. A tenant with a ready piece therefore waits for
the walker behind such a piece only within one block whose segments fill a ring:
at most for the descriptor reads of that block's segments, on top of the bound
above.

If such a piece fails on a block, or the walker reaches a failing segment in it,
it may already have been paused, and it is paused again when its next block's
segments are not in. It writes no byte of the failing list past the failing
segment, and drains its blocks without host writes from the failing block on, or
from the block after the last one it had started when it learned of the failing
segment. The other list is written for the blocks it had started, so after a
failing data segment the metadata of up to all of its blocks can reach the host,
and after a failing metadata segment the data. Those bytes are undefined (see
Errors during data transfer).

The walker answers requests in the order of their pieces' grants. The pieces
granted after such a piece, of every tenant, are therefore answered only after it:
they become ready (a Read) or start their host reads (a Write, a Compare, a host
list) only once the walker has read all of its descriptors, its blocks have
landed, and it has written its host bytes up to its last 512 segments of each list
(at most 64 KiB of data and 8 KiB of metadata). The descriptor reads have no bound
in time, since Data Blocks of length zero take reads and describe no bytes.

Completion counts the host writes of a command as each write is issued and each
response returns, so the second write of a line shared by two turns is counted like
any other. The CQE of a Read is written only after the write response of every data
and metadata write of the command.

Host reads of Write data
~~~~~~~~~~~~~~~~~~~~~~~~

The host data reads of Write, Compare and list pieces are issued by tenant in
turns of 4 KiB. The reads of one tenant are issued in the order of their pieces'
buffer credit grants, and within a piece in transfer order. A tenant is passed
over while its next read does not fit its READ_CAP, while it has 24 data reads in
flight, or while it was picked in either of the two cycles before. Among the tenants left, one is picked in round robin, and it keeps
its turn while its next read fits in 4 KiB together with the reads already picked
in the turn. A turn therefore holds at most 4 KiB of reads, or one read. A read counts against
its tenant's cap from the cycle it is picked until its last beat is taken, and the
rule that a read goes when nothing of its tenant is in flight is unchanged. The
global READ_CAP is applied to the picked reads in pick order at the host read
port, with the same rule for an empty window. A picked read that does not fit
the global room waits there, and the reads picked after it, of every tenant, wait
behind it, so a large read is never passed over for good by smaller ones. Reads of
different tenants may be issued and may return in any order.

A piece's landing event is sent once every byte of its host regions is in the
buffer and every earlier piece of its tenant has sent its own. The events of
different tenants are sent in any order, one a cycle.

A waiting read holds the following shared resources, with these bounds per
tenant:

.. list-table::
   :header-rows: 1

   * - Resource
     - Shared size
     - Bound per tenant
   * - Host read bytes in flight
     - READ_CAP of the firmware window
     - the tenant's READ_CAP, or one read when it has none in flight
   * - Data read IDs
     - 40
     - 24 reads in flight
   * - Host-in landing slots
     - 512 segments
     - LANDING_CAP (384) slots charged at the credit grant (see below)
   * - Packing entries of shared lines
     - 15
     - none (see below)

A read whose tenant is eligible is issued after at most one turn of 4 KiB of
reads of every other tenant, the four reads in the output queue, and one read of
the host read port's register, once the AXI read address channel, a data read ID
and room under the global READ_CAP are free. Room under the global cap frees as
reads in flight return, so it is found within one host read latency of the read
reaching the register, unless mailbox reads of the firmware window, which the
port alternates with data reads, keep taking it. Its landing event then waits for at most one event of every other
tenant. Landing slots and packing entries are taken in grant order when a segment
arrives. Host-in steps over a busy slot at one slot a cycle, so a segment waits for
a slot at most as many cycles as there are busy slots, and never for a tenant's
reads to be issued while some slot is free. A segment that finds too few packing
entries free waits until the reads that hold them land.

The credit stage bounds the landing slots of each tenant. Every Write, Compare,
Compare-and-Write and list piece is charged at its credit grant with the most
landing slots that its segments can take, counted as in the table below, and its
tenant's count rises by that charge. While a tenant's oldest waiting piece reads
host data, the tenant is not granted if its count plus that piece's charge would
exceed LANDING_CAP, which is 384 slots, three quarters of the ring. Its pieces stay
in order in its list, and it takes no chunk reservation while it is held. A piece
whose charge alone exceeds LANDING_CAP is granted once its tenant's count is zero,
so it never waits for good. Read and Copy destination pieces have no charge.

.. list-table::
   :header-rows: 1

   * - Host bytes of the piece
     - Charge in landing slots
   * - Data through PRPs
     - the 4 KiB host pages that the piece's data touches, from the page offset of
       PRP1 and the piece's byte offset in the command
   * - Separate metadata through MPTR (PSDT 00b and 01b)
     - the 4 KiB host pages that the piece's metadata touches, from the page offset
       of MPTR, or 1 where a one-block Write keeps its metadata in the side table
   * - Data through an SGL, and metadata through a metadata SGL
     - the bytes divided by 512, rounded up, plus 1
   * - Write region of a Compare-and-Write pair
     - the SGL rule for its data and its metadata, because the data pointer of the
       pair's Write is not kept

A fused pair is one piece with one landing event, so it is charged once for both
regions. The whole charge is released when host-in hands the piece's landing event
(``PEV_WR_LANDED``) to the data mover's event merge. Host-in sends that event
exactly once for every granted piece that reads host data, also when a host read
of it fails, when the walker fails one of its segments, and when its command is
cut, because a piece in host-in is never cancelled. For a Compare or
Compare-and-Write piece it is the event of the retire of its last landing slot, in
which host-in also tells the Compare engine that the host regions are in. Verify
pieces move no host data and never wait for buffer credit. An instance reset
clears every count.

Where the charges bound its pieces' segments, a tenant's landing slots held, plus
the slots that its granted pieces can still take, are therefore at most
LANDING_CAP (384), or the charge of its one piece where that alone is larger. With
one tenant flooding, at least 128 slots stay free for the others, so a segment of
another tenant finds a free slot after stepping over at most 511 busy slots, and
waits for capped reads only when the slots charged over all tenants exceed 511.
Such a segment reaches host-in behind at most LANDING_CAP older segments of the
flooding tenant, and each of them finds a free slot. Host-in takes a segment or
steps over a busy slot in one cycle, so beyond the time the walker takes to deliver
them it spends at most LANDING_CAP + 511 cycles on those segments and on busy
slots before it takes the waiting one.

The SGL rule counts one segment for every 512 bytes, while host-in takes a slot for
every part of a Data Block between two 4 KiB host address boundaries. The charge
is therefore an upper bound only where every such part of the piece, other than
its first and last, holds at least 512 bytes. SGL Data Blocks smaller than 512
bytes, and Data Blocks that cross a 4 KiB boundary less than 512 bytes from their
start or end, can take more slots than the charge, and one SGL piece of 512 small
Data Blocks can still take every slot. The cap is per tenant, so two tenants near
LANDING_CAP can together hold every slot. Packing entries are not charged, and a
tenant can hold all 15 of them.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two commands whose LBA ranges overlap, not fused
     - Order free, but pieces that touch the same lock granule never reach the media at the same time unless both read. Each piece is written or read whole, so a Read sees every block of an overlapping piece old or every block new. A command of several pieces may interleave with another at piece edges.
   * - A Write within the atomic write unit (see Atomicity) and any overlapping command
     - The Write is seen whole or not at all by every Read, and is never interleaved with another Write.
   * - A fused Compare and Write and any overlapping command
     - The pair runs as one step. No other command reaches the pair's blocks between its compare and its write.
   * - A Copy and any overlapping command
     - Each source read is seen as a Read piece and each destination write as a Write piece. The Copy as a whole is not atomic, and another command may run between its pieces, between two source reads of one piece, and between a piece's reads and its write.
   * - Two Compares, or a Compare and a Read, that overlap
     - Order free, and they may run at the same time.
   * - Buffer credit of pieces of different tenants
     - Order free between tenants, within the turns and the bound of Buffer credit order. The pieces of one tenant are granted in the order the tracker issued them.
   * - Read data of pieces of different tenants
     - Tenants take turns of 4 KiB of data once a piece's first block has landed. The pieces of one tenant go whole in the order of their buffer credit grants, and the writes of one piece go in transfer order.
   * - Completions of commands from one SQ
     - Order free
   * - CQEs for one CQ
     - written in reservation order with consecutive entries
   * - A doorbell write and a fetch of the same SQ
     - the fetch uses the tail before or after the write, order free
   * - A CQ head doorbell and a completion waiting on a full CQ
     - the completion is written in the entry freed by the doorbell
   * - Data writes of a command and its CQE
     - the CQE write is issued after every data write's response
   * - Admin data moves and a posted admin completion
     - the CQE write is issued after every move started before the post has ended
   * - An ADM_DATA access and a move
     - the access waits until the move has ended
   * - A CQE write and its MSI-X message
     - the message is issued after the CQE's write response
   * - Two AXI-Lite writes
     - take effect in order
   * - An AXI-Lite read and write waiting together
     - the write is taken first
   * - A Write Zeroes with PRACT set on a namespace with PI_TYPE 1 to 3 and any other command
     - as a Write of the same blocks, including the atomicity of a Write that is one piece
   * - A Write Zeroes (other than the above), Write Uncorrectable or Dataset Management command and any other command of its namespace
     - Order free at piece granularity. Each piece of the other command reaches the media entirely before the barrier command's first media request or entirely after its last response (see Namespace barrier). Each source read of a Copy counts as a piece here, so one Copy destination piece can read some sources before and some after the barrier command.
   * - Two barrier commands (Write Zeroes other than the above, Write Uncorrectable, Dataset Management) of one namespace
     - run one at a time, in arrival order
   * - Barrier commands of different namespaces
     - independent, and they may run at the same time
   * - A namespace entry write and commands of that namespace
     - undefined; firmware changes an entry only when the namespace is idle

Atomicity
~~~~~~~~~

Atomicity follows NVM Command Set 1.3 (section 2.1.4, normal, power-fail and multiple atomicity). The block reads these namespace fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning to the block
   * - GRANULE_SHIFT
     - Lock granules, and atomic boundaries when BOUNDARY_EN is set, are 2^GRANULE_SHIFT blocks
   * - NABO
     - First block of granule 0. Granules lie at NABO + k * 2^GRANULE_SHIFT
   * - BOUNDARY_EN
     - Granule edges are atomic boundaries. Every command but a fused pair is split at each boundary it crosses
   * - AWUN
     - Without boundaries, a command of at most AWUN + 1 blocks that fits the limits below is one piece under one lock, even when it spans two granules
   * - AWUPF
     - Power-fail atomic write unit. The block keeps no state of its own for it, and relies on AWUPF being at most AWUN, so such a Write is one media request
   * - ACWU
     - A fused pair is always one piece. Decode rejects a pair of more than ACWU + 1 blocks
   * - MAM
     - Multiple Atomicity Mode. Each subrange between boundaries is one piece already, so the bit changes nothing in the block
   * - BUCKET_BASE, BUCKET_SHIFT
     - The namespace's own lock buckets, BUCKET_BASE to BUCKET_BASE + 2^BUCKET_SHIFT - 1

A piece holds its lock for its whole media access, so every piece is atomic with respect to the other commands. A command is split at granule edges, so only a command that is one piece is atomic as a whole. In a namespace without boundaries, a Write that is one piece and spans two granules also waits in arrival order, before it takes buffer credit, until no piece of a multi-piece command of its namespace is in flight, and multi-piece commands wait the same way for such Writes. A large Read therefore can't return half of such a Write.

A Write Zeroes with PRACT set on a namespace with PI_TYPE 1 to 3 is a Write for this
rule. When it is one piece that spans two granules it waits like such a Write, and
when it has several pieces it counts as a multi-piece command, so its pieces never
overwrite half of a granule-spanning atomic Write.

Fused pairs use single atomicity mode, also in Multiple Atomicity Mode, so a pair that crosses a boundary is still one piece under the locks of both granules.

When you fill the namespace table, keep these limits, or the guarantees above do not hold:

- BUCKET_SHIFT is at most 10, BUCKET_BASE + 2^BUCKET_SHIFT is at most 1024, and the bucket ranges of valid namespaces do not overlap. A namespace whose BUCKET_SHIFT is 0 has one bucket, so all its Writes run one at a time.
- AWUN + 1 blocks are at most 64 KiB of data (128 blocks of 512 bytes or 16 of 4 KiB) and at most 2^GRANULE_SHIFT blocks. A Write of at most AWUN + 1 blocks that breaks either limit is split like any other command.
- With BOUNDARY_EN set, a granule holds at most 64 KiB of data, so that every subrange between boundaries is one piece, and AWUN + 1 is at most one granule.
- AWUPF is at most AWUN.
- ACWU + 1 blocks are at most 64 KiB of data and at most 2^GRANULE_SHIFT blocks, so a fused pair spans at most two granules.

Testbench models and targets
----------------------------

The performance targets are measured with these models.

.. list-table::
   :header-rows: 1

   * - Model
     - Behaviour
   * - Host memory
     - 450 cycles (1 µs) from read address to first data beat, one beat a cycle per ID, responses of different IDs interleaved at random, writes accepted at full rate with responses 450 cycles later
   * - Media backend
     - 900 cycles (2 µs) from read request to first packet, 450 cycles (1 µs) from a write's last data beat to its response, unlimited concurrency, 64 bytes a cycle on each stream
   * - Backend shortage mode
     - the backend accepts at most a set number of bytes per 1,000 cycles over all requests
