# Coastline-SWA

Coastline-SWA is a banded, affine-gap sequence aligner for DNA and protein. Four systolic engines of 64 cells
evaluate one anti-diagonal of the band per cycle at 480 MHz, a peak of 122.9 billion cell updates per second.
Jobs arrive through eight submission rings in host memory and leave as entries in eight completion rings. The
block is written in Verilog-2005 with SystemVerilog checkers.

This is release 1.0, and its `VERSION` register reads 0x00010000. Every unit and feature of the
requirements below is built and runs at the top level. The targets that are met and missed are listed under
measured results, and what is left is listed under known issues.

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
- CIGAR output at any length: a two-ended pointer store of two 1R1W banks per engine, a walker that
  retires up to two moves per cycle while the array computes the next job, the start cell of local jobs,
  and CIGAR words written to the end of the result buffer with the overflow and write-error statuses of
  the specification. A job of more than 1,024 steps runs a forward pass that saves a checkpoint at every
  tile of 1,024 steps and a backward pass that restores, refetches and recomputes each tile while the
  walker reads the tile above it. These tiles, whose checkpoints are held in SRAM, replace the tiles of 512
  target columns with a 128-column overlap, because a restart at an overlap can miss the optimal path (case
  S2 of the design review).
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

The test command is `make ci`. It runs the first target below on its own, because one of the model's
self-tests is timed, and then the next six side by side under one `make -j`, the longest first. Each of them
scales its own simulator builds and processes with `JOBS` (the core count by default), and the simulations
run at a lower priority (`nice -n 10`) than the proofs, whose time limits are in wall-clock time. A stage
that fails does not stop the others, and `make ci` fails when any of them fails.

| target | what it runs |
| --- | --- |
| `make test-model` | the reference model's self-tests |
| `make coverage` | the top-level suite and the read DMA, lane, array, traceback and result writer testbenches, each built once with Verilator line and user coverage, failing on a test that is not listed in `KNOWN_FAIL`, below 90% of the RTL's lines and branches, or on a cover point of `dv/coverage/cover_points.tsv` that is never hit |
| `make formal` | SymbiYosys proofs of pin-count conservation in the profile store, of tag and pin life in the dispatcher and the writer, with hand-backs and CIGAR payload writes, of the read order and chunk addresses of the lane's sequence fetch, the host-side units at two engines, a bounded proof of the engine's contract at four cells (one end per job, nothing for a tag the engine does not hold, CIGAR word order), a proof on the band at 64 cells that every saved and restored checkpoint lies above the query end, and proofs of the checkpoint store's loads, the job lengths and band widths that the lane offers, the dispatcher's job lengths and profile slots and the profile store's header rows, which back the rules that the band proof assumes, three tasks at a time |
| `make mutants` | every row of the mutant table, each applied to a copy of the RTL and run against its test, or its whole suite when it names none, on the top or testbench that its suite column names, and the `equiv.py` proof or check of every proved and waived row, ending with the counts of the table |
| `make test-reduced` | `test_worked_example` on each of the three reduced builds at four engines of 64 cells, built side by side |
| `make lint` | Verilator `-Wall` and slang on the default build and the three reduced builds |
| `make elab` | Yosys `read_slang` of each build, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the reference model's self-tests and every suite of `dv/run.py` that does not set `MANUAL`, without coverage and one suite after another |
| `make gls` | Yosys synthesis of `cln_top` at one engine of 64 cells to ASAP7 cells, then the netlist in Icarus with the platform's cell models: the reset from an all-x start and `test_latency` |

The top-level tests run in up to eight simulator processes that share one build (`SHARDS` in
`dv/tests/config.py`, capped by `dv/run.py -j`). Each process writes its log to `shard_N.log` in the suite's
build folder (`build/cov/tests/` under `make coverage`, `build/sim/tests/` otherwise), and the logs are
printed in order when every process has ended. Under `make coverage` each process writes a coverage file of
its own, and the files of every shard and testbench are merged before the figures are taken. Because the
verdict of the top-level suite and the unit testbenches comes from these coverage builds, `make ci` simulates
them only once.

`make pnr` and `make synth-engine` take one engine of 16 cells through the OpenROAD flow on ASAP7
(`syn/pnr/`). Its constraints time every port for setup and hold against a virtual clock that stands for
the neighbouring registers of the top on the same clock tree, with their insertion delay as its source
latency. `make pnr` ends with `make pnr-report` (`syn/pnr/report.tcl`), which prints the worst setup and
hold slack per corner, the router's violations and the unrouted nets, and fails on a miss or a missing
report. `make synth` takes the whole `cln_top` through the flow's synthesis (`syn/synth/`) and then
times the netlist before placement at 2,080 ps in the slow corner, writing `1_3_timing.rpt` and
`1_3_timing_units.rpt` under `build/synth/reports/`. The synthesis is hierarchical, and identical module
copies are merged before it (`syn/synth/merge_modules.py`), so ABC maps one array cell and one engine
instead of the flattened top. A run takes about 30 minutes on one core. `SYNTH_ENGINES` and `SYNTH_CELLS`
select a reduced top. `make gls` writes its netlist to `build/gls/` and keeps the arrays of the RAM
wrappers behavioural, as the macros would be (see [doc/verification.rst](doc/verification.rst)). None of
these targets is part of CI. `dv/mutants/draw.py` drew the rows of the mutant table
`dv/mutants/mutants.tsv` (old text, new text and the test that must catch each fault). The rows whose text
or test changed later, and the three rows that left the table and came back, are listed in the Table
history of the doc/verification.rst Mutants section. Waived rows and their
reasons are in `dv/mutants/waivers.tsv`, and rows proved equivalent in `dv/mutants/equivalent.tsv`.
`dv/mutants/equiv.py` proves a row equivalent to its original module. Its main mode (`--step`) cuts the RAM
wrappers out of both modules, turns every flop into a state input and a next-state output, and shows with
yosys-smtbmc that from the same state and inputs both reach the same next state and outputs, reset values
included. `--cut MODULE` cuts out every instance of one more module in the same way, which lets m17 be
proved on the whole `cln_top` with its engines cut out, and `--solver` selects the solver that yosys-smtbmc
runs. Its other modes are eqy's `sby` strategy, k-induction over both modules with every flop compared
(`--induction`), optionally with the RAM inputs compared instead of their arrays (`--ram-ports`), with a
reset value that is never read (`--unread`) or under an assumption that another proof asserts (`--assume`),
and a comparison of every flop in a given cycle after reset (`--after-reset`). `--elaborate` proves no
equivalence: it shows that a row does not elaborate, with one given error on the changed line, and may back
a waiver only. The doc/verification.rst Mutants section describes each mode.

The reduced builds are `rtl/cln_no_traceback.f`, `rtl/cln_no_protein.f` and `rtl/cln_no_adaptive.f`.

### Mutant rows

Each suite that holds mutant rows is first built from an unchanged copy of the RTL. Every copy compiles
through one compiler cache (`build/ccache`), so a row recompiles little more than its own module. The tests
of the suite's rows, or the whole suite when one of its rows names no test, then run on the unchanged build,
and these must pass. The rows run beside them, `JOBS`
runs at a time, and a row's outcome counts only once its suite's unchanged run has passed. Builds start
first, and the runs follow in order of their test's watchdog budget, the longest first, so that m33, m39
and m41 (`test_tiled_cigar`, 1,500,000 cycles) start next to the default top's unchanged run as soon as that
top is built and the proofs still waiting have started. A row fails
`make mutants` when it survives without a row in `dv/mutants/equivalent.tsv` or `dv/mutants/waivers.tsv`
(two rows at most). Each row of either file names its `equiv.py` proof, and `make mutants` runs these proofs
beside the simulations and fails when one of them does not report its outcome. A row also fails, waived or
not, when it cannot be applied, does not build, leaves no result, or names a test that its suite does not
list. A waived row that does not build is the one exception. It counts as waived when its proof is
`equiv.py --elaborate`, that check holds and Verilator stops only at the changed line. The target ends with
one line that counts the selected rows as killed, proved equivalent, waived or failed, and the proofs that
proved. A row whose line has moved is applied where its old text now stands, when that text is found only once
or when one copy lies within 20 lines of the drawn line and less than half as far from it as any other copy.

| suite | top or testbench | rows |
| --- | --- | --- |
| `tests_small` | `cln_top` at one engine of 16 cells (`dv/tests/builds/small/`), running only the tests of its `TESTCASES`, each of which passes unchanged at that size | m01 to m06, m08 to m12, m15 to m17, m21, m23, m25, m29 and m30 |
| `tests` | `cln_top` at four engines of 64 cells, for m19 and m31 because `test_profile_commit_errors` commits profiles with a band of 64 cells, and for the rows drawn later because they were run only on this top | m19, m31, m33, m37 and m39 to m42 |
| `rdma` | the read DMA testbench | m13, m14, m20, m22 and m26 to m28 |
| `lane` | the lane testbench, for m07 because its build is small and `test_read_order` already runs there unchanged for m32 | m07, m32 and m35 |
| `array` | the array testbench | m18 and m38 |
| `tb` | the traceback testbench | m34 and m36 |
| `wr` | the writer testbench, for m24 because it places completion rings across a 128 KB line | m24 |

Rows m33 to m42 were drawn later over the traceback unit, the checkpoint store, the band, the array and the
start band fill, which were written after the first draw (`dv/mutants/draw.py --files`). Rows follow their
lines into the modules that the large units were split into. Rows m07, m24 and m31 had left the table and
are back with their first faults: m07 on the line that now loads the beat reader's first beat, with its old
and new text therefore new, m24 on its own line, which had never left `cln_wr.v`, and m31 unchanged. m24's
text had earlier been rewritten once to follow its line. The Table history in doc/verification.rst gives
every such change.

The rows of the unit testbenches are built with coverage, so that their objects come from the cache that
`make coverage` fills, and their unchanged copies are built once the top-level builds are done, to give that
stage time to build the testbenches first. The rows on the default top are built without coverage, because
they run longest and such a build simulates the default top about 1.6 times as fast.

### CI

`.ci/run` installs the compiler cache from Debian's packages when it is missing, creates a Python 3.11
virtual environment in `build/venv` from `dv/requirements.txt` and calls `make ci`. It needs Verilator 5.052,
Yosys with slang, slang, SymbiYosys and Verible on the PATH. CI starts from a clean clone, so the compiler
cache starts empty. A run must finish within two hours on a machine of 2 cores, so its processor time (user
and system) must stay below 200 minutes.

The last full run of `.ci/run` started from a clean clone of the main line, with an empty home directory,
on a machine of 8 cores that a layout run (`make pnr`, four threads) shared for the whole run. It passed in
33 minutes 6 seconds of wall-clock time and used 150.1 minutes of processor time (8,431 s user and 577 s
system, from `/usr/bin/time -v bash .ci/run`). The model's self-tests passed, the 22 tasks of `make formal`
passed in 5 minutes 39 seconds, the three reduced builds passed, and `make coverage` passed with 82
top-level and 35 unit tests (`test_job_switch_after_stop` failing as listed). `make lint` and `make elab`
passed. `make mutants` passed with every row of the table (42 rows: 30 killed, 10 proved equivalent, 2
waived, 0 failed, 12 of 12 proofs proved) and ended last, with m39 on the default top (1,200 s, ended by its
cycle watchdog) as its longest row. The aim of 30 minutes on 8 cores was missed by about 3 minutes in that
run. A machine of 2 cores needs at least 75 minutes for the same processor time, which was not run.

## Measured results

Every figure below names the target that measured it. Simulation figures come from Verilator at the
default build (four engines of 64 cells).

| figure | target | measured | by |
| --- | --- | --- | --- |
| doorbell to completion write, score-only 64 x 64 global DNA job, idle engines, 100-cycle memory latency | 500 cycles or fewer | 420 cycles | `make test` (`test_latency`) |
| throughput, 400 semi-global 250 x 400 CIGAR jobs, adaptive band of 64, 200-cycle latency, 10% backpressure on every channel | 80% of peak | 87.8% (15,001,600 cell updates in 66,768 cycles) | `make test` (`test_throughput`) |
| read DMA output rate, one client, byte offsets 0, 5 and 31 | | above 0.99 beats per cycle (asserted) | `make test` (`rdma.test_throughput`) |
| traceback walker rate, result taken to result offered, runs of 511 M, 1,016 I and 1,016 D | close to 2 moves per cycle | 1.94, 1.97 and 1.97 moves per cycle (1.9 asserted) | `make test` (`tb.test_walker_rate`) |
| backward pass of tiled CIGAR jobs, last row of one recomputed tile of 1,024 steps to the last row of the next, 100-cycle read latency | | median 1,351 cycles over 53 tiles (1,202 to 8,888, the longest with a group refill) | `make test` (`test_tiled_cigar`) |
| job switch, back-to-back semi-global 250 x 400 score-only jobs, last step to the next job's step 0 | a few cycles | 1 cycle on all 28 switches | `make test` (`test_job_switch`) |
| job switch in the throughput run, CIGAR jobs, last step to the next job's step 0 on the same engine | a few cycles | 9 cycles on all 396 switches | `make test` (`test_throughput`) |
| share of the throughput run's cycles per engine: stepping, waiting for the walker, waiting for main stream data, other (the start band among them), idle | | 97.2%, 1.0%, 0.0%, 1.1 to 1.4%, 0.4 to 0.7% on each engine | `make test` (`test_throughput`) |
| job switch after a Z-drop stop, same jobs, stop to the next job's step 0 | a few cycles | 1 to 36 cycles, median 11, 9 of 28 switches in 1 cycle | `make test` (`test_job_switch_after_stop`, known issue) |
| queue abort, request to the engine's result for its running job, in the forward pass of 20,000 x 20,000 score-only and 3,000 x 3,000 CIGAR jobs and in a held walk of 1,018 steps | 64 cycles | 14, 14 and 10 cycles (asserted) | `make test` (`test_abort_running`) |
| queue abort, request to the last ``ABORTED`` completion of the running jobs, same rounds, 100-cycle write latency | not specified | 29, 29 and 120 cycles (the walk round waits for the responses of CIGAR writes issued before the abort) | `make test` (`test_abort_running`) |
| queue abort and queue reset of a tiled CIGAR job in its forward pass, its backward pass and the group refill of a 33-tile job, request to the engine's result | 64 cycles | 14, 8 and 8 cycles for both (asserted) | `make test` (`test_abort_tiled`, `test_reset_tiled`) |
| park in the backward pass of 3-tile CIGAR jobs (top tile, tile 1 and tile 0 recomputing) and in the group refill of a 33-tile job, running job's result taken to the end of the `ENG_STATUS` read that shows the park | 32 cycles | 13, 20, 19 and 6 cycles (asserted on the cycle each read was issued) | `make test` (`test_park_backward_pass`) |
| park written 2 to 46 cycles after the last forward step of 2-tile CIGAR jobs, before the first recomputed item, same figure | 32 cycles | 3 to 20 cycles (asserted) | `make test` (`test_park_at_rewind`) |
| queue abort and queue reset written 2 to 46 cycles after the last forward step of 2-tile CIGAR jobs, request to the engine's result | 64 cycles | 8 or 9 cycles for both, with no read of the job's sequences later than 64 cycles after the request (asserted) | `make test` (`test_abort_at_rewind`, `test_reset_at_rewind`) |
| queue reset to acknowledge, by the stage of the queue's jobs (descriptor read, waiting, bound, running, tracing, CIGAR writes, completion write) | not specified | 3,028, 25, 25, 25, 130, 3,007 and 3,007 cycles | `make test` (`test_queue_reset_every_stage`) |
| profile commits and park and unpark cycles under full traffic, 1,543 jobs | 200 commits and 50 park cycles, no job lost, duplicated or scored with the wrong generation, each park within the longest running job's remaining cycles plus 32 | 200 commits (137 done, 32 busy, 31 rejected), 50 parks, every completion checked against the model with its generation, longest park 1,851 cycles against its bound of 2,420, closest to its bound 296 of 314 cycles | `make test` (`test_reconfiguration`) |
| jobs in flight with every engine parked, 40 jobs on one queue | 19, as the specification states | 19 | `make test` (`test_parked_queue_in_flight`) |
| park of an engine while a bound job's start band and lead reads are in flight, 200-cycle read latency, 10% backpressure, 30 parks | every job matches the model | 16 parks met reads in flight, 24 handed-back jobs read their sequences again, every job matched the model | `make test` (`test_park_handback_reads_in_flight`) |
| RTL lines and branches hit, cover points hit | 90%, every point | 99.3% (lines 99.6%, branches 99.2%), 12 of 12, in the CI run above | `make coverage` |
| wall-clock time of `.ci/run` from a clean clone with an empty home directory, 8 cores | about 30 minutes | 33 minutes 6 seconds, with a layout run on the same machine | `make ci` (`/usr/bin/time -v bash .ci/run`) |
| processor time (user and system) of the same run | under 200 minutes | 150.1 minutes | `make ci` (`/usr/bin/time -v bash .ci/run`) |
| rows of the mutant table (42), each on the top or testbench of its suite | killed, proved equivalent or waived (two at most) | 30 killed, 10 proved equivalent (m07, m16, m17, m18, m19, m21, m25, m33, m38 and m40, each proof run by the target), 2 waived (m31 and m41, each with its check or proof run by the target) | `make mutants` |
| proofs of `make formal`: profile store pins (abc pdr, unbounded), dispatcher tags and pins (k-induction, depth 3), writer tags (k-induction, depth 4), lane sequence fetch (k-induction, depth 3), engine contract at four cells (bounded, 22 steps), band checkpoint rows at 64 cells (k-induction, depth 4), and the checkpoint store loads, lane job lengths and widths, dispatcher lengths and slots and profile store headers behind it, each with its cover task | every task passes | all 22 tasks pass, 5 minutes 39 seconds of wall-clock time in the CI run above, the engine proof 338 s of it (258 s of processor time) | `make formal` |
| synthesized netlist, one engine of 64 cells (476,201 standard cells, arrays of the RAM wrappers behavioural), Icarus from an all-x start, on the release RTL | control outputs known from reset release, `test_latency` passes | both pass, control outputs known at every falling edge of the 256 cycles after release, 420 cycles from doorbell to completion | `make gls` |
| worst setup slack (WC) and hold slack (BC) after clock tree synthesis, one engine of 16 cells at 2,080 ps | 0 ps or more | setup +14.5 ps, hold +0.02 ps, on the engine RTL without the traceback unit | `make pnr`, CTS stage |
| worst setup slack (WC) after placement and after clock tree synthesis, and hold slack (BC) after clock tree synthesis, one engine of 16 cells at 2,080 ps, engine RTL with the multi-tile traceback unit before the step-control copies and the registered park | 0 ps or more | -311.15 ps after detailed placement (input `disp_park` through the band into a cell register, since registered), +12.82 ps setup and 0 ps total negative slack after clock tree synthesis (period 2,067.2 ps), hold repaired with 3,590 buffers for 943 endpoints (worst -170.6 ps before, at register file write data), +0.54 ps setup and 0 ps total negative slack after global routing (period 2,079.5 ps) | `make pnr`, placement, CTS and global route stages |
| worst setup slack (WC) after detailed placement and after clock tree synthesis, hold (BC and WC) after clock tree synthesis, one engine of 16 cells at 2,080 ps, release RTL, neighbour latency 455 ps | 0 ps or more | +29.89 ps after detailed placement, +9.73 ps after clock tree synthesis (minimum period 2,070.27 ps), no hold violation after 14,897 hold buffers, +0.87 ps after global routing (minimum period 2,079.13 ps) with one hold violation counted, detailed routing not finished at the release | `make pnr`, placement, CTS and global route stages |
| worst setup slack (WC) after detailed placement, one engine of 16 cells at 2,080 ps, engine RTL with the step-control copies and the registered park, before the lane's stop of killed jobs and the module splits | 0 ps or more | +34.26 ps (minimum period 2,006.3 ps), then clock tree synthesis gave insertion delays of 455 to 660 ps (BC) and 628 to 917 ps (WC), hold repair inserted 32,672 buffers against a neighbour latency of 80 ps, and the detailed placement inside clock tree synthesis failed (DPL-0036) | `make pnr`, placement and CTS stages |
| cells of the full top (four engines of 64 cells) after synthesis on ASAP7 | | 2,332,292 instances | `make synth` |
| area of the full top before placement | | 410,482 µm², with 217 macros | `make synth` |
| memory macros of the full top | | 217 (12 `fakeram7_256x256`, 16 `fakeram7_64x256`, 132 `fakeregfile_128x64` and 57 `fakeregfile_64x64`) | `make synth` |
| worst setup slack (WC) of the full top before placement at 2,080 ps, reset release left out | 0 ps or more | +88.5 ps, none of 310,942 endpoints failing | `make synth` |
| worst setup slack (WC) of the reset release paths before placement | | -65,059.6 ps on one unbuffered net of 11,999 loads (known issue) | `make synth` |

### Synthesized top

`make synth` times the synthesized netlist with an ideal clock, no wire parasitics and no buffer trees
other than those ABC builds inside each module. The paths that start at the reset synchronizer are
reported on their own, because the synchronized reset is still one net.

The table lists the twenty worst pairs of start and end unit with the worst path of each, from
`1_3_timing_units.rpt`. The endpoint count covers every endpoint of the pair, met or not. The four engines
share one netlist, and paths inside an engine are named in engine 0 (`g_engine[0].u_engine`), without the
cell suffix.

| start unit | end unit | endpoints | start point | end point | slack (ps) |
| --- | --- | --- | --- | --- | --- |
| u_disp/u_bind/u_job_fifo | u_disp/u_bind/u_tag_table | 256 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_disp.u_bind/u_tag_table/g_macro.g_tail.tail_array[10][6]` | +88.5 |
| u_disp/u_bind/u_job_fifo | u_disp/u_park | 32 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_disp.u_park/disp_tag_back_q[16]` | +122.6 |
| u_engine/u_band/u_step | u_engine/u_tb/u_store | 5,156 | `g_engine[0].u_engine.u_band/u_step/tb_row_first` | `g_engine[0].u_engine.g_tb.u_tb.u_store/store_move_q[190]` | +193.5 |
| u_engine/u_unpack/u_stream | u_engine/u_unpack/u_ctx | 288 | `g_engine[0].u_engine.u_unpack.u_stream/q_ptr_q` | `g_engine[0].u_engine.u_unpack.u_ctx/ctx_t_first_q[1][15]` | +244.1 |
| u_disp/u_bind/u_job_fifo | u_disp/u_bind/u_tag_table/u_regfile | 210 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_disp.u_bind/u_tag_table/g_macro.g_tile[0].g_64.u_regfile/waddr_in[3]` | +319.7 |
| u_engine/u_band/u_step | u_engine/u_array/u_pe | 1,056 | `g_engine[0].u_engine.u_band/u_step/cj_syms_left_q[0]` | `g_engine[0].u_engine.u_array/g_cell[0].u_pe/pe_diag_q[8]` | +338.7 |
| u_engine/u_term/u_tree | u_engine/u_band/u_step | 340 | `g_engine[0].u_engine.u_term/u_tree/t1_node_q[333]` | `g_engine[0].u_engine.u_band/u_step/cj_next_j0_q[10]` | +346.5 |
| u_disp/u_bind/u_job_fifo | u_disp/u_bind/u_job_table/u_regfile | 423 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_disp.u_bind/u_job_table/g_macro.g_tile[0].g_64.u_regfile/ren_in` | +382.7 |
| u_engine/u_unpack/u_stream | u_engine/u_array/u_pe | 146,448 | `g_engine[0].u_engine.u_unpack.u_stream/q_ptr_q` | `g_engine[0].u_engine.u_array/g_cell[63].u_pe/pe_diag_q[6]` | +384.7 |
| u_disp/u_bind/u_job_fifo | u_wr | 154 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_wr/wr_flags_s1[0]` | +446.5 |
| u_disp/u_bind/u_job_fifo | u_disp/u_bind/u_bad_fifo | 22 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_disp.u_bind/u_bad_fifo.fifo_wr_ptr` | +460.3 |
| u_disp/u_bind/u_job_fifo | u_disp/u_bind | 4 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_disp.u_bind/disp_chk_valid_q` | +483.1 |
| u_disp/u_bind/u_job_fifo | u_disp/u_bind/u_job_fifo | 3 | `u_disp.u_bind/u_job_fifo.fifo_rd_ptr` | `u_disp.u_bind/u_job_fifo.count[1]` | +549.8 |
| u_engine/u_unpack/u_ctx | u_engine/u_band | 752 | `g_engine[0].u_engine.u_unpack.u_ctx/ctx_tlen_q[0][3]` | `g_engine[0].u_engine.u_band/nj_bound_q[20]` | +567.0 |
| u_engine/u_array | u_engine/u_array/u_pe | 6,608 | `g_engine[0].u_engine.u_array/g_copy[1].first_q` | `g_engine[0].u_engine.u_array/g_cell[10].u_pe/pe_h_q[1]` | +576.2 |
| u_engine/u_unpack/u_stream | u_engine/u_array | 1,956 | `g_engine[0].u_engine.u_unpack.u_stream/q_ptr_q` | `g_engine[0].u_engine.u_array/g_copy[0].gap_oe_q[2]` | +597.2 |
| u_disp/u_alloc | u_wr | 580 | `u_disp.u_alloc/disp_tag_squash_q[21]` | `u_wr/wr_pend_q[12]` | +622.4 |
| u_engine/u_unpack/u_stream | u_engine/u_term/u_decision/u_info_fifo | 1,844 | `g_engine[0].u_engine.u_unpack.u_stream/q_ptr_q` | `g_engine[0].u_engine.u_term/u_decision/u_info_fifo.fifo_array[2][100]` | +632.3 |
| u_engine/u_unpack/u_stream | u_engine/u_unpack/u_lead/u_qsout | 20 | `g_engine[0].u_engine.u_unpack.u_stream/q_ptr_q` | `g_engine[0].u_engine.u_unpack.u_lead/u_qsout/count[2]` | +653.0 |
| u_engine/u_unpack/u_stream | u_engine/u_band/u_step | 1,408 | `g_engine[0].u_engine.u_unpack.u_stream/q_ptr_q` | `g_engine[0].u_engine.u_band/u_step/cj_syms_left_q[7]` | +654.3 |

## Known issues

Each line is a target that is missed, a test that fails, a check that is not met or a weakness that is
known. None of them corrupts data or hangs the block, as far as the tests and proofs listed here show.

- `make pnr` has not produced a routed engine at 480 MHz. The release RTL was laid out with the constraints
  that take the measured neighbour latency of 455 ps. Setup was met after detailed placement (+29.89 ps at
  WC), and after clock tree synthesis setup was met at WC (+9.73 ps, minimum period 2,070.27 ps) and hold
  at both corners, with 14,897 hold buffers and no violation left. After global routing setup was still met
  at WC (+0.87 ps, minimum period 2,079.13 ps), and the flow's report counted one hold violation, which was
  not looked into. Detailed routing was still running when this release was committed, so the routed
  figures are missing. A second run of the same RTL with four threads gave the same figures through global
  routing (+9.73 ps after clock tree synthesis, 14,897 hold buffers, +0.87 ps after global routing), and its
  detailed routing was still in pin access, 20 minutes after it started, when the figures above were
  written. The run before it, on older RTL with a
  neighbour latency of 80 ps, failed in the detailed placement inside clock tree synthesis (DPL-0036) after
  32,672 hold buffers.
- `.ci/run` took 33 minutes 6 seconds on 8 cores in the last run, against the aim of 30 minutes, with a
  layout run on the same machine. Its longest path is m39 of the mutant table on the default top, whose
  test runs 1,500,000 cycles until its watchdog ends it, after the default top's own build.
- The synthesized full top is timed only before placement, with an ideal clock and no wire parasitics, and
  the synchronized reset is one net of about 11,000 loads there, so its release paths are reported apart
  and fail until placement buffers them. Whether the full top meets 480 MHz is open until it is placed.
- After a job that stops early (Z-drop or rejection), the next job's step 0 comes 1 to 36 cycles after the
  stop in `test_job_switch_after_stop` (median 11). The next job is bound only when the job before the
  stopped one leaves the lane, and at a read latency of 200 its start band returns about 250 cycles later.
  The shadow then takes about one item per cycle over both streams, because the array has one row input and
  one symbol input for the running job and the shadow, so a job that stops within about 66 cycles of that
  return leaves the rest of the start band to be taken after the stop. The test fails and is listed in
  `KNOWN_FAIL`. It is left because a second array input per stream would widen the cell's load path, and
  the throughput target is met.
- Between CIGAR jobs the next job's step 0 comes 9 cycles after the last step, because the band waits for
  the previous job's result to reach the traceback unit before it starts a job at the other store end
  (`tb_start_ok`). Score-only jobs switch in 1 cycle. It is left because the throughput run meets its target
  with it.
- The backward pass takes a median of 1,351 cycles per tile of 1,024 steps at a read latency of 100
  cycles. Besides the 1,024 steps, 64 cycles of fill and 3 of load, restore and rewind, about 250 cycles go
  to the lane's refetch of the tile's start band, whose fourth chunk read waits until the lane's reads in
  flight leave room within the 8 burst slots of its read client. No target is set for it.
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
  about 8 minutes, the longest proof of `make mutants`. The step proofs give the flops without reset the same
  start value on both sides. The proof of m17 on `cln_top` cuts the four engines out and relies on each of
  them giving the same outputs from the same state and inputs, and its guarded form sets undefined bits to
  0 on both sides, as m18's does.
- The top of one engine of 16 cells (`tests_small`), on which 19 mutant rows run, refuses the profiles of
  band 64 that most tests commit, so only `test_random_global`, `test_chunked_sequences` and the four tests of
  `test_write_lines.py` reach the engine there, and of these only `test_cigar_lines` and
  `test_cigar_lines_high` run CIGAR jobs, while no hand-back runs on it. A fault in those paths on a row of
  that suite could go unseen.
- The generation wrap from 65,535 to 1 is checked by `test_generation_wrap` on a top of one engine of 16 cells
  (`dv/run.py tests_one_engine`). The suite sets `MANUAL` in its configuration and is not part of CI, because
  its 3.9 million cycles took 22 minutes on the shared build machine. Whether the profile store's table row
  requests stall cannot be seen at the top's ports, so `test_profile_read_stall` holds the read address and
  data channels during commits and four-engine traffic without showing that a request waited.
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
