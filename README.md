# Coastline-SWA

Coastline-SWA is a banded, affine-gap sequence aligner for DNA and protein. Four systolic engines of 64 cells
evaluate one anti-diagonal of the band per cycle at 480 MHz, a peak of 122.9 billion cell updates per second.
Jobs arrive through eight submission rings in host memory and leave as entries in eight completion rings. The
block is written in Verilog-2005 with SystemVerilog checkers.

This is release 1.2 in progress. It adds map jobs, in which a minimizer chaining stage maps a read against an
index of a reference and runs the extension jobs itself, to release 1.1 (the two-piece gap model) and 1.0.
Its `VERSION` register reads 0x00010002. What is met, missed and left is listed under measured results,
layout and known issues.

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

- AXI4-Lite register slave and a 256-bit AXI4 master with a 64-bit address, up to 32 read bursts in flight
  under distinct IDs, and a reorder buffer that returns every client's bytes in order at any alignment.
- Eight submission and completion ring pairs with doorbells, weighted round robin, completion credits,
  per-queue enable, drain, abort and reset, and an interrupt with count-or-timer coalescing.
- Eight profile slots with an active and a shadow copy, commits range-checked against the 9-bit difference
  encoding, generations, and pin counts taken once per job.
- Two-bit and four-bit DNA and one-byte protein sequences at any offset, with reverse complement of the query.
- Engines of 64 cells that keep their state as 9-bit residues beside a 24-bit residue, static and adaptive
  steering, and the next job's start band preloaded while the current job runs.
- Global, semi-global extension and local modes with Z-drop, the minimum score and early rejection.
- Two-piece affine gaps per profile, a gap of length g costing min(o1 + g·e1, o2 + g·e2), with the results
  of release 1.0 for single-piece profiles.
- CIGAR output at any length. Jobs that fit the pointer store are walked while the next job computes, and
  longer jobs run a forward pass with checkpoints and a backward pass that recomputes their tiles.
- Map jobs (mode 3): a DNA read is reduced to its window minimizers, looked up in a bucket and position
  index in host memory, sorted, chained over 64 predecessors, and up to four chains are extended by local
  jobs on the engines, each writing a chain record and its CIGAR share. Two map jobs overlap in the stage.
- Engine park with hand-back of jobs that have not started.
- Build options that leave out traceback, the protein alphabet or adaptive banding (`rtl/cln_no_traceback.f`,
  `rtl/cln_no_protein.f`, `rtl/cln_no_adaptive.f`).
- Bound checkers on every AXI port, handshake and FIFO, and SymbiYosys proofs of pin-count conservation,
  tag life and the ends of an engine's jobs.

The interface is specified in [doc/interface.rst](doc/interface.rst), the arithmetic in
[doc/algorithm.rst](doc/algorithm.rst), the units in [doc/design.rst](doc/design.rst), the review of the
architecture in [doc/design_review.rst](doc/design_review.rst), and the tests, proofs, coverage, mutants and
layout runs in [doc/verification.rst](doc/verification.rst). Software sees the block through
[sw/cln_swa_regs.h](sw/cln_swa_regs.h).

## Build and test

The simulation, lint and proof targets need Verilator 5.052, Yosys with slang, slang, SymbiYosys and Verible
on the PATH, and a Python 3.11 virtual environment in `build/venv` made from `dv/requirements.txt`.
`.ci/run` creates that environment and calls `make ci`, the test command. `make gls`, `make synth` and
`make pnr` also need the OpenROAD flow (`FLOW_HOME`, `/opt/orfs/flow` by default) and are not part of CI.

| target | what it runs |
| --- | --- |
| `make ci` | `make test-model`, then the six targets below it side by side, failing when any fails |
| `make test-model` | the reference model's self-tests |
| `make coverage` | the top-level suite and the unit testbenches with coverage, failing on a test outside `KNOWN_FAIL`, below 90% of lines and branches or on a missed cover point |
| `make formal` | the proof and cover task of each SymbiYosys harness |
| `make mutants` | every row of the mutant table on its own copy of the RTL, and the proof of every proved or waived row |
| `make test-reduced` | `test_worked_example` on each reduced build |
| `make lint` | Verilator `-Wall` and slang on the default build and the three reduced builds |
| `make elab` | Yosys `read_slang` of each build, failing on a latch, a loop, an undriven or a multiply driven net |
| `make test` | the model's self-tests and every simulation suite, without coverage |
| `make gls` | synthesis of `cln_top` at one engine and a netlist simulation of the reset and `test_latency` |
| `make synth` | synthesis of the full `cln_top` on ASAP7 and its timing before placement |
| `make pnr` | layout of the engine's units on ASAP7, each as the design's top, then `make pnr-report` |
| `make pnr-map` | layout of the map stage's parts on ASAP7, each as the design's top, then their reports |
| `make pnr-unit UNIT=cln_tb` | layout of one unit or part, then its report |

`build/venv/bin/python dv/run.py --list` lists the simulation suites, and
`build/venv/bin/python dv/run.py tests --testcase test_latency -j 2` runs one test.

## Measured results

Simulation figures come from Verilator at the default build (four engines of 64 cells). Every figure names
the target that measured it. The full list is in [doc/verification.rst](doc/verification.rst).

| figure | target | measured | by |
| --- | --- | --- | --- |
| doorbell to completion write, score-only 64 x 64 global DNA job, idle engines, 100-cycle latency | 500 cycles or fewer | 417 cycles | `make test` (`test_latency`) |
| throughput, 400 semi-global 250 x 400 CIGAR jobs, adaptive band of 64, 200-cycle latency, 10% backpressure | 80% of peak | 87.8% | `make test` (`test_throughput`) |
| the same workload with a two-piece profile | reported beside the target | 83.3% | `make test` (`test_throughput_two_piece`) |
| job switch, score-only and CIGAR jobs | a few cycles | 1 and 9 cycles | `make test` (`test_job_switch`, `test_throughput`) |
| 200 profile commits and 50 park cycles under full traffic | no job lost, duplicated or misscored, park within bound | met, 1,543 jobs, longest park 1,851 of 2,420 cycles | `make test` (`test_reconfiguration`) |
| queue abort of a running job, request to its result | 64 cycles | 10 to 14 cycles | `make test` (`test_abort_running`) |
| traceback walker rate | close to 2 moves per cycle | 1.94 to 1.97 | `make test` (`tb.test_walker_rate`) |
| RTL lines and branches hit, cover points | 90%, every point | 99.6% and 99.7%, 17 of 17 | `make coverage` |
| mutant rows (62) | killed, proved or waived (two at most) | 41 killed, 19 proved, 2 waived | `make mutants` |
| proof and cover tasks | every task passes | 24 of 24 | `make formal` |
| wall-clock and processor time of `.ci/run`, 8 cores | about 30 minutes, under 200 minutes | 37 min 58 s, 241.1 min (missed), with one proof run beside it | `make ci` |
| synthesized full top with the map stage, worst setup slack at WC before placement, reset release left out; worst path into the map stage | 0 ps or more | +6.7 ps; +605.3 ps | `make synth` |
| map jobs of 250-symbol reads, 200-cycle latency, 10% backpressure: jobs per million cycles, engines busy, first chain at the true locus | no target | 521, 15.1%, 32 of 32 reads | `make test` (`test_map_measure`) |
| cycles of one such map job: doorbell to header read, to read fetch, seeding and lookup, sort, chaining and selection, extension to record, to completion | no target | 225, 228, 1,381, 252, 1,152, 212 | `make test` (`test_map_measure`) |
| host jobs' share of engine steps beside a queue of map jobs | no target | 55.0% | `make test` (`test_map_measure`) |

## Layout

`make pnr` lays out each unit of one engine as the design's top, at 16 cells (the array at 4), from one
config (`syn/pnr/config.mk`) and one constraint file (`syn/pnr/constraint.sdc`), at 2,080 ps with the WC and
BC corners. Every figure has a target of 0 ps of slack or more, no router violation and no unrouted net.

The figures are from `make pnr-unit` and `make pnr-report` on the RTL of this release, and every unit of the engine meets every figure. The unpacker and the checkpoint store repair hold with up to 40% of their instances as buffers, and the unpacker repairs its outputs with a hold margin of 60 ps, because routing shortens its tree after the last repair (see doc/verification.rst).

| unit (cells per engine) | size | setup WC, BC | hold WC, BC | DRC, unrouted | hold buffers, BC insertion delay |
| --- | --- | --- | --- | --- | --- |
| `cln_band` (16) | 9,587 cells, 1,128 µm² | +99.04, +500.23 ps | +19.41, +19.01 ps | 0, 0 | 238, 62.8 to 80.5 ps |
| `cln_array` (4) | 33,902 cells, 4,101 µm² | +1.44, +708.49 ps | +41.52, +7.99 ps | 0, 0 | 3,651, 104.0 to 144.6 ps |
| `cln_term` (16) | 15,476 cells, 2,248 µm² | +278.68, +771.41 ps | +38.06, +20.78 ps | 0, 0 | 754, 83.1 to 102.2 ps |
| `cln_tb` (16) | 25,639 cells, 5,394 µm² | +91.70, +937.90 ps | +68.16, +24.78 ps | 0, 0 | 2,134, 116.9 to 196.6 ps |
| `cln_ckpt` (16) | 17,332 cells, 4,767 µm² | +648.60, +945.61 ps | +49.58, +4.50 ps | 0, 0 | 4,868, 119.6 to 146.4 ps |
| `cln_unpack` (16) | 39,823 cells, 7,848 µm² | +338.50, +614.55 ps | +75.24, +9.63 ps | 0, 0 | 7,679, 130.5 to 218.9 ps |

`make pnr-map` lays out the parts of the map stage the same way, each part as the design's top. Each part's
neighbour latency is the shortest BC insertion delay of its tree at clock tree synthesis, and its inputs
take a hold guard band of 30 ps (none on the contexts and the lookup), because routing made the trees of the sort and the
lookup 14 and 26 ps longer than clock tree synthesis had. The seeder and the chainer are laid out part by
part, and the chainer's scoring part once for its two instances. The bank multiplexer `cln_map_route` (1,016
ports, one register), the banks (register file macros) and the stage's own wiring are not laid out.

| part | size | setup WC, BC | hold WC, BC | DRC, unrouted | hold buffers, BC insertion delay |
| --- | --- | --- | --- | --- | --- |
| `cln_map_seed_fetch` | 15,670 cells, 2,129 µm² | +580.83, +1,022.75 ps | +37.09, +26.17 ps | 0, 0 | 1,987, 86.1 to 101.5 ps |
| `cln_map_seed_window` | 29,566 cells, 4,543 µm² | +318.15, +596.78 ps | +62.79, +25.58 ps | 0, 0 | 692, 121.4 to 140.4 ps |
| `cln_map_seed_hash` | 4,876 cells, 748 µm² | +1,034.60, +1,219.17 ps | +18.74, +22.66 ps | 0, 0 | 78, 67.5 to 86.2 ps |
| `cln_map_sort` | 8,215 cells, 1,416 µm² | +748.85, +1,147.49 ps | +27.52, +2.54 ps | 0, 0 | 375, 80.4 to 96.6 ps |
| `cln_map_chain_ctrl` | 25,340 cells, 3,641 µm² | +343.91, +940.53 ps | +55.07, +23.06 ps | 0, 0 | 1,548, 100.6 to 129.1 ps |
| `cln_map_chain_score` | 18,124 cells, 2,419 µm² | +82.41, +792.04 ps | +40.29, +24.25 ps | 0, 0 | 2,841, 88.3 to 106.5 ps |
| `cln_map_pick` | 11,119 cells, 1,862 µm² | +920.33, +1,183.41 ps | +20.02, +23.88 ps | 0, 0 | 1,039, 96.9 to 116.0 ps |
| `cln_map_table` | 41,575 cells after synthesis, not routed: detailed routing was stopped by the machine's memory at 14.8 GB, 80% through with 6,288 violations, while a CI run shared the machine | | | | |
| `cln_map_ctx` | not routed: clock tree synthesis stopped at the flow's hold buffer limit (RSZ-0060) with guard bands of 30, 10 and 0 ps | | | | |

## Known issues

Each line is a missed target, a failing test, an unmet check or a known weakness, with its reason. The
longer account of each is under Known issues in detail in [doc/verification.rst](doc/verification.rst).
None of them corrupts data or hangs the block, as far as the tests and proofs listed there show.

- `.ci/run` used 241.1 minutes of processor time in its last run, past the limit of 200 (37 min 58 s of wall-clock time on 8 cores).
- The unpacker meets BC hold (+9.63 ps) only through a hold repair margin on its outputs (60 ps) that is fitted to how far routing shortened its tree in one run (46 ps), and the whole engine has never finished detailed routing as one layout.
- The port hold guard band of `cln_term` (29 ps) leaves its routed BC tree 2.9 ps below the bracket, within its BC hold slack of 20.78 ps.
- The lookup keeps its bucket and position reads to 16 bursts in flight together, half the reorder slots. At a read latency of 150 cycles a lookup of 999 minimizers takes 19,244 cycles instead of 10,058 (`map_seed` testbench, `test_lookup_in_flight`), and `test_map_measure` fell from 656 to 521 map jobs per million cycles, its seeding and lookup phase rising from 1,178 to 1,381 cycles.
- Mutant row m55 of the map stage is proved equivalent under the rule that a header read returns two beats and no header beat arrives outside it, which `cln_map_checker` asserts in simulation only.
- `make pnr-map` misses on `cln_map_table` (41,575 cells, past the 40,000 at which a part is split, and its detailed routing stopped by the machine's memory at 14.8 GB in its one run) and `cln_map_ctx` (hold repair at the buffer limit with guard bands of 30, 10 and 0 ps), the layout of `cln_map_lookup` after its burst change had not finished when these figures were taken, and the bank multiplexer `cln_map_route` is not laid out (see Layout).
- The full top's worst setup path before placement (+6.7 ps, `make synth`) runs through one unbuffered cell of the traceback store into 38 loads, so the margin rests on placement buffering that net.
- The map stage issues one extension at a time over all map jobs, and its seeder buffers two reads of 128 bytes, so four-bit reads would starve it above a read latency of about 256 cycles (not measured).
- The map tests see at the ports only that a job is in the back context, and place each strike in its sort, chaining or selection by the cycle counts of the design.
- `test_job_switch_after_stop` fails (in `KNOWN_FAIL`): after a Z-drop stop the next job starts 1 to 36 cycles later, because the array takes the start band through one input per stream.
- Between CIGAR jobs the next job starts 9 cycles after the last step, because the band waits for the walker's end of the store.
- A semi-global result beyond the kept tile gains nothing from the kept tile and is recomputed from its own tile.
- The traceback testbench imitates the kept tile, so which tile the band keeps is checked at the top level only.
- The backward pass takes about 1,358 cycles per tile of 1,024 steps and 734.5 per two-piece tile, a quarter of it the lane's refetch (no target).
- A job that a park hands back reads its sequences twice, because its reads in flight are dropped at the old lane.
- Under load a lane's read issued before a kill can reach `m_axi` more than 64 cycles after the request, and no test covers it.
- Mutants m41 and m31 are waived, m41 proved only under rules of which two are asserted in simulation alone, and m31 does not build.
- m38 is proved equivalent at the default row width only, not in the build without protein.
- The proofs of m17 and m18 rest on guarded equivalence with undefined bits set to 0, and m18's takes up to 1,504 s of its 1,800 s limit.
- On the one-engine top of 16 cells (`tests_small`), where 19 mutant rows run, only six tests reach the engine, because it refuses band 64.
- The generation wrap is tested only in the manual suite `tests_one_engine`, and a stalled table row request is not seen at the top's ports.
- The map count and its limit of eight are proved only within 16 steps (`cln_disp_maps`), and the map table of `cln_map` has no proof, so the map stage's rules that the dispatcher and writer proofs assume are checked in simulation only.
- `make gls` covers the reset and one test, without checkers or delays.
- The dispatcher's count of fetched jobs that wait for an engine (at most 19) is asserted in simulation (`decide_with_room`), and no proof states that it equals the jobs waiting. `cln_disp_maps` ties the lanes' per-tag read reports to 0, because with them free the proof ran past its time limit.
- The lane proof (`cln_lane_jobs`) restates the checks of `cln_unpack_ctx_checker` in its harness, because the proof tool does not read the checker's implications, and it assumes the band's next-job rule, which `cln_band_checker` checks in simulation. The stop tests meet a kill at the band's take at read latencies of 12 to 24, 40 and 80 cycles only.
- `test_stop_storm` bounds the clearing of `STATUS[2]` and `STATUS[3]` only while every engine is parked, because the interface gives no bound while a completion waits for the write channel, and its park check counts every overlapping queue reset as a possible end of a parked job.
- The engine proof is bounded at 22 steps on one engine of four cells, and no proof states that every job ends.
- Proofs and the model's `test_speed` have wall-clock limits that a heavily loaded machine can miss.
- Nine simulation twins of proof properties, and the twins added with the map paths of the proofs, have not been seen to fail on a planted fault.
- The full top is timed only before placement, where its reset release is one unbuffered net of about 22,300 loads.
