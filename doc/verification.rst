Verification
============

The block is verified by the top-level cocotb tests against the reference model, by unit testbenches for the
read DMA, the lane and the array, by bound checkers that run in every simulation, and by SymbiYosys proofs of the
job-tag and pin bookkeeping and of the lane's sequence reads. The proofs cover what random traffic reaches
least often: a tag or a pin lost or counted twice, a profile copy changed while a job holds it, a payload
write still in flight when its job completes, and a read issued out of turn.

Formal proofs
-------------

Each proof is a harness module in ``dv/formal`` that instantiates one unit (the host-side units with two
engines), drives its inputs freely except where an interface rule below constrains them, and states the
properties as immediate assertions. Each harness also has cover statements that must be reached from reset
(a commit swap and a pin during a commit, a watched tag released with and without a pin and then issued
again, a handed-back tag bound again and released, a release after an entry write and after a squash, an
intake after a payload write, the last beat of a query and of a target chunk, a read of a reversed query and
a read of the job behind the running one), which shows that the assumptions leave the properties something
to check. ``make formal`` runs the proof and the cover task of each harness in turn and fails when any of
them fails, errors, stays undecided, leaves a cover unreached or passes its time limit of 300 s. It takes
about seven minutes, and no task takes more than about two. The runs are kept in ``build/formal``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 46 24

   * - proof
     - unit
     - properties
     - method
   * - ``cln_prof_pins``
     - ``cln_prof``
     - The pin count of every slot and copy equals the pins taken minus the pins released and never exceeds
       32, so it never drops below zero or wraps. While a commit is in progress, its copy is the shadow of
       its slot and holds no pin, no pin lands on it, and the swap happens only with the shadow unpinned.
     - ``abc pdr``, unbounded
   * - ``cln_disp_tags``
     - ``cln_disp``
     - A tag is issued only while it is free. It leaves the dispatcher exactly once per issue, either bound
       to an engine or as a dispatcher completion, and its busy bit is set from issue to release. It pins
       at most once, at its binding. The unpin follows the release of a pinned tag by one cycle and names
       the slot and copy that the tag pinned. A tag that never pinned releases no pin, and every unpin
       follows a release. A handed-back tag is bound again without a pin, with the slot, copy and
       generation that it pinned at its first binding. Every binding rewrites the tag's tag table entry
       with the engine that takes the job and with that generation.
     - k-induction (``smtbmc yices``, depth 3), unbounded
   * - ``cln_wr_tags``
     - ``cln_wr``
     - A tag taken in as an engine result or a dispatcher completion gets exactly one completion entry
       write or one squash release, never both and never two. It is released exactly once, after that
       write or squash, and never without an intake. An engine result is taken only when no payload
       write of its job is in flight and its engine's lane holds no word of the job. No payload write of
       the tag is issued from intake to release or while the tag is aborted, squashed or marked with a
       write error, and every payload response belongs to a write in flight.
     - k-induction (``smtbmc bitwuzla``, depth 4), unbounded
   * - ``cln_fetch_reads``
     - ``cln_unpack_fetch``
     - Each stream asks for its chunks once each and in order, none after the last. Chunk k lies at the
       start address plus 256 (c + k) bytes, or 256 (c − k) for a reversed query, where c is the first
       chunk, and is 256 bytes long except the last one of the sequence. A request holds its address and
       length until taken. A read of the job behind the running one is issued only while the running job
       has no read ready, and only for the first two chunks of the stream. Every read reserves a free
       slot of its own stream's window. Every response beat is taken and belongs to one of at most 12
       reads in flight. The start band reads of the lane's start windows are tied off and must stay idle.
     - k-induction (``smtbmc bitwuzla``, depth 3), unbounded

The tag properties are stated for one watched tag, an unconstrained constant, so they hold for every tag.
The harnesses also assert where the watched tag can be (the descriptor read queue, the check stage, the job
and failed-descriptor queues, the hand-back marks and return register, the writer stages, the payload
lanes, the write response queue and the release register) and the pointer and count relations of those
queues. The dispatcher harness asserts that every job table entry holds its own tag and that the watched
tag's entry holds the copy and generation it pinned. The writer harness asserts the state of each payload
lane against the word stream and that the payload count of the watched tag equals its payload writes in
the response queue. The fetch harness keeps its own chunk count, address and length per stream and asserts
them against the unit's. These strengthening assertions are proved together with the properties.

The engines are not part of any proof. Their port rules enter as assumptions of the dispatcher and writer
proofs, and the fetch proof covers one unit of the lane on its own. The
dispatcher and writer proofs assume each other's behaviour at their shared ports, and each proves what the
other assumes, so together they cover the tag from issue to release.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - proof
     - assumption
   * - every proof
     - One reset at the start. Inputs not listed here are free in every cycle.
   * - ``cln_prof_pins``
     - An unpin names a copy that holds a pin. A copy holds at most 32 pins, one per job tag. The image
       checks are cut, so a finished commit may swap or not regardless of the image.
   * - ``cln_disp_tags``
     - The read DMA answers every accepted descriptor request with two beats, the second marked last, in
       request order, and offers a beat only while the dispatcher is ready. The writer releases a tag only
       after the dispatcher has handed it out, once per hand-out. The profile store is free, so the active
       copy and the generations may change in any cycle. An engine hands back only a job that is bound
       to it and has been neither handed back nor released since, and a tag is not handed back and released
       in the same cycle. The park inputs are free, so a hand-back may come after the park has ended.
   * - ``cln_wr_tags``
     - Engine results and dispatcher completions hold valid and tag until taken. A tag is offered by at
       most one source at a time and is not offered again until the writer has released it, which follows
       from the engine rule (one result per binding, only for tags bound to that engine) and the dispatcher
       proof. A write response comes only for a write whose address and data were accepted, and holds
       BRESP until it is taken. The tag table contents and the abort and squash marks are free. CIGAR
       words hold valid, tag, first mark and word until taken. A word without the first mark carries the
       tag of the last word taken on its engine, whose result has not been offered since, and no word is
       valid together with a result of the same tag on its engine. The watched tag belongs to one source
       from the first cycle in which it offers a word or a result until the writer takes the result. No
       other source offers it meanwhile, and its engine sends one first word of it at most and no word
       after offering the result. The cover task alone also fixes the fields and ring controls that no
       assertion reads, the result buffer (32 bytes at 0x1000), the abort marks and BRESP (OKAY).
   * - ``cln_fetch_reads``
     - The read DMA sends a beat only while a request that it has accepted still lacks its last beat. The
       job setup, the context controls and the window slots are free.

Bound checkers
--------------

Every property of the proofs is also a concurrent assertion that runs in the top-level simulation.
``cln_tag_checker`` is bound to ``cln_top`` and follows the life and pin of all 32 tags across the
dispatcher, the engines and the writer. It also checks that a tag is held by one engine at a time, that
only that engine hands it back or reports its result, and that a handed-back tag is bound again without
a pin. ``cln_prof_checker`` holds the pin-count model and the commit rules. ``cln_tile_checker`` is bound
to every engine, keeps the pointer row and move of every forward step of a tiled job and compares each
recomputed row with it (``recompute_row_exact``). It counts the rows it has compared in
``rows_compared_q``, which ``test_recompute_rows`` reads to show that the comparison ran on every row up
to each result cell. ``cln_ckpt_checker`` keeps every saved checkpoint and compares the staging register
with it whenever a load is answered (``load_data``), whether the entry was read or was already held.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - checker
     - assertions
   * - ``cln_prof_checker``
     - ``pin_conservation``, ``pin_one_per_tag``, ``no_underflow``, ``no_overflow``,
       ``commit_into_shadow``, ``shadow_unpinned``, ``swap_unpinned``, ``pin_not_shadow``
   * - ``cln_tag_checker``
     - ``issue_free``, ``bind_fetched``, ``rebind_unpinned``, ``pin_kept_when_back``, ``handback_bound``,
       ``cpl_fetched``, ``result_bound``, ``write_once``, ``release_ended``, ``busy_while_live``,
       ``unpin_pinned``, ``no_unpin_unpinned``, ``pin_with_binding``, ``unpin_after_release``

The stop of a killed job is checked where it happens. ``cln_band_checker`` asserts that a running job
whose kill bit is set stops on the next cycle with a token that advances no step (``kill_stops_job``,
``kill_token_without_step``, ``kill_ends_job``), ``cln_term_checker`` that such a token ends its job with
no stop sent back to the band (``kill_finishes``), and ``cln_tb_checker`` that a killed walk ends within
two cycles and pushes no word after the cycle it is cut in (``kill_ends_walk``, ``no_word_after_kill``).
The one end of every killed tag follows from ``result_bound``, ``write_once`` and ``release_ended``.

Netlist simulation
------------------

``make gls`` synthesizes ``cln_top`` for the ASAP7 RVT standard cells and simulates the netlist in Icarus
Verilog. The top has one engine of 64 cells. Yosys reads the default build with slang and
keeps the hierarchy. Flops are mapped with ``dfflibmap`` and logic with ABC at a delay target of 2,080 ps,
both from the typical-corner libraries, and the netlist is written to ``build/gls/cln_top_e1c64.v``.

The arrays inside the two RAM wrappers stay behavioural in the netlist, as the memory macros would, and
every other flop and gate is a standard cell. ``CLN_ASAP7_MACROS`` is not defined, because the platform's
fake macro models cannot stand in for the RAMs. Some are empty black boxes, and the others OR the write
data into the old word and drive x on a cycle without enable.

The netlist runs with the cell models of ``platforms/asap7/verilog/stdcell`` of the OpenROAD flow, with zero
delays and without timing checks. Icarus starts every flop and array word at x, and each test runs in a
simulation of its own, so both begin from that state. The bound checkers are not part of the run. The
harness of ``dv/tests`` starts the clock low here, so that the reset has settled before the first rising
edge.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - test
     - stimulus
     - passes when
   * - ``test_reset_outputs`` (``dv/gls/test_reset.py``)
     - Every input is held at 0. ``rst_n`` is low for 16 cycles and is then released.
     - ``irq``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_bresp``,
       ``s_axil_arready``, ``s_axil_rvalid``, ``s_axil_rresp``, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_bready``, ``m_axi_arvalid`` and ``m_axi_rready`` are 0 or 1 at every falling clock edge of the
       256 cycles after release.
   * - ``test_latency`` (``dv/tests/test_top.py``)
     - A profile commit and one score-only 64 x 64 global DNA job, as in the top-level suite.
     - The completion matches the reference model and is written within 500 cycles of the doorbell.

The target fails when the netlist or a cell model is missing, when the netlist does not compile, when a
test fails or leaves no result, or when a simulation runs for more than two hours. It is not part of CI.

Coverage
--------

``make coverage`` builds the top-level suite and the testbenches of the read DMA, the lane, the array, the
traceback walker and the result writer with Verilator line and user coverage in ``build/cov/<suite>``, runs
them and merges their data files with ``verilator_coverage``. The top-level suite runs in the same shards as
in ``make test``, each shard writing a data file of its own, beside the five unit testbenches, which run one
after another. In ``make ci`` this run also gives the verdict of these suites, so they are not simulated a
second time without coverage. Verilator gives a block of statements and every arm of an ``if``
or ``case`` statement a point of its own, filed either as a line or as a branch, and the target reports both
kinds as Verilator files them. A point counts as hit when any instance of its module hits it, and the unit
testbenches add to the figures of the files they share with the top. Toggle coverage is not collected.

The target reports lines and branches for every RTL file and in total. It fails when lines and branches
together fall below 90%, when a cover point of the table below is never hit, when a suite writes no data
file or when a test fails that its configuration does not list in ``KNOWN_FAIL``. The points that were
never hit are listed in ``build/cov/missed.txt``, and annotated sources are written to
``build/cov/annotated``.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with a file pattern, a region and its reason.
A region is a whole file (``*``), the lines that contain a text (``line TEXT``), or the lines from one text
to the next line that contains another (``from TEXT to TEXT``). Regions are found by their text so that a
row still holds after the file is edited, and a row whose file or text is not found fails the target. Code
is excluded only when it cannot run in this build, never because no test reaches it. The bound checkers are
excluded because they are testbench code, and the two RAM wrappers because their arrays are behavioural
models of the memory macros that the layout build uses instead.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in the bound checkers. The list that
the target checks is ``dv/coverage/cover_points.tsv``.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - point
     - checker
     - situation
   * - ``commit_busy``
     - ``cln_prof_checker``
     - A profile commit is answered with ``BUSY``.
   * - ``reset_done_with_jobs``
     - ``cln_disp_checker``
     - A queue reset that was requested while jobs of the queue were in flight is acknowledged.
   * - ``park_bound_job``
     - ``cln_tag_checker``
     - An engine is parked while it still holds a job bound to it.
   * - ``payload_write_error``
     - ``cln_wr_checker``
     - A payload write gets an error response.
   * - ``cigar_overflow``
     - ``cln_wr_checker``
     - A result leaves the first writer stage with more CIGAR words than its buffer holds.
   * - ``two_engines_write``
     - ``cln_wr_checker``
     - Two engines hand CIGAR words to the writer in the same cycle.
   * - ``local_zero_score``
     - ``cln_term_checker``
     - A local job completes with status ``OK`` and score 0.
   * - ``zdrop_stop``
     - ``cln_term_checker``
     - A job is stopped by Z-drop before its last step.
   * - ``early_rejection``
     - ``cln_term_checker``
     - A job is stopped by early rejection before its last step.
   * - ``sequence_read_error``
     - ``cln_term_checker``
     - A job completes with ``SEQ_READ_ERR`` after a read error on one of its sequences.
   * - ``store_end_stall``
     - ``cln_tb_checker``
     - The walker raises ``tb_row_stall`` because the array has reached the end of the pointer store that
       the walker still has to read.
   * - ``start_held_by_store``
     - ``cln_band_checker``
     - A CIGAR job that is otherwise ready to start waits for ``tb_start_ok``.
