Flaxen-NVMe synthesis and layout
================================

The block is built for one 450 MHz clock (2,222 ps) in ASAP7. You synthesize the
whole design at the slow corner to check that it meets the clock, and you place and
route it one unit at a time in the stock OpenROAD flow, because the whole block is
far past 40,000 cells. Every unit is laid out at its full size from the same
``syn/config.mk`` and ``syn/fxn.sdc``, and the data mover, which is far larger than
the others, part by part (see The data mover). Two parts of the data mover keep a
larger setup margin in repair (see Results). The commands of the synthesis tool, the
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
   * - Input delay on every input but ``clk`` and ``rst_n``
     - 650 ps maximum, 40 ps minimum
   * - Input delay on ``rst_n`` of ``fxn_top``
     - 250 ps maximum, 40 ps minimum
   * - Input delay on ``rst_n`` of a unit
     - 650 ps maximum, 300 ps minimum
   * - Output delay on every output
     - 650 ps maximum, -40 ps minimum
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2.0 fF
   * - Paths through the clear and set pins of flops
     - timed (``sta_preset_clear_arcs_enabled``)

Hold has a smaller uncertainty than setup because a hold check is made on one clock
edge, so period jitter does not apply.

The interface specification requires ``rst_n`` to fall on a clock edge and reach
the block within 250 ps, and the assertion is timed through the clear and set pins
of the flops like a path from a data input.
Its release is timed as recovery and removal at those pins. ``rst_n`` drives
nothing but them, in every unit. These paths are timed:

.. list-table::
   :header-rows: 1

   * - Design
     - Assertion (fall of ``rst_n``)
     - Release (rise of ``rst_n``)
   * - ``fxn_top``, which holds the reset synchronizer
     - from the port through the clear of the synchronizer and the clear and set
       pins of every flop to every output
     - from the synchronizer's second flop to the clear and set pins of every
       flop, as recovery and removal
   * - A unit or part laid out alone
     - from the port through the clear and set pins to the outputs whose
       receivers keep running through the reset: the media handshakes
       (``med_req_valid``, ``med_wr_tvalid``, ``med_rd_tready``, ``med_rsp_ready``
       and ``med_drain_req``), which only ``fxn_media`` and ``fxn_dmov_mout`` have,
       and ``fw_irq`` of ``fxn_regs``
     - from the port to the clear and set pins of every flop, as recovery and
       removal

The SDC tells the two apart by the design: it looks for the cells of
``u_rst_sync``, which only ``fxn_top`` holds, so no variable has to be set by the
caller. Every other path of the reset is a false path:

.. list-table::
   :header-rows: 1

   * - False path
     - Design
     - Reason
   * - From ``rst_n`` into flop and RAM inputs other than clears and sets
     - both
     - Every flop with a reset is still held at its reset value at the next edge,
       and flops without one and RAM words start unknown at power-up, so the
       design relies on none of them across a reset. The recovery check of the
       release also bounds the assertion, which takes the same buffers.
   * - From the rise of ``rst_n``
     - ``fxn_top``
     - The release may come at any time and reaches only the synchronizer's own
       flops.
   * - From the synchronizer's flops to the outputs and to the inputs of other
       flops
     - ``fxn_top``
     - The synchronized release changes no flop before the next clock edge. The
       cell library gives the set pin of ``DFFASRHQNx1_ASAP7_75t_R`` an arc from
       its release to the output, which holds only while the clear pin is low,
       and the clear of every flop that the reset sets is tied high.
   * - From the rise of ``rst_n`` to the outputs
     - unit
     - The same arc.
   * - From the fall of ``rst_n`` to outputs other than the media handshakes and
       ``fw_irq``
     - unit
     - Those outputs go to units that are held in reset at the next edge, or to
       the PCIe controller, the host or the MSI-X target, which the interface
       specification has cleared at the same edge as the block. Only the media
       backend and the firmware keep running through the reset.

A unit's ``rst_n`` is the synchronized reset, driven at the top by the
synchronizer's second flop through buffers alone. Its input delay is the budget of
that top-level reset net: at each unit's ``rst_n``, both edges must arrive between
300 ps and 650 ps after the clock edge reaches the unit's ``clk`` pin, at both
corners. The window is narrower than that of a data input, which comes through
logic of another unit with short and long paths, because the reset's arrival moves
only with the corner. The cells of the fast corner are about twice as fast as
those of the slow one (a ``BUFx2_ASAP7_75t_R`` of the hold chains took 26.7 ps at
the slow corner and 12.1 ps at the fast one), so a wire that arrives at 650 ps at
the slow corner arrives at about 300 ps at the fast one. The budgets of the top
then add up as follows:

.. list-table::
   :header-rows: 1

   * - Path at the top
     - Budget
   * - Fall at the block's ``rst_n`` after the edge at the block's ``clk``
     - 40 ps to 250 ps (interface specification)
   * - Fall from the block's ``rst_n``, through the clear of the synchronizer's
       second flop and the reset net, to each unit's ``rst_n``, less the delay of
       the clock from the block's ``clk`` pin to that unit's ``clk`` pin
     - 260 ps to 400 ps, so that the fall reaches the unit between 300 ps and
       650 ps after the edge at its ``clk`` pin
   * - Rise from the edge at the synchronizer's second flop, through the flop
       and the reset net, to each unit's ``rst_n``, counted against the edge at
       that unit's ``clk`` pin
     - 300 ps to 650 ps

The top-level reset net, like every wire of the top, is not laid out (see The data
mover), so no run checks these budgets, and the release where the units meet is
timed only inside each unit.

The exceptions and the reset budget are needed to lay the units out. Removal asks
the release to reach each flop's clear after that flop's clock edge, and hold
repair meets it with a chain of buffers on ``rst_n``, which delays the assertion
by as much (see Hold repair after the clock tree). The layouts that showed it ran
with a unit's ``rst_n`` at the data inputs' delays:

- With the assertion timed into flop inputs, the timing report of ``fxn_regs``
  synthesized alone, with ideal clocks, gave -277 ps on paths from ``rst_n`` into
  its move registers, which have no reset.
- With every output timed from ``rst_n``, the layout of ``fxn_dmov_hin`` was
  741.5 ps short at the slow corner after the clock tree, from ``rst_n`` to
  ``list_landed_status``, and ``fxn_dmov_hseg`` ended 36.2 ps short from the fall
  of ``rst_n`` to ``seg_ready``.
- With the fall of ``rst_n`` cut from the outputs of ``fxn_dmov_hin`` but its
  rise still timed, the layout was 365.8 ps short after the clock tree from the
  rise of ``rst_n``, through the set pin of ``u_read.first_data``, to
  ``landed_write_en``.
- With the assertion timed to the media handshakes alone and a minimum delay of
  40 ps, the layout of ``fxn_media`` was 235.0 ps short at the slow corner after the
  clock tree, from ``rst_n`` to ``med_req_valid``, which a flop drives. Removal at
  the fast corner, where the flops see the clock 301 ps after the port, had put 18
  hold buffers ahead of the reset's tree, and with the input and slew buffers
  among them they took 707 ps at the slow corner.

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

1. The unit's file list, the first ``rtl/*/UNIT.f`` (``rtl/hif/fxn_hif.f``, or
   ``rtl/dmov/fxn_dmov_hin.f`` for a part of the data mover), after the package and
   the library, is synthesized at the slow corner.
2. The netlist is placed and routed by the stock flow as its synthesis result, so
   the flow's own synthesis step does not run.
3. ``syn/unit_checks.tcl`` reads the final layout and its extracted parasitics and
   reports the worst setup and hold slack at the slow (``WC``) and fast (``BC``)
   corners, the worst recovery and removal slack of the reset apart from them, the
   worst slack of the reset's assertion to the outputs (part of the setup figure,
   and ``none`` in a unit where no output has such a path), the signal nets with
   no wire, the violations left in the router's report and the cell count without
   fill and tap cells. It prints the worst paths of a check that fails.
4. The routed netlist is proved equal to the RTL of the unit.

A unit passes when every slack is zero or more, recovery and removal are timed at
both corners, no signal net is left without a wire, the router reports no
violation and the equivalence check proves the netlists equal. A step that does
not run is a failure. ``JOBS`` sets the cores of the flow and of synthesis, and
should stay at 3 or fewer on a shared machine.
``make pnr-report`` prints one line a unit from the layouts in ``build/pnr``.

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
added for hold. After the clock tree, ``syn/post_cts.tcl`` repeats hold repair
with room for more buffers than the stock limit (see Hold repair after the clock
tree).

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
     - 6 ps
   * - After
     - 1,281,202
     - 267,232
     - 651
     - 35 ps
   * - With the landing credit, the landing slot tables in RAM and the edge registers below
     - 1,177,937
     - 248,956
     - 677
     - 60 ps
   * - With the reset timed, the barrier raised at issue and streaming Read answers
     - 1,171,100
     - 247,586
     - 681
     - -15 ps
   * - With the SGL walker's line store and the registered go stage of the Compare engine
     - 1,165,587
     - 245,168
     - 697
     - -15 ps
   * - Current, with the early read of the next PRP list line, the host write builders' early segment load and the SGL flag of the run stage
     - 1,176,943
     - 245,678
     - 697
     - -15 ps

Slack is the synthesis estimate. The RAM macros of the current design are 32
``fakeram7_256x256``, 16 ``fakeram_256x64`` and 649 ``fakeregfile_128x64``. Its
latest path is the release of the reset, from the synchronizer's second flop to
the clear of ``pick_tenant`` in the fetch arbiter, which no run timed while
``rst_n`` had a false path. The estimate counts the reset net to all 245,678
registers as buffered, and misses the clock on it by 15 ps. A second synthesis
of the design before the early PRP list read, the segment load and the run stage's
SGL flag, with a false path
to every clear and set pin, run only to see the rest, met the clock with 77 ps to spare, on a path inside the fetch arbiter. A third, with the
synchronizer's last flop copied once for each unit (13 copies, each driving one
unit's reset), missed the clock by 80 ps on the release to a flop of ``fxn_hif``,
so the design keeps one synchronizer. Why the copies estimated worse was not
analysed. The design before,
with 60 ps to spare, had its latest path from the register of the Copy engine's
room in the grant part of ``fxn_dmov`` to the ``fit`` flops of its credit stage.

Every unit and part below was laid out again with the reset constraints above, every
net of every layout is routed, and the router reports no violation. Every layout
meets setup, hold, recovery and removal at both corners and is proved equal to its
RTL, so every layout passes. ``fxn_media``,
``fxn_dmov_mout`` and ``fxn_regs`` time the reset's assertion to their outputs whose
receivers keep running, and meet it with 281.3, 261.2 and 300.8 ps to spare at the
slow corner.

.. list-table:: Unit layouts (``make pnr UNIT=name JOBS=2``), slack in ps
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells routed
     - Setup, WC
     - Hold, WC
     - Recovery, WC
     - Removal, WC
     - Setup, BC
     - Hold, BC
     - Recovery, BC
     - Removal, BC
   * - ``fxn_hif``
     - 35,922
     - 55,222
     - 332.2
     - 60.6
     - 1,233.2
     - 249.1
     - 680.9
     - 19.0
     - 1,404.5
     - 245.2
   * - ``fxn_decode``
     - 26,231
     - 40,532
     - 95.2
     - 64.4
     - 1,413.1
     - 127.1
     - 517.7
     - 19.0
     - 1,495.8
     - 179.5
   * - ``fxn_pi``
     - 20,840
     - 30,014
     - 416.1
     - 58.8
     - 1,619.4
     - 139.0
     - 662.5
     - 17.3
     - 1,586.6
     - 194.4
   * - ``fxn_qctx``
     - 33,406
     - 47,380
     - 247.4
     - 33.6
     - 959.8
     - 130.7
     - 655.3
     - 19.2
     - 1,283.4
     - 174.4
   * - ``fxn_fetch``
     - 61,108
     - 81,736
     - 46.1
     - 65.7
     - 1,067.5
     - 163.6
     - 836.1
     - 13.9
     - 1,334.5
     - 194.3
   * - ``fxn_walk``
     - 89,080
     - 123,610
     - 120.1
     - 38.2
     - 1,208.8
     - 125.9
     - 499.9
     - 12.7
     - 1,396.7
     - 175.3
   * - ``fxn_track``
     - 108,237
     - 165,509
     - 121.8
     - 27.0
     - 688.6
     - 171.6
     - 540.7
     - 14.9
     - 1,167.0
     - 185.0
   * - ``fxn_rate``
     - 91,702
     - 111,584
     - 71.6
     - 53.4
     - 527.6
     - 167.5
     - 843.4
     - 18.3
     - 1,067.6
     - 196.0
   * - ``fxn_cpl``
     - 44,527
     - 78,204
     - 75.0
     - 35.1
     - 819.6
     - 144.2
     - 668.3
     - 19.6
     - 1,230.2
     - 177.7
   * - ``fxn_regs``
     - 85,075
     - 135,777
     - 156.2
     - 34.5
     - 366.8
     - 146.3
     - 543.4
     - 18.3
     - 881.9
     - 195.9
   * - ``fxn_media``
     - 71,882
     - 120,255
     - 258.5
     - 31.3
     - 1,139.0
     - 68.1
     - 580.2
     - 11.9
     - 1,357.9
     - 143.1
   * - ``fxn_cvs``
     - 56,470
     - 111,122
     - 59.1
     - 37.5
     - 1,145.7
     - 175.2
     - 489.6
     - 14.3
     - 1,380.8
     - 188.5
   * - ``fxn_dmov_grant``
     - 41,922
     - 84,458
     - 41.7
     - 39.1
     - 882.7
     - 184.9
     - 543.1
     - 7.0
     - 1,250.8
     - 184.1
   * - ``fxn_dmov_buf``
     - 42,659
     - 108,558
     - 195.5
     - 66.5
     - 1,037.7
     - 156.2
     - 897.6
     - 20.0
     - 1,326.6
     - 174.2
   * - ``fxn_dmov_mout``
     - 59,547
     - 103,518
     - 227.2
     - 25.3
     - 1,209.7
     - 129.4
     - 585.8
     - 15.5
     - 1,389.7
     - 179.3
   * - ``fxn_dmov_drain``
     - 123,134
     - 258,792
     - 28.7
     - 15.6
     - 397.5
     - 187.4
     - 494.3
     - 17.3
     - 1,023.9
     - 181.9
   * - ``fxn_dmov_hin``
     - 104,379
     - 177,679
     - 60.9
     - 32.8
     - 869.7
     - 208.4
     - 485.3
     - 18.5
     - 1,262.2
     - 199.9
   * - ``fxn_dmov_min``
     - 5,639
     - 17,748
     - 133.2
     - 68.0
     - 1,616.9
     - 119.2
     - 521.9
     - 20.8
     - 1,586.4
     - 181.3
   * - ``fxn_dmov_wreq``
     - 10,470
     - 12,709
     - 62.4
     - 65.2
     - 1,319.0
     - 225.7
     - 513.7
     - 20.0
     - 1,439.4
     - 237.7
   * - ``fxn_dmov_hseg``
     - 2,235
     - 3,781
     - 71.9
     - 66.5
     - 1,461.1
     - 128.0
     - 507.9
     - 16.0
     - 1,502.0
     - 192.3

The layouts ran with ``JOBS=2``, three at a time on the 8-core machine that other
work shared, and took from 80 s to 14 minutes each up to the equivalence check.
``fxn_dmov_drain`` ran with ``JOBS=3`` on its final RTL with the Compare engine's
go stage and the host write builders' load of a piece's next segment in the step
that ends the one before. ``fxn_walk`` ran with ``JOBS=2`` on its final RTL with
the SGL walker's line store and early next-page read and the PRP walker's early
read of the next list line. ``fxn_rate``, ``fxn_track``, ``fxn_cvs``, ``fxn_dmov_grant``
and ``fxn_dmov_hseg`` ran on their final RTL,
with the admission window compared as a signed number, the namespace barrier
raised at issue and Read answers that stream through the segment rings. ``fxn_dmov_hin``, ``fxn_dmov_mout`` and ``fxn_dmov_buf`` ran
before the streaming Read answers were merged, which changed only
``fxn_dmov_pkg`` among their files, in types and functions that they don't use.
Their netlists synthesized again on the final tree are the same byte for byte.
``fxn_dmov_wreq`` ran last, with ``JOBS=3``, on its final RTL with the SGL flag
per slot that keeps SGL Writes with separate metadata out of runs. Every other
unit ran on its final RTL. ``fxn_media`` and ``fxn_regs`` were
checked again after their layouts with the check script that reports the
assertion slack. ``fxn_dmov_drain`` keeps the least setup slack of the passing
layouts, 28.7 ps at the slow corner, ``fxn_dmov_grant`` the least hold slack, 7.0
ps at the fast corner, ``fxn_regs`` the least recovery slack, 366.8 ps at the slow corner, and
``fxn_media`` the least removal slack, 68.1 ps at the slow corner.

``fxn_dmov_grant`` and ``fxn_dmov_drain`` keep 70 ps of setup slack in repair, and
every other unit 20 ps (``syn/config.mk``). With 20 ps, the first layout of
``fxn_dmov_grant`` met the clock with 38.6 ps on the global routes and ended 13.7
ps short at the slow corner on the extracted wires, on a path from the input
``piece`` through two chains of hold buffers into ``pi_lookup_slba`` of its PI
control, where hold had 130.9 ps to spare at the fast corner. The second, with
70 ps, passes.

``fxn_dmov_drain`` keeps its Compare engine's dispatch in a go stage of flops,
filled from the engine's RAM reads, so ``cmp_go_valid`` and the go fields start at
flops. The stage notes a piece as landed one cycle after the commit count reaches
its registered stamp. Without the stage the output missed setup by 18.5 ps at the
slow corner, on a path from the read register of the outcome RAM, which sees the
clock about 620 ps after the port. The events of host-in and media-out enter the
event merge through skid buffers, so their readies start at flops. The shared
read port of host-out, the Compare engine and the list reader pads its three
requesters to four, so that no index selects past the end of its arrays. Where
one did, the reference netlist held unknown values there, and every equivalence
check of the part ended undecided at its budget.

Each host write builder of ``fxn_dmov_drain`` loads a piece's next segment in the
cycle whose step ends the one before, unless that step leaves a spill line to
write, so Data Blocks that end at line boundaries reach the host one line a cycle.
The ready of each segment ring therefore depends on its builder's chunk and
segment counts, and drives the ring's 512 release flags. In synthesis at the slow
corner (``make synth TOP=fxn_dmov_drain``) the part meets the clock with 5 ps to
spare, on the reset's path into a builder's ``chunk_used``. Its latest path
between registers has 53.6 ps, from a builder's ``chunk_used`` to its
``acc_strb``, and the paths into the rings' release flags and output queues have
more than 400 ps in the synthesis timing report, which takes ideal clocks and
wires.

The data mover
~~~~~~~~~~~~~~

``fxn_dmov`` is about 400,000 cells, far past what one layout takes here. A
layout of the whole unit at 512,644 cells was stopped after 43 minutes in hold
repair after the clock tree, with setup 842.6 ps short at the slow corner on the
output ``seg_ready``. It is therefore laid out by its parts, each from a list of
its own in ``rtl/dmov/``: ``fxn_dmov_grant`` (credit and allocation),
``fxn_dmov_buf`` (the buffer banks), ``fxn_dmov_mout`` (media-out),
``fxn_dmov_drain`` (host-out, the Compare engine and the landing events), and the
four parts of host landing, ``fxn_dmov_hin`` (host-in), ``fxn_dmov_min``
(media-in), ``fxn_dmov_wreq`` (the walker requests) and ``fxn_dmov_hseg`` (the
write segment queue). The modules ``fxn_dmov`` and ``fxn_dmov_land``, which only
connect their parts, are not laid out, so ``make pnr-report`` lists them as not
run, and the wires between the parts are timed only by the whole-design
synthesis estimate.

Hold repair after the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The input delays are counted from the clock at its port, while a unit's flops see
the clock 130 to 470 ps later, so every short path from an input needs that much
added delay for hold. The stock repair inserts at most 20% of the cells as
buffers. ``fxn_dmov_min`` takes 512-bit media beats straight into registers, and
with the stock repair it stopped at its limit of 2,302 buffers with hold 255.5 ps
short at the slow corner. ``syn/post_cts.tcl`` repeats hold repair after the
clock tree with a limit of 60% and the same margins, and that layout inserted
7,913 more buffers and met both corners. The hook changes nothing in a layout
where the stock repair has already met hold, and every layout in the table ran
with it.

The reset's minimum input delay is counted from the ideal clock too, so removal
asks the same of it: the release must reach each flop's clear after that flop's
clock edge. Where the reset's minimum delay of 300 ps and its buffer tree fall
short of that, hold repair puts a chain of buffers on ``rst_n`` ahead of the tree,
and the chain delays the assertion by as much.

Inputs registered at the unit's edge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where an input reaches flops both by a short path and through long logic, hold
repair places its buffers on the input's trunk, and the long paths then miss the
clock. Four units register such inputs where they enter, so that their long
paths start at a flop.

- ``fxn_cpl`` registers the MSI-X masks and the coalescing tick period. Each fans
  out to all 129 vectors, and the unit was 26.5 ps short before the registers.
- ``fxn_fetch`` registers the arbitration settings (AB, the three weights and the
  WRR enable), so a write of ARB reaches the arbiter one cycle later. Without the
  register the unit missed hold at the fast corner by 18.5 ps on paths from
  ``arb_cfg`` into the class credits.
- ``fxn_track`` holds a grant that the splitter refuses in a register at its
  edge, and its ready is low only while that register is full. With the ready
  straight from the splitter it was 199.58 ps short at the slow corner after the
  clock tree. A skid buffer in the same place also met the clock, but its cycle on
  every grant took 128 KiB sequential Reads of 512-byte blocks (``make test
  TEST=perf_seq_512``) from 95.10% to 89.52% of the host port, below their target
  of 90%.
- ``fxn_dmov_grant`` registers the tenant settings and the Copy engine's room
  (see the table below).

``fxn_media`` missed setup at the slow corner by 4.3 ps from the input
``mbeat_ready`` to a data flop of the beat skid buffer in ``fxn_media_record``. A
skid's ready steers the load of every data bit, and the hold buffers on the short
paths from the input lay on that long fan-out too. The record stage now hands
beats and events on through two-entry FIFOs (``fxn_lib_fifo``), whose ready
steers only the pointers and the count. They give the same valid and ready as the
skids in every cycle, and the same data while valid.

Each layout of ``fxn_dmov_grant`` in this table removed the paths that failed the
one before, all of which started at inputs. These layouts ran without the hold
repair hook, and the last one passed with it as well (see the table above).

.. list-table:: Layouts of ``fxn_dmov_grant``, slack in ps
   :header-rows: 1

   * - Design
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
     - Worst path
   * - Inputs straight into the credit checks
     - -9.8
     - -213.3
     - 522.5
     - -131.1
     - ``copy_stage`` to ``fit`` for setup, ``tenant_cfg`` to ``holds`` for hold
   * - Tenant settings registered, taken frees counted a cycle later
     - -6.5
     - 25.3
     - 486.7
     - 7.3
     - ``verify_slot_request`` to the first sizing stage
   * - First sizing stage loaded in every cycle, record counts a cycle late
     - -11.3
     - 26.0
     - 513.1
     - 11.1
     - ``copy_piece_room`` to ``fit``
   * - Copy engine's room registered
     - 39.8
     - 29.0
     - 510.2
     - 15.6
     - met

The tenant settings and the Copy engine's room are registered where they enter
the part, so a change of CREDIT_CAP reaches the credit checks one cycle later. The
engine keeps room for two pieces it does not count yet, and a Copy destination is
picked at most every third cycle, so a room one cycle old still covers every piece
in flight. A range taken at a free port and a chunk taken at the loose free port
are counted in the cycle after the take, which delays the return of their credit
by one cycle. The first sizing stage of the allocator loads in every cycle instead
of on each piece. The counts of media beats taken and committed, which hold back
the record of a staged Copy piece, are kept a cycle late and corrected where they
are read, so the record check is unchanged.

Router violations at the RAM macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fxn_fetch`` and ``fxn_walk`` kept 3 and 27 violations at their macros with the
track alignment alone (1,477 and 6,444 before it). With the macros' own straps
and M5 blocked over their pins, both route clean (see RAM macro placement).

Before the alignment was found, other changes were tried on ``fxn_qctx`` and did
not help. Two reruns of the router alone on the same global routes, one with vias
kept inside pins from M4 up (``VIA_IN_PIN_MIN_LAYER = M4``) and one with wires
allowed off the tracks, left 1,528 and 1,538 violations. Whole layouts at 25% and
15% core utilization instead of 40% left 625 and 845.

``fxn_cvs``, with 60 macros, missed hold at the fast corner by 0.9 ps with hold
repaired to 10 ps (see the hold margin above), and passes with 20 ps.

The wires between units are not laid out at all, so paths that cross units are
timed only by the whole-design synthesis estimate. The constraints give every
unit port 650 ps of input and 650 ps of output delay, so a path from the output
logic of one unit to the input logic of another may take up to about 3,000 ps
while both units meet their own constraints. The data ports have no timing budget
between units. The reset net alone has one (see Constraints), and no run checks it.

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
   * - ``fxn_decode``
     - 10
     - none of 5
     - 4 of 5
   * - ``fxn_pi``
     - 8
     - none of 2
     - 6 of 6
   * - ``fxn_qctx``
     - 18
     - none of 9
     - 4 of 9
   * - ``fxn_fetch``
     - 15
     - none of 8
     - 5 of 8
   * - ``fxn_walk``
     - 5
     - none of 4
     - 2 of 2
   * - ``fxn_track``
     - 24
     - none of 21
     - 8 of 11
   * - ``fxn_rate``
     - 6
     - none of 3
     - 2 of 3
   * - ``fxn_cpl``
     - 20
     - 1 of 13
     - 4 of 11
   * - ``fxn_regs``
     - 32
     - none of 17
     - 6 of 19
   * - ``fxn_media``
     - 22
     - none of 9
     - 12 of 13
   * - ``fxn_cvs``
     - 19
     - 1 of 12
     - 7 of 8
   * - ``fxn_dmov_grant``
     - 36
     - none of 17
     - 12 of 27
   * - ``fxn_dmov_buf``
     - 8
     - none of 4
     - 4 of 4
   * - ``fxn_dmov_mout``
     - 21
     - none of 9
     - 13 of 13
   * - ``fxn_dmov_drain``
     - 33
     - none of 18
     - 15 of 19
   * - ``fxn_dmov_hin``
     - 25
     - none of 7
     - 16 of 27
   * - ``fxn_dmov_min``
     - 6
     - none of 2
     - 4 of 4
   * - ``fxn_dmov_wreq``
     - 3
     - 1 of 3
     - 1 of 3
   * - ``fxn_dmov_hseg``
     - 2
     - none of 2
     - 1 of 1

Every netlist is the synthesis of the layouts above, or of ``make synth`` for the
whole block, and the bench asserts ``rst_n`` just after a rising clock edge. The
unknown control output of ``fxn_cpl`` is ``cq_req``, of ``fxn_cvs`` ``list_req``
and of ``fxn_dmov_wreq`` ``seg_req``. Each is the payload beside an output whose
name ends in ``valid``, which the bench takes for a control output by its name,
and holds unknown bits while that valid is low after reset. ``make gate-reset``
therefore fails for these three units.

``smoke`` passes on the whole block's synthesized netlist (``make gate-test
TEST=smoke``), in 76.7 s of simulation on the netlist of the current design, and
that netlist leaves reset as the table gives for ``fxn_top``.

Registers by unit
-----------------

You can synthesize one unit alone at the slow corner with ``make synth
TOP=name``, which writes the netlist, ``cells.txt`` and ``synth.log`` into
``build/synth/``. The last note of the log gives the cells, the registers and the
slack. The table gives each unit before the MSI-X table of ``fxn_regs`` and the
write counters of ``fxn_cpl`` were moved into RAM, and now. Since then the data
mover has taken its landing slot tables into RAM beside the landing credit (review
row R37) and registered inputs of its grant part, and ``fxn_track``, ``fxn_media``
and ``fxn_fetch`` have the edge changes of Inputs registered at the unit's edge.
The other units did not change, so their figures are the same in both runs.
Since the table was taken, the SGL walker has its line store, the PRP walker
reads the next list line early, the Compare engine has its go stage, the host
write builders load a piece's next segment early, the run stage keeps an SGL flag
per slot, and the constraints time the release of the reset. On that RTL, ``fxn_walk`` alone gives
89,080 cells and 17,947 registers and ``fxn_dmov``
405,879 cells and 85,346 registers, and by the estimate each misses the clock on
the release of ``rst_n`` to a clear pin, by 6 ps and 4 ps. Their layouts time the
same release as recovery and meet it (see the layout table). ``fxn_cvs_space`` sits in ``fxn_top`` beside the other units, and its files are
in the list of ``fxn_cvs``.

.. list-table:: Units synthesized alone at the slow corner (``make synth TOP=name``)
   :header-rows: 1

   * - Unit
     - Cells before
     - Registers before
     - Cells now
     - Registers now
     - Slack now
   * - ``fxn_dmov``
     - 512,644
     - 102,136
     - 403,298
     - 83,571
     - 59 ps
   * - ``fxn_regs``
     - 137,184
     - 32,424
     - 85,163
     - 19,946
     - 144 ps
   * - ``fxn_track``
     - 107,545
     - 21,663
     - 107,529
     - 21,670
     - 37 ps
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
     - 73,640
     - 16,078
     - 59 ps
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
     - 61,505
     - 8,163
     - 67 ps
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
   * - Host-in slot state (``fxn_dmov_hin_beat``, ``fxn_dmov_hin_retire``)
     - 5,120 in 4 arrays of 512 entries
     - The error and open-read bits are written at every slot that a merged read
       serves in one cycle, the line counts at up to three slots a cycle, and the
       done state of every tenant's head slot is read in each cycle.
   * - Open lines of the host read packer (``fxn_dmov_hpack``)
     - 8,192
     - Written by entry so that it is built as registers (see Whole-design
       synthesis).
