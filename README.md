# Coastline-SWA

Coastline-SWA is a banded, affine-gap sequence aligner for DNA and protein. Four systolic engines of 64 cells
evaluate one anti-diagonal of the band per cycle at 480 MHz, a peak of 122.9 billion cell updates per second.
Jobs arrive through eight submission rings in host memory and leave as entries in eight completion rings. The
block is written in Verilog-2005 with SystemVerilog checkers.

This is release 1.1, which adds the two-piece gap model to release 1.0, and its `VERSION` register reads
0x00010001. Every unit and feature is built and runs at the top level. The targets that are met and missed are listed
under measured results, and what is left is listed under known issues.

```
            s_axil (AXI4-Lite)             m_axi AR/R                 m_axi AW/W/B
                  |                            |                           |
            +-----v-----+   queues   +---------+-+   +----------+    +-----+-----+
            | cln_regs  |----------->| cln_disp  |-->| cln_rdma |    |  cln_wr   |
            +-----+-----+            +--+-----+--+   +----+-----+    +-----^-----+
                  | commit    pin, unpin|     | jobs      | reads          | results
            +-----v-----+<--------------+     |           |                |
            | cln_prof  |--- table rows --+   v           v                |
            +-----------+           +-----+----------------------+         |
                                    |  cln_engine x 4            |---------+
                                    |  unpack > band > array     |  results,
                                    |  term > tb                 |  CIGAR words
                                    +----------------------------+
```

## Features

- AXI4-Lite register slave and a 256-bit AXI4 master with a 64-bit address. Up to 32 read bursts are in
  flight under distinct IDs, and a reorder buffer returns every client's bytes in order at any alignment.
- Eight submission and completion ring pairs with doorbells, weighted round robin, completion credits reserved
  at fetch, per-queue enable, and an interrupt with per-queue causes and count-or-timer coalescing.
- Descriptor checks in a fixed order, with a completion that carries the submission-ring index.
- Eight profile slots with an active and a shadow copy, commits fetched by DMA and range-checked against the
  9-bit difference encoding, generations, and pin counts taken once per job.
- Two-bit and four-bit DNA and one-byte protein sequences at any byte and symbol offset, with reverse
  complement of the query, translated in one lane per engine that copies the pinned table and expands the
  query-profile rows.
- Engines of 64 cells that keep H, I and D as 9-bit residues, with a 24-bit residue beside the loop, so
  every local score the interface accepts is exact, and 32-bit absolute scores rebuilt per step. Static and
  adaptive steering with the edge clamps of the specification, and the next job's start band read on its
  own and preloaded while the current job runs.
- Global, semi-global extension and local modes with Z-drop, the minimum score and early rejection over two
  consecutive steps.
- Two-piece affine gaps, chosen per profile: a gap of length g costs min(o1 + g·e1, o2 + g·e2). Each cell
  keeps two insertion and two deletion states as 9-bit residues and picks H from five candidates with the
  same loop depth, a two-piece cell writes 8-bit pointers, and its jobs use tiles of 512 steps with groups of
  8,192 steps beyond 32 tiles. Profiles without the flag give the results of release 1.0, and jobs of both
  models follow each other on one engine in any order.
- CIGAR output at any length: a two-ended pointer store of two 1R1W banks per engine, a walker that
  retires up to two moves per cycle while the array computes the next job, the start cell of local jobs,
  and CIGAR words written to the end of the result buffer with the overflow and write-error statuses of
  the specification. A job of more than 1,024 steps runs a forward pass that saves a checkpoint at every
  tile of 1,024 steps and writes the pointer rows of each tile over those of the one before, so that it
  keeps one tile (the last, or for semi-global jobs the tile in which the last query row enters the band).
  A backward pass then restores, refetches and recomputes each tile from the result tile down, or from the
  tile below the kept tile when that holds the result, while the walker reads the tile above it. These
  tiles, whose checkpoints are held in SRAM, replace the tiles of 512 target columns with a 128-column
  overlap, because a restart at an overlap can miss the optimal path (case S2 of the design review).
- Queue drain, abort and reset, and engine park, which hands the jobs an engine has not started back to
  the dispatcher with their pins, to be bound again to an engine that is not parked.
- Build options that leave out traceback, the protein alphabet or adaptive banding
  (`rtl/cln_no_traceback.f`, `rtl/cln_no_protein.f` and `rtl/cln_no_adaptive.f`). A job that needs a left-out
  feature completes with the unsupported status.
- Bound checkers with concurrent assertions on every AXI port, the internal handshakes and FIFOs, and
  SymbiYosys proofs of pin-count conservation, tag life, the lane's sequence reads, the ends of an engine's
  jobs and the band's checkpoint rows with most of the rules they rest on.

The interface is specified in [doc/interface.rst](doc/interface.rst), the arithmetic in
[doc/algorithm.rst](doc/algorithm.rst), the units in [doc/design.rst](doc/design.rst), the review of
the architecture in [doc/design_review.rst](doc/design_review.rst) and the proofs, checkers and coverage in
[doc/verification.rst](doc/verification.rst). Software sees the block through
[sw/cln_swa_regs.h](sw/cln_swa_regs.h).

## Build and test

The simulation, lint and proof targets need Verilator 5.052, Yosys with slang, slang, SymbiYosys and Verible on the PATH, and a Python
3.11 virtual environment in `build/venv` made from `dv/requirements.txt`. `.ci/run` creates that environment
and calls `make ci`. `make gls`, `make synth` and `make pnr` also need the OpenROAD flow (`FLOW_HOME`,
`/opt/orfs/flow` by default), and `make gls` needs Icarus Verilog. These three are not part of CI.

The test command is `make ci`. It runs `make test-model` first and then the next six targets of the table
side by side, and it fails when any of them fails. `JOBS` sets the number of processes that each target may
start (the core count by default).

| target | what it runs |
| --- | --- |
| `make test-model` | the reference model's self-tests |
| `make coverage` | the top-level suite and the five unit testbenches with Verilator coverage, failing on a test outside `KNOWN_FAIL`, below 90% of lines and branches or on a missed cover point |
| `make formal` | the proof and the cover task of each of the 11 SymbiYosys harnesses, three tasks at a time |
| `make mutants` | every row of the mutant table on its own copy of the RTL, and the equivalence proof or check of every proved and waived row |
| `make test-reduced` | `test_worked_example` on each of the three reduced builds at four engines of 64 cells, built side by side |
| `make lint` | Verilator `-Wall` and slang on the default build and the three reduced builds |
| `make elab` | Yosys `read_slang` of each build, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the model's self-tests and every suite of `dv/run.py` that does not set `MANUAL`, without coverage |
| `make gls` | synthesis of `cln_top` at one engine of 64 cells to ASAP7 cells and a netlist simulation of the reset and `test_latency` |
| `make synth` | synthesis of the full `cln_top` on ASAP7 and its timing before placement |
| `make synth-engine` | synthesis of one engine of 16 cells in the layout flow |
| `make pnr` | layout of the engine unit by unit on ASAP7 (`cln_unpack`, `cln_band`, `cln_array`, `cln_term`, `cln_ckpt` and `cln_tb`, each as the design's top), followed by `make pnr-report` |
| `make pnr-unit UNIT=cln_tb` | layout of one unit, at the size that `syn/pnr/config.mk` gives it or at `CELLS` |
| `make pnr-report` | cells, area, clock insertion delays, hold buffers, worst setup and hold slack per corner, routing violations and unrouted nets of every unit, failing on a miss or a missing layout |

`build/venv/bin/python dv/run.py --list` lists the simulation suites. One suite or test runs on its own with
`build/venv/bin/python dv/run.py tests --testcase test_latency -j 2`. How the suites, proofs and mutants are
run, and the figures of the last CI run, are given in [doc/verification.rst](doc/verification.rst).

## Measured results

Every figure below names the target that measured it. Simulation figures come from Verilator at the
default build (four engines of 64 cells). The layout figures follow under Layout.

| figure | target | measured | by |
| --- | --- | --- | --- |
| doorbell to completion write, score-only 64 x 64 global DNA job, idle engines, 100-cycle memory latency | 500 cycles or fewer | 420 cycles | `make test` (`test_latency`) |
| throughput, 400 semi-global 250 x 400 CIGAR jobs, adaptive band of 64, 200-cycle latency, 10% backpressure on every channel | 80% of peak | 87.8% (15,001,600 cell updates in 66,768 cycles) | `make test` (`test_throughput`) |
| throughput, the same workload with a two-piece profile (second piece open 24, extend 1), every job spanning two tiles of 512 steps | about 45% of peak (budget), reported beside the single-piece target | 83.3% (15,001,600 cell updates in 70,344 cycles), job switch 44 cycles on all 396 switches, 92.3% of each engine's cycles stepping | `make test` (`test_throughput_two_piece`) |
| read DMA output rate, one client, byte offsets 0, 5 and 31 | | above 0.99 beats per cycle (asserted) | `make test` (`rdma.test_throughput`) |
| traceback walker rate, result taken to result offered, runs of 511 M, 1,016 I and 1,016 D | close to 2 moves per cycle | 1.94, 1.97 and 1.97 moves per cycle (1.9 asserted) | `make test` (`tb.test_walker_rate`) |
| traceback walker rate on two-piece jobs, result taken to result offered, a diagonal run of 255 moves and an insertion or deletion run of 509 | 1 move per cycle, 2 for gap moves | 0.97 moves per cycle (255 moves in 262 cycles, of which 7 start and end the walk, as for single-piece walks) and 1.94 | `make test` (`tb.test_two_piece_rate`) |
| backward pass of tiled CIGAR jobs, last row of one recomputed tile of 1,024 steps to the last row of the next, 100-cycle read latency | | median 1,358 cycles over 38 intervals (1,202 to 8,890, the longest with a group refill) | `make test` (`test_tiled_cigar`) |
| backward pass of two-piece global CIGAR jobs of 6 to 16 tiles, the same interval over tiles of 512 steps | | median 734.5 cycles over 48 intervals (695 to 859) | `make test` (`test_two_piece_backward_rate`) |
| job switch, back-to-back semi-global 250 x 400 score-only jobs, last step to the next job's step 0 | a few cycles | 1 cycle on all 28 switches | `make test` (`test_job_switch`) |
| job switch in the throughput run, CIGAR jobs, last step to the next job's step 0 on the same engine | a few cycles | 9 cycles on all 396 switches | `make test` (`test_throughput`) |
| share of the throughput run's cycles per engine: stepping, waiting for the walker, waiting for main stream data, other (the start band among them), idle | | 97.2%, 1.0%, 0.0%, 1.1 to 1.4%, 0.4 to 0.7% on each engine | `make test` (`test_throughput`) |
| job switch after a Z-drop stop, same jobs, stop to the next job's step 0 | a few cycles | 1 to 36 cycles, median 11, 9 of 28 switches in 1 cycle | `make test` (`test_job_switch_after_stop`, known issue) |
| queue abort, request to the engine's result for its running job, in the forward pass of 20,000 x 20,000 score-only and 3,000 x 3,000 CIGAR jobs and in a held walk of 1,018 steps | 64 cycles | 14, 14 and 10 cycles (asserted) | `make test` (`test_abort_running`) |
| queue abort, request to the last ``ABORTED`` completion of the running jobs, same rounds, 100-cycle write latency | not specified | 29, 29 and 120 cycles (the walk round waits for the responses of CIGAR writes issued before the abort) | `make test` (`test_abort_running`) |
| queue abort and queue reset of a tiled CIGAR job in its forward pass, its backward pass and the group refill of a 33-tile job, request to the engine's result | 64 cycles | 14, 8 and 8 cycles for both (asserted) | `make test` (`test_abort_tiled`, `test_reset_tiled`) |
| park in the backward pass while tile 0 of a 3-tile CIGAR job, tiles 1 and 2 of 4-tile jobs and the group refill of a 33-tile job recompute, running job's result taken to the end of the `ENG_STATUS` read that shows the park | 32 cycles | 8, 19, 4 and 13 cycles (asserted on the cycle each read was issued) | `make test` (`test_park_backward_pass`) |
| park written 2 to 46 cycles after the last forward step of 2-tile CIGAR jobs, before the first recomputed item, same figure | 32 cycles | 3 to 20 cycles (asserted) | `make test` (`test_park_at_rewind`) |
| queue abort and queue reset written 2 to 46 cycles after the last forward step of 2-tile CIGAR jobs, request to the engine's result | 64 cycles | 8 to 14 cycles for the abort and 8 or 9 for the reset, with no read of the job's sequences later than 64 cycles after the request (asserted) | `make test` (`test_abort_at_rewind`, `test_reset_at_rewind`) |
| queue reset to acknowledge, by the stage of the queue's jobs (descriptor read, waiting, bound, running, tracing, CIGAR writes, completion write) | not specified | 3,028, 25, 25, 25, 130, 3,007 and 3,007 cycles | `make test` (`test_queue_reset_every_stage`) |
| profile commits and park and unpark cycles under full traffic, 1,543 jobs | 200 commits and 50 park cycles, no job lost, duplicated or scored with the wrong generation, each park within the longest running job's remaining cycles plus 32 | 200 commits (137 done, 32 busy, 31 rejected), 50 parks, every completion checked against the model with its generation, longest park 1,851 cycles against its bound of 2,420, closest to its bound 296 of 314 cycles | `make test` (`test_reconfiguration`) |
| jobs in flight with every engine parked, 40 jobs on one queue | 19, as the specification states | 19 | `make test` (`test_parked_queue_in_flight`) |
| park of an engine while a bound job's start band and lead reads are in flight, 200-cycle read latency, 10% backpressure, 30 parks | every job matches the model | 16 parks met reads in flight, 24 handed-back jobs read their sequences again, every job matched the model | `make test` (`test_park_handback_reads_in_flight`) |
| RTL lines and branches hit, cover points hit | 90%, every point | 99.4% (lines 99.6%, branches 99.4%), 12 of 12, in the last CI run | `make coverage` |
| wall-clock time of `.ci/run` from a clean clone with an empty home directory, 8 cores | about 30 minutes | 27 minutes 40 seconds | `make ci` (`/usr/bin/time -v bash .ci/run`) |
| processor time (user and system) of the same run | under 200 minutes | 188.4 minutes | `make ci` (`/usr/bin/time -v bash .ci/run`) |
| rows of the mutant table (52), each on the top or testbench of its suite | killed, proved equivalent or waived (two at most) | 36 killed, 14 proved equivalent (m07, m16, m17, m18, m19, m21, m25, m33, m38, m40, m43, m45, m48 and m51, each proof run by the target and the row not simulated), 2 waived (m31 and m41, each with its check or proof run by the target) | `make mutants` |
| tasks of `make formal`, the proof and the cover task of each of the 11 harnesses | every task passes | all 22 tasks pass, the engine proof in 294 s of wall-clock time (248 s of processor time) in the last CI run | `make formal` |
| synthesized netlist, one engine of 64 cells (476,201 standard cells, arrays of the RAM wrappers behavioural), Icarus from an all-x start, on the release RTL | control outputs known from reset release, `test_latency` passes | both pass, control outputs known at every falling edge of the 256 cycles after release, 420 cycles from doorbell to completion | `make gls` |

## Layout

The whole engine of 16 cells (about 209,000 cells after synthesis) never finished detailed routing in the
runs listed at the end of this section, so `make pnr` lays the engine out unit by unit, each unit as the
design's top with the parameters that `cln_engine` gives it at 16 cells, from one config (`syn/pnr/config.mk`)
and one constraint file (`syn/pnr/constraint.sdc`). Every port of a unit is timed with maximum and minimum
delays against a virtual clock that stands for the neighbouring registers, whose source latency is the
unit's own clock insertion delay at the BC corner (given per unit in the constraint file). The clock period
is 2,080 ps and every slack has a target of 0 ps or more. The figures below are from `make pnr-unit` and
`make pnr-report` on the RTL of release 1.0 with the checkpoint staging register sized from the checkpoint
width, before the two-piece gap model and before the lane's start band windows were sized from the cell
count. The array is laid out at 4 cells. At 8 cells its synthesis took 10 minutes 39 seconds, and its layout
was not run.

| unit (cells) | size | setup WC, BC | hold WC, BC | DRC, unrouted | hold buffers, insertion delay | detailed route |
| --- | --- | --- | --- | --- | --- | --- |
| `cln_band` (16) | 8,780 cells, 1,040 µm² | +199.57, +543.90 ps | +15.30, +32.61 ps | 0, 0 | 109, 62 to 76 ps (BC), 114 to 133 ps (WC) | 1 h 15 min, 2.8 GB |
| `cln_term` (16) | 15,134 cells, 2,221 µm² | +285.56, +766.89 ps | +38.04, +21.03 ps | 0, 0 | 369, 86 to 104 ps (BC), 151 to 180 ps (WC) | 1 h 57 min, 4.9 GB |
| `cln_ckpt` (16) | 10,862 cells, 4,165 µm² | +723.93, +1,008.11 ps | +31.74, −3.73 ps | 0, 0 | 690 | 2 h 20 min, 5.5 GB |
| `cln_ckpt` (16), second run, hold repaired to a 10 ps margin | 11,217 cells, 4,191 µm² | +703.78, +992.64 ps | +33.35, −0.40 ps | 0, 0 | 1,045, 109 to 138 ps (BC), 192 to 229 ps (WC) | 59 min, 6.8 GB |
| `cln_tb` (16) | 18,926 cells, 4,743 µm² | +90.74, +946.53 ps | +54.86, +9.27 ps | 0, 0 | 473, 125 to 175 ps (BC), 200 to 251 ps (WC) | 1 h 35 min, 7.1 GB |
| `cln_array` (4) | 23,355 cells, 2,968 µm² | +120.65, +721.91 ps | +27.63, +18.80 ps | 0, 0 | 869, 93 to 116 ps (BC), 161 to 197 ps (WC) | 1 h 43 min, 7.7 GB |
| `cln_unpack` (16) | 63,292 cells after synthesis | | | | 11,505 hold buffers at clock tree synthesis | not reached, clock tree synthesis 23 min, 1.1 GB |
| `cln_unpack` (16), second run, neighbour latency 269 ps, two-piece RTL | 69,541 cells, 12,645 µm² after global routing | +624.22, +739.77 ps after global routing | +74.23, −85.18 ps after global routing | not routed | 5,282 at clock tree synthesis, 66 to 157 ps (BC), 122 to 305 ps (WC) | stopped in its first iteration (60% done, 5,549 violations) after 17 min at 18.6 GB |

`cln_unpack` did not shrink with the cell count in these runs (63,301 cells after synthesis at 16 cells and
63,422 at 8), because its size lay in its 256-bit beat windows and row buffers and its start band units were
given the window of 64 cells, so it is laid out at 16 cells. The lane now sizes those windows from the cell
count and holds fewer beats and rows, which a generic synthesis puts at 19,012 cells at 16 cells against
31,564 before (the Lane section of [doc/design.rst](doc/design.rst)). It has not been laid out since. Its
first run, at a neighbour latency of 100 ps, inserted 11,505 hold buffers. The second, at 269 ps, inserted
5,282, but its clock tree came out at 66 to 157 ps, so it missed hold at BC by 85.18 ps after global
routing, and its detailed routing needed 18.6 GB within 17 minutes, so it was stopped to keep the machine's
memory for other runs. Every other stage of these runs took under 25 minutes and 2.0 GB. The unit clock trees have insertion delays
of 62 to 251 ps, against 455 to 917 ps on the whole engine, and the routed units needed 109 to 869 hold
buffers, against about 15,000 on the whole engine.

Each unit's neighbour latency in the constraint file is the shortest insertion delay that the CTS stage
gave. After routing, the shortest delay is lower on most units. Timed again with the routed value as the
neighbour latency, the array (92.9 ps) misses hold at WC by 5.47 ps and the band (61.8 ps) by 0.90 ps, and
the termination unit (86.2 ps) and traceback unit (124.9 ps) still meet every slack. These four figures come
from a one-off timing run of the routed databases with only that latency changed, which is not part of
`make pnr-report`.

Earlier runs of the whole engine and of the full top:

| run | result | by |
| --- | --- | --- |
| whole engine of 16 cells, release RTL, neighbour latency 455 ps | setup +29.89 ps (WC) after detailed placement and +9.73 ps after clock tree synthesis (minimum period 2,070.27 ps), no hold violation (BC and WC) after 14,897 hold buffers, setup +0.87 ps after global routing (minimum period 2,079.13 ps) with one hold violation counted, detailed routing not finished in two runs | `make pnr-unit UNIT=cln_engine`, placement, CTS and global route stages |
| full top (four engines of 64 cells), release RTL | 2,332,292 instances, 410,482 µm² before placement with 217 macros, setup +88.5 ps (WC) with none of 310,942 endpoints failing when the reset release is left out, and -65,059.6 ps on the reset release paths, one unbuffered net of 11,999 loads (known issue) | `make synth` |
| full top (four engines of 64 cells), two-piece RTL with the kept tile | 2,872,559 instances, 484,213 µm² before placement with 221 macros, setup +84.1 ps (WC) with none of 325,709 endpoints failing when the reset release is left out, the cell loop +804.2 ps over 24 cells, and −69,702.2 ps on the reset release paths, one unbuffered net of 12,823 loads (known issue). An earlier run failed by 48.3 ps from the band to the traceback store, which now counts its rows in words | `make synth` (timing by `make synth-timing`) |

The layout flow and the worst path between each pair of units of the synthesized top are described in the
Synthesis and layout section of [doc/verification.rst](doc/verification.rst).

## Known issues

Each line is a target that is missed, a test that fails, a check that is not met or a weakness that is
known. None of them corrupts data or hangs the block, as far as the tests and proofs listed here show.

- The units that the two-piece gap model and the kept tile change (cell, array, band, termination,
  checkpoint store and traceback unit) have not been laid out with them, so their routed figures are those
  of the release RTL. Only the unpacker's second run is on the two-piece RTL. A second run of the flow on
  the two-piece RTL, with the neighbour latencies now in `syn/pnr/constraint.sdc`, reached global routing
  and was stopped there, before detailed routing: worst setup slack at WC after global routing +33.50 ps on
  `cln_array` (4 cells, 1,620 hold buffers at clock tree synthesis), +73.83 ps on `cln_band` (116),
  +681.21 ps on `cln_ckpt` (993) and +229.35 ps on `cln_term` (307), read from the global route reports of
  the flow that `make pnr-unit` runs; their hold slacks were not read. `cln_tb` did not get past its
  floorplan. So the cell loop meets setup at 480 MHz after placement and global routing of the array at 4
  cells, and no routed figure of the two-piece RTL exists; before placement the loop has +804.2 ps
  (`make synth`).
- A semi-global job keeps the tile in which its last query row enters the band, where its result cell
  most often lies. A result in a later tile is recomputed from its own tile, as before, so such jobs gain
  nothing from the kept tile.
- The traceback testbench imitates the kept tile by stopping the forward rows after a chosen tile. Which
  tile the band keeps is checked at the top level only (`test_recompute_rows`, the two-piece tests and the
  band checker's `kept_tile_is_last`), and the testbench has no kept tile that opens a group, no kill or
  read error in a kept tile's walk and no stop during a recompute.
- The equivalence proof of m18 takes 1,035 to 1,504 s of its 1,800 s limit on a loaded machine (`make
  mutants`), because the cell carries the second gap piece.
- `make pnr` misses on two units after two runs each. `cln_band`, `cln_term`, `cln_tb` and `cln_array` (at
  4 cells) are routed with every figure met. `cln_ckpt` is routed with no violation and every setup slack
  met, but misses hold at BC by 3.73 ps, and by 0.40 ps (its best figure) when hold is repaired to a 10 ps
  margin. The second run fails on two write data inputs of its RAM macro, which has a 50 ps hold time.
  `cln_unpack` is not routed. Its first run stopped after clock tree synthesis with 11,505 hold buffers at
  a neighbour latency of 100 ps. Its second, at 269 ps, missed hold at BC by 85.18 ps after global routing
  (its best figure, with setup met at both corners), because its tree came out at 66 to 157 ps, and its
  detailed routing reached 18.6 GB in 17 minutes and was stopped. Both runs came before the lane's start
  band windows were sized from the cell count and its beat and row buffers were cut, which took a generic
  synthesis of the unit from 31,564 to 19,012 cells, and the unit has not been laid out since. The whole
  engine, laid out twice on the release RTL, never finished detailed routing.
- Each unit's neighbour latency is the shortest insertion delay of its CTS stage, and the routed trees come
  out shorter. With the routed value, the array misses hold at WC by 5.47 ps and the band by 0.90 ps (see
  Layout), so the hold margin of their input ports rests on the CTS estimate.
- `.ci/run` used 188.4 minutes of processor time in the last run (`make ci`), close to its limit of 200
  minutes. A run that overlapped a synthesis used 248.7 minutes, before the rows that a proof settles were
  taken out of simulation and three watchdogs were brought to a few times their tests' runs.
- The synthesized full top is timed only before placement (`make synth`), with an ideal clock and no wire
  parasitics, and the synchronized reset is one net of about 12,800 loads there, so its release paths are
  reported apart and fail until placement buffers them. Whether the full top meets 480 MHz is open until it
  is placed.
- After a job that stops early (Z-drop or rejection), the next job's step 0 comes 1 to 36 cycles after the
  stop in `test_job_switch_after_stop` (median 11, `make test`). The next job is bound only when the job
  before the stopped one leaves the lane, and at a read latency of 200 its start band returns about 250
  cycles later. The shadow then takes about one item per cycle over both streams, because the array has one
  row input and one symbol input for the running job and the shadow, so a job that stops within about 66
  cycles of that return leaves the rest of the start band to be taken after the stop. The test fails and is
  listed in `KNOWN_FAIL`. It is left because a second array input per stream would widen the cell's load
  path, and the throughput target is met.
- Between CIGAR jobs the next job's step 0 comes 9 cycles after the last step (`make test`,
  `test_throughput`), because the band waits for the previous job's result to reach the traceback unit
  before it starts a job at the other store end (`tb_start_ok`). Score-only jobs switch in 1 cycle
  (`test_job_switch`). It is left because the throughput run meets its target with it.
- The backward pass takes a median of 1,358 cycles per tile of 1,024 steps at a read latency of 100 cycles
  (`make test`, `test_tiled_cigar`), and 734.5 per two-piece tile of 512 steps
  (`test_two_piece_backward_rate`). Besides the steps, 64 cycles of fill and 3 of load, restore and
  rewind, about 250 cycles of a single-piece tile go to the lane's refetch of the tile's start band, whose
  fourth chunk read waits until the lane's reads in flight leave room within the 8 burst slots of its read
  client. No target is set for it.
- Reads of a job that a park hands back which are still in flight arrive at the old engine's lane and are
  dropped there, so the job's sequences are read twice. `test_park_handback_reads_in_flight` shows that they
  never reach a later job on that engine.
- The read DMA's 32 reorder slots are shared by every client, so under load from the other engines a lane's
  read issued before a kill can still reach `m_axi` more than 64 cycles after the request. No test covers it.
- Mutants m41 and m31 are waived in `dv/mutants/waivers.tsv`, the two waivers that the table allows. m41 is
  proved to leave the backward pass unchanged only while every restored checkpoint lies above the query
  end. `dv/formal/cln_band_rows.sby` proves that rule on the band, and the rules it assumes are proved by
  other proofs except two, which are asserted in simulation only: an engine ends a job only after the band
  has taken it, on which the band width rule rests (`width_in_range`), and the traceback unit starts its
  walk on a step that the forward pass took (`walk_on_forward_step`). The profile store's part of the width
  rule is proved at two engines, and the step from the dispatcher's pins to the engine's hold of a job is a
  written argument over three proofs, one of them bounded at 22 steps. m31 does not build, because at the
  last level of the profile store's minimum tree it names a generate block that does not exist, so no test
  or proof can judge its fault. Its waiver is backed by a check that slang stops on it at the changed line
  alone.
- m38 is proved equivalent at the default `ROW_W` of 256 only. In the build without protein (`ROW_W` 40) it
  changes the substitution score of symbol codes 5 to 31, which DNA jobs do not use, but no proof or test
  shows that no such code reaches a cell there, and the mutant rows run on the default build only.
- The equivalence proof of m18 (`equiv.py --step --top cln_engine`) lets the cell's `pe_diag_v_q` differ
  only while no job steps and every copy of the band's next-job valid bit equals the original, and it takes
  about 8 minutes, the longest proof of `make mutants`. The step proofs give the flops without reset the
  same start value on both sides. The proof of m17 on `cln_top` cuts the four engines out and relies on each
  of them giving the same outputs from the same state and inputs, and its guarded form sets undefined bits
  to 0 on both sides, as m18's does.
- The top of one engine of 16 cells (`tests_small`), on which 19 mutant rows run, refuses the profiles of
  band 64 that most tests commit, so only `test_random_global`, `test_chunked_sequences` and the four tests
  of `test_write_lines.py` reach the engine there, and of these only `test_cigar_lines` and
  `test_cigar_lines_high` run CIGAR jobs, while no hand-back runs on it. A fault in those paths on a row of
  that suite could go unseen.
- The generation wrap from 65,535 to 1 is checked by `test_generation_wrap` on a top of one engine of 16
  cells (`dv/run.py tests_one_engine`). The suite sets `MANUAL` in its configuration and is not part of CI,
  because its 3.9 million cycles took 22 minutes on the shared build machine. Whether the profile store's
  table row requests stall cannot be seen at the top's ports, so `test_profile_read_stall` holds the read
  address and data channels during commits and four-engine traffic without showing that a request waited.
- The netlist run of `make gls` covers the reset and one test, without the bound checkers and without
  delays.
- The engine proof of `make formal` is bounded at 22 steps from reset, on one engine of four cells with the
  RAM wrappers, the array, the multipliers and the variable part-selects cut. The bound holds one short job
  with CIGAR words and a hand-back behind it. Longer jobs and sequences of jobs on one engine are checked
  only by the concurrent assertions of `cln_engine_checker` in simulation. No proof states that every job
  ends, and the rules of the engine's table row and read response ports are assumed by the engine proof and
  asserted only in simulation. The writer's cover task fixes the data fields that no assertion reads, and it
  shows an intake after a payload write and a release after an entry write in separate traces, because one
  trace of both (18 cycles) does not finish within the 300 s limit. The sequence fetch proof ties off the
  start band read ports, so the start band reads are checked only by simulation.
- The proofs of `make formal` and the model's `test_speed` are limited in wall-clock time, so a heavily
  loaded machine can fail them. The engine proof, the longest task, took 213 to 278 s of processor time and
  215 to 473 s of its 900 s limit in four runs on its own at load averages up to 48 (`make
  formal-cln_engine_ends_prove`). No faster solver or cut was found for it.
- Nine of the simulation twins of the proofs' properties have not been seen to fail on a planted fault
  (`bind_or_complete`, `back_cpl_dropped`, `rebind_same_copy` and `back_marked`, which need a hand-back,
  `release_after_payload` and `no_payload_after_intake`, which an earlier check beat on the one fault tried,
  and `idle_empty`, `hold_in_run` and `run_on_taken_job`, for which none was tried). The manual build of one
  engine (`tests_one_engine`) is built without the bound checkers. `no_overflow` of `cln_prof_checker` lets
  a pin and an unpin of the same copy in one cycle pass at a count of 63, where the proof does not, and
  `pin_one_per_tag` keeps the count at 32 or below.
