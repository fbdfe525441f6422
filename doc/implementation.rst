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
     - 711 ps maximum, 40 ps minimum
   * - Output delay on every output
     - 1,611 ps maximum, -40 ps minimum
   * - Input and output delay on the block's own ports
     - 650 ps maximum, minimum as above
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

Budget between units
--------------------

Because every unit is laid out alone with the same constraints, the port delays
split each path between two units of ``fxn_top`` into a share for the unit that
drives it, a share for the unit that receives it, and an allowance for the top
level. Each unit check subtracts the setup uncertainty, and the whole block
subtracts it once, so the shares compose when the input and output delays add up
to at least the period, less the uncertainty, plus the allowance.

.. list-table::
   :header-rows: 1

   * - Share
     - Time
   * - Driving unit, clock to its output pin (2,222 - 1,611 - 50)
     - 561 ps
   * - Receiving unit, input pin to its flop (2,222 - 711 - 50)
     - 1,461 ps
   * - Top level, wire and glue between the pins (2,172 - 561 - 1,461)
     - 150 ps
   * - Input to output of one unit (2,222 - 711 - 1,611 - 50)
     - -150 ps

The output share is small because every unit output leaves from a flop, through
at most a gate or two (an AND with a registered valid, a mux selected by a
register). The receiving unit keeps the decode, lookups and arbitration behind its
inputs. A combinational path from an input of a unit to one of its outputs can
never meet its unit check, so a unit must have none. The rules below apply to
every unit of ``fxn_top``, and the units that don't follow them yet are given
under Results:

* A ready is a function of the unit's own registers. Where a pipeline's ready
  used to reach an input port, the port takes its data through a skid buffer
  (``fxn_lib_skid``), which adds one cycle and keeps one transfer a cycle.
* Where an arbiter's grant used to depend on the valids of other ports, those
  ports take their data through skid buffers, or the grant is taken from
  registered state, as at the host write port.
* A valid, payload or status output leaves from a register. Where a FIFO drives
  an output, it keeps its head in a register of its own (``OUT_REG`` of
  ``fxn_lib_fifo``), which changes no cycle of its behaviour.
* Logic in ``fxn_top`` between units is at most one gate deep: the OR that forms
  ``rate_abort``, the AND that forms ``ctrl_idle`` and the mux that merges the
  protection settings into ``media_pi``. It is counted in the 150 ps.

The protection engine (``fxn_pi``) is not a unit of ``fxn_top``. It is placed
inside the media port and the data mover, where its ready chain from ``out_ready``
to ``in_ready`` is a path inside those units, so the rules are not applied to it.
Laid out alone with these constraints it can't meet the clock on that path. A
skid buffer on its input met it (34 ps of slack alone), but its registers took the
media port from 3 ps of slack to -66 ps, so it was taken out again.

The block's own ports (the AXI4-Lite slave, the host AXI4 master, the MSI-X
writes, ``msix_enable``, ``msix_function_mask``, the media ports and ``fw_irq``)
face the PCIe controller, host memory and the media backend, not another unit.
They keep 650 ps of input and output delay, in the block and in the units that
carry them (``fxn_regs``, ``fxn_hif``, ``fxn_cpl``, ``fxn_media`` and
``fxn_dmov``). At the top the flops see the clock after a tree of about 300 ps,
while port delays count from the clock at the port, so an output delay of
1,611 ps would leave a block output about 250 ps after the clock edge at the
flop. The SDC finds these ports by name.

The 150 ps covers the route between the pins of neighbouring units, one gate of
glue and the skew between the clock pins of the two units. No run checks the
route or the skew, because the block is not laid out whole. The whole-design
synthesis of ``make synth`` checks the shares and the glue without routes, and
any path between units that it times within 222 ps of the clock gets a register.

The interfaces below gained a cycle of latency. No cycle count that the interface
specification gives for the block's ports changes, except that the PBA bits and
the shutdown's check of outstanding messages see a mask change one cycle later.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Change
     - Effect
   * - ``fxn_decode``
     - ``sqe``
     - skid buffer on the input
     - fetched entries reach decode one cycle later
   * - ``fxn_cpl``
     - ``dec_cpl``, ``trk_cpl``, ``adm_cpl``
     - skid buffers on the inputs
     - completions reserve their CQ entry one cycle later
   * - ``fxn_cpl``, ``fxn_regs``
     - ``msix_rd_entry``
     - registered in the register block
     - every MSI-X message starts one cycle later
   * - ``fxn_cpl``
     - ``msix_idle``, ``msix_pending``, ``cq_parked``
     - registered
     - they follow a mask change, or a parked CQ, one cycle later
   * - ``fxn_regs``
     - ``qctx_evt``, ``fetch_evt``, ``cpl_evt``
     - skid buffers on the inputs
     - their events are queued one cycle later, and a queue command's answer
       waits until the queue context's event has been queued
   * - ``fxn_walk``
     - ``seg_req``, ``ar``
     - skid buffers on the input and the output
     - segment requests are taken, and list reads sent, one cycle later
   * - ``fxn_hif``
     - ``fetch_ar``, ``walk_ar``
     - skid buffers on the inputs
     - SQ fetch and list reads reach the host one cycle later
   * - ``fxn_hif``
     - ``fetch_r``, ``walk_r``, ``hrd_beat``, ``mbx_rd_beat``
     - register after the routing by ID
     - host read data reaches its client one cycle later, and an ID (with its
       share of READ_CAP) is freed as its last beat enters the register
   * - ``fxn_hif``
     - ``hwr``, ``mbx_wr``, ``cqe_wr``
     - registered grant
     - the write port takes one cycle to turn to another client
   * - ``fxn_qctx``
     - ``db``, ``fetch_req``, ``cq_req``
     - registered turn
     - a doorbell is taken from the cycle after it is offered, and its pipeline
       is kept from fetch and CQ requests while it waits
   * - ``fxn_cvs``
     - ``piece_room``
     - registered, with one entry more kept free
     - the data mover's credit stage sees the Copy engine's room one cycle later
   * - ``fxn_qctx``
     - ``qcmd``
     - ready no longer follows ``ctrl_clear``
     - a queue command taken in the cycle that the clear arrives runs first, and
       its queue is then deleted with the others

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
is repaired with 10 ps to spare, because the extracted wires of the final layout
left register loops about 5 ps short of the estimate made during repair. The
input delays are given against the clock at its port, while the flops see it
after the clock tree, so paths from inputs need delay added for hold. The
layout of ``fxn_hif`` inserted 13,098 hold buffers, 5,745 port buffers and 2,216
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
   * - 1,366,757
     - 288,229
     - 635
     - 57 ps, by the synthesis estimate

The RAM macros are 32 ``fakeram7_256x256``, 16 ``fakeram_256x64`` and 587
``fakeregfile_128x64``. The latest path runs inside ``fxn_track``, from
``u_split.u_step.select_ns`` back to itself. The run before it met the clock by
5 ps on a path between units, from the start queue count of the Copy engine's
walk (``u_cvs.u_walk.u_start.count``) through ``piece_room`` to the credit fit of
the data mover (``u_dmov.u_grant.u_alloc.u_credit.fit``), so ``piece_room`` is now
registered. A run reports only its latest path, so the other paths between units
within 222 ps of the clock are not known.

With 711 ps and 1,611 ps on the block's own ports as well, the synthesis missed
the clock by 221 ps, on paths to ``med_rsp_ready`` and other block outputs from
the reset release flop of the skid buffers, which synthesis shares between units.
That is why those ports keep 650 ps. A second synthesis of that version that kept
every unit as its own module missed by 220 ps on the same kind of path (to
``med_wr_tvalid``), and none of the 300 endpoints it listed as worst before repair
lay on a path from one unit to another.

Each unit is synthesized alone at the slow corner with ``make synth-unit
UNIT=name JOBS=2``, which reads the unit's file list with ``syn/fxn.sdc``. The
first columns are the design before its unit edges were registered, synthesized
with 711 ps and 1,611 ps on every port, before the block's own ports got their
650 ps. Slack is the synthesis estimate in ps.

.. list-table:: Unit synthesis with the budget between units (``make synth-unit``)
   :header-rows: 1

   * - Unit
     - Slack before
     - Latest path before
     - Slack after
     - Latest path after
   * - ``fxn_regs``
     - -193
     - ``qctx_evt_valid`` to ``qctx_evt_ready``
     - 15
     - ``u_mailbox.count`` to ``admin_ready``
   * - ``fxn_qctx``
     - -80
     - ``db_valid`` to ``fetch_req_ready``
     - 15
     - ``state`` to ``db_ready``
   * - ``fxn_fetch``
     - -87
     - ``u_ar`` read pointer to ``ar``
     - 58
     - ``sq_tenant`` to ``u_arb.cand_fused``
   * - ``fxn_hif``
     - -109
     - ``u_rd.u_r_in.main_data`` to ``mbx_rd_beat``
     - 3
     - ``u_wr.u_order.count`` to ``hwr_beat_ready``
   * - ``fxn_decode``
     - -307
     - ``sq_deleting`` to ``sqe_ready``
     - 63
     - ``ctrl_en`` to ``u_route.u_slot_ram``
   * - ``fxn_rate``
     - 15
     - ``u_cost.charge_recip`` to ``u_cost.multiply_piece``
     - 15
     - unchanged
   * - ``fxn_track``
     - -468
     - ``u_split.select_ns`` to ``piece_gnt_ready``
     - -495
     - unchanged, ``u_split.u_step.select_ns`` to ``piece_gnt_ready`` after the
       splitter was split in two files
   * - ``fxn_walk``
     - -116
     - RAM read data of ``u_ctx_ram`` to ``seg_req_ready``
     - 38
     - ``u_ar_out.accepting`` to ``seg_req_ready``
   * - ``fxn_cvs``
     - -580
     - read enable of ``u_ctx`` to ``list_req``
     - -619
     - read row of ``u_ctx`` to ``list_req``, with only ``piece_room`` registered
   * - ``fxn_cpl``
     - -235
     - ``msix_mask`` to ``msix_idle``
     - 25
     - ``u_event_fifo`` read pointer to ``evt``
   * - ``fxn_pi``
     - -102
     - ``out_ready`` to ``in_ready``
     - -102
     - unchanged

The file lists of ``fxn_media`` and ``fxn_dmov`` leave out the protection
engine, and ``fxn_cvs_space`` has none of its own, so these three are synthesized
alone from the whole design's list with ``make synth TOP=name JOBS=2``. None of
them was changed for the budget.

.. list-table:: Synthesis alone from the whole design's list (``make synth TOP=name``)
   :header-rows: 1

   * - Unit
     - Slack
     - Latest path
   * - ``fxn_media``
     - 1
     - ``u_go`` read pointer to ``wr_go_tag``
   * - ``fxn_dmov``
     - -611
     - read enable of the RAM ``u_drain.u_cmp.u_landed`` to ``wr_go_ready``
   * - ``fxn_cvs_space``
     - -451
     - ``list_landed`` to ``list_landed_ready``, a path through the unit

The unit layouts below were made with the earlier constraints, which gave every
port 650 ps of input and output delay. None has been laid out with the budget
between units yet.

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
     - 88,479
     - 105,443
     - 0
     - 0
     - 20.2
     - 50.4
     - 831.6
     - 11.1
     - proved
     - 1,087 s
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
     - 68,014
     - 104,616
     - 0
     - 0
     - -26.5
     - 21.9
     - 591.3
     - 15.4
     - proved
     - 319 s

The times are wall times on the shared 8-core machine at a load average of 25 to
60, with ``JOBS=3``. ``fxn_rate``, the largest unit that routes, meets setup at
the slow corner with 20.2 ps to spare.

``fxn_cpl`` routes clean with the aligned macros (it had 2,012 violations before,
in a run with 2 um halos), but misses setup at the slow corner by 26.5 ps. Its
three failing paths run from the input ``msix_function_mask``, which arrives
650 ps into the cycle, through about 40 cells to the ``owed`` flags of
``u_msix``. Ten of the cells on the worst path are hold buffers (about 400 ps),
eight of them just ahead of the flop. They were added because the same input
reaches those flops by a short path as well, and its minimum input delay of
40 ps is checked against a clock that arrives 303 ps later at the flops than at
the port. The router is not the cause.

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

The units ``fxn_regs``, ``fxn_media``, ``fxn_cvs``, ``fxn_track`` and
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
