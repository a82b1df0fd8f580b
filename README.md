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
                                    |  unpack > band > array     |
                                    |  term                      |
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
- Engines of 64 cells that keep H, I and D as 9-bit residues, with a 24-bit residue beside the loop and
  32-bit absolute scores rebuilt per step. Static and adaptive steering with the edge clamps of the
  specification, and the next job's start band preloaded while the current job runs.
- Global, semi-global extension and local modes with score-only output, Z-drop, the minimum score and
  early rejection over two consecutive steps.
- Traceback of CIGAR jobs of up to 1,024 steps from a two-ended pointer store of two 1R1W banks, with a
  walker that retires up to two moves per cycle and the start cell of local jobs.
- Queue drain, abort and reset, and engine park for new bindings.
- Bound checkers with concurrent assertions on every AXI port, the internal handshakes and FIFOs.

The interface is specified in [doc/interface.rst](doc/interface.rst), the arithmetic in
[doc/algorithm.rst](doc/algorithm.rst), the units in [doc/design.rst](doc/design.rst) and the review of
the architecture in [doc/design_review.rst](doc/design_review.rst) and the proofs and checkers in
[doc/verification.rst](doc/verification.rst). Software sees the block through
[sw/cln_swa_regs.h](sw/cln_swa_regs.h).

## Build and test

The test command is `make ci`. It runs the first four targets below:

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the three reduced builds |
| `make elab` | Yosys `read_slang` of each build, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the reference model's self-tests, the read DMA, lane, array, traceback and result writer testbenches, the top-level cocotb tests on Verilator, and one top-level test per reduced build |
| `make mutants-units` | the mutant rows of the read DMA and the array, each applied to a copy and run against its testbench |
| `make formal` | SymbiYosys proofs of pin-count conservation in the profile store and of tag and pin life in the dispatcher and the writer, at two engines |

`.ci/run` creates a Python 3.11 virtual environment in `build/venv` from `dv/requirements.txt` and calls
`make ci`. It needs Verilator 5.052, Yosys with slang, slang and Verible on the PATH. `make pnr` and
`make synth-engine` take one engine of 16 cells through the OpenROAD flow on ASAP7 (`syn/pnr/`). `make synth`
takes the whole `cln_top` through the flow's synthesis (`syn/synth/`) and then times the netlist before
placement at 2,080 ps in the slow corner, writing `1_3_timing.rpt` and `1_3_timing_units.rpt` under
`build/synth/reports/`. `SYNTH_ENGINES` and `SYNTH_CELLS` select a reduced top. None of these targets is part
of CI. `dv/mutants/draw.py` drew the mutant table `dv/mutants/mutants.tsv` (old text, new text and
the test that must catch each fault), and `make mutants` runs every row. Waived rows and their reasons are in
`dv/mutants/waivers.tsv`.

The reduced builds are `rtl/cln_no_traceback.f`, `rtl/cln_no_protein.f` and `rtl/cln_no_adaptive.f`.

## Measured results

Every figure below names the target that measured it. Simulation figures come from Verilator at the
default build (four engines of 64 cells). Layout figures come from one engine of 16 cells on ASAP7 at
2,080 ps, slow corner (WC), ideal clocks, and were measured on an earlier revision of the engine RTL than
the one in this tree.

| figure | target | measured | by |
| --- | --- | --- | --- |
| doorbell to completion write, score-only 64 x 64 global DNA job, idle engines, 100-cycle memory latency | 500 cycles or fewer | 413 cycles | `make test` (`test_latency`) |
| throughput, 400 semi-global 250 x 400 CIGAR jobs, adaptive band of 64, 200-cycle latency, 10% backpressure | 80% of peak | not measured, CIGAR output is not built | `make test` (`test_throughput`, known issue) |
| read DMA output rate, one client, byte offsets 0, 5 and 31 | | above 0.99 beats per cycle (asserted) | `make test` (`rdma.test_throughput`) |
| traceback walker rate, result taken to result offered, runs of 511 M, 1,016 I and 1,016 D | close to 2 moves per cycle | 1.94, 1.97 and 1.97 moves per cycle (1.9 asserted) | `make test` (`tb.test_walker_rate`) |
| cell loop slack after floorplan, worst register to register in `cln_pe` (`pe_h_q` to `pe_h_q`) | 0 ps or more | +370 ps (+407 ps) | `make synth-engine`, then the flow's floorplan step |
| cell loop slack after global placement, worst register to register in `cln_pe` | 0 ps or more | +147 ps | `make pnr`, placement stage |
| worst setup slack of the engine after global placement | 0 ps or more | -642 ps (band maximum tree) | `make pnr`, placement stage |
| job switch, back-to-back semi-global 250 x 400 score-only jobs, last step to the next job's step 0 | a few cycles | 1 cycle on all 28 switches | `make test` (`test_job_switch`) |
| job switch after a Z-drop stop, same jobs, stop to the next job's step 0 | a few cycles | 45 cycles on all 28 switches | `make test` (`test_job_switch_after_stop`, known issue) |
| mutants of the read DMA and array rows | killed or waived | 7 killed, 1 waived | `make mutants-units` |

## Known issues

Each line is a feature not yet built, a test that fails, a missed target or a weakness that is known.

- The tiled traceback (checkpoints and the backward pass) is not built. A CIGAR job that runs past step 1,023
  completes with ``UNSUPPORTED``, score, spans and words 0, and is not walked. The band does not rewind the
  lane and does not flush such a job at its end, so `cln_engine` builds the lane with `REWIND` at 0.
- The result writer does not write CIGAR words, so it never reports ``CIGAR_OVERFLOW`` or ``WRITE_ERR``.
  CIGAR jobs of up to 1,024 steps report the score, spans, start, word count and cell updates of the model.
  Every CIGAR test of `dv/tests/test_features.py` except `test_local_zero_cigar` fails and is listed in
  `KNOWN_FAIL`.
- The throughput target is not measured, because its workload asks for CIGAR output. `test_throughput`
  fails and is listed in `KNOWN_FAIL`.
- A park does not hand back a job that is bound to the parked engine but has not started. The engine runs
  it. The design-review case R3 is therefore not covered.
- After a job that stops early (Z-drop or rejection), the next job's step 0 comes about 45 cycles after the
  stop. The lane first drops the rest of the stopped job's streams and then fills the next job's start band
  at one row and one symbol per cycle. `test_job_switch_after_stop` fails and is listed in `KNOWN_FAIL`.
- One engine of 16 cells misses 2,080 ps after placement by 642 ps. The failing paths are the first stage
  of the band maximum tree, the live and matrix masks, the step controls that fan out to every cell, and
  the substitution select. The cell loop itself meets. The full-size top has not been synthesized
  (`make synth` of `cln_top` does not exist yet), and the routed flow has not finished.
- The read DMA lets four stalled clients hold all 32 reorder-buffer slots, which stalls the other two until
  one resumes.
- CI takes longer than the ten minutes it aims at, because each top-level build of four engines takes about
  five minutes and the top-level suite about twelve.
- The coverage target and the synthesized-netlist simulation are not built. The proofs of `make formal`
  leave the engines out and check the dispatcher and the writer each on its own. `make ci` does not run
  them.
- The mutant rows of the units tested at the top level (22 of 30) have not been run, because each needs a
  rebuild of the whole top. `make mutants` runs them. Mutant m18 survived its test and is waived in
  `dv/mutants/waivers.tsv` with its reason. It was not proved equivalent with eqy or mcy.
