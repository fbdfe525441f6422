Flaxen-NVMe synthesis and layout
================================

The block is built for one 450 MHz clock (2,222 ps) in ASAP7. You synthesize the
whole design at the slow corner to check that it meets the clock, and you place and
route it one unit at a time in the stock OpenROAD flow, because the whole block is
far past 40,000 cells. Every unit is laid out at its full size from the same
``syn/config.mk`` and ``syn/fxn.sdc``. The commands of the synthesis tool, the
router, the simulator and the equivalence checker are kept in ``tools/`` (see
``tools/README.rst``).

Constraints
-----------

``syn/fxn.sdc`` serves the whole block and every unit. Its values are in
picoseconds, the time unit of the ASAP7 libraries.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,222 ps
   * - Clock uncertainty
     - 50 ps for setup, 20 ps for hold
   * - Input delay on every data input
     - 650 ps maximum, 40 ps minimum
   * - Output delay on every output
     - 650 ps maximum, -40 ps minimum
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2.0 fF
   * - ``rst_n``
     - delays as a data input, and a false path from the port

The only timing exception is the false path from ``rst_n``. The reset is asserted
asynchronously and released through ``fxn_lib_rst_sync``, so only the
synchronizer's flops see the port, and the path from the port is not timed. Inside
a unit laid out alone, ``rst_n`` drives the asynchronous resets directly, so their
recovery and removal checks from the port are not timed either. Hold has a smaller
uncertainty than setup because a hold check is made on one clock edge, so period
jitter does not apply.

Whole-design synthesis
----------------------

``make synth`` synthesizes ``fxn_top`` at the slow corner (``SS``, RVT) with the RAM
macros of the RAM wrapper, and writes the netlist, the cell counts and the log into
``build/synth/``. Its slack is the synthesis estimate, which allows for wires, the
clock tree and port buffers. Arrays over 4,096 bits must sit in the RAM wrapper,
which maps them to macros. Synthesis stops at a larger array written elsewhere.
A register array that must stay in flops over that size, such as the open lines of
the host read packer, is written entry by entry so that it is built as registers.

Synthesis replaces 1,031 register bits that can only hold one constant by that
constant. Those that no reset sets are taken to start at it, so the netlist knows
them from power-up while the RTL starts them unknown.

Unit layout
-----------

``make pnr UNIT=fxn_hif JOBS=3`` takes one unit of ``rtl/`` through these steps,
into ``build/pnr/UNIT``:

1. The unit's file list ``rtl/UNIT_SHORT/UNIT.f`` (``rtl/hif/fxn_hif.f``), after the
   package and the library, is synthesized at the slow corner.
2. The netlist is placed and routed by the stock flow as its synthesis result, so
   the flow's own synthesis step does not run.
3. ``syn/unit_checks.tcl`` reads the final layout and its extracted parasitics and
   reports the worst setup and hold slack at the slow (``WC``) and fast (``BC``)
   corners, the signal nets with no wire, the violations left in the router's
   report and the cell count without fill and tap cells. It prints the worst paths
   of a corner that fails.
4. The routed netlist is proved equal to the RTL of the unit.

A unit passes when every slack is zero or more, no signal net is left without a
wire, the router reports no violation and the equivalence check proves the
netlists equal. A step that does not run is a failure. ``JOBS`` sets the cores of
the flow and of synthesis, and should stay at 3 or fewer on a shared machine.

``syn/config.mk`` sets the floorplan to 40% core utilization with a placement
density of 0.60, both corners (``CORNERS = WC BC``) with the RAM macros in each,
and a 10 um halo around macros, which keeps them about 10 um apart. Unit pins are
placed on every track of M4 and M6 (horizontal) and M5 and M7 (vertical), because
a unit carries up to several thousand port bits on a die sized by its cells. Hold
is repaired with 20 ps to spare, because the extracted wires of the final layout
leave hold slack short of the estimate made during repair. With 10 ps to spare,
the register copies from stage ``s3`` to ``s3d`` of the source walk of
``fxn_cvs`` ended 0.9 ps short at the fast corner, where the estimate after global
routing had given them 11.4 ps. The two flops of each copy hang on branches of
the clock tree that part near its root, and the final wires took the skew between
them from 9 to 19 ps. The input delays are given against the clock at its port,
while the flops see it after the clock tree, so paths from inputs need delay
added for hold. The layout of ``fxn_hif`` inserted 13,098 hold buffers, 5,745 port buffers and 2,216
tie cells, and removed others, which took it from 35,903 cells to 54,930.

RAM macro placement
-------------------

After the macro placer, ``syn/macro_snap.tcl`` moves every macro left by less
than one track pitch (48 nm on M5), so that the nearest M5 track runs 16 nm
outside the centre of the macro's edge pins. The signal pins of
``fakeregfile_128x64`` are 24 nm squares on M4 along one side edge, and the
macro's own M4 power straps end 24 nm behind them. Where an M5 track crosses a
pin, or the gap between the pin and the strap ends, the router drops a via on it
whose M4 landing comes within spacing of the strap ends, and it cannot repair
the fault afterwards. With the track 16 nm outside the pin centre, the next
track inward lies 4 nm from the strap ends, where no via fits. The pins are then
reached by an M4 wire from outside the macro, as at the six macros of
``fxn_decode`` (which routed clean before the alignment), or by a via on the
outer track whose landing overlaps the pin from outside.

Before the alignment, the macro placer left each macro's pins at an arbitrary
offset to the M5 tracks. In the failing layout of ``fxn_qctx``, 1,517 of its
1,528 violations lay at the four of its eight macros that had a track 12 to 22
nm inside the inner pin edge, and the other four had 2 or none. The table gives
the layouts of ``fxn_qctx`` with each alignment. The first row is from the
netlist of 32,937 cells before the latest merge, the others from the current one
of 33,367 cells.

.. list-table:: Router violations of ``fxn_qctx`` by macro alignment
   :header-rows: 1

   * - Nearest M5 track to the edge pins
     - Router violations
   * - As placed, no alignment
     - 1,528
   * - Pin centred between two tracks
     - 3 (one net, a via between pin and strap)
   * - Track on the inner pin edge
     - 674
   * - Track 16 nm outside the pin centre (``syn/macro_snap.tcl``)
     - 0

Two more measures keep other shapes off the pin edges. Every macro has M5 supply
straps of its own, 2 um inside its side edges, and the core straps keep 2 um
clear of its sides (``syn/pdn.tcl``), because a core strap that falls on or
beside the pin edge takes the M5 tracks that reach the M4 pins. After the
alignment, ``syn/macro_snap.tcl`` also blocks M5 over the outer track and the
next one inward, so that every pin is entered on its own M4 track from outside
the macro. The pins lie on the M4 tracks at a pitch of three tracks, but on M5
they all share the outer track, where the via landings of neighbouring pins
ended within end-of-line spacing of each other. A macro whose pins are off the
M4 tracks keeps M5 open, with a warning in the floorplan log.

Netlist simulation
------------------

``make gate-reset UNIT=fxn_hif`` simulates the unit's synthesized netlist (without
``UNIT``, the whole block from ``make synth``) with the PDK's cell models and the
RAM macro models, and no timing. Every register starts unknown. The bench holds
every input at zero, shows that outputs are unknown before reset, asserts
``rst_n`` for 16 cycles and checks the outputs in the release cycle and the 16
cycles after it. Control outputs are those whose names end in ``valid``,
``ready``, ``req``, ``ack`` or ``irq``. The test fails if any of them is unknown.
Other outputs are payload qualified by a valid, and are only listed when unknown.

``GATE_NETLIST=file`` takes another netlist of the same unit, such as the routed
``6_final.v`` under ``build/pnr/UNIT/results/``.

``make gate-test TEST=smoke`` runs one test of ``dv/tests.list`` on the netlist of
``make synth``, with the same testbench and pass rule as ``make test``.

Results
-------

.. list-table:: Whole-design synthesis at the slow corner (``make synth``)
   :header-rows: 1

   * - Design
     - Cells
     - Registers
     - RAM macros
     - Slack at 2,222 ps
   * - Before the MSI-X table and write counters moved into RAM
     - 1,355,340
     - 283,457
     - 635
     - 6 ps, by the synthesis estimate
   * - After
     - 1,281,202
     - 267,232
     - 651
     - 35 ps, by the synthesis estimate

The RAM macros are 32 ``fakeram7_256x256``, 16 ``fakeram_256x64`` and 603
``fakeregfile_128x64`` (587 before). The latest path runs from the host read
port's input register to the host landing packing stage before, and inside the
buffer credit stage of ``fxn_dmov`` after.

.. list-table:: Unit layouts (``make pnr UNIT=name JOBS=3``), slack in ps
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells routed
     - Nets without wire
     - Router violations
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
     - Equivalence
     - Time
   * - ``fxn_hif``
     - 35,701
     - 55,278
     - 0
     - 0
     - 408.3
     - 54.2
     - 657.6
     - 13.4
     - proved
     - 106 s
   * - ``fxn_decode``
     - 26,063
     - 39,932
     - 0
     - 0
     - 145.9
     - 49.3
     - 536.0
     - 10.9
     - proved
     - 465 s
   * - ``fxn_pi``
     - 20,842
     - 29,393
     - 0
     - 0
     - 446.5
     - 50.5
     - 675.1
     - 12.0
     - proved
     - 428 s
   * - ``fxn_rate``
     - 91,806
     - 110,917
     - 0
     - 0
     - 24.9
     - 58.1
     - 828.3
     - 18.7
     - proved
     - 712 s
   * - ``fxn_qctx``
     - 33,367
     - 45,859
     - 0
     - 0
     - 247.7
     - 45.3
     - 661.3
     - 14.3
     - proved
     - 377 s
   * - ``fxn_fetch``
     - 61,373
     - 79,824
     - 0
     - 0
     - 47.9
     - 54.9
     - 839.0
     - 10.0
     - proved
     - 458 s
   * - ``fxn_walk``
     - 88,811
     - 139,071
     - 0
     - 0
     - 209.3
     - 20.6
     - 915.2
     - 4.4
     - proved
     - 737 s
   * - ``fxn_cpl``
     - 43,985
     - 77,495
     - 0
     - 0
     - 32.8
     - 29.4
     - 706.7
     - 13.7
     - proved
     - 458 s
   * - ``fxn_regs``
     - 85,163
     - 133,011
     - 0
     - 0
     - 170.6
     - 28.6
     - 545.3
     - 10.4
     - proved
     - 801 s
   * - ``fxn_track``
     - 107,529
     - 152,548
     - 0
     - 0
     - 22.0
     - 19.3
     - 493.6
     - 2.7
     - proved
     - 554 s


The times are wall times on the shared 8-core machine at a load average of 6 to
60, with ``JOBS=3``. ``fxn_track``, the largest unit laid out, meets setup at the
slow corner with 22.0 ps to spare, on a path from the input ``copy_go`` into the
splitter.

``fxn_cpl`` was laid out with its write counters in RAM, on 12 macros beside
the 16 of its other RAMs. It routes clean and meets setup at the slow corner
with 32.8 ps to spare. The MSI-X masks and the coalescing tick period are
registered where they enter the unit, because each of them fans out to all 129
vectors and the same input also reached the vector flops by a short path, so
hold repair placed chains of buffers on it that lengthened its long paths past
the clock (26.5 ps short before the registers were added). The worst path now
runs from the registered function mask through 49 cells to the state of the
MSI-X sender, and 13 of them are hold buffers (about 500 ps) just ahead of the
flop. A layout of the unit before the counters moved into RAM, with the same
registers, met setup with 49.5 ps to spare. Hold repair inserted 12,470 buffers
after the clock tree and 10,434 after global routing.

``fxn_track`` first stopped at the clock tree with its output ``piece_gnt_ready``
199.58 ps short at the slow corner. The ready ran from the splitter's select
register through its whole step decision, and that register's clock arrives about
550 ps after the clock at the port, from which the output delay of 650 ps is
counted. A grant that the splitter refuses is now held in a register at the
unit's edge, and the ready is low only while that register is full. A skid buffer
in the same place also met the clock (65.5 ps of setup slack at the slow corner),
but its cycle on every grant took 128 KiB sequential Reads of 512-byte blocks
(``make test TEST=perf_seq_512``) from 95.10% to 89.52% of the host port, below
their target of 90%. With the holding register they are back at 95.10%.

``fxn_fetch`` and ``fxn_walk`` kept 3 and 27 violations at their macros with the
alignment alone (1,477 and 6,444 before it), and the flow stopped ``fxn_walk``
before its slack figures. With the macros' own straps and M5 blocked over their
pins, both route clean, meet both corners and are proved equal to their RTL.

Before the alignment was found, other changes were tried on ``fxn_qctx`` and did
not help. Two reruns of the router alone on the
same global routes, one with vias kept inside pins from M4 up
(``VIA_IN_PIN_MIN_LAYER = M4``) and one with wires allowed off the tracks, left
1,528 and 1,538 violations. Whole layouts at 25% and 15% core utilization
instead of 40% left 625 and 845.

``fxn_regs`` was laid out with the MSI-X table in RAM, on four macros beside
the eight of the admin command mailbox and the eight of the admin data RAM. It
routes clean and meets both corners. Hold repair inserted 15,673 buffers after
the clock tree and 5,266 after global routing.

The units ``fxn_media``, ``fxn_cvs``, ``fxn_track`` and

``fxn_media``, with 44 macros, routes clean with the aligned macros and the M5
blocks over their pins, and meets both corners.

``fxn_cvs``, with 60 macros, also routes clean. Its first layout, with hold
repaired to 10 ps, met setup with 25.4 ps to spare but missed hold at the fast
corner by 0.9 ps (see the hold margin above). With 20 ps it passes, but setup at
the slow corner keeps only 5.1 ps, on a path from the namespace settings input
``ns_cfg`` to the ``s3d_edge`` flops of the source walk, and the worst hold slack
at the fast corner is 5.4 ps, at the write data pins of one of the source walk's
context RAM macros.

The units ``fxn_regs``, ``fxn_track`` and
``fxn_dmov`` have not been laid out. Each of them holds RAMs of the
``fxn_lib_ram_1r1w`` wrapper, which maps to ``fakeregfile_128x64``. ``fxn_dmov`` alone is
some 350,000 cells. The wires between units are not laid out at all, so paths
that cross units are timed only by the whole-design synthesis estimate.

.. list-table:: Netlists from unknown state through reset (``make gate-reset``)
   :header-rows: 1

   * - Netlist
     - Outputs unknown before reset
     - Control outputs unknown after reset
     - Payload outputs with unknown bits after reset
   * - ``fxn_top`` (whole block)
     - 45
     - none of 19
     - 17 of 32
   * - ``fxn_hif``
     - 35
     - none of 21
     - none of 20
   * - ``fxn_hif``, routed
     - 35
     - none of 21
     - none of 20
   * - ``fxn_decode``
     - 10
     - none of 5
     - 4 of 5
   * - ``fxn_pi``
     - 8
     - none of 2
     - 6 of 6
   * - ``fxn_rate``
     - 5
     - none of 3
     - 1 of 2
   * - ``fxn_regs``, with the MSI-X table in RAM
     - 32
     - none of 17
     - 6 of 19
   * - ``fxn_cpl``, with the write counters in RAM
     - 20
     - 1 of 13
     - 4 of 11

The unknown control output of ``fxn_cpl`` is ``cq_req``, the payload beside
``cq_req_valid``, which the bench takes for a control output by its name. The
netlist of ``fxn_cpl`` from before the write counters moved gives the same
result, so ``make gate-reset UNIT=fxn_cpl`` fails on both.

``smoke`` passes on the whole block's synthesized netlist (``make gate-test
TEST=smoke``) in 155 s of simulation. It passes in 95 s on the netlist with the
MSI-X table and the write counters in RAM, and that netlist leaves reset as the
table gives for ``fxn_top``.

Registers by unit
-----------------

You can synthesize one unit alone at the slow corner with ``make synth
TOP=name``, which writes the netlist, ``cells.txt`` and ``synth.log`` into
``build/synth/``. The last note of the log gives the cells, the registers and the
slack. The table gives each unit before and after the MSI-X table of
``fxn_regs`` and the write counters of ``fxn_cpl`` were moved into RAM. The
other units did not change, so their figures are the same in both runs.
``fxn_cvs_space`` sits in ``fxn_top`` beside the other units, and its files are
in the list of ``fxn_cvs``.

.. list-table:: Units synthesized alone at the slow corner (``make synth TOP=name``)
   :header-rows: 1

   * - Unit
     - Cells before
     - Registers before
     - Cells after
     - Registers after
     - Slack after
   * - ``fxn_dmov``
     - 512,644
     - 102,136
     - 512,644
     - 102,136
     - 25 ps
   * - ``fxn_regs``
     - 137,184
     - 32,424
     - 85,163
     - 19,946
     - 144 ps
   * - ``fxn_track``
     - 107,545
     - 21,663
     - 107,545
     - 21,663
     - 19 ps
   * - ``fxn_walk``
     - 88,811
     - 20,589
     - 88,811
     - 20,589
     - 80 ps
   * - ``fxn_rate``
     - 91,806
     - 18,628
     - 91,806
     - 18,628
     - 15 ps
   * - ``fxn_media``
     - 75,703
     - 16,074
     - 75,703
     - 16,074
     - 40 ps
   * - ``fxn_cvs_space``
     - 83,787
     - 16,022
     - 83,787
     - 16,022
     - 71 ps
   * - ``fxn_cvs``
     - 54,261
     - 14,498
     - 54,261
     - 14,498
     - 33 ps
   * - ``fxn_cpl``
     - 68,292
     - 12,851
     - 43,985
     - 9,331
     - 34 ps
   * - ``fxn_hif``
     - 35,701
     - 8,514
     - 35,701
     - 8,514
     - 12 ps
   * - ``fxn_fetch``
     - 61,373
     - 8,135
     - 61,373
     - 8,135
     - 62 ps
   * - ``fxn_qctx``
     - 33,367
     - 7,520
     - 33,367
     - 7,520
     - 20 ps
   * - ``fxn_decode``
     - 26,063
     - 6,800
     - 26,063
     - 6,800
     - 5 ps
   * - ``fxn_pi``
     - 20,842
     - 4,424
     - 20,842
     - 4,424
     - 142 ps

The MSI-X table holds 129 entries of 96 bits. It was twelve RAMs of one byte
lane each, every one under the wrapper's limit of 4,096 bits, so the whole table
was built as flops. It is now one RAM of whole entries on four
``fakeregfile_128x64`` macros. Because the RAM wrapper has no write mask, a
table write first reads its entry through the table's read port, where the
completion unit's read goes first, and writes the entry back with the bytes of
its strobes replaced. The write is held for the cycle of that read, so its
response comes at least one cycle later than before.

The completion unit counted the outstanding data writes of each of its 512 slots
in ten-bit flops, each with its own adder. A write issue and a write response
can change two slots in one cycle, so each slot now has a count of writes issued
and a count of writes answered, each written by one of the two. The issued
count is kept in two RAMs, one read at the issuing slot and one at the answered
slot, and the answered count in a third, on 12 macros in all. A count is read in
the cycle of its event and written back incremented in the next, and the write
of the cycle before is forwarded to a read of the same slot. A slot is busy from
its issue until the two counts are equal again, which clears the flag one
cycle after the last response rather than with it. Because the RAMs are not
reset, a flag per slot and count marks a word that has not been written since
reset, and such a word counts as zero. The cell area of ``fxn_cpl`` went from
14,718 to 14,568 square micrometres by the synthesis estimate.

A table can move into RAM when each of its parts is written at one entry a cycle
and read at one or two, and it only saves registers when it is larger than 4,096
bits. The large tables below stay in flops for these reasons.

.. list-table:: Tables that stay in flops
   :header-rows: 1

   * - Table
     - Bits
     - Reason
   * - Namespace, tenant and vector words (``fxn_regs_tables``)
     - 9,312, 1,952 and 2,193
     - Every entry drives configuration to other units in every cycle.
   * - Token buckets by namespace (``fxn_rate_bucket``)
     - 4,864
     - Read at three namespaces a cycle (refill sizing, refill and charge) and
       written at two.
   * - Split state by namespace (``fxn_track_split_step``, ``fxn_track_split_request``)
     - about 10,000 in 19 arrays
     - Most fields are read for every namespace each cycle or written at the loaded
       and the stepped namespace in one cycle. The start LBA and the second slot are
       read at one namespace and written at one, and hold 2,336 bits together.
   * - Barrier contexts by namespace (``fxn_cvs_space_barrier``)
     - about 5,500 in 10 arrays
     - Every namespace's context is updated in parallel.
   * - Host-in ring fields (``fxn_dmov_hin``)
     - 19,456 in 11 arrays of 256 entries
     - Read at up to four entries a cycle (the landing beat, the first entry of its
       read, the unpacked side word and the retired entry), and the landed count of
       every entry is compared in parallel. Moving the beat fields would add a
       stage on the 512-bit host read data.
   * - Open lines of the host read packer (``fxn_dmov_hpack``)
     - 8,192
     - Written by entry so that it is built as registers (see Whole-design
       synthesis).
