# Coastline-SWA

Coastline-SWA is a banded, affine-gap sequence aligner for DNA and protein. Four systolic engines of 64 cells
evaluate one anti-diagonal of the band per cycle at 480 MHz, a peak of 122.9 billion cell updates per second.
Jobs arrive through eight submission rings in host memory and leave as entries in eight completion rings. The
block is written in Verilog-2005 with SystemVerilog checkers.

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
  complement of the query.
- Engines of 64 cells that keep H, I and D as 9-bit residues, with a 24-bit residue beside the loop, so
  every local score the interface accepts is exact, and 32-bit absolute scores rebuilt per step. Static and
  adaptive steering with the edge clamps of the specification, and the next job's start band preloaded
  while the current job runs.
- Global, semi-global extension and local modes with Z-drop, the minimum score and early rejection over two
  consecutive steps.
- CIGAR output for jobs of up to 1,024 steps: a two-ended pointer store of two 1R1W banks per engine, a
  walker that retires up to two moves per cycle while the array computes the next job, the start cell of
  local jobs, and CIGAR words written to the end of the result buffer with the overflow and write-error
  statuses of the specification.
- Queue drain, abort and reset, and engine park, which hands the jobs an engine has not started to
  another engine with their pins.
- Bound checkers with concurrent assertions on every AXI port, the internal handshakes and FIFOs, and
  SymbiYosys proofs of pin-count conservation and tag life.

The interface is specified in [doc/interface.rst](doc/interface.rst), the arithmetic in
[doc/algorithm.rst](doc/algorithm.rst), the units in [doc/design.rst](doc/design.rst), the review of
the architecture in [doc/design_review.rst](doc/design_review.rst) and the proofs, checkers and coverage in
[doc/verification.rst](doc/verification.rst). Software sees the block through
[sw/cln_swa_regs.h](sw/cln_swa_regs.h).

## Build and test

The test command is `make ci`. It runs the first five targets below.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the three reduced builds |
| `make elab` | Yosys `read_slang` of each build, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | SymbiYosys proofs of pin-count conservation in the profile store and of tag and pin life in the dispatcher and the writer, at two engines |
| `make test` | the reference model's self-tests, the read DMA, array, traceback and result writer testbenches, the top-level cocotb tests on Verilator, and one top-level test per reduced build |
| `make mutants-units` | the mutant rows of the read DMA and the array, each applied to a copy and run against its testbench |
| `make coverage` | the top-level suite and the four unit testbenches with Verilator coverage, failing below 90% of the RTL's lines and branches or on a cover point of [doc/verification.rst](doc/verification.rst) that is never hit |
| `make mutants` | every row of the mutant table, each applied to a copy and run against its test |

`.ci/run` installs the compiler cache from Debian's packages when it is missing, creates a Python 3.11
virtual environment in `build/venv` from `dv/requirements.txt` and calls `make ci`. It needs Verilator 5.052,
Yosys with slang, slang, SymbiYosys and Verible on the PATH.

`make pnr` and `make synth-engine` take one engine of 16 cells through the OpenROAD flow on ASAP7
(`syn/pnr/`). `make synth` takes the whole `cln_top` through the flow's synthesis (`syn/synth/`) and then
times the netlist before placement at 2,080 ps in the slow corner, writing `1_3_timing.rpt` and
`1_3_timing_units.rpt` under `build/synth/reports/`. `SYNTH_ENGINES` and `SYNTH_CELLS` select a reduced
top. None of these targets is part of CI. `dv/mutants/draw.py` drew the mutant table
`dv/mutants/mutants.tsv` (old text, new text and the test that must catch each fault). Waived rows and their
reasons are in `dv/mutants/waivers.tsv`.

The reduced builds are `rtl/cln_no_traceback.f`, `rtl/cln_no_protein.f` and `rtl/cln_no_adaptive.f`.

A local run of `.ci/run` on 8 cores, with the compiler cache empty, passed lint, elab, formal, the model
self-tests, the unit testbenches, the top-level suite and the no-adaptive and no-protein builds' tests in
33 minutes. The no-traceback build's test and the mutant stage were still running when this was written,
so the time of a whole run was not measured.

## Measured results

Every figure below names the target that measured it. Simulation figures come from Verilator at the
default build (four engines of 64 cells).

| figure | target | measured | by |
| --- | --- | --- | --- |
| doorbell to completion write, score-only 64 x 64 global DNA job, idle engines, 100-cycle memory latency | 500 cycles or fewer | 414 cycles | `make test` (`test_latency`) |
| throughput, 400 semi-global 250 x 400 CIGAR jobs, adaptive band of 64, 200-cycle latency, 10% backpressure on every channel | 80% of peak | 88.0% (15,001,600 cell updates in 66,628 cycles) | `make test` (`test_throughput`) |
| read DMA output rate, one client, byte offsets 0, 5 and 31 | | above 0.99 beats per cycle (asserted) | `make test` (`rdma.test_throughput`) |
| traceback walker rate, result taken to result offered, runs of 511 M, 1,016 I and 1,016 D | close to 2 moves per cycle | 1.94, 1.97 and 1.97 moves per cycle (1.9 asserted) | `make test` (`tb.test_walker_rate`) |
| job switch, back-to-back semi-global 250 x 400 score-only jobs, last step to the next job's step 0 | a few cycles | 1 cycle on all 28 switches | `make test` (`test_job_switch`) |
| job switch after a Z-drop stop, same jobs, stop to the next job's step 0 | a few cycles | 45 cycles on all 28 switches | `make test` (`test_job_switch_after_stop`, known issue) |
| queue abort, request to the engine's result for its running job, in the forward pass of 20,000 x 20,000 score-only and 3,000 x 3,000 CIGAR jobs and in a held walk of 1,018 steps | 64 cycles | 14, 14 and 10 cycles (asserted) | `make test` (`test_abort_running`) |
| queue abort, request to the last ``ABORTED`` completion of the running jobs, same rounds, 100-cycle write latency | not specified | 29, 29 and 119 cycles (the walk round waits for the responses of CIGAR writes issued before the abort) | `make test` (`test_abort_running`) |
| queue reset to acknowledge, by the stage of the queue's jobs (descriptor read, waiting, bound, running, tracing, CIGAR writes, completion write) | not specified | 3,028, 25, 4,036, 25, 130, 3,007 and 3,007 cycles | `make test` (`test_queue_reset_every_stage`) |
| RTL lines and branches hit, cover points hit | 90%, every point | 99.1%, 12 of 12 (before the park hand-back was merged) | `make coverage` |
| mutants of the read DMA and array rows | killed or waived | 7 killed, 1 waived | `make mutants-units` |
| mutants of the rows run at the top level | killed or waived | 9 killed, 12 survived, 1 does not build (before the park hand-back was merged) | `make mutants` |
| worst setup slack (WC) and hold slack (BC) after clock tree synthesis, one engine of 16 cells at 2,080 ps | 0 ps or more | setup +14.5 ps, hold +0.02 ps, on the engine RTL without the traceback unit | `make pnr`, CTS stage |

## Known issues

Each line is a feature not yet built, a test that fails, a missed target or a weakness that is known.

- The tiled traceback of long CIGAR jobs (checkpoints, the backward pass and the lane rewind) is not built.
  A CIGAR job that runs past step 1,023 completes with ``UNSUPPORTED``, score, spans and words 0.
  `test_tiled_cigar`, `test_local_long_cigar`, `test_gap_across_tile`, `test_zdrop_tile_edge`,
  `test_backward_pass_end` and `test_refetch_with_prefetch` fail and are listed in `KNOWN_FAIL`, so the
  review cases S2, S4, R7, R8, R10 and T1 to T5 have no passing cover.
- The read ordering of review case T4 is not built. A bound job prefetches more than its start band, and the
  read DMA lets four stalled clients hold all 32 reorder-buffer slots, which stalls the other two until one
  resumes.
- `test_reconfiguration` fails. Its 200 commits include 9 refusals on a pinned shadow copy where the test
  asks for at least 10. Its other checks were not reached in the committed run.
- After a job that stops early (Z-drop or rejection), the next job's step 0 comes about 45 cycles after the
  stop. The lane first drops the rest of the stopped job's streams and then fills the next job's start band
  at one row and one symbol per cycle. `test_job_switch_after_stop` fails and is listed in `KNOWN_FAIL`.
- A job of an aborted or reset queue that is bound to an engine behind a job of another queue is stopped
  only at its own step 0, so the abort or reset waits for the job ahead of it (4,036 cycles in the bound
  stage of `test_queue_reset_every_stage`, behind a 2,000 x 2,000 job).
- With every engine parked, one queue holds at most 19 jobs in flight, not 32. The specification does not
  state this limit.
- Reads of a job that a park hands back which are still in flight arrive at the old engine's lane and are
  dropped there.
- `make synth` of the full top did not finish. The flow's ABC mapping of four engines of 64 cells ran for
  over 90 minutes without a result, as did a top of four engines of 16 cells, so there are no full-top cell
  count, area or path figures. The layout figure above comes from the engine RTL before the traceback
  unit and the 24-bit residue were added, and its routing had not finished.
- 12 of the 22 mutant rows run at the top level survive their drawn test (m01, m02, m07, m08, m12, m15,
  m16, m17, m19, m21, m23 and m25), most of them lines of the queue reset and the register slave that
  `test_random_global` does not reach. None has a new test or an equivalence proof yet. Row m31 did not
  build and left the table, and its replacement m32 has not been run. The top-level rows are not in CI,
  because each needs a rebuild of the four-engine top. Mutant m18 is waived in `dv/mutants/waivers.tsv`
  with its reason and was not proved equivalent with eqy or mcy.
- `make ci` does not run `make coverage`. Its run took 36 minutes on the shared build machine, which would
  take CI past an hour. No test applies backpressure on the AXI4-Lite B and R channels or on the walker's
  CIGAR words, writes a ring base other than the low submission word while its queue is enabled, wraps a
  profile generation, stalls the profile store's read request, makes a profile refusal meet another result
  or hands the band a job whose lane status is an error.
- The synthesized-netlist simulation is not built. The proofs of `make formal` leave the engines out, check
  the dispatcher and the writer each on its own, and tie the park hand-back inputs of the dispatcher and the
  CIGAR word streams of the writer to zero. The writer proof is a bounded check of 24 cycles from reset,
  because its induction does not close with the payload lanes.
- The testbench accepts a new profile generation in a completion only after it has read the commit's result,
  so a job that pins a new generation and completes first would be reported as a failure.
  `test_commit_under_traffic` can therefore fail on a timing that its seed does not produce.
