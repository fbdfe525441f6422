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

   * - Cells
     - Registers
     - RAM macros
     - Slack at 2,222 ps
   * - 1,196,918
     - 265,906
     - 589
     - 34 ps, by the synthesis estimate

The RAM macros are 32 ``fakeram7_256x256``, 16 ``fakeram_256x64`` and 541
``fakeregfile_128x64``.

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
     - 35,903
     - 54,930
     - 0
     - 0
     - 180.8
     - 54.2
     - 539.4
     - 13.2
     - proved
     - 257 s
   * - ``fxn_decode``
     - 26,010
     - 38,717
     - 0
     - 0
     - 189.2
     - 48.6
     - 550.9
     - 10.0
     - proved
     - 325 s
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
     - 257 s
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
     - 46,150
     - 0
     - 0
     - 256.1
     - 42.8
     - 661.3
     - 14.2
     - proved
     - 225 s
   * - ``fxn_fetch``
     - 62,036
     - 81,017
     - 0
     - 3
     - 13.7
     - 52.9
     - 825.3
     - 8.8
     - proved
     - 318 s
   * - ``fxn_walk``
     - 88,811
     - not reached
     - not reached
     - 27
     - not reached
     - not reached
     - not reached
     - not reached
     - not run
     - 635 s
   * - ``fxn_cpl``
     - 68,292
     - 107,250
     - 0
     - 0
     - 44.6
     - 52.6
     - 652.3
     - 19.8
     - proved
     - 323 s
   * - ``fxn_media``
     - 75,703
     - 123,099
     - 0
     - 0
     - 227.4
     - 17.0
     - 955.8
     - 7.6
     - proved
     - 610 s
   * - ``fxn_cvs``
     - 54,261
     - 101,424
     - 0
     - 0
     - 5.1
     - 29.1
     - 521.9
     - 5.4
     - proved
     - 908 s

The times are wall times on the shared 8-core machine at a load average of 25 to
60, with ``JOBS=3``. ``fxn_rate``, the largest unit that routes, meets setup at
the slow corner with 24.9 ps to spare, with the admission window size registered
where it enters the unit. It kept 36.1 ps with hold repaired to 10 ps.

``fxn_cpl`` routes clean with the aligned macros and meets setup at the slow
corner with 44.6 ps to spare (49.5 ps with hold repaired to 10 ps). The MSI-X masks and the coalescing tick period are
registered where they enter the unit. Each of them fans out to all 129 vectors,
and the same input also reaches the vector flops by a short path, so hold repair
placed chains of buffers on it that lengthened its long paths past the clock. The
layout's hold repair inserted 17,098 buffers after the clock tree and 11,215 after
global routing.

``fxn_fetch`` had 1,477 violations before the alignment and has 3 with it. All
three are one end-of-line fault on M5 between the access vias of two
neighbouring pins (``rdata_out[10]`` and ``rdata_out[11]``) of one macro, which
the router could not clear in 18 rounds. A second routing call on the routed
wires left the same 3 after 20 more rounds. The unit meets both corners and is proved
equal to its RTL, but fails the unit check on those violations.

``fxn_walk``, with 56 macros, had 6,444 violations before the alignment and has
27 with it, all within 1 um of a macro. In 21 of them the other
shape belongs to a macro or to a supply net. The flow stops at the extraction of the final report,
which refuses a layout with faults, so the unit has no slack figures and no
equivalence check. Before the alignment was found, other changes were
tried on ``fxn_qctx`` and did not help. Two reruns of the router alone on the
same global routes, one with vias kept inside pins from M4 up
(``VIA_IN_PIN_MIN_LAYER = M4``) and one with wires allowed off the tracks, left
1,528 and 1,538 violations. Whole layouts at 25% and 15% core utilization
instead of 40% left 625 and 845.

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

``smoke`` passes on the whole block's synthesized netlist (``make gate-test
TEST=smoke``) in 155 s of simulation.
