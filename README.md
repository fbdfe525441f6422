# Flaxen-NVMe

Flaxen-NVMe is an NVMe I/O command and data-path controller for one PCIe host
function group: 128 I/O queue pairs plus the admin pair, 32 namespaces owned by
tenants, 512 commands in flight, a 512-bit host data path and a media backend port,
all on one 450 MHz clock in ASAP7. It is written in SystemVerilog by hand.

```
             AXI4-Lite (doorbells, registers, firmware window)
                  |
            +-----v-----+     +-------+     +--------+     +--------+     +--------+
            | fxn_regs  |---->| qctx  |<--->| fetch  |---->| decode |---->|  rate  |
            | mailbox   |     | SQ/CQ |     | WRR    |     | checks |     | admit  |
            +-----------+     +---^---+     +---+----+     +---+----+     +---+----+
              fw_irq              |             |              |              |
                                  |             |        (failed checks)      v
   MSI-X AXI  +-----------+       |             |              |         +---------+
  <-----------|   cpl     |<------+-------------+--------------+---------|  track  |
              | CQE, IRQ  |                     |                        | locks   |
              +-----^-----+                     |                        +--+---+--+
                    |                           |                           |   |
   host AXI4  +-----+-----+     +-------+       |                           |   |
  <---------->|   hif     |<--->| walk  |<------+------------+              |   |
   512 bit    | IDs, caps |     |  PRP  |                    |              |   |
              +-----^-----+     +-------+              +-----v------+       |   |
                    |                                  |   dmov     |<------+   |
                    +--------------------------------->| 256 KiB    |           |
                                                       | buffer     |     +-----v----+
                                                       +--+------^--+     |  media   |
                                                          |      |        | tags     |
                                                 media write     media read <-------> media
                                                 stream          stream     req/rsp   backend
```

The design guide is in `doc/architecture.rst`, the port and register
specification in `doc/interface.rst`, the lock protocol in `doc/ordering.rst`,
and the review of the plan in `doc/design_review.rst`. Software sees the block
through `sw/fxn_regs.h`.

## Features that work

- Host registers (CAP, VS, CC, CSTS, AQA, ASQ, ACQ), doorbells with checks and
  firmware events, MSI-X table and PBA, controller enable, disable and shutdown,
  which cut every I/O command at its next piece so that no stop waits for tokens.
- Reset of one instance while a shared media backend keeps running: after every
  reset the media port drains the instance's old requests through a request and
  acknowledge handshake before it sends new ones.
- Firmware window: namespace and tenant tables, queue create and delete, event
  queue, admin command mailbox with an 8 KiB data RAM and host moves for admin
  command data, arbitration weights, coalescing settings, admission window and
  host read caps.
- 129 queue pairs with fetch bursts of up to 8 entries, 16 fetches in flight,
  admin, urgent and weighted round robin arbitration with tenant-first order,
  slot quotas with a reserve slot for fused second halves, fetch error isolation,
  and SQ deletion under traffic, which cuts every command of the SQ at its next
  piece, admits its requested pieces without tokens or charge, and takes its
  waiting commands out of their namespace queues.
- Decode and validation of every I/O command in a fixed check order, including
  namespace ownership by tenant, zero-based NLB range checks, MDTS and PRP
  offsets, PRINFO checks, and fused pairs held and admitted as one command.
- Rate limiting per piece: four token buckets per namespace with WRBWR and
  WRIOPSR, Hard and Soft limits, an exact refill, command charges shared over a
  command's pieces by their blocks, an admission window of pieces in progress, and
  deficit round robin on normalized cost.
- Buffer credit by tenant: every admitted piece waits for credit in its tenant's
  list, and the credit stage grants among the tenants whose head piece fits in a
  round robin weighted by bytes (a 64 KiB piece counts as sixteen 4 KiB turns). A
  tenant with two pieces waiting for credit is held at admission, so its waiting
  pieces never fill the shared admission window. Each host-data piece is charged
  at its grant for the host-in landing slots it can take, and a tenant whose
  charged slots would pass 384 of the 512 waits, so one tenant's capped reads
  can't take every landing slot.
- Read, Write and Flush end to end: pieces at lock granules, PRP1, PRP2 and
  chained PRP lists, SGLs with chained segments, bit buckets and a metadata SGL
  (Data Blocks of any size and alignment, and Read answers of any length, which
  stream through host-out's segment rings), 512-byte and 4 KiB blocks with 0 to 64 bytes of metadata,
  extended or separate, a banked 256 KiB buffer, media reads landing out of order,
  read data sent to the host in 4 KiB turns by tenant, host reads of write data
  issued by tenant in 4 KiB turns under each tenant's READ_CAP, deallocated and uncorrectable
  blocks, media error mapping.
- Region locks: 1024 buckets in per-namespace power-of-two ranges, shared and
  exclusive modes with FIFO waiters, two-bucket pieces, atomic write units (AWUN),
  atomic boundaries from NABO with Multiple Atomicity Mode, and the rule that
  keeps a granule-spanning atomic Write apart from overlapping multi-piece
  commands, and the namespace barrier that Write Zeroes, Write Uncorrectable and
  Dataset Management raise.
- Copy with source range formats 0h and 1h and up to 128 ranges: the list is
  fetched into the buffer and checked against MSRC, MSSRL, MCL (which the
  register block holds at 131,071 blocks or less) and NSZE, each
  destination piece is admitted and charged for its source reads and its write, its sources are read
  one at a time under shared locks with the PRINFOR and PRINFOW checks made as they
  land, and the piece is cut before a failing range and written under the
  destination lock, with the failing range in DW0.
- Compare and fused Compare-and-Write, with the host compare data streamed in
  media format against the landed media blocks, the PI left out of the metadata
  compare, and nothing written after a miscompare. Each command of a pair moves
  its own host bytes, so a Write with PRACT set lands its data alone and reaches
  the media with generated PI.
- Verify without any host transfer, split and admitted like a Read, with the
  protection checks of PRCHK made on the landed blocks at the media port.
- Write Zeroes (with DEAC and FUA), Write Uncorrectable and Dataset Management
  deallocate, each run under its namespace barrier once no piece of the
  namespace holds a lock. The barrier is raised in the cycle its piece leaves the
  tracker's issue stage, so no piece of a later command of the namespace takes a
  lock before it. A Write Zeroes with PRACT set on a namespace with PI
  runs instead like a Write, whose zero blocks come from the data mover with
  generated PI at one beat a cycle, without host data or buffer credit, and with
  at most one such piece per tenant on its way to the media write stream. Dataset
  Management lists of up to 256 ranges are read from the host, kept off the buffer
  allocator's ring, checked whole against NSZE before the barrier is raised, and sent in media requests of at
  most 65,536 blocks, up to 16 of them at the media at once.
- End-to-end protection information of Types 1 to 3 with the 16b Guard (CRC-16
  T10) and the 32b Guard (CRC-32C), inserted, replaced or checked at 64 bytes a
  cycle on the media streams, application tag masks and the disable values, and
  PRACT stripping the PI from the host transfer when the metadata is exactly the
  PI. A write piece with a failing block is not committed to the media.
- Media requests sent by tenant in round robin, one request a turn, each tenant
  limited to MEDIA_CAP bytes of data outstanding at the backend (one request
  always allowed when it has no data bytes outstanding), with every waiting media
  command kept by tag in its tenant's list at the backend port. A fused pair between its compare and
  its write holds nothing that another tenant's lock grants wait for.
- Completion after every data write response, CQ-full parking per CQ, phase
  flips, per-vector coalescing, MSI-X after the CQE write response, masking.

## Build and test

The test command is `make ci`, which runs `make lint`, `make test`, `make elab`,
`make coverage`, `make formal` and `make mutants`. `.ci/run` installs what it
needs, runs each of these targets to its end, prints the wall time and the CPU
time (user and system of every child) of each and of the whole run, and ends with
`N passed, N failed`, counting the tests of `make test` and each other target as
one check. The commands
of the simulator, synthesis, router and equivalence checker are kept in `tools/`
(see `tools/README.rst`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, waivers in `rtl/lint.vlt` and `rtl/lint_reduced.vlt` with their reasons |
| `make test` | every test of `dv/tests.list` (top-level and unit) less the release set of `dv/release_tests.list`, the longest first by the times in `dv/test_times.list`, each with its wall and CPU seconds, ending with `N passed, N failed`. Tests in `dv/known_failing.list` are reported apart |
| `make test-full` | every test of `dv/tests.list`, the release set too, with the rules of `make test` (outside CI, run for a release) |
| `make test-verilator TEST=smoke` | one test of `dv/tests.list` on its Verilator model, built first if needed (outside CI) |
| `make test-verilator-all` | every test of `dv/tests.list` on Verilator models, with the pass rule of `make test`, a limit in CPU seconds, and the known failures of `dv/known_failing.list` and `dv/verilator/known_failing.list` (outside CI) |
| `make coverage` | the tests of `dv/verilator/coverage.list` on Verilator models with line and branch coverage, merged and summed up per unit in `build/coverage/summary.txt` with the hits of the requirement's cover points. It fails below 90%, on a cover point never hit, or on a line of its inputs that it can't read. The list and its reasons are in `doc/verification.rst` |
| `make elab` | the synthesis front end reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each in a copy of the tree against its test, or `MUTANTS="m37 m50"` for some rows. A hung test is ended by its cycle watchdog, and a wall-clock time-out fails the run |
| `make formal` | property proofs of single units at small sizes with SymbiYosys, one line a task with its depth or unbounded and its CPU time. A task without a verdict, past its limit of 1,800 s, or without its tools fails |
| `make model` | the Murphi models of the lock protocol (outside CI, needs rumur) |
| `make synth` | synthesis of the full design at the slow corner (outside CI) |
| `make pnr UNIT=fxn_rate JOBS=3` | one unit through synthesis, the router, the routed checks at both corners and equivalence (outside CI) |
| `make pnr-report` | one line a unit from the layouts in `build/pnr`: cells after synthesis and routed, nets without wire, router violations, setup, hold, recovery and removal slack at both corners, equivalence and the result. A unit without a layout is `not run`, and a missing or unreadable report, or a corner where no recovery or removal check was timed, fails it. It exits 1 unless every unit passes (outside CI) |
| `make gate-reset UNIT=fxn_hif` | a unit's synthesized netlist, or without `UNIT` the whole block's, from unknown state through reset, failing if a control output stays unknown (outside CI) |
| `make gate-test TEST=smoke` | one test of `dv/tests.list` on the whole block's synthesized netlist (outside CI) |

`make pnr` takes the block one unit at a time, each at its full size, from one
`syn/config.mk` and one `syn/fxn.sdc`, because the whole block is far past 40,000
cells. The data mover, about 400,000 cells, is taken by its eight parts
(`make pnr UNIT=fxn_dmov_grant`, and likewise `fxn_dmov_buf`, `fxn_dmov_mout`,
`fxn_dmov_drain`, `fxn_dmov_hin`, `fxn_dmov_min`, `fxn_dmov_wreq` and
`fxn_dmov_hseg`), because a layout of it whole did not finish. The flow, its constraints and its results are described in
`doc/implementation.rst`.

Every unit has its own file list, `rtl/UNIT_SHORT/UNIT.f`, and each part of the
data mover one in `rtl/dmov/`. A unit that
instantiates another unit names that unit's list in its own with `-f`, as the
media port and the data mover name `rtl/pi/fxn_pi.f`, so a unit list is complete
by itself. The design list then names some files twice, and lint refuses a file
read twice, so lint, the structural check, synthesis, unit layout and the
Verilator models read their lists through `rtl/flatten_list.sh`, which expands
the nested lists and keeps the first naming of each file. The simulator reads
the lists as they are.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 512-byte random reads with Type 1 PI, cycles per completion | 24 or fewer | 15.31 | `make test TEST=perf_random_read` |
| 128 KiB sequential Reads, 4 KiB + 8 B separate metadata, Type 1 PI, host port use | 90% | 100.0% | `make test TEST=perf_seq_4k` |
| 128 KiB sequential Writes, 4 KiB + 8 B separate metadata, Type 1 PI, host port use | 90% | 96.5%, 96.9% before the landing cap (96.7% at the lowest of five seeds, 502, 1502, 2502, 3502 and 4502, before the media lists were merged) | `make test TEST=perf_seq_4k` |
| 128 KiB sequential Reads, 512 B + 8 B separate metadata, Type 1 PI, host port use | 90% | 100.0% (92.7% before the walker read the next line of a PRP list early) | `make test TEST=perf_seq_512` |
| 128 KiB sequential Writes, 512 B + 8 B separate metadata, Type 1 PI, host port use | 90% | 97.1% with 512 landing slots and the landing cap of 384. 67.6% with 256 slots and the cap of 192, and 96.8% before the cap (94.5% at the lowest of five seeds, 503, 1503, 2503, 3503 and 4503, before the media lists were merged) | `make test TEST=perf_seq_512` |
| 128 KiB sequential Reads, 4 KiB + 8 B, data in SGLs of 32 page-aligned 4 KiB Data Blocks, metadata at MPTR | 90% | 100.0% (15.5% before the walker kept its lines) | `make test TEST=perf_seq_sgl_read` |
| 128 KiB sequential Writes, 4 KiB + 8 B, data in SGLs of 32 page-aligned 4 KiB Data Blocks, metadata at MPTR | 90% | 96.3% (16.2% before) | `make test TEST=perf_seq_sgl_write` |
| 128 KiB sequential Reads, 4 KiB + 8 B, data as above, metadata in SGLs of one 8-byte Data Block a block | 90% | 100.0% (14.3% before) | `make test TEST=perf_seq_sgl_meta` |
| 128 KiB sequential Reads and Writes, 4 KiB + 8 B, data in SGLs of 256 Data Blocks of 512 bytes | 90% | 100.0% and 97.3% (90.3% for the Reads before the host write builders loaded a piece's next segment in the step that ends the one before, 25.5% and 26.0% before the walker read its bursts into a line store) | `make test TEST="perf_seq_sgl_small_read perf_seq_sgl_small_write"` |
| 128 KiB sequential Reads and Writes, 4 KiB + 8 B, 64 KiB pieces, data as above in one segment at page offset FC0h | 90% | 89.1% and 65.3%, missed (known issue 59) | `make test TEST="perf_seq_sgl_edge_read perf_seq_sgl_edge_write"` |
| Hard byte limit, error of the charged bytes over 200,000 cycles (1 GB/s 4 KiB Reads, 1 GB/s 128 KiB Writes, 8 GB/s 128 KiB mix, 8 GB/s 4 KiB Writes, WRBWR 1.5) | within 3% | 0.43%, -0.49%, 0.17%, -0.12% | `make test TEST=hard_bytes` |
| Hard command limit, error of the charged commands over 200,000 cycles (1 GB/s 4 KiB mix, 8 GB/s 4 KiB Writes, 8 GB/s 128 KiB Reads, WRIOPSR 2) | within 3% | 0.43%, -0.00%, 0.03% | `make test TEST=hard_commands` |
| Soft sharing under a backend shortage, error of each tenant's share of the media bytes against its share of the limits (RATE_BW 3:2:1 on 4, 16 and 8 KiB pieces) | within 5% | 0.54%, -0.54%, -0.54% | `make test TEST=soft_share_bytes` |
| Soft sharing under a backend shortage, the same error for RATE_IOPS 2:1 on 4 KiB commands (review case D10 scaled by six) | within 5% | -0.63%, 1.25% | `make test TEST=soft_share_commands` |
| Queue-depth-1 victim latency beside a flood of 4 KiB Reads over 64 queues, flood tenant at the reset buffer and read caps, 99th percentile against solo | under 2 times | 2,801 against 2,505 cycles, 1.12 times, with the flood at 61.6 bytes a cycle | `make test TEST=victim_read_flood` |
| The same with the flood tenant capped at half the buffer and half the host read cap | under 2 times | 2,798 against 2,505 cycles, 1.12 times | `make test TEST=victim_read_flood_caps` |
| Queue-depth-1 victim latency beside a flood of 4 KiB Writes over 64 queues, flood tenant at the reset caps, 99th percentile against solo | under 2 times | 2,587 against 2,505 cycles, 1.03 times, with the flood at 59.7 bytes a cycle (2,612 cycles, 1.04 times, at 59.8 bytes a cycle before the landing cap) | `make test TEST=victim_write_flood` |
| Queue-depth-1 victim latency beside a flood of 64 KiB Reads over 64 queues, one piece each, flood tenant at the reset caps, 99th percentile against solo, 50 samples alone and beside the flood | under 2 times | 3,140 against 2,505 cycles, 1.25 times, with the flood at 58.5 bytes a cycle | `make test TEST=victim_read_flood_64k` |
| The same beside a flood of 64 KiB Writes, 50 samples | under 2 times | 2,557 against 2,505 cycles, 1.02 times, with the flood at 60.1 bytes a cycle | `make test TEST=victim_write_flood_64k` |
| The same with the Write flood's tenant at CREDIT_CAP 64 chunks and READ_CAP 8 KiB, each piece over its cap, 50 samples | under 2 times | 2,506 against 2,505 cycles, 1.00 times, with the flood at 11.5 bytes a cycle | `make test TEST=victim_write_flood_64k_small_caps` |
| The same with 20 such 64 KiB Writes outstanding, 4 KiB Read victim, 20 samples alone and 12 beside the flood | under 2 times | 2,505 against 2,505 cycles, 1.00 times, with the flood at 10.4 bytes a cycle | `make test TEST=victim_write_flood_64k_caps` |
| Queue-depth-1 4 KiB Write victim beside a flood of 4 KiB Writes over 64 queues, flood tenant at CREDIT_CAP 64 chunks and READ_CAP 8 KiB (review row R23) | under 2 times | 2,228 against 2,082 cycles, 1.07 times, with the flood at 15.4 bytes a cycle (2,215 against 2,080 cycles, 1.06 times, at 15.5 bytes a cycle before the landing cap) | `make test TEST=victim_write_flood_caps` |
| Queue-depth-1 512-byte Read victim beside a flood of 64 KiB Writes, 20 samples alone and 60 beside the flood | under 2 times | 2,725 against 2,391 cycles, 1.14 times, with the flood at 59.6 bytes a cycle | `make test TEST=victim_512_beside_64k_writes` |
| Queue-depth-1 4 KiB Read victim beside a flood of one-block fused Compare-and-Write pairs over 64 queues | under 2 times | 2,740 against 2,505 cycles, 1.09 times, 1,236 pairs in 162,066 cycles | `make test TEST=victim_caw_flood` |
| Queue-depth-1 4 KiB Read victim beside Copies of 128 one-block ranges, one outstanding in each of four namespaces | under 2 times | 2,556 against 2,505 cycles, 1.02 times (each Copy takes about 115,000 cycles, so none of the four started or completed within the 52,172 cycles of the window, known issue 52) | `make test TEST=victim_copy_flood` |
| Queue-depth-1 4 KiB Write victim beside 400 waiting one-chunk Writes of a tenant at READ_CAP 4 KiB, 15 samples (review row R37) | under 2 times | 2,208 against 2,082 cycles, 1.06 times, with the flood at 8.8 bytes a cycle, 512 landing slots and the landing cap of 384 (2,137 cycles, 1.03 times, with 256 slots and the cap of 192, and 3,545 cycles, 1.70 times, before the cap) | `make test TEST=victim_write_beside_512_capped` |
| The same with 60 samples | under 2 times | 2,256 against 2,082 cycles, 1.08 times, with the flood at 8.8 bytes a cycle, 512 landing slots and the landing cap of 384 (2,132 cycles, 1.02 times, with 256 slots and the cap of 192, and 9,211 cycles, 4.43 times, before the cap) | `make test TEST=victim_write_beside_512_long` |
| Queue-depth-1 4 KiB Write victim beside one-block Writes of a tenant at 400 slots and READ_CAP 4 KiB, each with an SGL of four 128-byte Data Blocks on separate host lines | under 2 times | 24,288 against 2,082 cycles, 11.67 times, with the flood at 4.3 bytes a cycle, 512 landing slots and the landing cap of 384 (31,620 against 2,080 cycles, 15.20 times, before them), missed (known issue 51) | `make test TEST=victim_write_beside_sgl_blocks` |
| Queue-depth-1 4 KiB Write victim beside aligned one-block 512-byte Writes of three tenants, each at 160 slots and READ_CAP 4 KiB | under 2 times | 2,371 against 2,082 cycles, 1.14 times, with the floods at 26.2 bytes a cycle together (3,108 against 2,080 cycles, 1.49 times, before the landing cap) | `make test TEST=victim_write_beside_three_floods` |
| Queue-depth-1 4 KiB Write victim beside one-block Writes at the reset caps, each with one Data Block 4 bytes into a host line | under 2 times | 2,320 against 2,082 cycles, 1.11 times, with the flood at 26.0 bytes a cycle | `make test TEST=victim_write_beside_packing` |
| Queue-depth-1 4 KiB Write victim beside Writes of 2 KiB under a global READ_CAP of 12 KiB (review row R36) | under 2 times | 3,064 against 2,082 cycles, 1.47 times, with the flood at 22.8 bytes a cycle (7,557 against 2,080 cycles, 3.63 times, in an earlier run on a data mover without the registered inputs of its grant part, and perhaps without the landing credit) | `make test TEST=victim_write_beside_2k_writes` |
| Queue-depth-1 victim latency of 64 KiB Reads, one piece each, beside a flood of 4 KiB Reads over 64 queues, 99th percentile against solo, media model serving ready reads in random order, 50 samples alone and beside the flood | under 2 times | 14,119 against 4,473 cycles, 3.16 times, missed (known issue 5) | `make test TEST=victim_64k_beside_4k_flood` |
| The same with the media model serving ready reads oldest first, as the wait bound of Media issue assumes, 100 samples alone and beside the flood | under 2 times | 7,097 against 4,459 cycles, 1.59 times (7,319 against 4,473 before the early PRP list read and segment load) | `make test TEST=victim_64k_beside_4k_oldest` |
| Hard byte limit on Copies in 4 KiB pieces (1 GB/s, WRBWR 1.5), error of the charged bytes over 200,000 cycles | within 3% | -0.95% | `make test TEST=copy_hard` |
| Queue-depth-1 victim latency of 4 KiB Writes beside a flood of 64 KiB Write Zeroes with PRACT over 64 queues on a Type 1 namespace, 99th percentile against solo | under 2 times | 3,077 against 2,082 cycles, 1.48 times, with the flood at 58.2 bytes a cycle | `make test TEST=victim_zeroes_flood` |
| Fused Compare-and-Write pairs at a Hard ceiling, error of the charged commands and bytes over 200,000 cycles (pairs alone at RATE_IOPS 4551 with WRIOPSR 2, pairs beside 4 KiB Writes at RATE_BW 18204 with WRBWR 1.5) | within 3% | -0.12%, -0.18% | `make test TEST=hard_caw` |
| Line and branch coverage of all tests, merged | 90% | 99.0% of lines, 98.8% of branches, every unit at 95.9% or more, every cover point of the corner cases hit, in one run of the whole list (170 passed, 4 known-failing), when the target still took every test | `make coverage` |
| Line and branch coverage of the tests of the coverage list, merged | 90% | 99.9% of lines and 99.7% of branches, every unit at 99.0% or more, every cover point hit, in the last run of 55 tests | `make coverage` |
| Rate limiter synthesis alone at the slow corner | 450 MHz | 90,025 cells, 18,564 registers, 2,222 ps met with 20 ps to spare by the synthesis estimate, with the free admission of stopped commands | `make synth TOP=fxn_rate` |
| Host-out round robin (`fxn_dmov_hsched` with its segment rings) synthesis alone at the slow corner | 450 MHz | 42,974 cells, 10,937 registers, 2,222 ps met with 40 ps to spare by the synthesis estimate, with 4 KiB turns (17,030 cells and 120 ps to spare with whole pieces). The kept rests of the two rings take 5,120 of the registers | `make synth TOP=fxn_dmov_hsched` |
| Buffer credit stage (`fxn_dmov_credit`) synthesis alone at the slow corner | 450 MHz | 19,725 cells, 2,820 registers, 2,222 ps met with 17 ps to spare by the synthesis estimate, with the landing counts and a cap of 384 (19,880 cells and 12 ps with a cap of 192, and 12,712 cells, 1,897 registers and 8 ps before the counts). The latest path runs from `copy_room` to `pick_need` in all three | `make synth TOP=fxn_dmov_credit` |
| Host-in (`fxn_dmov_hin` with its tenant read queues and packing stage) synthesis alone at the slow corner | 450 MHz | 105,267 cells, 23,239 registers, 2,222 ps met with 16 ps to spare by the synthesis estimate, with 512 landing slots and their tables in RAM, split along its stages (106,303 cells and 35 ps as one module, and 214,824 cells, 43,166 registers and 30 ps with 256 slots in registers, see known issue 38) | `make synth TOP=fxn_dmov_hin` |
| Full design synthesis at the slow corner | 450 MHz | 1,176,943 cells, 245,678 registers, 2,222 ps missed by 15 ps by the synthesis estimate on the reset's release from the synchronizer to the clear of a fetch arbiter flop, which the constraints time since this release, and met with 77 ps to spare with every clear and set pin left out on the tree before these three changes, so missed (1,165,587 cells before the early PRP list read, the segment load and the SGL flag of the run stage, 1,177,937 cells and 60 ps to spare before the reset was timed, and 1,355,340 cells and 283,457 registers before the MSI-X table, the completion unit's write counters and the landing slot tables moved into RAM) | `make synth` |
| `fxn_hif` laid out at 450 MHz: worst setup, hold, recovery and removal slack at the slow and fast corners, nets without wire, router violations, equivalence to RTL | no negative slack, none, none, proved | setup 332.2 and 680.9 ps, hold 60.6 and 19.0 ps, recovery 1,233.2 and 1,404.5 ps, removal 249.1 and 245.2 ps, none, none, proved (55,222 cells routed) | `make pnr UNIT=fxn_hif JOBS=2` |
| `fxn_decode` laid out, the same figures | the same | setup 95.2 and 517.7 ps, hold 64.4 and 19.0 ps, recovery 1,413.1 and 1,495.8 ps, removal 127.1 and 179.5 ps, none, none, proved (40,532 cells routed) | `make pnr UNIT=fxn_decode JOBS=2` |
| `fxn_pi` laid out, the same figures | the same | setup 416.1 and 662.5 ps, hold 58.8 and 17.3 ps, recovery 1,619.4 and 1,586.6 ps, removal 139.0 and 194.4 ps, none, none, proved (30,014 cells routed) | `make pnr UNIT=fxn_pi JOBS=2` |
| `fxn_qctx` laid out, the same figures | the same | setup 247.4 and 655.3 ps, hold 33.6 and 19.2 ps, recovery 959.8 and 1,283.4 ps, removal 130.7 and 174.4 ps, none, none, proved (47,380 cells routed) | `make pnr UNIT=fxn_qctx JOBS=2` |
| `fxn_fetch` laid out, the same figures | the same | setup 46.1 and 836.1 ps, hold 65.7 and 13.9 ps, recovery 1,067.5 and 1,334.5 ps, removal 163.6 and 194.3 ps, none, none, proved (81,736 cells routed) | `make pnr UNIT=fxn_fetch JOBS=2` |
| `fxn_walk` laid out, the same figures | the same | setup 120.1 and 499.9 ps, hold 38.2 and 12.7 ps, recovery 1,208.8 and 1,396.7 ps, removal 125.9 and 175.3 ps, none, none, proved (123,610 cells routed) | `make pnr UNIT=fxn_walk JOBS=2` |
| `fxn_track` laid out, the same figures | the same | setup 121.8 and 540.7 ps, hold 27.0 and 14.9 ps, recovery 688.6 and 1,167.0 ps, removal 171.6 and 185.0 ps, none, none, proved (165,509 cells routed) | `make pnr UNIT=fxn_track JOBS=2` |
| `fxn_rate` laid out, the same figures | the same | setup 71.6 and 843.4 ps, hold 53.4 and 18.3 ps, recovery 527.6 and 1,067.6 ps, removal 167.5 and 196.0 ps, none, none, proved (111,584 cells routed) | `make pnr UNIT=fxn_rate JOBS=2` |
| `fxn_cpl` laid out, the same figures | the same | setup 75.0 and 668.3 ps, hold 35.1 and 19.6 ps, recovery 819.6 and 1,230.2 ps, removal 144.2 and 177.7 ps, none, none, proved (78,204 cells routed) | `make pnr UNIT=fxn_cpl JOBS=2` |
| `fxn_regs` laid out, the same figures | the same | setup 156.2 and 543.4 ps, hold 34.5 and 18.3 ps, recovery 366.8 and 881.9 ps, removal 146.3 and 195.9 ps, reset assertion to the running peer's outputs 300.8 ps at the slow corner, none, none, proved (135,777 cells routed) | `make pnr UNIT=fxn_regs JOBS=2` |
| `fxn_media` laid out, the same figures | the same | setup 258.5 and 580.2 ps, hold 31.3 and 11.9 ps, recovery 1,139.0 and 1,357.9 ps, removal 68.1 and 143.1 ps, reset assertion to the running peer's outputs 281.3 ps at the slow corner, none, none, proved (120,255 cells routed) | `make pnr UNIT=fxn_media JOBS=2` |
| `fxn_cvs` laid out, the same figures | the same | setup 59.1 and 489.6 ps, hold 37.5 and 14.3 ps, recovery 1,145.7 and 1,380.8 ps, removal 175.2 and 188.5 ps, none, none, proved (111,122 cells routed) | `make pnr UNIT=fxn_cvs JOBS=2` |
| `fxn_dmov_grant` laid out, the same figures | the same | setup 41.7 and 543.1 ps, hold 39.1 and 7.0 ps, recovery 882.7 and 1,250.8 ps, removal 184.9 and 184.1 ps, none, none, proved (84,458 cells routed, with 70 ps of setup margin in repair) | `make pnr UNIT=fxn_dmov_grant JOBS=2` |
| `fxn_dmov_buf` laid out, the same figures | the same | setup 195.5 and 897.6 ps, hold 66.5 and 20.0 ps, recovery 1,037.7 and 1,326.6 ps, removal 156.2 and 174.2 ps, none, none, proved (108,558 cells routed) | `make pnr UNIT=fxn_dmov_buf JOBS=2` |
| `fxn_dmov_mout` laid out, the same figures | the same | setup 227.2 and 585.8 ps, hold 25.3 and 15.5 ps, recovery 1,209.7 and 1,389.7 ps, removal 129.4 and 179.3 ps, reset assertion to the running peer's outputs 261.2 ps at the slow corner, none, none, proved (103,518 cells routed) | `make pnr UNIT=fxn_dmov_mout JOBS=2` |
| `fxn_dmov_drain` laid out, the same figures | the same | setup 28.7 and 494.3 ps, hold 15.6 and 17.3 ps, recovery 397.5 and 1,023.9 ps, removal 187.4 and 181.9 ps, none, none, proved (258,792 cells routed, with 70 ps of setup margin in repair) | `make pnr UNIT=fxn_dmov_drain JOBS=3` |
| `fxn_dmov_hin` laid out, the same figures | the same | setup 60.9 and 485.3 ps, hold 32.8 and 18.5 ps, recovery 869.7 and 1,262.2 ps, removal 208.4 and 199.9 ps, none, none, proved (177,679 cells routed) | `make pnr UNIT=fxn_dmov_hin JOBS=2` |
| `fxn_dmov_min` laid out, the same figures | the same | setup 133.2 and 521.9 ps, hold 68.0 and 20.8 ps, recovery 1,616.9 and 1,586.4 ps, removal 119.2 and 181.3 ps, none, none, proved (17,748 cells routed) | `make pnr UNIT=fxn_dmov_min JOBS=2` |
| `fxn_dmov_wreq` laid out, the same figures | the same | setup 62.4 and 513.7 ps, hold 65.2 and 20.0 ps, recovery 1,319.0 and 1,439.4 ps, removal 225.7 and 237.7 ps, none, none, proved (12,709 cells routed) | `make pnr UNIT=fxn_dmov_wreq JOBS=3` |
| `fxn_dmov_hseg` laid out, the same figures | the same | setup 71.9 and 507.9 ps, hold 66.5 and 16.0 ps, recovery 1,461.1 and 1,502.0 ps, removal 128.0 and 192.3 ps, none, none, proved (3,781 cells routed) | `make pnr UNIT=fxn_dmov_hseg JOBS=2` |
| Whole-block netlist from unknown state, control outputs unknown in the 16 cycles after reset | none | none of 19 (17 of 32 payload outputs hold unknown bits while their valids are low) | `make gate-reset` |
| Netlists of the 20 units and parts laid out, control outputs unknown in the 16 cycles after reset | none | none in 17 of them. `fxn_cpl`, `fxn_cvs` and `fxn_dmov_wreq` fail on one payload output each, which the bench takes for a control output by its name (known issue 53) | `make gate-reset UNIT=name` |
| `smoke` on the whole block's synthesized netlist | passes | passes, in 76.7 s | `make gate-test TEST=smoke` |

The performance runs use a host memory model with 450 cycles (1 µs) of latency
and a media model with 900 cycles of read and 450 cycles of write latency. The
sequential runs check Type 1 protection information on every block (PRCHK 111b),
on a namespace with one-block lock granules that holds all 1024 lock buckets
(BUCKET_SHIFT 10), as firmware would set it for a tenant alone on the block. They
set the tenant's READ_CAP and the global READ_CAP to 512 KiB, CREDIT_CAP to 1023
chunks and ADMIT_WINDOW to 16 MiB. At the reset READ_CAP, ten 4 KiB reads in
flight don't cover the host latency, and sequential Writes fall below 90%. Each
sequential figure counts host beats between the completions of the second and the
eleventh of twelve commands, so it moves by a few points with how much landed
data the buffer holds when that window opens. The figures of the simulation runs
above are from the `.ci/run` of the current RTL, and that of
`victim_64k_beside_4k_oldest`, which CI leaves to `make test-full`, from a run of
that set on the same RTL. The figures in parentheses are
from earlier runs of the same tests on the design as each names it. The five-seed
figures were taken
with host reads by tenant and the credit lists, before the media lists were
merged (the Read figures of `perf_seq_512` ranged from 92.8% to 96.6% over those
seeds, and those of `perf_seq_4k` were 100.0% on each).

The Hard limit runs use one namespace of 4 KiB blocks without metadata whose lock
granule is one block, so every piece is 4 KiB, and whose locks spread over 32
buckets (BUCKET_SHIFT 5). Their measured figure is the media bytes or commands
charged to the limited bucket, against the ceiling times the cycles.

The isolation runs use the same format on every namespace, with RATE_EN clear
in the victim runs. The sharing runs put the media model in shortage mode at
8,192 bytes per 1,000 cycles with a 64 KiB admission window, and give the Soft
tenants limits that add up to about twice what the media takes, so every tenant
holds tokens. In the victim runs, tenant 0 sends one 4 KiB Read at a time, 100
times alone and 100 times while tenant 1 keeps four one-block commands waiting in
each of 64 SQs, and a latency runs from the doorbell write to the CQE in host
memory. The flood tenant has 192 command slots and the reset caps (the whole
buffer and 40 KiB of host reads), or, in `victim_read_flood_caps`, 256 chunks
(128 KiB) of buffer and 20 KiB of host reads. The 64 KiB runs give the flood
namespace lock granules of 16 blocks, so every flood command of 16 blocks is one
64 KiB piece, and take the samples that their rows give. `doc/verification.rst`
describes each run.
They take from about 1 to 5 minutes each in the simulator.

## Known issues

Each line gives the issue and its reason. Tests that fail are also listed in
`dv/known_failing.list` with the first error line that they show, so `make test`
reports them apart while they fail that way, and fails them otherwise.

1. Dataset Management keeps up to 16 deallocate requests of a command at the
   media, and a list of 256 ranges of 3 blocks, every fifth of them empty,
   completes 9,178 cycles after the doorbell (`space_bringup_dsm`, 100,218 with
   one request at a time). Its range reader
   still reads one range at a time, and reads every range twice, once for the
   check against NSZE and once to send it. The list leaves the allocator's ring as
   it lands, but it stays counted against its tenant's cap until the command
   completes, as a Copy's list does (issue 21).
2. SGL Writes whose Data Blocks share 64-byte lines keep at most 15 such host
   reads in flight (see Host transfers in `doc/interface.rst`), so a list of many
   small Data Blocks moves far below the host port's rate.
3. A controller reset, a shutdown and an SQ delete end within 2^21 cycles only
   under the conditions of the stop bound (see Controller enable in
   `doc/interface.rst`), and the bound is checked in simulation by the register
   block's progress checks, not proved. No test builds its worst case of issued pieces taking one lock bucket in turn.
   `stop_hard` checks an SQ delete and a controller reset under a Hard limit, and
   `stop_dsm` the cut of a long deallocation, but only with short queues behind
   the limited commands. A cut Write or Copy leaves the blocks of its issued
   pieces written.
4. Read data goes to the host in 4 KiB turns by tenant, pieces wait for buffer
   credit in lists by tenant, and host-in issues the host reads of write pieces by
   tenant in 4 KiB turns and retires their landing slots by tenant. Host-in still
   takes the walker's answers in grant order into one ring of 512 landing slots
   and one packing stage of 15 entries that all tenants share. The credit stage
   holds a tenant whose charged landing slots would pass 384 (review rows R37, R47
   and R48), but three cases are left open. Several flooding tenants together can
   still fill the ring (two tenants at 384 slots each), because the cap is a
   fixed size rather than a firmware register. Packing entries of shared lines are
   still taken in grant order, so a flood of one-block SGL Writes whose Data Block
   starts 4 bytes into a line holds all 15 entries with five reads. One SGL piece
   of many Data Blocks smaller than 512 bytes can take more slots than its charge,
   up to every slot. `victim_write_beside_sgl_blocks` runs many such pieces, each
   taking four slots against a charge of two, and misses its target (issue 51).
   `victim_write_beside_packing` runs the packing case and passes, though how many
   entries its flood held was not measured. `victim_write_beside_three_floods`
   passes with three flooding tenants, but at 160 command slots each their
   one-slot pieces charge at most 480 slots together, so no test fills the ring
   with several tenants. Busy slots are stepped over at one a cycle, which the unit
   test `dmov_unit` (phase 7b) covers (review rows R23 and R30).
5. A victim of 64 KiB Reads beside a flood of 4 KiB Reads misses the target of
   2 times (`victim_64k_beside_4k_flood`, 50 samples, 14,119 against 4,473
   cycles, 3.16 times, with the credit lists, host-in and media issue by tenant),
   and most of the extra wait comes after its media request. That run's media
   model serves ready reads in random packet order, which the wait bound of Media
   issue does not cover (issue 42). The same run with the model serving ready
   reads oldest first, as the bound assumes, gives 1.59 times with 100 samples
   (`victim_64k_beside_4k_oldest`).
6. The tracker requests two pieces of a namespace ahead of their admission, and
   those pieces still run when their command fails. A piece that the rate limiter
   admitted just before a delete or a stop reached it stays charged (at most two
   per namespace). The queue scrub holds every new command at the tracker's intake
   while it rotates a namespace list, about 1,600 cycles for 512 waiting commands,
   so a delete delays other tenants' new commands by up to that much. The formal
   harness of the rate limiter ties its free admission input low, so free
   admission is checked only in simulation.
7. Lock concurrency is bounded by a namespace's bucket range. With one-block
   granules in 32 buckets, 128 KiB sequential 512 B + 8 B Writes reach 50% of the
   host port, because each piece holds its lock through the 450-cycle media write.
   The sequential figures above are measured with 1024 buckets.
8. Write Zeroes with PRACT set is run at the top level by `wz_pract` on six
   formats (Types 1 to 3, both Guards, metadata equal to and larger than the PI,
   extended and separate) and by `victim_zeroes_flood` and `zeroes_pract_turns`,
   all three predicted by the one model of Copy, Verify and space management.
   `caw_write_pract` sends fused pairs whose Write has PRACT set only on 8-byte
   Type 1 metadata. The write region of such a pair
   keeps the size of the compare region, metadata area included, although it lands
   data alone.
9. Line and branch coverage (`make coverage`) is a CI gate, on the tests of
   `dv/verilator/coverage.list` rather than the whole list, to save CPU time (see
   Coverage in the verification guide). A run of 152 tests on Verilator models,
   the whole list less 22 long runs, reached 99.0% of the lines and 98.7% of the
   branches with every cover point hit, before the barrier raise at issue and the
   streaming Read answers. The last `make coverage` run, on the 55 tests of the
   coverage list, reached 8,665 of 8,678 lines (99.9%) and 2,926 of 2,936
   branches (99.7%) with every cover point hit, and left 13 line points and 10
   branch points unhit (see Sorting of the unhit points in the verification
   guide). 1 branch point is hit by `media_unit`, which stays out of the coverage
   list for the CPU time of its model. For the wait of the host-out gate of
   `fxn_dmov_hout` for the chunk map (1 branch point), the path from the ports was
   not traced. These 7 line points and 4 branch points can be reached by the RTL,
   and no test hits them:
   - The wait of the Copy engine's list end for the walk or the list port in
     `fxn_cvs`, and a Verify setting written beside a waiting Copy setting in
     `fxn_cvs_space_verify`. The list hit both before the merge of the credit
     stage and host-in, and no longer meets them with the new timings.
   - The link of a new segment to the staged retire slot of `fxn_dmov_hin`, which
     needs that slot to be its tenant's last and to wait for room in the same
     cycles.
   - CTRL_CLEARED with the CTRL_STOPPED event still pending in `fxn_regs_ctrl`,
     which needs the other five event sources pending at once.
   - The drop of a zero piece's grant in `fxn_track_split_request` between the
     delete of its command and the command's end.
   - A PRP list read and an SGL segment read in the same cycle in `fxn_walk`, which
     a trial stepping the SGL doorbell over 12 cycles did not meet.

   The other 6 line points and 4 branch points have not been sorted into
   reachable and unreachable: the walk of a drained block's metadata lines in a
   streaming piece in `fxn_dmov_hout` (3 lines), the part size of 56-byte
   metadata in `fxn_dmov_wreq` (1 line, a format that no Read with separate
   metadata in the list uses), the forward of a single replayed acquire in
   `fxn_track_lock_gate` (2 lines, 1 branch), a branch of the namespace barrier in
   `fxn_cvs_space_barrier` (line 354), which the list of 118 tests hit on the tree
   before the early PRP list read, and two branches of `fxn_walk_sgl_ctx` (lines
   430 and 461). Whether the tests left out of the list reach them on the current
   tree was not run.

   18 line points and 8 branch points are excluded as unreachable, each with its
   reason in `dv/verilator/coverage_exclusions.txt`, and these reasons rest on
   reading the RTL, not on a proof. The line coverage of Verilator 5.052 does not
   count an arm of a function that ends in `return`, so RTL functions assign their
   result instead.
   The normalized cost of a piece in the rate limiter's sharing is clamped to its
   32-bit register, which the Sharing section of the interface specification does
   not mention. `small_limits` reaches the clamp of the byte cost and that of the
   command cost with one piece each (issue 50).
10. `make pnr` takes the block one unit at a time at its full size, and the data
    mover by its eight parts (see The data mover in `doc/implementation.rst`). Every
    unit and part was laid out again with the reset constraints of this release,
    which time the release of the reset as recovery and removal. All of them route
    with every net wired and no router violation, meet setup, hold, recovery and
    removal at both corners and are proved equal to their RTL. The modules
    `fxn_dmov` and `fxn_dmov_land`, which only connect the parts, are not laid
    out, so `make pnr-report` lists them as not run
    and exits 1. A layout of the whole data mover, at 512,644 cells before its
    landing tables moved into RAM, was stopped in hold repair after the clock tree
    with setup 842.6 ps short at the slow corner. The wires between units and
    between the data mover's parts are not laid out, the reset net from the
    synchronizer to every unit's `rst_n` among them, so the paths that cross them
    are timed only by the whole-design synthesis estimate. That estimate misses
    the clock by 15 ps on the release of the reset to all 245,678 registers (see
    the issue on the synthesis estimate below). The reset net alone has a budget
    between units, 300 ps to 650 ps at each unit's `rst_n` (Constraints in
    `doc/implementation.rst`), and no run checks it. The data ports have none:
    every unit port has 650 ps of input and 650 ps of output delay in the 2,222 ps
    period, so two units that each meet their constraints may still miss the clock
    on a path between them. In a unit, the reset's assertion is timed only to the
    outputs whose receivers keep running through a reset (the media handshakes and
    `fw_irq`), and into no flop or RAM input. Hold repair after the clock tree may
    insert up to 60% of a unit's cells as buffers (`syn/post_cts.tcl`), because
    the min input delay counts from the ideal clock, and it delays the reset to
    meet removal. The RAM macros are moved onto a fixed offset to the routing
    tracks after placement (`syn/macro_snap.tcl`), get supply straps of their own
    (`syn/pdn.tcl`), and M5 is blocked over their edge pins, without which the
    router left violations at the pin edges of the `fakeregfile_128x64` macros.
    The whole block's netlist leaves reset with every control output known and
    passes `smoke`, but no other test has been run on it. The wide FIFOs of the
    data path have been reviewed. Those that only decouple two stages already hold
    two entries, and those of eight entries or more already sit in RAM. The admin
    data beats hold three entries, the least that keeps one line a cycle, and the
    buffer banks and the FIFOs kept in RAM keep no read hold register, because
    they take each word in the cycle after its read. The buffer's read results keep
    four entries (see the issue on three read results below).
11. `make formal` proves without bound the command slot pool, the rate limiter's
    bucket debt and admission bound, the command table's completion of every
    admitted command exactly once, the lock table's exclusive ownership and FIFO
    order, the barrier gate, decode's passing of every command it takes to exactly
    one output, and the completion unit's holding of every accepted completion in
    one stage until it frees the slot, once. The lock table's grant bound of 16
    cycles is proved only to a depth of 26 cycles, because PDR did not close on it
    in 10 minutes and no inductive invariant of it is written. The admission bound
    is proved only at two namespaces with every piece at a cost of 2^20, the
    command table at 4 slots with at most 3 pieces a command, decode at 8 slots and
    3 SQs, and the completion unit at 8 slots and 3 CQs of 3 entries, where the
    order of a CQ's entries is proved only while the controller has stayed
    enabled. That a completion held in the completion unit is eventually written
    and freed is not proved, because it depends on the host answering and
    consuming. The rate limiter's intake and the admin mailbox are not proved
    formally, so the path of a slot from fetch to its free is proved everywhere
    but there, and the scoreboard's check that every fetched command completes
    exactly once covers them in simulation. `make formal` runs in CI, and fails
    on a task without a verdict or past its limit of 1,800 s.
12. Twice, on RTL that was still being changed, `random_2` and `random_3` tripped
    the data mover's chunk ring overrun assertion. It has not been seen since. With
    SGL left out (`+sgl_off`), `random_1`, `random_2` and `random_3` passed on seeds
    1 to 50 each, and `random_pi`, `random_atomic` and `random_compare` ran on
    seeds 1 to 37 and 44 to 50 each (`random_pi` to 36), without that assertion
    failing. The landing assertion of the next issue was in the design for all of
    these runs except those of `random_2`, seeds 1 to 17 of `random_3` and seed 1
    of `random_1`, and it never failed. In the search, seeds 10, 17 and 35 of
    `random_atomic` ran out of the simulator's memory near the end of the run. The
    testbench's host memory model keeps one entry a byte and kept the buffers of
    every finished command. The simulator's heap holds about 28 million such
    entries (measured in a separate run), and when it filled, the simulator started
    the run again from the beginning on one core, so seed 17 ran past the 600 s
    limit. `random_atomic` now drops each command's PRP buffers once its completion
    has been checked, and seeds 10, 17 and 35 are normal tests. The runs of `random_1` from
    seed 2, of `random_3` from seed 18 and of the other three tests up to seed 27
    were made with three buffer read results (see the issue on three read results
    below).
13. A media beat still in the data mover's landing pipeline when its tag is granted
    again would be written through chunks that its previous piece has freed. The
    tracker's path from a piece's end to the next grant of its tag is far longer
    than that pipeline, and an assertion in `fxn_dmov` checks on every run that no
    tag is granted while a beat of it is still landing. This is checked in
    simulation only, not proved.
14. The RAM and FIFO wrappers of `rtl/lib/` read zero past the last entry or macro
    row of a depth that is not a power of two, so neither `make elab` nor
    `make synth` warns of an out-of-range read, and the buffer allocator drew no
    such warning in either. An address past the end is therefore not visible in
    the netlist. It is caught only by the RAM wrappers' assertions in simulation.
15. The reduced build's 16 KiB buffer can't hold a 64 KiB piece, so the reduced
    build lints but can't move data.
16. The reference model predicts a Read or Compare from the blocks at its
    submission, and accepts any other status that the blocks could give when a
    Write ran beside it, each block old or as such a Write left it. A Write that
    has completed with an error is left out, but one that is still outstanding
    counts even if it will fail its protection check. The status and the returned
    data are each checked against these versions, but not against the same
    version of a block, and a fused Compare is not widened this way.
17. The lock table's testbench does not see when a two-bucket piece's second
    request reaches its bucket, so it does not check FIFO order for that request
    except in `track_second_bucket_order`.
18. `make mutants` runs all 78 rows of `dv/mutants/mutants.tsv`, m66 to m74 drawn
    by `dv/mutants/draw.sh` in the units that the per-tenant stages and the
    controller stop changed, and m79 to m82 in the fetch unit, the data mover and
    the media port after their edge changes. In a `.ci/run` on the 70 rows before
    m79, 58 rows were caught, 9 proved equivalent and 2 waived, one line was
    gone, and none survived. Of the four new rows, m80 and m82 are caught by
    `dmov_unit`, and m79 and m81 survived it and are proved equivalent
    (`formal/mutants/prove.sh m79`, a miter under the tracker's reset value of the
    piece input, and `m81`, whose extra end queue connects only past the end of
    its arrays). Rows m83 to m86 were drawn over the units that the SGL line,
    admission window, barrier and streaming ring changes touched. m84 and m85 are
    caught by `dmov_unit`, and m83 and m86, each the reset value of a flag read
    only behind a valid that is low in the first cycle after reset, are proved
    equivalent (`formal/mutants/prove.sh m83` and `m86`). Row m47 left the table
    with its line when the walker took its line store, and m87 and m88 were drawn
    over the walker after it. `walk_sgl_unit` catches m87. m88 starts the loop of
    the context picks two passes past the last context, and survived it, because
    those passes read bits past the end of four-bit vectors, whose unknown value
    fails the `if` and leaves the picks as they were. It is proved equivalent
    (`formal/mutants/prove.sh m88`) with every unknown constant taken as zero, as
    that `if` takes it. The last `.ci/run`, with all 78 rows, gave 62 caught, 14
    proved equivalent and 2 waived. Row m45 weakens one of the output room checks of the Copy
    engine's event stage (`&&` to `||`). `copy_read_backlog` caught it by stopping
    the media command queue until the walk's output queue overflowed, but the media
    port now takes every command into its tenant lists at once, so that queue
    always drains, and neither that test nor eight other Copy tests catch it. The
    walk has no unit testbench that could stall its outputs, so the row is waived
    with that reason, after it survived the run before. Row m22 (the reset value of a register of the rate
    limiter's reciprocal stage, waived until now) is proved equivalent instead
    (`formal/mutants/prove.sh m22`, a miter that closes by k-induction), so two rows
    stay waived (m12, m45). Row m71 (a tie of two failing block indices of the
    media port's failure record) is proved equivalent under the media contract,
    by which each block of a request arrives once (`formal/mutants/prove.sh m71`).
    Row m72 is caught by `barrier_order` rather than by `smoke`, which the drawing
    script named because the Copy and space engine has no unit testbench. The
    proofs of the equivalent rows run by hand, not in `make mutants`, which only
    checks that each proof's script is there. Rows m56, m76, m77 and m78 were
    placed by hand on new lines, in the table's format, rather than drawn, and m9,
    m44, m60, m75 and m76 left the table with their lines. Row m77 puts the fault of
    m9 on the write enable of the MSI-X table RAM, and m78 weakens the forwarding
    of the issued count in the completion unit's write counters. Each was caught
    by its unit test when run alone.
19. `fxn_dmov.sv` still holds 578 lines of logic, all of them ports, instances
    and the wiring between them, close to the 600 lines of logic after which a
    module is split. Lines of logic here leave out blank lines, comments and
    simulation checks. It has been split along its stages into `fxn_dmov_grant`
    (365 lines of logic), `fxn_dmov_land` (304), `fxn_dmov_drain` (501) and
    `fxn_dmov_evt` (75). `fxn_media`, `fxn_regs`, `fxn_track_event`,
    `fxn_track_split` and `fxn_dmov_hin` have been split the same way, into
    `fxn_media_land` and `fxn_media_record`, `fxn_regs_write` and
    `fxn_regs_read`, `fxn_track_event_take` and `fxn_track_event_out`,
    `fxn_track_split_request` (287) and `fxn_track_split_step` (500), and
    `fxn_dmov_hin_read` (391), `fxn_dmov_hin_beat` (308) and
    `fxn_dmov_hin_retire` (308), and now hold 310, 531, 421, 188 and 250 lines of
    logic.
20. Copy reads the sources of one destination piece one read at a time, each after
    the response of the one before, and a Copy's next piece reads only after the
    last read of the piece before it, so a Copy of 128 one-block ranges makes 128
    media reads in a row. The engine checks one list at a time (at most about 90
    cycles each). Copy throughput has not been measured.
21. Kept lists stay counted against their tenants' caps for the whole lives of
    their Copies and Dataset Management commands, and a list is granted over its
    cap whenever its tenant holds only kept lists. A tenant can therefore hold up
    to 11 chunks of lists beyond its CREDIT_CAP for each such command in flight.
    If the buffer fills with lists, no piece gets credit, so firmware must keep the
    sum of the caps, plus 11 chunks for every Copy and Dataset Management command
    that the slot quotas allow at once, below the buffer's 512 chunks less the
    chunks of its largest piece. No test fills the buffer with lists.
22. PRINFOW checks of a Copy are made as the sources land and again on the write
    stream, and the second check can't fail for blocks that passed the first.
23. The full design misses the 2,222 ps clock by 15 ps by the synthesis estimate,
    and that is the only timing of paths between units. Its latest path is the
    release of the reset from the synchronizer to the clear of `pick_tenant` in the
    fetch arbiter, over a net to all 245,678 registers that the estimate takes as
    buffered. The constraints now time that release, which a false path from
    `rst_n` used to leave untimed. With every clear and set pin left out, the
    design meets the clock with 77 ps to spare on a path inside the fetch arbiter.
    A layout of the top would have to bring the reset to every unit within the
    budget of Constraints in `doc/implementation.rst`, or give the release a
    register stage on its way to the units. A second synthesis with one copy of
    the synchronizer's last flop for each unit missed the clock by 80 ps on the
    release to a flop of `fxn_hif`, so the single synchronizer was kept. Before the reset was timed, the
    latest path ran inside the buffer credit stage of the data mover, with 60 ps
    to spare. Before the MSI-X table
    and the completion unit's write counters moved into RAM it met the clock with
    6 ps to spare, on a path from the host read port's input register to the host
    landing packing stage. The units
    changed by Copy were also synthesized alone at the slow corner, and by the
    synthesis estimate they meet the clock with 39 ps (`fxn_cvs`, 53,963 cells,
    with the event stage fix), 39 ps (`fxn_media`, 62,412 cells), 58 ps
    (`fxn_track`, 86,961 cells) and 51 ps (`fxn_dmov`, 352,256 cells, before the
    packing stage of host reads was merged) to spare. Synthesis of the full design
    had stopped at the packing stage's 8 Kib of open lines, an array over the RAM
    threshold written at a computed index, until its write was split by entry so
    that it is built as registers.
24. The SQ head in a CQE was the fetch head, which moved when a fetch burst was
    granted, while the burst's read was still in flight. A host that refills an
    entry as soon as a CQE shows the head past it could then have its new command
    read in place of the old one. With three buffer read results, seed 19 of
    `random_pi` (with `+sgl_off`) met this: a CQE showed the head of SQ 2 past
    entry 29 while the read of that entry still waited in the host memory model,
    the testbench wrote the next command into the entry, and that command ran and
    completed twice. The head now moves once all of a burst's entries have arrived,
    and the testbench checks on every CQE that the head passes no entry whose fetch
    read has not returned. On the design before the change, that check failed
    `random_pi_s19` at cycle 2,811 with four buffer read results. The buffer still
    keeps four results, and three have not been run again since the change.
25. Verify and Copy source read settings wait at most 16 cycles for the media
    port's protection table, each by making the data mover skip one piece intake,
    so a stream of Verify pieces or Copy source reads takes up to one cycle in four
    of the data mover's intake. This bound is checked by assertions only. No test
    floods read grants beside a Verify or a Copy.
26. `barrier_write_dealloc` sweeps a Write of LBA 4 to 11 and a deallocate against
    each other one cycle at a time, but the window in which the barrier is raised
    while the Write holds only its first lock can't be seen at the ports, so the
    test can't show that it hit it.
27. A clean build of the 23 Verilator models and a run of the whole list
    (`make test-verilator-all JOBS=8`, in a fresh clone on an otherwise idle 8-core
    machine) took 702 s of wall time, 11.7 minutes against the aim of about ten:
    1,363 CPU seconds to build the models (the top-level testbench 322) and 529 s
    of wall time for the tests, which the longest ones set. It ended with 170
    passed, 0 failed and 4 known-failing, the three 64 KiB victim runs and, on
    Verilator only, `perf_seq_512`, whose Writes reached 89.80% of the host port
    against 90% (91.98% in the simulator), because the host and media models draw
    other response orders from Verilator's random numbers. Since host reads of
    write pieces go by tenant, `make test-verilator TEST=perf_seq_512` passes, with
    the Writes at 94.97% and the Reads at 91.61%, so it is no longer listed as
    failing on Verilator. The whole list has not been run on Verilator since.
28. `hard_bytes` and `hard_commands` measure four and three windows of 220,000
    cycles, so they simulate 936,668 and 699,354 cycles. After each window they
    drain their commands with the limit lifted, and they keep at most eight 128 KiB
    commands open, so the drain after an 8 GB/s window of 128 KiB commands takes
    about 20,000 cycles where it took up to 130,000 while the tenant's 64 slots
    filled. Their test lines carry a time limit of 900 s.
29. `verify_big_shortage` and `copy_big_shortage` check that a small Read of
   one tenant waits for at most A + 2 pieces of another tenant's 256 MiB Verify or
   64 MiB of Copies under a backend shortage (A = 155, from Sharing in
   `doc/interface.rst`), but the cycle bound they check is loose (about 1.26
   million cycles), because the specification bounds the wait in admissions, not
   in cycles. The tests end the large commands early, by an uncorrectable block or
   an SQ deletion, because a namespace entry may not be changed while commands of
   it are outstanding. In `cvs_ctrl_reset`, the Copy and deallocate of the
   Hard-limited namespace are only checked to be done whole or not at all.
30. The rate limiter registers eligibility, and the Soft rule in that register
    looks at tokens one cycle old. A Soft namespace made eligible while no waiting
    namespace held tokens could therefore be selected in the cycle in which another
    namespace's bucket turned positive. In that cycle it was no longer admissible,
    so the deficit round robin found no admissible namespace with credit and topped
    up the others beside the selection, which tripped the assertion
    `fxn_rate: refill while selecting` in `soft_share_commands` on its Verilator
    model. An eligible namespace now holds off the top-up as well. Before the
    change, the `soft race` phase of `rate_unit` tripped the assertion 21 times in
    the simulator. After it, the phase reaches the same state 13 times without a
    failure, and `soft_share_commands` passes on its Verilator model. The Soft rule is still taken one cycle before the admission, as
    `doc/interface.rst` states, because taking it from the next cycle's tokens
    would lengthen the selection path.
31. A tenant runs its Write Zeroes with PRACT pieces one at a time, each
    requested after the data of the one before has left on the media write
    stream. Beside the victim in `victim_zeroes_flood` such a flood moved 58.5
    bytes a cycle of the stream's 64. A zero piece that waits for tokens in a Hard
    namespace also holds back the zero pieces of its tenant's other namespaces.
    When an SQ deletion aborts a command whose zero piece waits for tokens, the
    tenant's next zero piece may be requested at the abort. In
    `zeroes_pract_turns` it was requested 127 cycles after the delete started.
    Synthesized alone at the slow corner, `fxn_track` went from 101,697 cells
    and 20,977 registers without this limit to 103,827 cells and 21,233
    registers with it, and meets 2,222 ps with 27 ps to spare by the synthesis
    estimate (14 ps before), on the same path from the splitter's chosen
    namespace to the grant ready of the rate limiter.
32. The Copy engine's event stage compares the slot of a waiting walk start, piece
    or descriptor with the four stages ahead of the walk record write, but not the
    slot of a lock grant or media response, which is known only from the tag map
    one stage later. Such a note can't meet an earlier event of its Copy because
    it answers a command pushed from the last stage, and only the assertion "two
    events of one Copy in the pipeline" checks this. A walk start also holds back
    every piece while it waits, whichever Copy the piece belongs to.
33. The ring of virtual chunk positions still couples tenants (review row R28).
    Its tail passes only released positions, so a granted piece that lives long,
    such as a Copy destination piece that reads up to 128 sources one after
    another, stops the grants of every tenant once the ring has wrapped round to
    it. No run holds such a piece beside a flood.
34. A tenant is held at admission while two of its pieces wait for buffer credit.
    The bound of 14 waiting pieces a tenant that the interface specification
    derives from this is not checked by an assertion or measured by a run.
35. The buffer credit stage's pick (a round robin over 32 tenants from registered
    ready bits, the free count update, and the next cycle's 32 fit comparisons)
    meets 2,222 ps in the layout of `fxn_dmov_grant` only with that part's tenant
    settings and the Copy engine's room registered at its edge and its taken frees
    counted a cycle late. A change of CREDIT_CAP therefore reaches the credit
    checks one cycle after the register write, and freed credit returns one cycle
    later than the free. The credit stage keeps a record of 230 bits and a
    successor of 23 bits for each of the 512 tags in RAM.
36. No piece is granted on sight any more, so a one-block piece is granted seven
    cycles after the tracker offers it to an empty list. A tenant with several
    pieces waiting is granted at most once every three cycles.
37. The global READ_CAP is checked only at the host read port, in the order in
    which host-in picks reads, so while the global window is full a picked read
    waits in the port's one request register and the reads of every tenant picked
    after it wait behind it (review row R36). The unit testbench of the data mover
    has no host read port and checks only the tenant caps. `victim_write_beside_2k_writes`
    lowers the global READ_CAP to 12 KiB beside a flood of 2 KiB Writes and now
    meets its target at 1.45 times, where an earlier run gave 3.63 times. Which
    change to the data mover since then moved it was not measured, and the order
    of the port's waiting reads is unchanged.
38. Synthesized alone at the slow corner (`make synth TOP=fxn_dmov_hin`), host-in
    with its tenant read queues and 512 landing slots takes 105,267 cells and
    23,239 registers and meets 2,222 ps with 16 ps to spare by the synthesis
    estimate, on a path from the piece input to `cmp_write_data`. As one module,
    before it was split along its stages with the same logic, it took 106,303
    cells and met 2,222 ps with 35 ps to spare, on a path from the segment input
    to `piece_ready`. Its slot tables are kept in RAM (see Host-in order in the
    design guide). With 256 slots and the tables in registers it took 214,824
    cells and 43,166 registers and met 2,222 ps with 30 ps to spare, on a path
    from the host read data input to the packing stage (238,508 cells, 51,834
    registers and 10 ps before its retire pick was staged and the retire fields
    moved to RAM, and 154,605 cells and 42,307 registers before reads and landing
    slots went by tenant). Synthesis refuses a 512-slot ring whose tables stay in
    registers, because the successor table alone holds 4,608 bits, over its limit
    of 4,096 for a memory kept in registers. The full design's figures with the
    change are in Measured results.
39. A tenant's media tags are limited only through the admission hold of the
    credit stage: a tenant with two pieces waiting for credit is not admitted, so
    its pieces that wait for credit, each holding a tag and no chunk, stay within
    the bound of 14 that the interface specification derives (issue 34). Neither
    admission nor the media side counts a tenant's tags, and that bound is not
    checked by an assertion (review row R33).
40. Media issue gives each waiting tenant one request a turn, whatever its size,
    so when requests wait at the request port (a backend that holds
    `med_req_ready` low), a tenant of 64 KiB requests gets up to 16 times the
    media bytes of a tenant of 4 KiB requests. Admission still sets each tenant's
    share over time, because a tenant's queued pieces fill the window.
41. The per-tenant media lists (`fxn_media_queue`) add 6 cycles between the
    tracker's media command and the media request (7 in all), pick one tenant's
    list at most every fourth cycle, and add three RAMs of 512 entries (the
    command, the successor with its cost, and the tenant and cost of each sent
    request). Synthesized alone at the slow corner (`make synth TOP=fxn_media`),
    `fxn_media` went from 62,412 to 75,703 cells (16,074 registers) and meets
    2,222 ps with 40 ps to spare by the synthesis estimate, on a path from the
    write order count through the write room check and the round robin to the
    successor flag of the read stage. With the record stage's two-entry FIFOs it
    takes 73,640 cells (16,078 registers), meets 2,222 ps with 59 ps to spare, and
    passes its layout.
42. The testbench's media model answers the packets of ready reads in random
    order by default, which Media ports in `doc/interface.rst` excludes from the
    wait bound of Media issue. `+media_order=oldest` makes it serve the earliest
    accepted ready read first, and only `victim_64k_beside_4k_oldest` uses it. The
    other target runs keep the random order, so their figures are not taken under
    the order that the bound assumes. In an instrumented run of
    `victim_64k_beside_4k_flood` in the random order, the flood tenant had nothing
    outstanding at the backend when each victim read was sent, the victim's first
    packet came 900 cycles later as it does alone, and its other 15 packets then
    took up to 8,600 cycles while 1,300 to 6,200 beats of flood reads sent after it
    went first.
43. The four-instance testbench (`fxn_tb_quad.f`) shares only the media request
    port between its instances, one request a cycle in round robin. Each instance
    has its own media model behind it, so contention on the read and write
    streams is not modelled. Its Verilator model is 107 MB of C++ and took
    2,368 s of wall time and 864 CPU seconds to build with `JOBS=2` on a loaded
    machine, which lengthens `make test-verilator-all` and `make coverage`. On
    that model `quad_reset_one` stopped at its watchdog, because a `wait` on a
    function call was never woken there. The wait is now a polling loop, which
    passes in the simulator, and the Verilator run has not been repeated.
44. CI is measured on the 8-core machine only. The `.ci/run` of the current tree
    in a fresh clone, with no other job, passed in 1,519 s of wall time and
    9,578 s of CPU time (160 minutes), within the aims of half an hour and about
    three hours, after the coverage list was cut to 48 top-level tests that hit
    every point of the former 118 and nine variants of kept tests were left to
    `make test-full` (`dv/release_tests.list`), which CI does not run. Those nine
    passed on the current tree in a run of their own (925 CPU seconds). The run
    before those cuts took 2,446 s and 16,467 s. No whole run on two cores was
    made, and the CPU time of one test moves far with the machine's state
    (`sgl_fail_queued` took 66.5 CPU seconds in CI and 21.9 alone). The four-instance
    tests end the traffic beside their resets once the reset instances have
    recovered, and `victim_copy_flood` drains its Copies at short latencies
    (268,033 cycles down to 166,777).
45. `track_unit` fails on its Verilator model (`make test-verilator
    TEST=track_unit`), though it passes in the simulator, because the testbench
    draws other random commands and namespace settings there. In the first phase
    the drain's limit of 200,000 cycles runs out with 7 of 1,500 commands
    unfinished and 170,496 granted bytes still out of the window (cycle
    277,392). All seven are of namespace 1, whose commands split into one-block
    pieces that all map to one lock bucket. That bucket passes one piece at a
    time, about one grant every 63 cycles (3,174 grants after cycle 77,000), and
    333 landed pieces still wait for it when the limit runs out. They complete
    during the next phase, so the run shows slow progress through one bucket
    (issue 7) rather than a hang. The tree before `fxn_track_split` was split
    fails the same way at the same cycle. The test's drain limit has not been
    changed.
46. The 2:1 split of `soft_share_commands` was seen to depend on how many commands
    each tenant keeps open. The test keeps 32 to 39 commands waiting in each SQ
    beside the tenant's 64 slots. In a trial that held each tenant to 16 to 23 open
    commands, tenant 2 took 36.5% of the media bytes against its share of 33.3%, an
    error of 9.50% against the 5% target (seed 612). Why the shallower backlog
    moves the split was not analysed, and the test keeps its full queues.
47. The tests of the group Rarely taken paths in `doc/verification.rst` were
    written for lines and branches that the coverage list left unhit, and all of
    them are in the coverage list. With them, 7 line points and 4 branch points
    that the RTL can reach are still unhit (see known issue 9).
    `space_write_contention` reaches the wait of a space request for the media
    port, and `completion_events` the forward of a link in the parked completion
    list, in one of its 24 doorbell offsets on its Verilator model. The
    parked-completion sweep of `completion_events`, the deletes of `fused_paths`,
    `reserve_cut` and `barrier_replay`, and the queue operations that
    `registers_readback` writes while the controller clears step a doorbell, a
    delete or a register write over a window of cycles to meet an event inside the
    block, and a change of the block's latencies can move that event out of the
    window without any test failing.
48. The reference model accepts the status of any failure that a command meets,
    not only that of its lowest failing block, when one command meets several (an
    uncorrectable and a deallocated block of one Read under DULBE, or an
    uncorrectable block and a compare difference). `failure_paths` checks the
    lowest block's status itself for the pieces it sends, and no other test does.
49. A Read piece with an uncorrectable block 6 and a host write error on the data
    of block 1 ends with Unrecovered Read Error, not with the Data Transfer Error
    of the lower block (`failure_paths`). Errors during data transfer in
    `doc/interface.rst` orders failures by piece, and gives no order between a host
    write error and a media failure in one piece, so the test accepts either.
50. The rate limiter's cost stage clamps a piece cost that does not fit its
    register, which Sharing in `doc/interface.rst` does not mention. Worked from
    that section (a cost of the byte charge times 2^20 / RATE_BW, kept in 1/256
    cycle, in a 32-bit register), a 64 KiB Read piece reaches the clamp once
    RATE_BW is 4,096 or less, and a Write piece at a higher RATE_BW by its WRBWR, so
    namespaces at such limits may not share a backend shortage in proportion to
    their limits. `small_limits` admits one piece at each clamp, a 64 KiB piece at
    RATE_BW 1 and a fused pair at RATE_IOPS 1 with WRIOPSR 255, but no sharing run
    goes there, because a sharing run at such limits takes millions of cycles.
51. A victim of 4 KiB Writes at queue depth 1 misses the target of 2 times beside
    a tenant at 400 slots and READ_CAP 4 KiB whose one-block Writes each carry an
    SGL of four 128-byte Data Blocks on separate host lines
    (`victim_write_beside_sgl_blocks`, 24,288 against 2,082 cycles, 11.67 times,
    on 512 landing slots with the landing cap of 384). The victim waits 22,987
    cycles on average before its media write (1,078 alone), and the flood moves
    4.3 bytes a cycle. The SGL rule charges each flood piece two landing slots, but
    the piece takes four, one for each Data Block. At the cap of 384 charged slots
    the flood tenant can therefore hold up to 768 slots, more than the ring (issue
    4), while its READ_CAP lets its reads out 4 KiB at a time. How many slots it
    held was not measured.
52. `victim_copy_flood` measures its victim while four Copies are reading their
    ranges, but no Copy starts or completes inside its measured window (0 started
    and 0 completed in 52,172 cycles), so a victim beside a Copy's list fetch or
    its completion is not measured.
53. `make gate-reset UNIT=fxn_cpl`, `UNIT=fxn_cvs` and `UNIT=fxn_dmov_wreq` fail,
    because the bench takes the payload outputs `cq_req`, `list_req` and `seg_req`
    for control outputs by their names, and each holds unknown bits while its
    valid (`cq_req_valid`, `list_req_valid` and `seg_req_valid`) is low after
    reset.
54. A piece held at a namespace barrier keeps its buffer chunks and their
    positions on the ring of virtual chunk positions, so a long deallocation can
    stop the credit grants of every tenant once the ring has wrapped round to the
    held piece (review row R50, a case of known issue 33). With the range check made
    before the raise, a barrier lasts as long as it did before the barrier moved
    to the issue stage. No test holds a granted piece at a barrier while the ring
    wraps.
55. Each source read of a Copy counts as a piece of its own for the namespace
    barrier, so a barrier command submitted after a Copy can run between two
    source reads of one destination piece, and the destination then holds some
    blocks read before the barrier command and some after it (review row R51).
    The interface specification states this exception under Namespace barrier.
    No test raises a barrier between two source reads of one Copy piece.
56. A Read piece whose walker answer fills a host-out segment ring streams through
    it, and the walker answers pieces in grant order whatever their tenant, so
    every piece granted after it waits for the walk of all its descriptors, which
    has no bound in time (a list of many small or zero-length Data Blocks, review
    row R60). A streaming piece gives up its host write turn before a block whose
    segments are not yet in its rings, so another tenant's ready piece waits at
    most for the walk of one block whose segments fill a ring (row R59), but no
    run measures that wait. The `sgl_long` tests complete a one-block Read of
    another tenant 1,221 to 3,051 cycles after its doorbell, behind a Read of
    512 to 2,048 Data Blocks.
    `sgl_walk_beside_read`, `sgl_walk_beside_write` and `sgl_walk_zero_blocks`
    fail on it: another tenant's one-block PRP Read or Write takes 42.7 to 215.1
    times its latency alone behind a 64 KiB Read of 8,192 Data Blocks of 8 bytes,
    or of eight 8 KiB Data Blocks behind 32,768 zero-length ones.
57. The stop bound of 2^21 cycles holds only while no issued piece needs more host
    reads or writes than its derivation counts, which SGLs of many small Data
    Blocks break (review row R61). No test stops the controller behind such
    pieces.
58. A Read with separate metadata is asked of the walker in parts, the metadata of
    at most 512 bytes of blocks first and then their data, so a 64 KiB Read of
    512-byte blocks with 64-byte metadata makes 32 walker requests. The sequential
    Read figures with PRP are unchanged (`perf_seq_512` and `perf_seq_4k`), and
    SGL Reads of 4 KiB blocks with separate metadata reach their target
    (`perf_seq_sgl_read`, `perf_seq_sgl_meta`), but no run measures SGL Reads of
    512-byte blocks with separate metadata.
59. Sequential SGL runs in 64 KiB pieces miss the port target. With each data
    segment at page offset FC0h, 128 KiB Reads and Writes of 4 KiB blocks in
    512-byte Data Blocks use 89.1% and 65.3% of the host port
    (`perf_seq_sgl_edge_read` and `perf_seq_sgl_edge_write`, listed as failing).
    The Reads used 72.6% before the host write builders loaded a piece's next
    segment in the step that ends the one before, and no run since has measured
    what limits them. At the reset MEDIA_CAP of 128 KiB the tenant has two 64 KiB
    media reads in flight, and before that change a probe run, not a listed test,
    with MEDIA_CAP at 512 KiB gave 89.2%. The Writes are granted two pieces at a time under LANDING_CAP, so the
    first piece of each command waits a host round trip for its first descriptor
    line and another for its first data while little data of the command before
    is left to send. With the segment at a page start they use 74.1%. Probe runs
    with one page-sized Data Block a page at GRANULE_SHIFT 4 and the settings of
    the sequential runs gave 77.0% for Reads and 84.6% for Writes before that
    change, so 64 KiB pieces missed the target at these caps whatever the size of
    the Data Blocks. In 4 KiB pieces the same SGLs reach 100.0% and 97.3%.
60. The PRP walker reads a list's next line early only once the walk takes the
    line before, so the first list line of each command is still read when a
    request first needs it. An early line that is dropped, because the next
    request belongs to another command, line or page, costs a list read ID: in
    the random rounds of `walk_unit`, where commands interleave, the walk took
    5.2% more cycles and 20.6% more list reads than before the early read. A slow
    dropped read at the head of the four list read IDs holds back the freeing of
    the IDs after it by up to one host round trip. No top-level run measures PRP
    Reads of several commands whose pieces interleave.
61. A host write builder still spends one cycle on a segment that ends with a
    spill line, that is a Data Block that does not end at a line boundary, before
    it loads the next segment. No run measures Reads into such Data Blocks
    against the port target.
