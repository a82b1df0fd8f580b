Verification
============

The block is verified by the top-level cocotb tests against the reference model, by unit testbenches for the
read DMA, the lane, the array, the traceback unit and the result writer, by bound checkers that run in every
simulation, and by SymbiYosys proofs of the job-tag and pin bookkeeping, the lane's sequence reads, the
engine's contract and the band's checkpoint rows with the rules they rest on. The proofs cover what random traffic reaches
least often: a tag or a pin lost or counted twice, a profile copy changed while a job holds it, a payload
write still in flight when its job completes, and a read issued out of turn.

Top-level testbench
-------------------

The top-level tests in ``dv/tests`` drive ``cln_top`` through its two AXI ports. ``env.py`` holds the clock,
the reset, the register master, host memory and the memory port, and ``driver.py`` holds the host
(``Host``), which writes descriptors, rings doorbells, consumes the completion rings and compares every
completion and CIGAR buffer with the reference model.

Host memory is a 16 MiB ``MemoryRegion`` of cocotbext-axi, registered at 0x4_FF80_0000 in an
``AddressSpace`` of 64-bit addresses and filled with random bytes drawn from the test's seed. The
testbench decides from the address space whether an access lies inside host memory. Buffers are placed by
the testbench's own allocator (``Memory.alloc``), which leaves 64 guard bytes before each buffer and can
start it at any byte, because the tests place sequences at every byte offset and alignment. The buddy
allocator of cocotbext-axi would round every buffer up to an aligned power of two.

The register port ``s_axil`` is driven by ``AxiLiteMaster`` of cocotbext-axi. ``test_lite_split_write``
holds one of its write channels with the channel's pause so that the address and data arrive apart, and
``test_lite_response_backpressure`` stretches its B and R channels with pause generators. ``LiteWatch`` only
samples the handshakes to time them.

Memory port
~~~~~~~~~~~

The memory port ``m_axi`` is answered by the testbench's own front end (``MemoryPort``), which reads and
writes the memory region above. Its settings are arguments of ``testcase``.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - setting
     - default
     - behaviour
   * - ``read_latency``
     - 100 cycles
     - First beat of a read burst no earlier than this many cycles after its address handshake.
   * - ``jitter``
     - 16 cycles
     - Random extra read latency, from 0 up to this value, drawn per burst.
   * - ``reorder``
     - on
     - A random burst among those whose latency has passed sends the next beat. Off, the oldest one does.
   * - ``interleave``
     - off
     - Beats of different bursts may alternate. Off, a burst that has started sends all its beats first.
   * - ``write_latency``
     - 100 cycles
     - Write response this many cycles after the last beat of the burst, in address order.
   * - ``backpressure``
     - 0.1
     - Probability that ``arready``, ``awready`` or ``wready`` is held low, or that a read beat or write
       response is held back, in any cycle.
   * - ``read_errors``, ``write_errors``
     - none
     - Address ranges whose read beats answer ``SLVERR``, and whose write bursts answer ``SLVERR`` and
       are not stored. A range given with a third element answers that response instead (``DECERR``).

Up to 32 reads are accepted in flight, one per ARID. The front end fails the test when a burst has other
attributes than 32-byte beats, INCR, normal access, cache 3 and protection 0, when a write ID is not 0, when
a read burst has more than four beats or crosses 128 bytes, when a write burst crosses 4 KB, when an ARID
is reused while its burst is open, when a payload changes or its valid drops before the handshake, when
``wlast`` is on the wrong beat, or when an access leaves host memory or reads data that a test marked
forbidden. The host's write monitor (``Host.on_write``) also fails a write that lands outside every
completion ring and open result buffer, a completion entry written out of slot order or with the wrong
phase, a result write of partial words, and a completion written before the CIGAR writes of its job have
been answered.

The front end is not cocotbext-axi's ``AxiRam``. Its read and write models serve one burst at a time, in
the order of the address handshakes and without latency, so they cannot keep 32 reads open, return them out
of order or interleave their beats. They answer ``SLVERR`` only when the storage raises an exception. Of
the rules above they check only the 4 KB boundary and the position of ``wlast``, and they do not check
which addresses a write may touch. The cycle figures that the tests measure (``test_latency``,
``test_throughput``, the abort and park figures) come from the timing of the front end and not from the
storage.

Two-piece gaps
~~~~~~~~~~~~~~

The tests of ``test_two_piece.py`` mix single-piece and two-piece profiles at a read and write latency of
200 cycles with 10% backpressure. Besides the model's expected completion and CIGAR buffer, each job is
checked by the file's own scoring, written from the algorithm document apart from the model: a CIGAR
rescorer that charges a run of g gap symbols min(o1 + g·e1, o2 + g·e2), a five-state banded recurrence and
an unbanded two-piece dynamic program, which is also compared with the model's ``gotoh``. The model's own
self-tests compare its band with ``gotoh`` and check every difference that the recurrence compares against
±255, also for profiles exactly at the range limit. The array and traceback testbenches carry independent
two-piece references of their own (``test_two_piece_*`` in ``dv/units/array`` and ``dv/units/tb``).

The banded recurrence and the unbanded program run on jobs of up to 1,400 steps, and on every sixth job of
``test_two_piece_reconfiguration``. The jobs of 40, 139 and 256 tiles are checked against a form of the
banded recurrence that computes each step as one vector. The 40-tile job is also checked against the
unbanded optimum, which is left out above 1.2 × 10^8 cells because of its run time.
``test_two_piece_backward_rate`` measures the backward pass per two-piece tile in the same way as
``test_tiled_cigar``, from the band's tile and pass end signals that ``dv/tests/cln_top.vlt`` makes
visible. The test fails only on a result that differs from the model, because no target is set for the
figure.

Queue stops
~~~~~~~~~~~

``test_stops.py`` drives aborts and queue resets into three situations at the ports. In
``test_stop_behind_cigar_job`` two engines run a CIGAR job of queue 0 with three short jobs of queue 1 behind
it, and queue 1 is aborted or reset 28 to 52 cycles after its first descriptor read, at read latencies of
12 to 24 cycles, so that a kill meets the band's take of a queue-1 job. In
``test_stop_with_engines_parked`` every engine is parked while another queue's job waits for an engine,
ahead of the stopped queue's jobs or filling every place where fetched jobs wait, and ``STATUS[2]`` or
``STATUS[3]`` must clear within 1,000 cycles of the ``CTRL`` write with every engine still parked. In
``test_reset_waits_for_reads`` a long job runs while ``arready`` is high in 3 to 10% of cycles, and the
test records every AR presentation, handshake and last read beat and fails if ``STATUS[3]`` reads clear
while a read is presented or has not returned its last beat, or if a read or write for the queue follows
the clear. Each test checks one completion per aborted job, none for a reset queue, the model's results for
the other queue and the pin counts at the end. The lane testbench (``test_lane_back.py``) takes a kill in
the cycle of the band's take, a lane hand-back followed by a park and one followed by a later kill, and the
writer testbench's ``test_squash_waits_for_reads`` holds squashed tags while their reads are reported.

``test_stop_sweep_around_take`` times two takes of a queue-1 job at read latencies of 40 and 80 cycles,
one by an idle band and one behind the CIGAR job of queue 0, from a round without a stop. The abort or
reset is then placed so that the kill reaches that band at every cycle from 3 cycles before to 5 cycles
after the take, for both takes, both latencies and both stops. The band's job port and kill marks are read
through ``dv/tests/cln_top.vlt``, the offset reached in each round is measured, and the test fails if an
offset is never reached. Memory runs without backpressure or jitter, and every round of a latency uses the
same sequences and layout, so the take falls on the same cycle. A take that the kill prevents is timed from
the round without a stop. Results are checked as in ``test_stop_behind_cigar_job``, except that after an
abort only one ``ABORTED`` completion is required, because the ports do not show which job the kill met.

In ``test_reset_waits_for_map_reads`` queue 0 holds two map jobs while queues 1 and 2 run a host job and a
map job on another index, and ``arready`` is high in 3 to 10% of cycles with read latencies of 10 to 60
cycles. Queue 0 is reset 0, 6 or 40 cycles after the first AR presentation of each phase of its first map
job (descriptor, header, read fetch, bucket and position lookups, extension). Reads are assigned to
queue 0 by address, so a read that the block has requested but not yet presented on AR is not seen. The
test fails if ``STATUS[3]`` reads clear while such a read is presented and not accepted or has not returned
its last beat, or if a read, a buffer write or a completion entry of a squashed map job follows. The jobs
of queues 1 and 2 are compared with the model, and at least one must be in flight across a reset.

``test_stop_storm.py`` runs three rounds, one per seed listed in the file, of 9,000 cycles in which four
queues submit score-only and CIGAR jobs of every mode, and queues 2 and 3 also map jobs, each against its own
index. At random times a queue is aborted, reset or has its enable toggled, and half of the aborts meet a
``CTRL`` write without the abort bit. One or two engines, or all four, are parked for a while, and the read
latency moves between 24 and 240 cycles while ``arready`` is high in 25 to 100% of cycles. Each round ends
once every job has completed.

Every job of a live queue must give the model's result. A job of an aborted queue may end ``ABORTED`` only
if it was doorbelled before the abort, and its entry must have its write response before the ``STATUS`` read
that sees ``STATUS[2]`` clear. For a reset, no read of the squashed jobs, the queue's ring or its index may
be open when ``STATUS[3]`` reads clear, every write to their buffers or the completion ring must have been
answered, and no read or write of them may follow. With every engine parked throughout, both bits must
clear within 1,508 cycles of the ``CTRL`` write. The bound allows a kill of 64 cycles, two rounds of 32
acceptances on AR at the lowest rate, two read latencies and their beats, and the completion entries of
32 tags. While an engine runs the interface gives no bound, because a completion waits for the write
channel, so such a stop fails only as a hang after 20,000 cycles. ``ENG_STATUS[n]`` must set within 32
cycles of the last completion entry, chain record or reset end of a job that the engine held when the park
was written. A squashed job has no completion, so every reset that overlaps a park counts as a possible end
on every engine, and the park check is loose around resets.

Map jobs
~~~~~~~~

The tests of ``test_map.py`` build each reference and its index in host memory with the model's
``build_index`` and ``pack_header``, and sample reads from the reference with substitutions and indels on
both strands. Every map completion, chain record and CIGAR share is compared with ``expected_map_job``, with
the record's engine field left out because the model cannot know it. Apart from the model, the testbench
recomputes each record's window, query offset and clips from its anchors, counts the hits straight from the
tables, rescores each chain's CIGAR under the pinned profile against the record's score and spans, and
derives the completion's score, chain count and flags from the records. The write monitor fails a write
outside the map job's buffer, and the buffer check fails a write inside it that is neither a kept chain's
record nor its CIGAR words, and a record issued before its CIGAR words were answered.

The phases of a map job are seen at the memory port. A job is held in its header read, its seeding or its
lookup by holding back the read data of that address range. The sort, chaining and selection make no
memory access, so the back context is bounded by the jobs behind it. The front context takes the next
waiting job, and requests its header, only once its own job has been handed to the back context, and it
hands a job over only when the back context is idle. With a job a of 600 symbols, a short read b that finds
anchors and a job c behind them, b's header request therefore marks the start of a's sort, and c's header
request, once b's lookup has ended, marks the end of a's selection. The abort, queue reset and commit tests
strike at a cycle counted from b's header request, and check in that cycle that c's header has not been
requested. A sort strike can come before b's lookup has ended, and then it lies within the least span
that Anchor sort in :doc:`design` gives for a's anchors instead.

Which of the three parts a strike meets cannot be seen at the ports, so each strike is placed in the middle
of a window computed from the cycle counts of the design: a scan of n + 4 cycles, merge passes of n to
n + 16 cycles each and 4n + 16 cycles of chaining for n anchors. The testbench counts the merge passes with
its own natural merge sort of the model's anchors, and the selection window ends at c's header request as
measured on the same three jobs before the rounds. These tests run without backpressure or jitter so that
the measured span repeats. The round that strikes a map job waiting for an engine, with every engine
parked, comes last in each test, because a hang there would hide the rounds after it.

.. list-table:: Rounds of the abort, queue reset and commit tests
   :header-rows: 1
   :widths: 16 42 42

   * - round
     - how the map jobs are brought there
     - what shows the phase at the strike
   * - header
     - three jobs, the header reads of two held
     - a header read requested, ``SQ_HEAD`` past every job, no read fetch
   * - seeding
     - the read's data held
     - the read fetch requested, 60 cycles later
   * - lookup
     - the position table's data held
     - a position read requested, 60 cycles later
   * - sort, chaining, selection
     - jobs a, b and c, the strike at the middle of the part's window after b's header request
     - c's header not requested, with b's lookup ended 32 cycles before or the strike inside the sort's
       least span
   * - extension
     - an 800-symbol read
     - the first extension read (the reference window or the read after the lookup), 200 cycles later, no
       record written
   * - next extension
     - a read that keeps two chains
     - chain 0's record written
   * - engine wait
     - jobs a, b and c with every engine parked, which stay parked until the jobs have completed or the
       reset has ended
     - c's header requested, 300 cycles later, no extension read of a

The map tests cover the cases below. ``test_map_phases.py`` holds the tests added for DECERR, unaligned
tables, the read's second fetch and the limit of eight beside the throughput workload.

.. list-table:: Map cases and their tests
   :header-rows: 1
   :widths: 30 28 42

   * - case
     - test
     - what the test checks beyond the model's results
   * - reads from a generated reference with substitutions and indels on both strands
     - ``test_map_reads``
     - two chains kept by some read, chains on both strands
   * - reads of 1 symbol and shorter than k, reads with runs of N
     - ``test_map_short_reads``
     - a read without a valid k-mer completes ``OK`` with no minimizer and no chain
   * - minimizers past the repeat limit
     - ``test_map_repeat_limit``
     - buckets of exactly the limit and above it, counted from the tables
   * - a read that overflows the anchor store
     - ``test_map_anchor_overflow``
     - more than 4,096 hits counted from the tables, 4,096 anchors kept and the truncated flag
   * - reads that map nowhere
     - ``test_map_nowhere``
     - no chain, flag [4] and score 0
   * - reads over the reference's start and end on both strands
     - ``test_map_overhang``
     - clips at both ends on both strands
   * - back-to-back map jobs
     - ``test_map_back_to_back``
     - a lookup read of the second job between the first job's last lookup beat and its first extension
       read
   * - a map descriptor fetched past the limit of eight beside host jobs on another queue
     - ``test_map_limit_eight``, ``test_map_limit_throughput``
     - with every header read held, the ninth descriptor's beats arrive, ``SQ_HEAD`` stays at it, the host
       jobs complete, and the descriptor is read again after the release. The second test runs 18 of the
       semi-global 250 x 400 CIGAR jobs of ``test_throughput`` at a latency of 200 cycles and 10%
       backpressure
   * - commits to the map job's slot in each phase
     - ``test_map_commit_phases``
     - the rounds above, the generation pinned at submission, a second commit refused with ``BUSY``
   * - index and read errors in each phase
     - ``test_map_read_errors`` (``SLVERR``), ``test_map_read_decerr`` (``DECERR``),
       ``test_map_extension_read_errors`` (both)
     - an error on the header, a bucket entry, a position entry, the read, the read beside a bucket entry,
       the first extension's reference window, or the read's second fetch placed after the lookup's last
       beat, each hit at least once, and a later map job completing ``OK``
   * - an extension's write error
     - ``test_map_write_errors`` (``SLVERR``), ``test_map_write_decerr`` (``DECERR``)
     - an error on the CIGAR share or record of chain 0 or 1, no write for a later chain
   * - abort and queue reset in every phase and during an extension
     - ``test_map_abort_phases``, ``test_map_reset_phases``
     - the rounds above, ``ABORTED`` or a squash without waiting for a parked engine, no pin left
   * - park during an extension
     - ``test_map_park_extension``
     - an extension bound behind four long host jobs is handed back and read again after the unpark, and a
       running extension ends while the next waits for the unpark
   * - map and host jobs on every queue, 200-cycle latency, 10% backpressure
     - ``test_map_mixed_traffic``
     - every completion against the model
   * - index tables and header away from 8-byte alignment
     - ``test_map_table_alignment``
     - tables and header at 1 to 126 bytes past a 128-byte boundary, a header across that boundary, a
       chain kept by every read

Three rules are checked on every chain's extension in every map test. An extension runs only under a live
map tag with that tag's pin (``ext_under_map_tag``, ``pin_recorded`` and ``ext_under_map`` in the bound
checkers, and at the port no read of a map job's read after its completion entry or after the end of the
reset that squashed it, checked in ``MapHost.finish``). No write
lands outside the map job's buffer or outside a chain's record and share (the write monitor and the buffer
check above). Each map descriptor gets exactly one completion (a second entry matches no outstanding
descriptor, and ``Host.finish`` fails on a job without one, besides ``map_cpl_once``).

``test_map_measure`` prints the phases of one 250-symbol read, the map jobs per million cycles of 32 such
reads, the share of ``ENG_STATUS`` samples in which the engines hold a job, the share of reads whose first
chain lies at the read's true place, and the host jobs' share of the engine steps beside a queue of map
jobs. It fails only on a result that differs from the model, because no target is set for these figures.

Formal proofs
-------------

Each proof is a harness module in ``dv/formal`` that instantiates one unit (the host-side units with two
engines, the engine with four cells, and the band, the lane, the checkpoint store and the profile store's
header proof at 64 cells), drives its inputs freely except where an interface rule below constrains them, and states
the properties as immediate assertions. Each harness also has cover statements that must be reached from reset
(a commit swap and a pin during a commit, a watched tag released with and without a pin and then issued again,
a handed-back tag bound again and released, a release after an entry write and after a squash, an intake after
a payload write, the last beat of a query and of a target chunk, a read of a reversed query, a read of the job
behind the running one, an engine result taken, a result after CIGAR words, a result of a killed job and a
hand-back after a result, a checkpoint save and a restore in the band, a checkpoint load read from the RAM, one
answered by the staging register after a write and one answered in the last cycle of a read ahead, a job of
each lane context taken by the band, a header row read after a hand-back, a first binding and the binding of a
handed-back job offered to an engine, a pin of either copy of a slot, a commit refused for its band width,
a header read of a pinned copy answered while its slot commits again, a commit whose second gap piece sets
the gap term, a header row that carries a second piece, a map dispatch, an extension bound to an engine
and a map tag released with its unpin, an extension's record written and its ``wr_ext_done``, an extension
skipped for a squashed tag, a map completion taken after a record, and a map completion's entry written and
its tag released), which shows that the assumptions leave
the properties something to check. ``make formal`` runs the proof and the cover task of every harness, three
tasks at a time (``FORMAL_JOBS``) with the engine tasks first, and fails when any of them fails, errors, stays
undecided, leaves a cover unreached or passes its time limit (see `Run time`_). The runs and their logs are
kept in ``build/formal``.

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
     - A tag is issued only while it is free. It leaves the dispatcher exactly once per issue, bound to an
       engine, as a dispatcher completion, to the map stage or dropped, and its busy bit is set from issue to
       release. It pins at most once, at its first binding or its map dispatch. The unpin follows the release
       of a pinned tag by one cycle and names the slot and copy that the tag pinned. A tag that never pinned
       releases no pin, and every unpin follows a release. A handed-back tag is bound again without a pin,
       with the slot and copy that it pinned and, for a host job, the generation. Every binding rewrites the
       tag's engine in the tag table, and a first binding also its generation. A job is offered to one engine
       at a time, only while that engine is ready and not parked, and only with a tag that is on no engine.
       Descriptors of every mode come in, and the map stage's side is driven by the harness. A map job leaves
       the check stage only while no job is bound, pins the active copy of its slot there, and goes to the
       stage with that slot and copy. A dropped descriptor frees a tag that was fetched and nothing else. The
       map bit of a tag is set from its map dispatch to its release, and the tag holds its pin all that time.
       Its extensions are bound only through the extension port or, after a hand-back, from the return
       register, each without a pin and with the slot and copy of the map job's pin, and the dispatcher
       completes a map tag only for a handed-back extension. The pin is released by one unpin, one cycle after
       the map tag's release.
     - k-induction (``smtbmc yices``, depth 3), unbounded
   * - ``cln_wr_tags``
     - ``cln_wr``
     - A tag taken in as an engine result or a dispatcher completion of a host job, or as a map
       completion, gets exactly one completion entry write or one squash release, never both and never
       two. It is released exactly once, after that write or squash, and never without an intake. An
       engine result or a dispatcher completion under the map bit is an extension. It gets one record
       write (both beats) or one skip and then one ``wr_ext_done``, never a completion entry and never a
       release. A map tag is released only after its map completion, and the map completion is taken, and
       its entry written, only with no payload, chain or record write of the tag in flight. An engine
       result is taken only when no payload write of its job is in flight and its engine's lane holds no
       word of the job. No payload write of the tag is issued from intake to release or
       ``wr_ext_done``, or while the tag is aborted, squashed or marked with a write error, and every
       payload response belongs to a write in flight.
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
   * - ``cln_engine_ends``
     - ``cln_engine``
     - Every result, hand-back and CIGAR word names a tag that the engine holds, that is a tag it has
       accepted and has neither handed back nor ended by a taken result since. A hand-back comes without a
       result or a word of the same tag in its cycle. Results and CIGAR words hold until taken. A word
       without the first mark carries the tag of the last word taken, a job sends at most one first word,
       and its words end before its result is offered.
     - bounded (``smtbmc bitwuzla``, depth 22)
   * - ``cln_band_rows``
     - ``cln_band``
     - Every checkpoint that the band saves, and every checkpoint that it restores for the backward pass,
       has its top row and the top row of its next step above the last query row. The band harness keeps
       its own copy of every saved entry and asserts the step counter, the tile being walked and the
       entries that a load may read against it. The band asks the checkpoint store for a save only while
       the store is idle and no load is open, sends the late field in the cycle after each save, and asks
       for a load only while the store is idle, without a save, with no load open and for an entry saved
       since the running job started. A job that the band takes and does not refuse has a band width of
       1 to the number of cells and a query and target length above 0.
     - k-induction (``smtbmc bitwuzla``, depth 4) at 64 cells, unbounded. The cover task runs at 8 cells.
   * - ``cln_ckpt_loads``
     - ``cln_ckpt``
     - A load is answered only while one is open, and the answer holds the entry as last saved at its
       index, with the late field sent after that save. The store is idle after reset, stays idle through
       every cycle without a save, a load or a named next entry, and is busy only within 9 cycles of the
       last of them.
     - k-induction (``smtbmc bitwuzla``, depth 3), unbounded, at the entry width of 64 cells
   * - ``cln_lane_jobs``
     - ``cln_unpack_ctx``
     - Every job that the lane offers to the band has a query and a target length above 0 and a header
       with a band width of 1 to the number of cells. A hand-back by the band flushes the context that the
       band took its job from, also when a kill made the lane hand back the other context in between. The
       harness asserts the checks of ``cln_unpack_ctx_checker`` that concern the lane as immediate
       assertions under the same names, because ``read_slang`` does not read the checker's implications.
       ``flush_has_job`` and ``rewind_in_range`` check the band and are left to simulation.
     - k-induction (``smtbmc bitwuzla``, depth 3) at 64 cells, unbounded
   * - ``cln_disp_lengths``
     - ``cln_disp``
     - Every job offered to an engine has a query and a target length above 0, with extensions that the
       harness offers with free fields except lengths above 0, as the map stage guarantees.
     - k-induction (``smtbmc yices``, depth 3), unbounded
   * - ``cln_prof_headers``
     - ``cln_prof``
     - Every table row request is answered three cycles after its grant, to the engine that asked. A
       header row read of a copy that holds a pin in the cycle of its grant is answered with a band width
       of 1 to the number of cells. Every copy that holds a pin, and the active copy of every slot whose
       generation is not 0, holds such a width in its header. A generation that is not 0 never returns
       to 0. Every header row reads its second gap piece as 0 unless its two-piece flag is set, and bits
       [255:128] as 0. At the end of a commit the gap term of the range check is four times the larger
       open plus extend of the pieces in use, which is the first piece alone when the flag is clear.
     - k-induction (``smtbmc bitwuzla``, depth 3) at 64 cells, unbounded
   * - ``cln_disp_slots``
     - ``cln_disp``
     - Every pin names a slot whose generation is not 0. It comes with the first binding of a job, which
       is offered with the slot and copy that the pin lands on, or with the dispatch of a map job, which
       goes to the map stage with them.
     - k-induction (``smtbmc yices``, depth 3), unbounded
   * - ``cln_disp_maps``
     - ``cln_disp``
     - With descriptors of every mode and a free map stage, every pin comes with exactly one first binding
       or one map dispatch, lands on a tag that holds none, and is released by exactly one unpin, one cycle
       after the tag's release and with the slot and copy it pinned. The tags that carry the map bit are
       the tags dispatched to the map stage and not yet released, their count equals the dispatcher's map
       count and never exceeds 8, and each of them holds its pin. An extension is bound only under such a
       tag, without a pin, and a map tag is offered to an engine or completed by the dispatcher only as
       an extension. These are stated for all tags at once, and the map count and its limit are proved
       here only. ``cln_disp_tags`` proves the pin and binding properties without a bound.
     - bounded (``smtbmc yices``, depth 16)

The tag properties are stated for one watched tag, an unconstrained constant, so they hold for every tag. The
harnesses also assert where the watched tag can be (the descriptor read queue, the check stage, the job and
failed-descriptor queues, the hand-back marks and return register, the writer stages, the payload lanes, the
write response queue and the release register) and the pointer and count relations of those queues. The
dispatcher harness asserts that every job table entry holds its own tag and that the watched tag's entry holds
the copy and generation it pinned, with generation 0 for a map tag once an extension has been bound. It also
ties the map bit, the open extension and the map completion of the watched tag to its place. The writer
harness asserts the state of each payload lane against the word stream, that the payload count of the watched
tag equals its payload writes in the response queue, and where an extension's chain and record beats and its
``wr_ext_done`` register are, with the chain beat ahead of the record. The fetch harness keeps its own chunk
count, address and length per stream and asserts them against the unit's. The header harness of the profile
store asserts the pin counts and commit rules of ``cln_prof_pins`` again, and that the width check of a
running commit agrees with the header that the commit has written. It follows the last-beat mark through the
row tree, and asserts that the flag and second piece of the copy under commit and the gap sums agree with the
header registers. The slot harness asserts that every job in the dispatcher's job queue names a slot whose
generation is not 0. These strengthening assertions are proved together with the properties.

Map jobs in the proofs
~~~~~~~~~~~~~~~~~~~~~~

The dispatcher proofs ``cln_disp_tags`` and ``cln_disp_maps`` cut ``cln_map`` out and drive its side of the
dispatcher from the harness. The map stage always has room (``map_ready`` is tied high, as the limit of
eight map jobs guarantees). It offers an extension only for a tag that it holds, that has no extension open
and whose map job has not completed, with the slot and copy the tag pinned and free other fields. An offer
may be withdrawn in any cycle, which includes the withdrawal after an abort or a queue reset. An extension
ends, through the engine's result and the writer's ``wr_ext_done``, only while an engine or the writer
holds it, and the map job completes only with no extension open. The writer releases a map tag only after
that completion, and a host tag only while it holds it. Engines follow the engine contract below.

``cln_disp_tags`` follows one watched tag through a map job: the check stage, the map dispatch with its pin,
each extension on an engine, handed back, rebound or completed from the return register, the map
completion and the release with its unpin. Its strengthening is that of the host jobs with the map bit, the
open extension and the map completion of the watched tag tied to that life. It is unbounded and covers any
number of extensions per map job and any number of map jobs, drops and held queues. It leaves out the map
count and its limit of eight, because the count is a sum over all tags, and a proof of it would have to show
that the tags of the descriptor read queue and the check stage are distinct. A strengthening of
``cln_disp_maps`` that places every fetched tag exactly once in the descriptor, job and failed-descriptor
queues and the check stage was tried. Its induction step failed, and with the number of fetched tags added it
had not finished after 4 minutes, above the time allowed for a task. ``cln_disp_maps`` states that
count, and the map bits and pins of all tags at once, and is bounded. It covers every trace of 16 steps
from reset (steps 0 to 15). Its cover task shows a map dispatch in step 8, an extension bound to an engine in
step 9 and the release of a map tag whose extension has run, with its unpin, in step 13. That bound holds
one full life of a map job with one extension, and not the limit of eight map jobs, so the limit itself is
checked in simulation by ``map_tags_counted`` and ``map_go_with_room`` in ``cln_disp_checker`` and
``map_count_kept`` in ``cln_tag_checker``. The cover task of ``cln_disp_tags`` reaches a map dispatch in
step 8, an extension bound from the map stage in step 9 and the unpin after the release of a map tag that
ran an extension in step 13. It reaches no drop within its 30 steps, because a drop needs eight map jobs in
flight first.

``cln_wr_tags`` drives the writer's map side. The map bit of the watched tag (``disp_tag_map``) rises only
while the writer holds nothing of the tag, falls in the cycle after its release and only then, and is free
for the other tags. The map completion (``map_cpl_*``) is a third source of results that holds its valid and
tag until taken, offers the watched tag only under its map bit and once per map job, and, like every source,
offers a tag only while the writer does not hold it and no other source owns it. The writer holds an
extension from its intake to its ``wr_ext_done``, so the map completion waits for the end of every extension
that reached the writer. The record port (``map_rec_addr``, ``map_rec_data``) and the map completion's
fields are free. The proof is unbounded. Its cover task shows an extension skipped for a squashed tag in
step 6, an extension's record written and its ``wr_ext_done`` in step 10, a map completion taken after a
record in step 11 and a map completion's entry written and its tag released in step 9. The writer does not
see when the map stage binds an extension, so an extension that never reaches the writer is outside this
proof. The map table of ``cln_map`` has no proof, and its rules are the assumptions above, which
``ext_under_map``, ``cpl_after_extensions``, ``map_cpl_once``, ``map_release_after_cpl`` and
``ext_done_before_map_cpl`` of ``cln_map_host_checker`` and ``map_cpl_after_writes`` of ``cln_wr_checker``
check in simulation. ``cln_prof_pins`` needs no change, because it takes pins from any source.

Engine contract
~~~~~~~~~~~~~~~

The engine proof states the contract of one engine at its ports, and the dispatcher and writer proofs assume
it for each of their two engines. An engine holds a tag from the cycle it accepts the job until the writer
takes its result or the engine hands the job back, and it sends a result, a hand-back or a CIGAR word only
for a tag it holds. The hold ends with the taken result or the hand-back, so every accepted job gets at most
one of them, and nothing is sent for the tag afterwards until it is bound again. A killed job is
held like any other, so it ends with at most one result (``ABORTED``) or one hand-back and the engine is then
silent for its tag. Whether every job ends at all is a liveness property, which no proof states. The
top-level tests check it, because each of them waits for every completion it expects.

Each rule at the ports between the engines and the host-side units is assumed by one proof and asserted by
another, except the rule of the engine's read response port, which only the bound checkers assert.

.. list-table::
   :header-rows: 1
   :widths: 52 18 30

   * - rule
     - assumed by
     - asserted by
   * - An engine is offered a job only while it is ready and not parked.
     - ``cln_engine_ends``
     - ``cln_disp_tags``
   * - A tag is bound only while no engine holds it.
     - ``cln_engine_ends``
     - ``cln_disp_tags``, with ``cln_wr_tags`` and ``cln_engine_ends``
   * - An engine hands back only a job that is bound to it and has not ended since, and never in the cycle
       in which the writer releases its tag.
     - ``cln_disp_tags``
     - ``cln_engine_ends``, with ``cln_wr_tags``
   * - Results hold valid and tag until taken.
     - ``cln_wr_tags``
     - ``cln_engine_ends``
   * - CIGAR words hold valid, tag, first mark and word until taken. A word without the first mark carries
       the tag of the last word taken on its engine, whose result has not been offered since. No word is
       valid together with a result of the same tag. A job sends one first word at most and no word after
       its result is offered.
     - ``cln_wr_tags``
     - ``cln_engine_ends``
   * - A tag is offered to the writer by one source at a time and not again until the writer releases it,
       or for an extension until its ``wr_ext_done``.
     - ``cln_wr_tags``
     - ``cln_engine_ends`` and ``cln_disp_tags``
   * - The writer releases a tag only after the dispatcher has handed it out, once per hand-out, and a map
       tag only after its map completion.
     - ``cln_disp_tags``
     - ``cln_wr_tags``
   * - The profile store answers each accepted table row request of an engine with one response, and the
       read DMA sends a lane a beat only while a read it has accepted lacks its last beat.
     - ``cln_engine_ends``
     - ``cln_prof_headers`` for the profile store, and ``read_beat_asked`` in simulation for the read
       DMA

Three rules follow from more than one proof. The dispatcher harness keeps a tag on an engine from its binding
until the writer releases it or the engine hands it back, and asserts that a binding takes a tag that is not
on an engine. The engine holds the tag for a shorter time, because the writer proof asserts that a release
comes only after the intake, which is the taken result that ends the engine's hold. So a tag that the
dispatcher binds is held by no engine, and a tag that the writer releases is held by none and cannot be
handed back in that cycle. For the writer's rule on sources, the dispatcher binds a tag to one engine at a
time and completes it itself only when no engine holds it, and an engine offers only tags it holds.

The engine proof is bounded. Its unbounded form would need invariants on the tag registers inside the lane,
band, score and traceback units, and the harness is kept to the engine's ports instead, so that it stays
valid when those units are split or their registers renamed. The proof covers every trace of 22 steps from
reset (step 0 is the reset cycle) with any inputs that the assumptions allow. Within the same 22 steps the
cover traces show a result taken in step 16, the result of a killed job in step 16, a hand-back after a
result in step 17 and a result after CIGAR words in step 21. The jobs of these traces have a target length of
zero and need no sequence read, which makes them short. So the bound holds one complete life of a short job,
from its acceptance through its CIGAR words to its taken result, and the hand-back of a job behind it. A fault
that needs a longer job, or a sequence of several jobs on one engine, is beyond the bound and is found only by
the concurrent assertions of ``cln_engine_checker`` in simulation.

The RAM wrappers and the array are cut at their outputs, which are free in every cycle, so the proof holds for
any data they return and does not rely on the scores or pointers of the array. The multipliers and the
variable part-selects inside the engine are cut the same way. They compute the band bound, the score skew,
the symbol select of the sequence windows and the walker's pointer rows and moves, none of which carries a
tag, and the cut keeps each unrolled step small enough for the bound to be reached within the time limit.
The proof also leaves out the solver's check that the assumptions can be met in every step
(``--nopresat``), which roughly halves its run time. The cover traces show that they can be met up to step 21.

Band rules
~~~~~~~~~~

The band proof rests on rules of the checkpoint store, the lane and the traceback unit. The store and lane
proofs assert their rules at the band's ports, and the band, dispatcher and profile store proofs assert most
of the rules that those proofs assume in turn, as the table below lists.

.. list-table::
   :header-rows: 1
   :widths: 52 18 30

   * - rule
     - assumed by
     - asserted by
   * - The checkpoint store answers a load only while one is open, with the entry as last saved at its
       index. It is idle after reset, stays idle through every cycle without a save, a load or a named next
       entry, and is busy only within 9 cycles of the last of them.
     - ``cln_band_rows``
     - ``cln_ckpt_loads``
   * - A save comes only while the store is idle and no load is open, and the late field follows in the
       next cycle. A load comes only while the store is idle and no load is open, never with a save, and
       only for an entry saved before.
     - ``cln_ckpt_loads``
     - ``cln_band_rows``
   * - A job that the lane offers with status ``OK`` has a band width of 1 to the number of cells and a
       query and target length above 0.
     - ``cln_band_rows``
     - ``cln_lane_jobs``
   * - The dispatcher offers only jobs with a query and a target length above 0.
     - ``cln_lane_jobs``
     - ``cln_disp_lengths``
   * - An engine hands back only a tag that the dispatcher has bound.
     - ``cln_disp_lengths``
     - ``cln_engine_ends``, within its bound
   * - The profile store answers the table row requests of a lane one for one and in order. A header
       row read that is granted while the engine holds the job is answered with a band width of 1 to the
       number of cells.
     - ``cln_lane_jobs``
     - ``cln_prof_headers``, with ``cln_disp_slots``, ``cln_disp_tags``, ``cln_wr_tags`` and
       ``cln_engine_ends`` (see below)
   * - The dispatcher pins only a slot whose generation is not 0, and a first binding offers the slot
       and copy that it pins.
     - ``cln_prof_headers``
     - ``cln_disp_slots``
   * - A generation that is not 0 never returns to 0.
     - ``cln_disp_slots``
     - ``cln_prof_headers``
   * - A tag is bound to an engine only while the engine does not hold it.
     - ``cln_lane_jobs``
     - ``cln_disp_tags``, with ``cln_wr_tags`` and ``cln_engine_ends``
   * - An engine ends a job, by a taken result or by a hand-back from the band, only after the band has
       taken the job from the lane since its binding.
     - ``cln_lane_jobs``
     - no proof
   * - The band is ready for a job only while it holds no next job, and hands back only its next job.
     - ``cln_lane_jobs``
     - no proof. ``cln_band`` drives ``band_job_ready`` and ``band_back_tag`` from its next-job registers,
       and ``cln_band_checker.back_next_job`` checks the hand-back in simulation
   * - The traceback unit starts a walk only on a step that the forward pass of the job has taken.
     - ``cln_band_rows``
     - no proof

The band and store proofs assume each other's rules, which is sound because every output of the store is a
register. The store's answer in a cycle depends only on the requests of earlier cycles, so in the first
cycle that broke either rule the store's rule would still hold, and then so would the band's. The band
harness counts the cycles since the last store request and asserts that every save comes at least 9 of them
after it or while the store is known to be idle. A save comes at most once a tile (1024 steps) in the
forward pass and in a refill, and the first save of a job follows either reset or a backward pass, which
ends only with the store idle.

The store harness watches one entry and one bit position of every beat, both free constants. The
store moves whole beats through the staging register and the RAM and never looks at the data, so one bit
position stands for all of them, and the proof holds for every bit of every entry. The RAM wrapper is cut at
its read data. The harness keeps the watched bits as last written and assumes that a read of the watched
entry returns them in the next cycle, which the behavioural array of ``cln_ram_1p`` does by construction.
At full width and with the RAM array, the induction step did not finish within the 300 s limit.

The band width is a byte of the header row of the profile copy that the job's binding pinned. The lane
harness counts a job as held by its engine from its acceptance until a taken result or a hand-back of its
tag, as the engine harness does, and assumes a checked width only for a header read granted while the job
is held. While the engine holds a tag, the writer has not released it, because a release follows the intake
of a result, or a dispatcher completion, which for a bound tag follows a hand-back. The dispatcher keeps the
pin of a tag's first binding until the cycle after its release and binds a handed-back tag again with the
same slot and copy (``cln_disp_tags``), and the first binding offers the copy that it pins
(``cln_disp_slots``). So the copy that the lane reads holds a pin in the cycle of the grant, and
``cln_prof_headers`` proves that such a read is answered with a checked width. The store writes a header
only into the shadow copy of the committing slot, which holds no pin, and swaps a copy in only when its
header passed the width check. A slot that has never been loaded has generation 0 and the width 0 of the
reset, which is why the dispatcher must not pin it. The dispatcher and profile store proofs assume each
other's rules, which is sound for the same reason as for the band and the store, because the generations
are registers of the store.

A job that the lane hands back before its header row arrives still drains its table reads, and its tag can
be released and its copy loaded again meanwhile. Such a header is never offered to the band, because the
hand-back marks the job as presented, and the lane harness covers a header read answered after a hand-back.

Two rules remain without a proof, so the band proof still depends on two assertions that run in simulation
only, ``width_in_range`` and ``walk_on_forward_step`` of ``cln_band_checker``.

The first is the rule that an engine ends a job only after the band has taken it. It keeps the pin of a job on
its copy until the lane has read the header, because a taken result lets the writer release the tag and the
dispatcher release the pin. Without its part on results, a bounded run of the lane harness fails in step 6, on
a result taken before the lane reads the header of its job. Results leave the engine from the termination
unit, or from the traceback unit for CIGAR jobs, with the tag of the band's job record (``band_info_tag``). A
proof would have to show that the band sends a job record, and hands a job back, only for a job that it has
taken from the lane and not ended, and that the termination and traceback units send at most one result per
job record, in order through their job and result queues. Each of these is a harness of its own, and none was
written.

The second is the start of the walk. The traceback unit starts the walk on the result step of the job,
``term_res_step``, which the termination unit computes as the sum of the result's query and target ends
minus 2. In global mode the ends are the last row and column of the job, and in semi-global mode the last
row and the best cell of that row. In local mode, and after a z-drop that stopped a job before its last row,
they are the cell of the maximum. A proof would have to show that the token that gave the chosen cell
carries a step that the forward pass took, which ties the cell's position in the termination tree to the
cell masks and the step of that token. In global mode a job with a walk must have reached its last row and
column. The result must also belong to the job that the band holds in its backward pass, through the result
queue of the termination unit and the held result of the traceback unit. The termination unit alone holds
the tree over the 20-bit cell scores of every cell, the score skew and a 4-entry result queue, so even at 4
cells the proof needs its own invariants on those stages. It was not attempted, because the first rule is
not closed.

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
       The map stage follows the rules under `Map jobs in the proofs`_, and ``map_ready`` is tied high.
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
       after offering the result. The map bit and the map completion follow the rules under `Map jobs in
       the proofs`_, and an extension counts as held from its intake to its ``wr_ext_done``. The cover task
       alone also fixes the fields and ring controls that no assertion reads, the result buffer (32 bytes
       at 0x1000), the record address (0x2000), the abort marks and BRESP (OKAY).
   * - ``cln_fetch_reads``
     - The read DMA sends a beat only while a request that it has accepted still lacks its last beat. The
       job setup, the context controls and the window slots are free.
   * - ``cln_engine_ends``
     - The dispatcher offers a job only while the engine is ready and not parked, and only for a tag that
       the engine does not hold. The profile store answers each accepted table row request with one
       response, and the read DMA sends a beat only while a read that it has accepted still lacks its last
       beat. The park input, the kill marks, the ready inputs, the job fields and all response data are
       free. The cover task alone also fixes the job addresses and offsets at 0 and the sequences to
       two-bit DNA without reverse complement.
   * - ``cln_band_rows``
     - A job that the lane offers with status ``OK`` has a band width of 1 to the number of cells and a
       query and target length above 0. The checkpoint store answers a load only while one is open, with
       the entry as last saved at its index, is idle after reset and through every cycle without a
       request, and is busy only within 9 cycles of its last request. The traceback unit starts a walk
       only on a step that the forward pass of the job has taken.
   * - ``cln_ckpt_loads``
     - Saves, late fields and loads follow the request rules of the band (see `Band rules`_). A read of the
       watched entry returns in the next cycle the bits last written at that address. The RAM's read data
       is free otherwise, and so are the saved data, the indexes and the named next entry.
   * - ``cln_lane_jobs``
     - The dispatcher offers only jobs with a query and a target length above 0, and only with a tag that
       the engine does not hold. The profile store answers each accepted table row request with one
       response, in order, and the response to a request for the header row that was granted while the
       engine held the job has a band width of 1 to the number of cells. A result is taken, and the band
       hands a job back, only for a tag whose job the band has taken since the tag's last acceptance. The band
       holds at most one next job. It is ready only while it holds none, hands back only that job, and may
       start it in any cycle. The other inputs from the band, the other lane units, the park input and the
       kill marks are free.
   * - ``cln_disp_lengths``
     - An engine hands back only a tag that the dispatcher has bound since reset. The descriptor reads, the
       register inputs and the profile store are free.
   * - ``cln_prof_headers``
     - An unpin names a copy that holds a pin, and a copy holds at most 32 pins. A pin names a slot whose
       generation is not 0. The table RAMs and the range check's decision (``range_ok``) are cut, so the
       rows read back are free and a commit whose width passed may swap or not. The image beats are free.
   * - ``cln_disp_slots``
     - A generation that is not 0 stays above 0. The descriptor reads, the register inputs, the engine
       inputs, the active copies and the writer's releases are free.

Simulation twins
~~~~~~~~~~~~~~~~

Every property that a proof asserts is stated again as a concurrent assertion in a bound checker, so that its
rule is also checked on the whole top, with the real neighbours of the unit and over runs far longer than a
proof's bound. The checkers are listed in ``rtl/cln_checkers.f`` and bound by ``rtl/checkers/cln_bind_*.sv``.
The default top and the small and reduced builds read that list (``FILELISTS`` in ``dv/tests/config.py`` and
in their configurations under ``dv/tests/builds``), so every twin below runs in ``make test``,
``make coverage`` and ``make test-reduced``. The manual build of one engine (``tests_one_engine``) is built
without the checkers. ``cln_tag_checker``, ``cln_axil_checker`` and ``cln_axi_wr_checker`` are bound to ``cln_top``,
and each other checker to every instance of its unit.

The checkers are compiled by Verilator 5.052 with ``--assert``. They use clocked ``assert property`` and
``cover property`` with ``disable iff``, the implications ``|->`` and ``|=>``, a fixed ``##1`` delay in a
consequent, and ``$past``, ``$stable``, ``$changed``, ``$onehot``, ``$onehot0`` and ``$countones``. The
first assertion that fails stops the simulation with ``$stop``, so a test reports only the first rule that
was broken. ``cln_wr_checker`` reads the registers of the writer's payload lanes by an upward hierarchical
name (``g_lane[engine].u_lane``), which Verilator and slang resolve from the bound instance.

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - property
     - proof
     - simulation checker
   * - The pin count of every copy equals the pins taken minus the pins released.
     - ``cln_prof_pins``
     - ``cln_prof_checker.pin_conservation``
   * - A copy holds at most 32 pins.
     - ``cln_prof_pins``
     - ``cln_prof_checker.pin_one_per_tag``
   * - An unpin never meets a pin count of zero.
     - ``cln_prof_pins``
     - ``cln_prof_checker.no_underflow``
   * - A pin never meets a pin count of 63.
     - ``cln_prof_pins``
     - ``cln_prof_checker.no_overflow``, which lets an unpin of the same copy in the same cycle pass, while
       ``pin_one_per_tag`` keeps the count at 32 or below
   * - While a commit runs, its copy is the shadow of its slot and holds no pin.
     - ``cln_prof_pins``
     - ``cln_prof_checker.commit_into_shadow``, ``shadow_unpinned``
   * - The swap happens only with the shadow unpinned.
     - ``cln_prof_pins``
     - ``cln_prof_checker.swap_unpinned``
   * - No pin lands on the copy under commit.
     - ``cln_prof_pins``
     - ``cln_prof_checker.pin_not_shadow``
   * - A header row reads its second gap piece as 0 unless its two-piece flag is set, and bits [255:128]
       as 0.
     - ``cln_prof_headers``
     - ``cln_prof_checker.header_second_piece``, which compares the piece with the image that the copy
       last took, and ``header_upper_zero``
   * - At the end of a commit the gap term of the range check is four times the larger open plus extend of
       the pieces in use.
     - ``cln_prof_headers``
     - ``cln_prof_checker.gap_term``, from the header beat of the image
   * - A job is offered only to an engine that is ready and not parked.
     - ``cln_disp_tags``
     - ``cln_engine_checker.bind_free``, ``cln_disp_checker.bind_lowest_ready``
   * - A job is offered to one engine at a time.
     - ``cln_disp_tags``
     - ``cln_disp_checker.bind_one_engine``
   * - A tag is bound only while it is on no engine.
     - ``cln_disp_tags``
     - ``cln_tag_checker.bind_fetched``, ``cln_engine_checker.bind_free``
   * - A tag is issued only while it is free.
     - ``cln_disp_tags``
     - ``cln_tag_checker.issue_free``
   * - A first binding follows the issue, finds the tag without a pin and pins.
     - ``cln_disp_tags``
     - ``cln_tag_checker.bind_fetched``, ``pin_at_first_bind``
   * - A dispatcher completion follows the issue, or a hand-back of a job whose queue is aborted or reset.
     - ``cln_disp_tags``
     - ``cln_tag_checker.cpl_fetched``, ``back_cpl_dropped``
   * - A tag is not bound and completed by the dispatcher in the same cycle.
     - ``cln_disp_tags``
     - ``cln_tag_checker.bind_or_complete``
   * - The busy bit of a tag is set from its issue to its release.
     - ``cln_disp_tags``
     - ``cln_tag_checker.busy_while_live``
   * - A handed-back tag keeps its pin and is bound again without a new one.
     - ``cln_disp_tags``
     - ``cln_tag_checker.pin_kept_when_back``, ``rebind_unpinned``
   * - A handed-back tag is bound again with the slot, copy and generation that it pinned.
     - ``cln_disp_tags``
     - ``cln_tag_checker.rebind_same_copy``
   * - Every binding writes the tag's tag table entry with the engine and the generation.
     - ``cln_disp_tags``
     - ``cln_tag_checker.bind_writes_entry``
   * - A pin comes only with a binding.
     - ``cln_disp_tags``
     - ``cln_tag_checker.pin_with_binding``
   * - The release of a pinned tag is followed by the unpin of the copy it pinned.
     - ``cln_disp_tags``
     - ``cln_tag_checker.unpin_pinned``
   * - The release of a tag without a pin is followed by no unpin, and every unpin follows a release.
     - ``cln_disp_tags``
     - ``cln_tag_checker.no_unpin_unpinned``, ``unpin_after_release``
   * - A map job goes to the stage from a fetched tag, with no binding in its cycle, pins the active copy
       of its slot and names that slot and copy.
     - ``cln_disp_tags``
     - ``cln_tag_checker.map_fetched``, ``map_pin_alone``, ``pin_with_binding``
   * - A dropped descriptor frees a fetched tag only.
     - ``cln_disp_tags``
     - ``cln_tag_checker.drop_fetched``
   * - The map bit of a tag is set from its map dispatch to its release, and the tag holds its pin
       meanwhile.
     - ``cln_disp_tags``
     - ``cln_tag_checker.map_marked``, ``pin_recorded``, ``cln_disp_checker.map_tag_pinned``
   * - An extension is bound only under a map tag that holds its pin, without a pin, with the slot and copy
       of that pin, through the extension port or from the return register.
     - ``cln_disp_tags``
     - ``cln_tag_checker.ext_holds_pin``, ``cln_disp_checker.ext_under_map_tag``, ``map_tag_bound_as_ext``
   * - The dispatcher completes a map tag only for a handed-back extension.
     - ``cln_disp_tags``
     - ``cln_tag_checker.map_cpl_from_back``
   * - A tag gets an entry write or a squash release only after its intake, and never both.
     - ``cln_wr_tags``
     - ``cln_tag_checker.write_once``
   * - A tag is released only after its entry write or squash.
     - ``cln_wr_tags``
     - ``cln_tag_checker.release_ended``
   * - A tag is taken in only while it is not taken in already.
     - ``cln_wr_tags``
     - ``cln_tag_checker.result_bound``, ``cpl_fetched``
   * - An engine result is taken only with no payload write of its job in flight and no word of the job at
       the engine's port.
     - ``cln_wr_tags``
     - ``cln_wr_checker.result_after_words``
   * - An engine result is taken only while its engine's lane holds no word of the job.
     - ``cln_wr_tags``
     - ``cln_wr_checker.result_lane_clear``
   * - The entry write, the squash and the release of a tag come with no payload write of it in flight.
     - ``cln_wr_tags``
     - ``cln_wr_checker.entry_after_payload``, ``skip_after_payload``, ``release_after_payload``
   * - No payload write of a tag is issued from its intake to its release.
     - ``cln_wr_tags``
     - ``cln_wr_checker.no_payload_after_intake``
   * - No payload write of a tag is issued while it is aborted, squashed or marked with a write error.
     - ``cln_wr_tags``
     - ``cln_wr_checker.payload_not_dropped``
   * - Every payload response belongs to a payload write in flight.
     - ``cln_wr_tags``
     - ``cln_wr_checker.payload_response_tracked``
   * - An extension gets one record write or one skip and then one ``wr_ext_done``, never a completion
       entry or a release.
     - ``cln_wr_tags``
     - ``cln_tag_checker.write_once``, ``ext_done_ended``, ``cln_map_host_checker.entry_after_map_cpl``,
       ``record_before_map_cpl``, ``ext_done_before_map_cpl``
   * - A map tag is released only after its map completion, which gets one entry write or one squash
       release.
     - ``cln_wr_tags``
     - ``cln_tag_checker.map_cpl_once``, ``release_ended``, ``cln_map_host_checker.map_cpl_once``,
       ``map_release_after_cpl``
   * - The map completion is taken, and every completion entry written, only with no payload, chain or
       record write of the tag in flight, and ``wr_ext_done`` follows the responses of both record beats.
     - ``cln_wr_tags``
     - ``cln_wr_checker.map_cpl_after_writes``, ``entry_after_records``, ``entry_after_payload``,
       ``ext_done_after_record``
   * - A stream asks for no chunk after its last one.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.chunk_in_stream``
   * - Chunk k of a stream lies at its start address plus 256 (c + k) bytes, or 256 (c − k) for a reversed
       query, and is 256 bytes long except the last one.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.chunk_placed``
   * - A request holds its address and length until taken, and asks for 1 to 256 bytes.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.request_held``, ``request_length``
   * - A read of the job behind the running one is issued only while the running job has no read ready,
       and only for the first two chunks of the stream.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.running_first``, ``start_band_only``
   * - Every chunk read reserves a free slot of its own stream's window.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.window_slot``
   * - Every response beat is taken and belongs to a read in flight, of which there are at most 12.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.response_always_taken``, ``response_expected``, ``outstanding_bound``
   * - A result, a hand-back or a CIGAR word names a tag that the engine holds.
     - ``cln_engine_ends``
     - ``cln_engine_checker.result_live``, ``handback_live``, ``word_live``
   * - A hand-back comes without a result or a word of the same tag in its cycle.
     - ``cln_engine_ends``
     - ``cln_engine_checker.handback_alone``
   * - Results and CIGAR words hold until taken.
     - ``cln_engine_ends``
     - ``cln_engine_checker.result_held``, ``word_held``
   * - A word without the first mark carries the tag of the last word taken, and a job sends at most one
       first word.
     - ``cln_engine_ends``
     - ``cln_engine_checker.word_follows_first``, ``one_first_word``
   * - The words of a job end before its result is offered.
     - ``cln_engine_ends``
     - ``cln_engine_checker.word_before_result``
   * - A checkpoint load is answered only while one is open, with the entry as last saved at its index.
     - ``cln_ckpt_loads``
     - ``cln_ckpt_checker.done_for_load``, ``load_data``
   * - A save or a load comes only while the store is idle, a load never with a save and only for a
       saved entry, and the late field follows every save.
     - ``cln_band_rows``
     - ``cln_ckpt_checker.save_when_idle``, ``load_when_idle``, ``load_of_saved``, ``late_after_save``
   * - A job that the band takes and does not refuse has a band width of 1 to the number of cells and
       lengths above 0.
     - ``cln_band_rows``, ``cln_lane_jobs``, ``cln_disp_lengths``, ``cln_prof_headers``,
       ``cln_disp_slots``
     - ``cln_band_checker.width_in_range``, ``lengths_above_zero``, which check the job once the band has
       taken it

The rows of the checkpoints that the band saves and restores, the busy time of the store and the rule that
no save comes while a load is open have no twin. Nor have the header widths of the pinned and active
copies, the read latency of the profile store, the rule that a generation stays above 0 and the rule that
a pin names a slot whose generation is not 0. ``cln_engine_checker.table_row_asked`` checks the count of
the table responses, and ``width_in_range`` the width that reaches the band.

The fetch harness also asserts that the start band read ports, which it ties off, stay idle. That
assertion belongs to the harness and has no twin, because the top uses those ports. Their reads are
checked by ``cln_unpack_read_checker`` and are counted by ``reads_booked`` below.

The strengthening assertions of the induction proofs have twins where they state a rule of the unit's own
registers. They are listed in the table below. The others describe the harness's own record of the watched
tag and have no twin. They place the tag in one queue entry, check stage, writer stage, write response
or release register, tie the job table entry and the return register to the copy it pinned, and count the
tag's payload entries in the write response queue. The per-stream registers of the fetch unit (done,
reverse, last chunk, last length and address) are compared with the harness's model only in the proof,
and ``chunk_placed`` and ``chunk_in_stream`` check the requests that they produce.

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - strengthening assertion
     - proof
     - simulation checker
   * - The count of every queue is at most its depth and agrees with its pointers, which wrap at the depth.
     - ``cln_disp_tags``, ``cln_wr_tags``, ``cln_fetch_reads``
     - ``cln_fifo_checker.count_bound``, ``pointers_agree``, ``pointers_in_range``
   * - The descriptor request count equals the requests queued and in the two fetch stages.
     - ``cln_disp_tags``
     - ``cln_disp_checker.request_count``
   * - The decision register equals the first fetch stage.
     - ``cln_disp_tags``
     - ``cln_disp_checker.decide_stage``
   * - The descriptor queue holds one entry per request and per descriptor read without its last beat.
     - ``cln_disp_tags``
     - ``cln_disp_checker.meta_per_read``
   * - The second-beat mark matches the beat count and is set only while a descriptor read is open.
     - ``cln_disp_tags``
     - ``cln_disp_checker.response_two_beats``, ``second_beat_open``
   * - A free check stage holds no descriptor.
     - ``cln_disp_tags``
     - ``cln_disp_checker.check_free_empty``
   * - The tag offered for the next issue is not busy.
     - ``cln_disp_tags``
     - ``cln_disp_checker.free_tag_idle``
   * - The dispatcher's pin record of a tag matches its life, with the slot and copy it pinned.
     - ``cln_disp_tags``
     - ``cln_tag_checker.pin_recorded``
   * - A tag is handed back exactly while its hand-back mark is set or it sits in the return register, and
       never in both.
     - ``cln_disp_tags``
     - ``cln_tag_checker.back_marked``
   * - The arbitration and issue pointers name a source that exists.
     - ``cln_wr_tags``
     - ``cln_wr_checker.source_pointers``
   * - The payload count of every tag equals its payload writes without a response, and its pending bit
       is set while the count is not zero.
     - ``cln_wr_tags``
     - ``cln_wr_checker.pending_kept``
   * - The state of each payload lane agrees with the word stream: no word held while idle, a held word
       only while running on a taken job, and a lookup only for a first word that waits with the lane's
       tag.
     - ``cln_wr_tags``
     - ``cln_wr_lane_checker.state_known``, ``idle_empty``, ``hold_in_run``, ``taken_in_run``,
       ``lookup_for_waiting_word``, ``run_on_taken_job``
   * - The chunk count of every stream equals the chunks issued since its job was set up.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.chunks_counted``
   * - The bookkeeping queue holds one entry per read in flight or waiting at the request port.
     - ``cln_fetch_reads``
     - ``cln_unpack_fetch_checker.reads_booked``

Each assumption of a proof is discharged by an assertion of another proof or, where no proof covers the
neighbour, by a concurrent assertion in simulation. The single reset at the start and the free inputs
need no discharge, and neither do the cut image checks of the profile proof, because a cut only widens
what the proof allows.

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - assumption
     - proof
     - discharged by
   * - An unpin names a copy that holds a pin, and a copy holds at most 32 pins, one per tag.
     - ``cln_prof_pins``
     - ``cln_disp_tags`` (a tag pins once, at its first binding, and its unpin names that copy), and
       ``cln_prof_checker.no_underflow``, ``pin_one_per_tag`` and ``cln_tag_checker.unpin_pinned`` in
       simulation
   * - The read DMA answers every descriptor request with two beats, the second marked last, in order and
       only while the dispatcher is ready.
     - ``cln_disp_tags``
     - ``cln_disp_checker.response_two_beats``, ``response_expected`` and ``cln_rdma_checker.a_rsp_offer``
       in simulation
   * - The writer releases a tag only after the dispatcher has handed it out, once per hand-out.
     - ``cln_disp_tags``
     - ``cln_wr_tags``, and ``cln_tag_checker.release_ended`` in simulation
   * - An engine hands back only a job bound to it that has not ended, and not in the cycle of its release.
     - ``cln_disp_tags``
     - ``cln_engine_ends`` with ``cln_wr_tags``, and ``cln_tag_checker.handback_bound`` and
       ``cln_engine_checker.handback_live`` in simulation
   * - Results and dispatcher completions hold valid and tag until taken.
     - ``cln_wr_tags``
     - ``cln_engine_ends``, and ``cln_engine_checker.result_held`` and ``cln_disp_checker.cpl_held`` in
       simulation
   * - A tag is offered by one source at a time and not again until the writer releases it.
     - ``cln_wr_tags``
     - ``cln_engine_ends`` with ``cln_disp_tags``, and ``cln_tag_checker.result_bound``, ``cpl_fetched``
       and ``bind_or_complete`` in simulation
   * - A write response comes only for a write whose address and data were accepted, and holds BRESP
       until taken.
     - ``cln_wr_tags``
     - ``cln_axi_wr_checker.b_after_write`` and ``b_held`` in simulation, against the testbench's memory
       port
   * - CIGAR words hold until taken, a word without the first mark carries the tag of the last word taken,
       and no word is valid together with a result of its tag. An engine sends one first word of a job at
       most and no word after offering its result.
     - ``cln_wr_tags``
     - ``cln_engine_ends``, and ``cln_engine_checker.word_held``, ``word_follows_first``,
       ``one_first_word``, ``word_before_result`` and ``cln_wr_checker.word_of_job`` in simulation
   * - The read DMA sends a lane a beat only while a read it has accepted lacks its last beat.
     - ``cln_fetch_reads``, ``cln_engine_ends``
     - ``cln_engine_checker.read_beat_asked`` in simulation
   * - The dispatcher offers a job only while the engine is ready and not parked, and only for a tag that
       the engine does not hold.
     - ``cln_engine_ends``
     - ``cln_disp_tags``, and ``cln_engine_checker.bind_free`` in simulation
   * - The profile store answers each accepted table row request with one response.
     - ``cln_engine_ends``
     - ``cln_prof_headers``, and ``cln_engine_checker.table_row_asked`` in simulation
   * - The checkpoint store answers loads with the saved entries, and its busy time is bounded.
     - ``cln_band_rows``
     - ``cln_ckpt_loads``, and ``cln_ckpt_checker.done_for_load`` and ``load_data`` in simulation
   * - A job that the lane offers with status ``OK`` has a band width of 1 to the number of cells and
       lengths above 0.
     - ``cln_band_rows``
     - ``cln_lane_jobs``, and ``cln_band_checker.width_in_range`` and ``lengths_above_zero`` in simulation
   * - The traceback unit starts a walk only on a step that the forward pass took.
     - ``cln_band_rows``
     - ``cln_band_checker.walk_on_forward_step`` in simulation
   * - The band's saves, late fields and loads keep the store's request rules.
     - ``cln_ckpt_loads``
     - ``cln_band_rows``, and ``cln_ckpt_checker.save_when_idle``, ``late_after_save``,
       ``load_when_idle`` and ``load_of_saved`` in simulation
   * - A read of the watched entry returns the bits last written at its address.
     - ``cln_ckpt_loads``
     - the behavioural array of ``cln_ram_1p``, by construction. No proof or checker covers the RAM
       macros of the layout build.
   * - The dispatcher offers only jobs with lengths above 0.
     - ``cln_lane_jobs``
     - ``cln_disp_lengths``
   * - The profile store answers table rows one for one and in order, and a header row read granted while
       the engine holds the job has a band width of 1 to the number of cells.
     - ``cln_lane_jobs``
     - ``cln_prof_headers`` with ``cln_disp_slots``, ``cln_disp_tags``, ``cln_wr_tags`` and
       ``cln_engine_ends`` (see `Band rules`_), and ``cln_engine_checker.table_row_asked`` and
       ``cln_band_checker.width_in_range`` in simulation
   * - The dispatcher offers a job only with a tag that the engine does not hold.
     - ``cln_lane_jobs``
     - ``cln_disp_tags``, and ``cln_engine_checker.bind_free`` in simulation
   * - A result is taken, and the band hands a job back, only for a tag whose job the band has taken since
       the tag's last acceptance.
     - ``cln_lane_jobs``
     - no proof of the rule itself. ``cln_lane_jobs`` proves with the band's next-job rule that a
       hand-back from the band flushes the context of its own job, and
       ``cln_unpack_ctx_checker.band_back_own_job`` checks in simulation that a hand-back from the band
       names the job that the lane offered last, and
       ``cln_band_checker.width_in_range`` the width that follows from the rule
   * - A pin names a slot whose generation is not 0, and an unpin names a copy that holds a pin.
     - ``cln_prof_headers``
     - ``cln_disp_slots`` for the slot, and ``cln_disp_tags`` for the unpin as in ``cln_prof_pins``
   * - A generation that is not 0 stays above 0.
     - ``cln_disp_slots``
     - ``cln_prof_headers``
   * - An engine hands back only a tag that the dispatcher has bound.
     - ``cln_disp_lengths``
     - ``cln_engine_ends`` within its bound, and ``cln_tag_checker.handback_bound`` in simulation
   * - The map stage offers an extension only for a map tag with no extension open and no map completion,
       with the slot and copy the tag pinned, and offers the map completion once, with no extension open.
     - ``cln_disp_tags``, ``cln_disp_maps``, ``cln_wr_tags``
     - no proof, because ``cln_map`` has none. ``cln_map_host_checker.ext_under_map``,
       ``cpl_after_extensions``, ``map_cpl_once``, ``cln_disp_checker.ext_under_map_tag`` and
       ``cln_wr_checker.map_cpl_after_writes`` check it in simulation
   * - The map bit of a tag rises only while the writer holds nothing of the tag and falls in the cycle
       after its release.
     - ``cln_wr_tags``
     - ``cln_disp_tags`` (the bit is set from the map dispatch of a fetched tag to its release), and
       ``cln_tag_checker.map_marked`` in simulation
   * - The writer releases a map tag only after its map completion, and an extension ends only while an
       engine or the writer holds it.
     - ``cln_disp_tags``, ``cln_disp_maps``
     - ``cln_wr_tags``, and ``cln_tag_checker.release_ended``, ``ext_done_ended`` and
       ``cln_map_host_checker.map_release_after_cpl`` in simulation

Each twin in the table below was shown to fail on a copy of the RTL with a one-line fault. Each copy ran
one test, either ``test_random_global`` on the small top (``dv/run.py tests_small``) or,
for the rules of the writer, ``test_random_traffic`` on the writer testbench (``dv/run.py wr``).
``test_random_global`` completes no CIGAR job on the small top, because its profiles have bands wider than
its 16 cells and their commits are refused, and the top's single engine leaves the writer's source pointers
no value to exceed. Every copy was deleted after its run.

.. list-table::
   :header-rows: 1
   :widths: 52 14 34

   * - fault
     - test
     - first assertion that failed
   * - ``cln_fifo.v``: the read pointer resets to the last entry
     - small top
     - ``cln_fifo_checker.pointers_agree``
   * - ``cln_fifo.v``: the write pointer does not wrap at the depth
     - small top
     - ``cln_fifo_checker.pointers_in_range``
   * - ``cln_top.v``: the dispatcher's ``disp_pin_valid`` output is left open
     - small top
     - ``cln_tag_checker.pin_at_first_bind``
   * - ``cln_disp_bind.v``: the generation written at a binding has bit 0 inverted
     - small top
     - ``cln_tag_checker.bind_writes_entry``
   * - ``cln_disp_alloc.v``: a first binding clears the tag's pin record instead of setting it
     - small top
     - ``cln_tag_checker.pin_recorded``
   * - ``cln_disp_arb.v``: the decision register stays low
     - small top
     - ``cln_disp_checker.decide_stage``
   * - ``cln_disp_bind.v``: the check stage counts as free while it holds a descriptor
     - small top
     - ``cln_disp_checker.check_free_empty``
   * - ``cln_disp_arb.v``: a decision pushes no entry into the descriptor queue
     - small top
     - ``cln_disp_checker.meta_per_read``
   * - ``cln_disp_bind.v``: the second-beat mark resets high
     - small top
     - ``cln_disp_checker.second_beat_open``
   * - ``cln_disp_alloc.v``: the free-tag mark stays high while every tag is busy
     - small top
     - ``cln_disp_checker.free_tag_idle``
   * - ``cln_unpack_fetch.v``: a stream is never marked done after a chunk
     - small top
     - ``cln_unpack_fetch_checker.chunk_in_stream``
   * - ``cln_unpack_fetch.v``: the first chunk address is 256 bytes too high
     - small top
     - ``cln_unpack_fetch_checker.chunk_placed``
   * - ``cln_unpack_fetch.v``: the chunk count of a stream advances by two
     - small top
     - ``cln_unpack_fetch_checker.chunks_counted``
   * - ``cln_unpack_fetch.v``: every chunk issue also allocates a query window slot
     - small top
     - ``cln_unpack_fetch_checker.window_slot``
   * - ``cln_unpack_fetch.v``: start band reads are not booked
     - small top
     - ``cln_unpack_fetch_checker.reads_booked``
   * - ``cln_wr.v``: the arbitration pointer does not wrap after the last source
     - writer testbench
     - ``cln_wr_checker.source_pointers``
   * - ``cln_wr.v``: the pending bit of a tag stays low
     - writer testbench
     - ``cln_wr_checker.pending_kept``
   * - ``cln_wr.v``: an engine result is taken without waiting for its lane
     - writer testbench
     - ``cln_wr_checker.result_lane_clear``
   * - ``cln_wr_lane.v``: a lane marks a new job as taken when it starts the lookup
     - writer testbench
     - ``cln_wr_lane_checker.taken_in_run``
   * - ``cln_wr_lane.v``: a lane records the tag of a new job with bit 0 inverted
     - writer testbench
     - ``cln_wr_lane_checker.lookup_for_waiting_word``
   * - ``cln_wr_lane.v``: the last step of the lookup enters an unused state
     - writer testbench
     - ``cln_wr_lane_checker.state_known``

The twins ``bind_or_complete``, ``back_cpl_dropped``, ``rebind_same_copy`` and ``back_marked`` have not been
shown to fail. They need a hand-back or the completion of a handed-back job, and no test of the small top
reaches one. Its park, hand-back and abort tests fail at that size on the unchanged RTL, with no assertion
failing. ``release_after_payload`` and ``no_payload_after_intake`` were preceded by ``result_lane_clear`` for
the one fault tried that lets a payload write follow the intake, because that fault is caught at its cause. No
fault was tried for ``idle_empty``, ``hold_in_run`` and ``run_on_taken_job``. Every twin passes on the
unchanged RTL in the runs below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - run on the unchanged RTL
     - result
   * - ``dv/run.py tests_small --testcase test_random_global -j 3``
     - passes
   * - ``dv/run.py lane rdma wr -j 3``
     - all 24 tests pass
   * - ``dv/run.py -j 3 --testcase test_random_global``
     - passes on the default top and on the three reduced builds, and the five unit testbenches, which
       have no test of that name, report that they ran none

Run time
~~~~~~~~

Every task has a limit in wall-clock time, which only guards against a hang. The wall-clock time of a task
grows with the load of the machine, while the processor time that sby reports changes much less, so the table
gives both. Each figure comes from one run of ``make formal-<proof>_<task>`` on the shared 8-core build
machine, one task at a time, with the other work on the machine at a load average of 16 to 36 for the earlier
setup and 10 to 15 for the current one. The band rows tasks and the checkpoint store, lane and dispatcher
length tasks were run alone at a load average of 3 to 5, and their earlier columns hold the figures of the
band rows proof before it took the job fields and the store's answers at its ports. The added tasks take 85 s
of processor time together. The profile header and dispatcher slot tasks, and the lane tasks after the change
of their header rule, were run two at a time at a load average of 3 to 4, and the header and slot tasks take
13 s of processor time together. The map tasks were run two at a time at a load average of about 3 and take
71 s of processor time together. The bound of the map proof is set by its run time, because step 16 alone
takes about 80 s. The dispatcher tag and writer tasks, since they take map jobs, were run in one ``make formal
FORMAL_JOBS=2`` of all 24 tasks at a load average of 4 to 9, which took 271 s of wall-clock time, and their
earlier columns hold the figures of the same tasks without map jobs. Together they take 118 s of processor
time, against 120 s before. In the last CI run, with all 22 tasks, three at a time, beside the other stages of
``make ci`` and a layout run at a load average of about 30, ``make formal`` took 339 s, the engine proof 338 s
of it (258 s of processor time) and the band rows proof 79 s (51 s of processor time). The lane tasks, after
they took the checks of the lane context checker and the band's next-job rule, were run one at a time at a
load average of about 7, and their earlier columns hold the figures before that change.

.. list-table::
   :header-rows: 1
   :widths: 24 22 10 11 11 11 11

   * - task
     - engine
     - limit (s)
     - earlier wall (s)
     - earlier processor (s)
     - wall (s)
     - processor (s)
   * - ``cln_engine_ends_prove``
     - ``smtbmc --nopresat bitwuzla``
     - 900
     - 215
     - 213
     - 242
     - 242
   * - ``cln_engine_ends_cover``
     - ``smtbmc yices``
     - 900
     - 86
     - 83
     - 69
     - 72
   * - ``cln_band_rows_prove``
     - ``smtbmc bitwuzla``
     - 600
     - 97
     - 98
     - 36
     - 40
   * - ``cln_band_rows_cover``
     - ``smtbmc yices``
     - 600
     - 8
     - 9
     - 8
     - 9
   * - ``cln_ckpt_loads_prove``
     - ``smtbmc bitwuzla``
     - 300
     - new
     - new
     - 14
     - 16
   * - ``cln_ckpt_loads_cover``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 48
     - 49
   * - ``cln_lane_jobs_prove``
     - ``smtbmc bitwuzla``
     - 300
     - 2
     - 2
     - 2
     - 3
   * - ``cln_lane_jobs_cover``
     - ``smtbmc yices``
     - 300
     - 3
     - 3
     - 4
     - 4
   * - ``cln_disp_lengths_prove``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 7
     - 8
   * - ``cln_disp_lengths_cover``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 8
     - 9
   * - ``cln_prof_headers_prove``
     - ``smtbmc bitwuzla``
     - 300
     - new
     - new
     - 4
     - 4
   * - ``cln_prof_headers_cover``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 3
     - 3
   * - ``cln_disp_slots_prove``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 3
     - 3
   * - ``cln_disp_slots_cover``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 3
     - 3
   * - ``cln_disp_maps_prove``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 56
     - 58
   * - ``cln_disp_maps_cover``
     - ``smtbmc yices``
     - 300
     - new
     - new
     - 12
     - 13
   * - ``cln_disp_tags_prove``
     - ``smtbmc yices``
     - 300
     - 39
     - 38
     - 37
     - 38
   * - ``cln_disp_tags_cover``
     - ``smtbmc yices``
     - 300
     - 36
     - 34
     - 41
     - 43
   * - ``cln_wr_tags_prove``
     - ``smtbmc bitwuzla``
     - 300
     - 46
     - 45
     - 30
     - 30
   * - ``cln_wr_tags_cover``
     - ``smtbmc yices``
     - 300
     - 4
     - 3
     - 6
     - 7
   * - ``cln_prof_pins_prove``
     - ``abc pdr``
     - 300
     - 8
     - 6
     - 6
     - 5
   * - ``cln_prof_pins_cover``
     - ``smtbmc yices``
     - 300
     - 2
     - 1
     - 2
     - 1
   * - ``cln_fetch_reads_prove``
     - ``smtbmc bitwuzla``
     - 300
     - 9
     - 8
     - 6
     - 5
   * - ``cln_fetch_reads_cover``
     - ``smtbmc yices``
     - 300
     - 2
     - 1
     - 1
     - 0

The solver writes a cover trace only as a Yosys witness, and ``yosys sim`` turns the witness into the VCD
file (``vcd_sim on``). Reading every signal of a long trace back from bitwuzla took most of the writer's
cover task, and the task now runs on yices, which reaches its three covers in 4 s of processor time. The
earlier setup ran the writer's cover task on bitwuzla and wrote the VCD files from the solver.

The engine proof is unchanged and is the one task that a loaded machine can still push past its limit.
In four runs alone it took 213 to 278 s of processor time and 215 to 473 s of wall-clock time, the longer
times at a load average of 30 to 48. Bitwuzla without the presat check is the fastest engine found for it.
Yices, boolector, btormc and ``abc bmc3`` were 2 to 14 times slower by step 15, and bitwuzla with
``--syn``, ``--stbv``, a lower rewrite level, no skeleton preprocessing or without incremental solving
gained nothing or failed. Cutting the sequence beats, the table rows, the checkpoint staging register and
the score registers of the termination unit did not shorten it measurably. Most of its time goes to the last
four steps and to the assertions that results, hand-backs and CIGAR words name a held tag. The other tasks
keep their engines. Bitwuzla was slower on the dispatcher tasks and yices on the writer's proof, and
``abc pdr`` stops on the undefined bits of their models.

Bound checkers
--------------

Every property of the proofs is also a concurrent assertion that runs in the top-level simulation, as the
table under Simulation twins lists.
``cln_tag_checker`` is bound to ``cln_top`` and follows the life and pin of all 32 tags across the dispatcher,
the engines and the writer. It also checks that a tag is held by one engine at a time, that only that engine
hands it back or reports its result, and that a handed-back tag is bound again without a pin.
``cln_engine_checker`` is bound to every engine and holds the properties and assumptions of the engine proof,
with the tags that the engine holds kept for all 32 tags. ``cln_prof_checker`` holds the pin-count model and the
commit rules. ``cln_tile_checker`` is bound to every engine, keeps the pointer row and move of every forward
step of a tiled job and compares each recomputed row with it (``recompute_row_exact``). It counts the rows it
has compared in ``rows_compared_q``, which ``test_recompute_rows`` reads to show that the comparison ran on
every recomputed row, up to each result cell or below the kept tile. The rows of a kept tile are the forward
rows themselves. ``cln_tb_checker`` asserts that a row lands at the end that a walk reads only while the walk
waits for the tile being written there (``no_row_on_walk_end``) and that a kept tile is walked at an end
that still holds it (``kept_end_held``), and ``cln_band_checker`` that the kept tile is the tile of the last
forward step and holds the result step (``kept_tile_is_last``). The traceback testbench drives kept tiles of
both models itself (``test_kept_tile_*``): a result in a kept top tile walked into the tiles recomputed below
it, a kept tile 0 with no recompute, a result above the kept tile and results that are not walked,
kept-tile walks that a single-pass job of the other model at the other end stalls on, and a kept tile 32 that
opens a group, so that the tile below it waits for the refill of the group below. Kills land before the result
of a kept tile is taken, in its walk, in the walk of the first tile recomputed below it, in a group refill and
while a result tile above a kept tile 0 is recomputed. Read errors land in the same recomputes and refills.
Local walks reach a zero floor while the band recomputes the tile below, also on the first step of a kept tile
and the last step of the tile below it, and on each of the first four single-piece or two two-piece steps of a
kept or recomputed tile and the two steps above them. Every job that is cut is followed by one that is checked against the
reference. The testbench derives the kept tile of each job from the rule of its mode in :doc:`algorithm`
rather than setting it by hand. Its band is a model of its own, so the tile that the RTL band keeps is checked
at the top level only. The words of a job that a read error ends are not compared, because the interface
leaves them undefined. ``cln_ckpt_checker`` keeps every saved checkpoint and compares the staging
register with it whenever a load is answered (``load_data``), whether the entry was read or was already held.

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
       ``unpin_pinned``, ``no_unpin_unpinned``, ``pin_at_first_bind``, ``bind_or_complete``,
       ``back_cpl_dropped``, ``rebind_same_copy``, ``bind_writes_entry``, ``pin_recorded``, ``back_marked``,
       ``pin_with_binding``, ``unpin_after_release``, ``map_fetched``, ``drop_fetched``, ``map_cpl_once``,
       ``map_cpl_from_back``, ``ext_done_ended``, ``ext_holds_pin``, ``map_marked``, ``map_writes_entry``,
       ``map_pin_alone``, ``map_count_kept``
   * - ``cln_engine_checker``
     - ``bind_free``, ``table_row_asked``, ``read_beat_asked``, ``result_live``, ``handback_live``,
       ``handback_alone``, ``word_live``, ``word_held``, ``word_follows_first``, ``one_first_word``,
       ``word_before_result``, ``result_held``

The stop of a killed job is checked where it happens. ``cln_band_step_checker`` asserts that a running job
whose kill bit is set stops on the next cycle with a token that advances no step (``kill_stops_job``,
``kill_token_without_step``, ``kill_ends_job``), ``cln_term_checker`` that such a token ends its job with
no stop sent back to the band (``kill_finishes``), and ``cln_tb_checker`` that a killed walk ends within
two cycles and pushes no word after the cycle it is cut in (``kill_ends_walk``, ``no_word_after_kill``).
The one end of every killed tag follows from ``result_bound``, ``write_once`` and ``release_ended``.

``cln_unpack_read_checker`` is bound to every lane, in the top level and in the lane testbench, and marks a
tag when its engine hands the job back or the writer takes the engine's result for it, until the tag is bound
to that lane again. It asserts that the lane issues no chunk read and no start band read for a marked tag
(``main_read_live``, ``query_start_read_live``, ``target_start_read_live``). It also keeps the context of
every read in flight, in request order, and asserts that a context takes its next job only once every read
of its previous job has returned (``context_drained_at_binding``), so no response of a handed-back or
stopped job can reach the job bound after it.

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
in ``make test``, each shard writing a data file of its own, beside the five unit testbenches. These run in two
streams, the array and traceback testbenches in one and the lane, read DMA and result writer testbenches in
the other, each stream one testbench after another. In ``make ci`` this run also gives the verdict of these suites, so they are not simulated a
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
   * - ``completion_queue_full``
     - ``cln_wr_checker``
     - A dispatcher completion waits because the writer's queue of dispatcher completions is full.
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

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults of the RTL, each with its file and line, its kind, its old
and new text and the suite and test that must catch it. ``dv/mutants/draw.py`` drew the lines with ``shuf``
from a fixed list of operators, half of them in control logic. The first 30 rows were drawn over every unit,
m31 and m32 were drawn one at a time later, and m33 to m42 were drawn over the traceback unit, the checkpoint
store, the band, the array and the start band fill, which were written after the first draw
(``draw.py --files``). m43 to m52 were drawn over the lines of the two-piece gap model (see `Two-piece
rows`_). m53 to m62 were drawn over the lines that the map stage adds or changes
(``draw.py --count 10 --since c9467ac --except be7519f 926e3c6 b78a4ce``, which leaves out the lane's size
cuts) and were committed before any of them ran. All ten fall in ``rtl/map``, and each runs on the
testbench of its part (``map_seed``, ``map_sort``, ``map_chain``) or of the stage (``map``). m53, m54, m57,
m58 and m60 are killed, and m55, m56, m59, m61 and m62 are proved equivalent by step proofs (see
`Map rows`_). The table holds 62 rows. A row whose line has moved, also into another module, follows it.
``make mutants`` applies such a row where its old text now stands, when that text is found only once or when
one copy lies within 20 lines of the drawn line and less than half as far from it as any other copy. A row
whose line was rewritten carries the same fault on the line that now does that line's job, and no row leaves
the table.

Table history
~~~~~~~~~~~~~

The table below lists every change to a row other than a move of its line, as read from the history of
``mutants.tsv``.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - row
     - change
   * - m07
     - Drawn on the beat reader of ``cln_unpack_window.v`` as ``rd_beat_q <= job_reverse ?
       job_last_beat[BEAT_SEL_W-1:0] : {BEAT_SEL_W{1'b0}};`` with the slice widened to
       ``[BEAT_SEL_W+1:0]``, suite ``tests`` with ``test_random_global``. It left the table when the beat
       reader was rewritten for the start band streams, while an earlier proof with eqy's ``sat`` strategy
       listed it as equivalent. That strategy passes register partitions unchecked, so that proof does not
       count. It is back on the line that now loads the reader's first beat at job start,
       ``rd_beat_q <= job_first_beat[BEAT_SEL_W-1:0];``, with the same slice widened by two bits. Its old and
       new text are therefore new. Its kind stays ``control`` as first drawn, although ``draw.py`` would
       classify the new line as ``data``. It runs on the lane testbench and is proved equivalent by
       ``--step``.
   * - m24
     - Drawn on the writer as ``wr_awaddr_q <= {wr_hi_s3 + {46'd0, wr_lo_s3[12]}, ...};`` with the carry
       subtracted. When the writer's address stage became combinational, the row's old and new text were
       rewritten to ``wr_issue_addr = {...};`` with the same fault. It then left the table with the reason
       that its line had been rewritten, although that line still stood unchanged in ``cln_wr.v``. It is
       back on the same line and runs on the writer testbench, where it is killed.
   * - m31
     - Drawn on the minimum tree of the profile store in place of m24. It left the table because it does
       not build, and is back unchanged and waived (see below).
   * - m35
     - Drawn on the start band's read address as ``rd_req_addr_q <= {rd_addr_q[63:32] + {31'd0,
       rd_addr_low_q[32]}, rd_addr_low_q[31:0]};`` with the carry subtracted, on the whole lane suite. The
       start band now takes the high address bits from the context (``read_addr``) instead of its own copy
       in ``rd_addr_q``, so the row carries the same fault on the line that now forms the address and runs
       ``test_start_read_across_4g``, where it is killed.
   * - m01, m02, m08, m12, m15, m23
     - The test column changed from ``test_random_global`` (``test_registers`` for m02) to the directed
       tests ``test_idle_queue_reset``, ``test_lite_split_write``, ``test_queue_reset``,
       ``test_fetch_ahead``, ``test_queue_state_after_reset`` and ``test_fetch_ahead``, and later for m23 to
       ``test_chunked_sequences``. When the tag allocation line was rewritten, m12's old and new text
       changed from ``disp_tag_free_q <= !(&disp_tag_busy_q);`` and ``disp_tag_free_q <=
       !(|disp_tag_busy_q);`` to ``disp_tag_free_q <= !(&disp_tag_taken);`` and ``disp_tag_free_q <=
       !(|disp_tag_taken);``, with the same fault.
   * - 19 rows
     - m01 to m06, m08 to m12, m15 to m17, m21, m23, m25, m29 and m30 moved from the suite ``tests`` to
       ``tests_small`` with their tests.
   * - m32
     - Moved from ``tests_small`` with ``test_random_global`` to the lane testbench with
       ``test_read_order``.
   * - m49, m50
     - The test column changed from ``test_two_piece_checkpoint``, which neither row fails, to
       ``test_reset_checkpoint`` (see `Two-piece rows`_).

No other row had its old or new text changed.

Suites
~~~~~~

Each row runs on the top or testbench that its suite names.

.. list-table::
   :header-rows: 1
   :widths: 14 62 24

   * - suite
     - top or testbench
     - rows
   * - ``tests_small``
     - ``cln_top`` at one engine of 16 cells (``dv/tests/builds/small/``), running only the tests of its
       ``TESTCASES``, each of which passes unchanged at that size
     - m01 to m06, m08 to m12, m15 to m17, m21, m23, m25, m29 and m30
   * - ``tests``
     - ``cln_top`` at four engines of 64 cells, for m19 and m31 because ``test_profile_commit_errors``
       commits profiles with a band of 64 cells, for m33, m37 and m39 to m42 because they were run only on
       this top, and for the two-piece rows of the band and the profile store because their tests
       (``test_two_piece_*``) run only there
     - m19, m31, m33, m37, m39 to m43, m45, m48 and m51
   * - ``rdma``
     - the read DMA testbench
     - m13, m14, m20, m22 and m26 to m28
   * - ``lane``
     - the lane testbench, for m07 because its build is small and ``test_read_order`` already runs there
       unchanged for m32, and for m35 because ``test_start_read_across_4g`` places reversed queries just
       below a 4 GB line
     - m07, m32 and m35
   * - ``array``
     - the array testbench
     - m18, m38, m49, m50 and m52
   * - ``tb``
     - the traceback testbench
     - m34, m36, m44, m46 and m47
   * - ``wr``
     - the writer testbench, for m24 because it places completion rings across a 128 KB line
     - m24

Runs
~~~~

``make mutants`` builds an unchanged copy of the RTL for each suite that holds rows and runs the rows' tests
on it, or the whole suite when one of its rows names no test. Beside these runs, every row is applied to a
copy of its own and runs its test, or its whole suite, and its outcome counts only when the unchanged copy
has passed. Every copy compiles through one compiler cache (``build/ccache``), so a row recompiles little
more than its own module. Rows run ``JOBS`` at a time. Apart from the proofs with ``--top`` (see below), the
builds start first, and the runs follow in order of their test's watchdog budget, the longest first, so that
m39 (``test_tiled_cigar``, 500,000 cycles) starts next to the default top's unchanged run as
soon as that top is built and the proofs still waiting have started.

The rows of the unit testbenches are built with coverage, so that their objects come from the cache that
``make coverage`` fills, and their unchanged copies are built once the top-level builds are done, to give
that stage time to build the testbenches first. The rows on the default top are built without coverage,
because they run longest and such a build simulates the default top about 1.6 times as fast
(``test_fill_past_query_end`` took 12.5 s against 20.0 s with coverage).

A row is killed when the test fails or its cycle watchdog ends it. A build error or a wall-clock time-out
is no kill. A row that survives must be proved equivalent (``dv/mutants/equivalent.tsv``) or waived with a
reason (``dv/mutants/waivers.tsv``), or the target fails. The waiver list may hold two rows at most, and
``make mutants`` fails before any run when it holds more. A row also fails the target, waived or not, when
it cannot be applied, does not build, leaves no result or names a test that its suite does not list. The
one exception is a waived row that does not build, under the conditions of ``--elaborate`` below.

Every row of either list gives the arguments of its ``dv/mutants/equiv.py`` call in the ``proof`` column.
A row with a proof is not simulated, because its outcome rests on the proof alone, except a waived row
whose check is ``--elaborate``, which needs the mutant's build to fail. Rows that neither a test nor a
proof settles may be listed in ``dv/mutants/open.tsv`` with a reason. They are reported as open, as known
issues, and do not fail the target. The proofs of the selected rows run in the same worker pool as the simulations, on the RTL of the tree and
not on a copy. A proof with ``--top`` runs for minutes and starts before the builds, and the other proofs
follow the first builds. Each proof prints its outcome and time, and its output is kept in
``build/mutants/equiv/<row>.log``. A proof passes only when ``equiv.py`` exits with 0 and prints for its row
exactly the outcome of its mode in the table below. Any other outcome, also ``not proved`` for a waived row,
fails the target, as do a missing or second outcome line, a crash and a run of more than 30 minutes.
Arguments that are not options of ``equiv.py`` or that name another row fail the target before any run.

``make mutants`` ends with one line of counts over the selected rows, in the form ``N rows: K killed, E
proved equivalent, W waived, O open, F failed; P of Q proofs proved``. A row counts as failed when it fails the
target or its proof does not hold.

Proof modes
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - options
     - outcome when proved
   * - none (eqy)
     - ``equivalent``
   * - ``--after-reset N``
     - ``state equal from cycle N after reset``
   * - ``--induction D``
     - ``equal by D-induction``, or with ``--unread R G`` ``equal except R while G, by D-induction``
   * - ``--induction D --ram-ports``
     - ``equal with RAM ports compared, by D-induction``, or with ``--unread R G``
       ``equal with RAM ports compared, except R while G, by D-induction``
   * - ``--induction D --assume E``
     - ``equal while E, by D-induction``
   * - ``--step``
     - ``next state and outputs equal``, or with ``--unread R G``
       ``next state and outputs equal, except R while G``, followed by ``, keeping I`` with
       ``--invariant I`` and then by ``, assuming A`` with ``--assume A``. With ``--cut M`` the words
       ``with M cut out`` follow ``equal``.
   * - ``--elaborate M``
     - ``does not elaborate, M``

``--step`` cuts the RAM wrappers out of both modules, so their inputs are compared and both sides read the
same data. Every flop becomes an input that gives its state and an output that takes its next state.
yosys-smtbmc then shows that from the same state and inputs the two modules reach the same next state and
outputs. Reset values are part of the next state, so the modules behave the same in every cycle after
reset. With ``--unread REGISTER GUARD`` the register keeps its own state on each side and may differ only
while every term of the guard holds, and one step must keep it so. Undefined bits are set to 0 on both
sides in this guarded mode.

In this mode ``REGISTER`` may list several registers separated by commas, which may then differ only while
the guard holds. A register given as ``NAME/WIDTH`` is read as entries of ``WIDTH`` bits, entry 0 in the
lowest bits, and a guard term ``NAME/WIDTH=VALUE`` compares the same entry of its flop, so each entry of
the registers may differ only while the guard holds for that entry. Every register read as entries must
have the same number of entries, and such terms need such registers. ``--invariant EXPRESSION`` is a
Verilog expression over flops of the shared state. It is assumed before the step and must hold for the next
state, also after a cycle in reset, so it holds in every cycle after reset. It rules out states that the
design never reaches but in which the guard alone would let a difference be read. ``--assume EXPRESSION``
is a Verilog expression over flops and input ports that is assumed in the step outside reset and is not
proved. It stands for a rule of the design around the module, which a checker or another proof must
assert. These expressions name a flop by its last name or a longer tail of its hierarchical name. A name
that matches no single flop or input, or a register that may differ, stops the proof with ``not proved``,
as does either option without ``--unread``. ``--top`` runs the check on a module that holds the changed one, as m18 does on
``cln_engine``. The step mode reports m02, m03, m12 and m30 not proved, all rows that tests kill.

``--cut MODULE`` cuts out every instance of one more module besides the RAM wrappers, so its inputs are
compared and both sides share its outputs. This is sound because a module that starts from the same state
and sees the same inputs in every cycle gives the same outputs. m17 is proved this way on ``cln_top`` at its
default parameters, with the four engines cut out. The guard of m17 holds in reset and in the first cycle
after it, and the proof reports not proved when any one of its three terms is left out. On a copy of the RTL
whose register slave takes a read in the first cycle after reset (``regs_rd_s1_q`` reset to 1), the m17
proof reports not proved, and a simulation of that copy with and without m17 returns different queue idle
bits on the read that follows a second reset. ``--solver`` selects the solver of yosys-smtbmc. The m17 proof
runs in about 90 s with bitwuzla, of which the solver takes 8 s, while yices spends about 5 minutes on the
same check.

By default ``equiv.py`` gives both netlists, with the RAM wrappers as black boxes, to eqy with the ``sby``
strategy at depth 4. eqy passes a changed reset value of a flop with an asynchronous reset, so such a row is
reported not proved in this mode. eqy did not finish on m19 and m21 within 25 minutes, because it starts one
solver run for each partition, and these rows are proved by ``--step``. ``--after-reset N`` holds both
modules in reset for the first cycle and shows that every flop matches in cycle N after it, for any inputs.
Flops without a reset start at 0. No row uses it today.

``--induction D`` proves by k-induction that every port and flop of the two modules matches in every cycle
after reset. With ``--unread REGISTER FLOP=VALUE`` the register may differ while the flop holds the value,
which shows that the register has not been written since reset. ``--ram-ports`` cuts the RAM wrappers out
and compares their inputs, and their read data is a free input that both sides share. ``--assume`` compares
the modules only while a Verilog expression over the miter's own names (``gold_`` flops and ``in_`` inputs)
holds. That expression must be an assertion of a proof of the design around the module.

``--elaborate MESSAGE`` proves no equivalence. It elaborates the design of the row's suite with slang (the
suite's top, file lists, sources, parameters and defines), once from the tree and once from a copy of
``rtl/`` with the row applied. The outcome is reported only when the unchanged design elaborates without
error, every error of the changed one stands on the changed line, and one of them reads exactly
``MESSAGE``. The check may back a waiver only, and a row of ``equivalent.tsv`` that names it fails the target
before any run. A waived row whose simulation build fails counts as waived only when this check holds and
every error in the Verilator build log stands on the changed line. Any other build failure fails the target.

``--parameter NAME=VALUE`` sets a parameter of the module on both sides, as a reduced build does. m38 is
proved at the default ``ROW_W`` of 256 only. At the ``ROW_W`` of 40 of the build without protein the step
mode reports it not proved, because symbol codes 5 to 31 keep the default there. The build without protein
takes DNA jobs only, whose codes are 0 to 4, but no proof or test shows that no other code reaches a cell.

Waived rows
~~~~~~~~~~~

The waived rows are m41 and m31.

m41 changes the range check of the first row that the backward pass refills, and the change shows only for
a row at or below the query end. Its proof assumes that every restored checkpoint row lies above the query
end, which ``cln_band_rows`` proves on the band. The rules that the band proof assumes are proved by other
proofs (see `Band rules`_) except two, which rest on simulation only: the rule that an engine ends a job
only after the band has taken it, on which the band width rule depends, and the rule that the traceback
unit starts its walk on a step that the forward pass took. ``cln_band_checker`` asserts the band width
(``width_in_range``) and the start of the walk (``walk_on_forward_step``) in simulation.

m31 reads the minimum tree of the profile store from the level above instead of the level below, and at the
last level ``g_tree[level+1]`` names a generate block that does not exist. The mutant cannot be built, so no
test or proof can judge its fault. Its ``--elaborate`` check shows that slang stops on it with
``hierarchical index 5 is out of scope's declared range`` at the changed line and with no other error.

Two-piece rows
~~~~~~~~~~~~~~

m43 to m52 were drawn with ``draw.py --count 10 --since 1840a0a^ --except 5a9c2e3``. ``--since REV`` keeps
only the candidate lines that ``git diff -U0 REV -- rtl/`` adds or changes in the working tree, numbered as
they stand there, and ``--except`` leaves out the lines that ``git blame`` gives to the named commits. The
range starts at the commit that added the two-piece fields to the shared definitions, so the checkpoint
staging width, sized in the commit before it, lies outside it. The start band window sizing of the lane
(5a9c2e3) was merged inside the range and is left out by ``--except``. None of its changed lines is a
candidate, so the draw comes out the same without it. The Verible formatting of the cell and the array also
lies in the range and is kept, because it only rewraps lines of the two-piece cell. The range holds 74
candidate lines, 13 of them control, and the default seed drew five of each kind. Every row's suite and test
were chosen from its line and the tests before any row ran.

.. list-table::
   :header-rows: 1
   :widths: 8 22 34 22 14

   * - row
     - line
     - change
     - suite and test
     - outcome
   * - m43
     - ``cln_band_backward.v:125``
     - single-piece arm of ``step_of`` selects ``tile[TILE_W+2:0]``
     - ``tests``, ``test_two_piece_abort_backward``
     - proved
   * - m44
     - ``cln_tb_store.v:276``
     - single-piece tile of the recompute starts with its top bit set
     - ``tb``, ``test_tiles_both_models``
     - killed
   * - m45
     - ``cln_band_backward.v:114``
     - single-piece arm of ``tile_of`` selects ``step_high[TILE_W+1:1]``
     - ``tests``, ``test_two_piece_abort_backward``
     - proved, simulated design only
   * - m46
     - ``cln_tb_walk.v:217``
     - fixed pointer of (−1, 0) without the D1 open flag
     - ``tb``, ``test_two_piece_jobs``
     - killed
   * - m47
     - ``cln_tb_walk.v:167``
     - fetched group read in the order of the other store end
     - ``tb``, ``test_two_piece_jobs``
     - killed
   * - m48
     - ``cln_prof.v:219``
     - zero of a single-piece second gap term replicated to ``ENTRY_W - 1`` bits
     - ``tests``, ``test_two_piece_range_limit``
     - proved
   * - m49
     - ``cln_pe.v:384``
     - ``pe_dv_q`` resets to 1
     - ``array``, ``test_reset_checkpoint``
     - killed
   * - m50
     - ``cln_pe.v:383``
     - ``pe_iv_q`` resets to 1
     - ``array``, ``test_reset_checkpoint``
     - killed
   * - m51
     - ``cln_prof.v:437``
     - header copy takes ``beat_data_q[HDR_RAW_W+1:0]``
     - ``tests``, ``test_two_piece_range_limit``
     - proved
   * - m52
     - ``cln_pe.v:272``
     - I1 against D2 with both opening compares the wrong sign
     - ``array``, ``test_two_piece_global``
     - killed

Six rows are killed and four are proved equivalent by ``--step``. m44 stalls the walk of the first
single-piece tiled job until the testbench watchdog ends the test, m47 swaps the rows of fetched groups and
m52 picks the wrong pointer in cell 32 of the first step. m46 changes only the state in which a walk reaches
the origin, which no port shows, so ``cln_tb_checker`` asserts that every walk ends in state H
(``walk_ends_in_h``). The algorithm description requires it, because the fixed pointers of step −1 carry the
open flags of their gap states. With the assertion the unchanged RTL passes the whole traceback suite and, on
the default top, ``test_two_piece_abort_backward``, ``test_two_piece_range_limit``, ``test_two_piece_mix`` and
``test_cigar_modes``.

m43 and m45 select bits past a vector. Verilator builds them with a warning and reads those bits as 0, and
slang stops on them unless the error is lowered to a warning, so ``equiv.py`` reads every design with
``-Wno-error=range-oob``. For m43 the bits past the vector are cut off with the top of the step. For m45
bit 8 of a single-piece tile number comes from the bit past the operand, which the proof does not count as a
difference, and the same proof with that bit written as 1 reports not proved. The standard reads the bit as
x, which synthesis may resolve to 1, so m45 is proved for the simulated design only. The proofs of m07, m16
to m19, m21, m25, m33, m38, m40 and m41 give the same outcomes with the lowered error, and the
``--elaborate`` check of m31 calls slang without it.

m49 and m50 change reset values that only the checkpoint of tile 0 of the first tiled job after reset can
carry. The load of a job leaves ``pe_iv_q`` and ``pe_dv_q`` alone, so the save before step 0 takes them from
reset, or from the job before, as it takes the H and gap values of the cells, which have no reset. The
restore of tile 0 sets the cells' first flag, and the cells then read the start values of step −1 until the
next step writes both registers. The change therefore reaches no port of the engine, but the checkpoint
store holds a different word. ``test_two_piece_checkpoint``, the test first chosen for both rows, compares a
restored checkpoint only with the one saved, so both survived it. The step mode reports m50 not proved on
``cln_pe``, as it must for a changed reset value, and a guarded proof as for m18 compares the checkpoint
output of the cells, where the words differ.

The design specification gives the valid bits of the cells at the array's checkpoint output after reset, all
0, so both rows now run ``test_reset_checkpoint`` on the array testbench. The test resets the array and, for
four cycles before any load, step or restore, compares the H, I1, D1, I2, D2 and diagonal valid bits of every
cell with 0. It then runs a two-piece global job of 300 by 300 symbols for 200 cycles, checks that each of
these bits is set in some cell, resets the array in the middle of the job and compares them again. Both rows
fail the first compare, m49 on the D1 valid bits and m50 on the I1 valid bits, and neither is listed in
``dv/mutants/open.tsv`` any longer.

Each row's own build and test took the processor and wall-clock time below, measured with ``/usr/bin/time
-v`` around its ``dv/run.py`` call during ``dv/mutants/run.py -j 2 m43 ... m52``, with a compiler cache that
held only the unchanged suites, as in CI. The machine was shared with two layout runs. The build of m45 took
about as long as that of the unchanged default top (about 500 s of user time each), so almost none of its
objects came from the cache, while the build of m43, in the same module, took about 70 s.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - row
     - processor time (s)
     - wall-clock time (s)
   * - m43
     - 166
     - 200
   * - m44
     - 39
     - 47
   * - m45
     - 668
     - 811
   * - m46
     - 12
     - 18
   * - m47
     - 13
     - 16
   * - m48
     - 93
     - 104
   * - m49
     - 48
     - 57
   * - m50
     - 47
     - 58
   * - m51
     - 86
     - 96
   * - m52
     - 114
     - 119

The ten rows took 1,287 s of processor time together, m45 alone more than half of it. The figure of m46 is
from a second call with ``walk_ends_in_h`` in place, and the others from the first call, in which m46
survived. In the first call the unchanged suites took 659 s (``tests``, its build and both tests), 603 s
(``array``) and 27 s (``tb``) of processor time, and the whole call took 2,579 s of processor time and 28
minutes of wall-clock time. The proofs of the four proved rows take 2 to 6 s each.

The figures of m49 and m50 above are from their first test. With ``test_reset_checkpoint`` they were run again
by ``dv/mutants/run.py -j 2 m49 m50``, with a compiler cache that was empty at the start. The rows reported
33 s (m49) and 29 s (m50) of wall-clock time for their own build and test. The whole call, with the unchanged
array build and its test, took 471 s of processor time (446 s user and 25 s system, from ``/usr/bin/time -v``)
and 4 minutes 33 seconds of wall-clock time.

Map rows
~~~~~~~~

m55, m61 and m62 change values that the map stage overwrites before it reads them, so no test at its ports
can tell them from the original. Each is proved equivalent by a guarded step proof, whose arguments and
reason stand in ``dv/mutants/equivalent.tsv``.

.. list-table::
   :header-rows: 1
   :widths: 8 22 34 36

   * - row
     - line
     - change
     - proof
   * - m55
     - ``cln_map_ctx.v:531``
     - the fields of the second header beat load on any header beat and in every cycle after the first
       beat of a read
     - on ``cln_map``, the nine fields differ while a header read is pending after its first beat, with an
       invariant and the header read rule
   * - m61
     - ``cln_map_table.v:347``
     - ``map_best_q`` resets to all ones
     - on ``cln_map_table``, the best score of each entry differs while the best flag of that entry is 0
   * - m62
     - ``cln_map_ctx.v:371``
     - ``map_front_anchors_q`` resets to all ones
     - on ``cln_map``, the anchor count differs while the front context is idle

m62 needs only a guard on one register, but the table must stay in the proof. ``map_info_anchors`` carries
the count to the table in every cycle, and the table takes it only with ``map_info_valid``. With the table
cut out its inputs are compared, and the proof reports not proved.

m61 has a guard per entry (``--unread map_best_q/32 map_has_best_q/1=0``). The best score of an entry is
read only while its best flag is set, and the flag is set only together with a write of the score. The same
proof with a flag of 1 in the guard reports not proved.

m55 lets the nine fields of the second header beat (repeat limit, maximum gap and distance, the two chain
weights, minimum score and anchors, chain count and margin) differ while the header read is pending after
its first beat (``map_hdr_rsp_pend_q`` and ``map_hdr_beat_q`` set). Its invariant has five terms. A pending
header read is in the read state, the share divide runs and a lookup start waits only in the run state, a
waiting or running lookup belongs to a live lookup of the run state, and the lookup offers its done only
while busy. The proof also assumes that a header beat arrives only while the header read is pending and
that the first beat is not the last. This rule follows from the read DMA's interface, which answers only a
request it has taken and returns a request of 64 bytes as two beats of 32 bytes, the second marked last.
``header_beat_pending`` of ``cln_map_checker`` asserts it in every simulation of the map stage, but no proof
covers it. The proof reports not proved without the rule, with its first half only, and without any one of
the five terms of the invariant. With one more assertion, that no step out of a state with differing fields
takes a header beat, it reports that assertion failed, so the assumptions leave such steps possible.

The proofs took the processor and wall-clock time below, measured with ``/usr/bin/time`` around each
``equiv.py`` call.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - row
     - processor time (s)
     - wall-clock time (s)
   * - m55
     - 9.1
     - 11.7
   * - m61
     - 4.2
     - 5.4
   * - m62
     - 5.8
     - 7.9

``dv/mutants/run.py m55 m61 m62 -j 2`` reported the three rows proved equivalent in 13.9 s of wall-clock
time and 19.4 s of processor time. With ``header_beat_pending`` in place the map testbench passed its 11
tests (``dv/run.py map -j 2``), the default top passed ``test_map_reads``, ``test_map_short_reads``,
``test_map_read_errors``, ``test_map_back_to_back``, ``test_map_abort_phases``, ``test_map_reset_phases``,
``test_map_bad_headers`` and ``test_map_mixed_traffic``, and the checker's assertion, inverted on a copy of
the RTL, failed ``test_header_checks`` of the map testbench at the first header beat.

Regression runs
---------------

``make ci`` runs the model's self-tests (``make test-model``) on their own first, because one of them
(``test_speed``) is timed. It then runs ``make coverage``, ``make formal``, ``make mutants``, ``make
test-reduced``, ``make lint`` and ``make elab`` side by side under one ``make -j``, the longest first. Each of
them scales its own simulator builds and processes with ``JOBS`` (the core count by default), and the
simulations run at a lower priority (``nice -n 10``) than the proofs, whose time limits are in wall-clock
time. A stage that fails does not stop the others, and ``make ci`` fails when any of them fails. ``make test``
runs the model's self-tests and every suite of ``dv/run.py`` that does not set ``MANUAL``, one suite after
another and without coverage.

``make lint`` runs Verilator with ``-Wall`` and slang on the default build and the three reduced builds.
The port tables of :doc:`design` are kept by hand and are not checked against the RTL by any target.

The top-level tests run in up to eight simulator processes that share one build (``SHARDS`` in
``dv/tests/config.py``, capped by ``dv/run.py -j``). Each process writes its log to ``shard_N.log`` in the
suite's build folder (``build/cov/tests/`` under ``make coverage``, ``build/sim/tests/`` otherwise), and the
logs are printed in order when every process has ended.

``.ci/run`` installs the compiler cache from Debian's packages when it is missing, creates a Python 3.11
virtual environment in ``build/venv`` from ``dv/requirements.txt`` and calls ``make ci``. It needs Verilator
5.052, Yosys with slang, slang, SymbiYosys and Verible on the PATH. CI starts from a clean clone, so the
compiler cache starts empty. A run must finish within two hours on a machine of 2 cores, so its processor
time (user and system) must stay below 200 minutes.

The last full run of ``.ci/run`` started from a clean clone of the main line at 96abd92, with an empty home
directory, on a machine of 8 cores on which a layout run of ``cln_unpack`` (4 threads) and proof runs went
on at the same time. It passed in 49 minutes 47 seconds of wall-clock time and used 246.4 minutes of
processor time (14,244 s user and 543 s system, from ``/usr/bin/time -v bash .ci/run``), at a peak of 2.5
GB in one process. The model's self-tests passed, the 24 tasks of ``make formal`` passed, the three reduced
builds passed, and ``make coverage`` passed with 128 top-level tests (127 passing and
``test_job_switch_after_stop`` failing as listed) and the unit testbenches, at 99.6% of lines and 99.7% of
branches with 17 of 17 cover points hit. ``make lint`` and ``make elab`` passed. ``make mutants`` passed with
every row of the table (62 rows: 41 killed, 19 proved equivalent, 2 waived, 0 open, 0 failed, 21 of 21
proofs proved). A second run of the same commit, with only one proof run beside it, passed in 37 minutes
58 seconds and used 241.1 minutes of processor time (13,916 s user and 553 s system). Only the documents
changed on the main line after 96abd92.

Synthesis and layout
--------------------

``make pnr`` takes the units of one engine through the OpenROAD flow on ASAP7 (``syn/pnr/``), each as the
design's top: ``cln_unpack``, ``cln_band``, ``cln_array``, ``cln_term``, ``cln_ckpt`` and ``cln_tb``.
``syn/pnr/config.mk`` reads each unit's parameters from ``cln_engine`` and the shared definitions at the
unit's layout size (16 cells, 4 for the array) and gives every unit and size its own flow variant, so units
run side by side. ``make pnr-unit UNIT=<unit>`` runs one unit, and ``UNIT=cln_engine`` the whole engine, as
``make synth-engine`` synthesizes it. The constraints time every port for setup and hold against a virtual
clock that stands for the neighbouring registers on the same clock tree, with the unit's own shortest BC
insertion delay as its source latency. ``make pnr`` ends with ``make pnr-report`` (``syn/pnr/report.tcl``),
which prints for every unit its cells, area, clock insertion delays, hold buffers, worst setup and hold
slack per corner, the router's violations and the unrouted nets, and fails on a miss or a missing report.

``make synth`` takes the whole ``cln_top`` through the flow's synthesis (``syn/synth/``) and then times the
netlist before placement at 2,080 ps in the slow corner (``make synth-timing``), writing ``1_3_timing.rpt``
and ``1_3_timing_units.rpt`` under ``build/synth/reports/``. The synthesis is hierarchical, and identical
module copies are merged before it (``syn/synth/merge_modules.py``), so ABC maps one array cell and one
engine instead of the flattened top. ``SYNTH_ENGINES`` and ``SYNTH_CELLS`` select a reduced top. None of
these targets is part of CI.

With the two-piece gap model and ``SYNTH_CORES=2``, the synthesis steps of ``make synth`` take about 21
minutes, 17 minutes 45 seconds of them in Yosys with a peak of 1.1 GB. Writing the netlist database takes
2 minutes 42 seconds and 7.0 GB. ``make synth-timing`` takes 9 minutes 4 seconds with a peak of 10.7 GB,
so it must run where 11 GB is free. It reads the WC libraries only, because it reports setup at WC alone
and the BC scene would not fit in that memory.

Synthesized top
~~~~~~~~~~~~~~~

``make synth-timing`` times the synthesized netlist with an ideal clock, no wire parasitics and no buffer
trees other than those ABC builds inside each module. The paths that start at the reset synchronizer are
reported on their own, because the synchronized reset is still one net.

The cell loop is reported on its own as well. Its paths start at the state registers of an array cell
(``pe_h_q``, ``pe_i_q``, ``pe_d_q``, ``pe_i2_q``, ``pe_d2_q``, ``pe_diag_q``, ``pe_src_h_q``, their valid bits
and the small and source class bits) and end at the registers that the selection writes in the same cell or
a neighbour (``pe_h_q``, ``pe_i_q``, ``pe_d_q``, ``pe_i2_q``, ``pe_d2_q``, their valid bits and ``pe_ptr_q``).
These paths are searched in engine 0 only, because a search restricted by its start points keeps its own
arrival times over the whole fanout and would not fit in memory for all four engines. The depth counts the
combinational cells of the path, buffers and inverters included. The unit table below does not show the
cell loop, because the worst path to every cell register starts at the lane stream or the array's control
copies.

The figures below are from ``1_3_timing.rpt`` of ``make synth-timing`` on the RTL that ships, run with
``SYNTH_CORES=2`` beside two layout runs. ``make synth`` took 25 minutes 34 seconds and 11.7 GB at most,
16 minutes 32 seconds of it in Yosys.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - instances, macros
     - 3,130,990, 319
   * - area before placement
     - 546,325 µm²
   * - worst setup slack at WC, reset release left out
     - +6.7 ps, none of 369,194 endpoints failing, from ``u_band/u_step/tb_row_first`` to the move bits of
       the traceback store (``store_move_q``)
   * - worst setup slack of a path that ends in the map stage
     - +605.3 ps, from the CIGAR FIFO of a walker (``u_cig_fifo.fifo_rd_ptr[0]``) to
       ``u_map.u_table/map_state_q[9]``
   * - worst setup slack of the reset release paths
     - -122,159.9 ps, through one unbuffered net of 22,266 loads
   * - worst setup slack of the cell loop
     - +854.3 ps, 26 cells, from ``g_cell[59].u_pe/pe_h_q[1]`` to ``g_cell[58].u_pe/pe_h_q[7]``

The worst path takes 1,054 ps in one XNOR2x1 cell of the store that drives 38 loads and 163.5 fF with a
slew of 2,256 ps, because the netlist has no buffer trees other than those ABC builds. The run before it,
on the RTL before the dispatcher's store of waiting jobs, the lanes' read counts, the writer's held releases
and the split of the seeder and the chainer into parts, gave +165.9 ps at WC and +491.8 ps into the map
stage.

An earlier run, on the map stage without the writer's completion queue, missed by 53.7 ps at 19
endpoints. Its worst path ran from the dispatcher's job table through ``disp_cpl_valid``, the writer's
intake arbiter and ``wr_cpl_ready`` back into the dispatcher and on to the pin counters of the profile
store (``prof_pins``), and the worst path into the map stage (+78.0 ps) took the same loop to
``map_minimizers_q`` of the map table. The writer now queues the dispatcher's completions in two entries and
drives ``wr_cpl_ready`` from the queue's count alone.

An earlier run on the two-piece RTL failed by 48.3 ps at 640 move bits of the traceback store
(``store_move_q``), reached from ``tb_row_two`` of the band step. The model bit selected the word index of
the stored row, and one bit of that index was driven by one OAI21x1 cell into 35 loads and 161.9 fF with
a slew of 2,241 ps. The store now counts its rows in words, a two-piece row or a single-piece pair to a
word, so the model bit no longer reaches the write address or the move bits' index.

The table lists the twenty worst pairs of start and end unit with the worst path of each, from
``1_3_timing_units.rpt`` of ``make synth-timing``. The endpoint count covers every endpoint of the pair,
met or not. The four engines share one netlist, and a path inside one engine is named in engine 0
(``g_engine[0].u_engine``). Every name is given without the cell suffix.

.. list-table::
   :header-rows: 1
   :widths: 17 17 9 24 24 9

   * - start unit
     - end unit
     - endpoints
     - start point
     - end point
     - slack (ps)
   * - u_engine/u_band/u_step
     - u_engine/u_tb/u_store
     - 5,140
     - ``g_engine[0].u_engine.u_band/u_step/tb_row_first``
     - ``g_engine[0].u_engine.g_tb.u_tb.u_store/store_move_q[221]``
     - +6.7
   * - u_engine/u_unpack/u_stream
     - u_engine/u_unpack/u_lead/u_qstart/u_win
     - 196
     - ``g_engine[0].u_engine.u_unpack/u_stream/t_ptr_q``
     - ``g_engine[0].u_engine.u_unpack/u_lead/u_qstart/u_win/rd_chunk_q[8]``
     - +253.3
   * - u_engine/u_unpack/u_stream
     - u_engine/u_array/u_pe
     - 139,836
     - ``g_engine[0].u_engine.u_unpack/u_stream/t_ptr_q``
     - ``g_engine[0].u_engine.u_array/g_cell[0].u_pe/pe_diag_q[8]``
     - +267.4
   * - u_engine/u_unpack/u_stream
     - u_engine/u_unpack/u_ctx
     - 288
     - ``g_engine[0].u_engine.u_unpack/u_stream/t_ptr_q``
     - ``g_engine[0].u_engine.u_unpack/u_ctx/ctx_q_first_q[1][14]``
     - +308.8
   * - u_engine/u_unpack/u_stream
     - u_engine/u_unpack/u_stream/u_qwin
     - 244
     - ``g_engine[0].u_engine.u_unpack/u_stream/t_ptr_q``
     - ``g_engine[0].u_engine.u_unpack/u_stream/u_qwin/rd_chunk_q[7]``
     - +329.5
   * - u_engine/u_unpack/u_stream
     - u_engine/u_unpack/u_lead/u_qstart/u_win/u_ram
     - 1,028
     - ``g_engine[0].u_engine.u_unpack/u_stream/t_ptr_q``
     - ``g_engine[0].u_engine.u_unpack/u_lead/u_qstart/u_win/u_ram/rd_data[100]``
     - +337.6
   * - u_engine/u_term/u_tree
     - u_engine/u_band/u_step
     - 340
     - ``g_engine[0].u_engine.u_term/u_tree/t1_node_q[333]``
     - ``g_engine[0].u_engine.u_band/u_step/cj_next_hi_q[17]``
     - +339.5
   * - u_regs
     - u_regs
     - 2,262
     - ``u_regs/regs_w_full_q``
     - ``u_regs/regs_w_data_q[22]``
     - +381.8
   * - u_engine/u_unpack/u_lead
     - u_engine/u_array/u_pe
     - 288
     - ``g_engine[0].u_engine.u_unpack/u_lead/qs_left_q[3]``
     - ``g_engine[0].u_engine.u_array/g_cell[63].u_pe/pe_diag_q[8]``
     - +383.9
   * - u_engine/u_unpack/u_stream
     - u_engine/u_unpack/u_stream/u_qwin/u_ram
     - 4
     - ``g_engine[0].u_engine.u_unpack/u_stream/t_ptr_q``
     - ``g_engine[0].u_engine.u_unpack/u_stream/u_qwin/u_ram/g_macro.g_tail.tail_rd_data``
     - +436.3
   * - u_engine/u_unpack/u_stream
     - u_engine/u_unpack/u_stream/u_qwin/u_ram/u_regfile
     - 16
     - ``g_engine[0].u_engine.u_unpack/u_stream/t_ptr_q``
     - ``g_engine[0].u_engine.u_unpack/u_stream/u_qwin/u_ram/g_macro.g_tile[0].g_64.u_regfile/ren_in``
     - +524.4
   * - u_prof
     - u_disp/u_arb
     - 224
     - ``u_prof/commit_state_q[1]``
     - ``u_disp.u_arb/g_queue[2].disp_inflight[5]``
     - +532.1
   * - u_engine/u_unpack/u_ctx
     - u_engine/u_band
     - 856
     - ``g_engine[0].u_engine.u_unpack/u_ctx/ctx_qlen_q[0][4]``
     - ``g_engine[0].u_engine.u_band/nj_bound_q[22]``
     - +535.3
   * - u_engine/u_unpack/u_fetch
     - u_engine/u_unpack/u_fetch
     - 1,396
     - ``g_engine[1].u_engine.u_unpack/u_fetch/eng_rdma_req_len[4]``
     - ``g_engine[1].u_engine.u_unpack/u_fetch/addr_hi_q[0][49]``
     - +580.7
   * - u_engine/u_tb/u_walk/u_cig_fifo
     - u_map/u_table
     - 25
     - ``g_engine[3].u_engine.g_tb.u_tb.u_walk/u_cig_fifo.fifo_rd_ptr[0]``
     - ``u_map.u_table/map_state_q[9]``
     - +605.3
   * - u_disp/u_alloc
     - u_wr
     - 581
     - ``u_disp.u_alloc/disp_tag_squash_q[21]``
     - ``u_wr/wr_pend_q[28]``
     - +608.0
   * - u_engine/u_tb/u_walk/u_cig_fifo
     - u_wr
     - 156
     - ``g_engine[3].u_engine.g_tb.u_tb.u_walk/u_cig_fifo.fifo_rd_ptr[0]``
     - ``u_wr/wr_spans_s1[0]``
     - +608.4
   * - u_engine/u_tb/u_walk/u_cig_fifo
     - u_engine/u_unpack/u_ctx
     - 8
     - ``g_engine[3].u_engine.g_tb.u_tb.u_walk/u_cig_fifo.fifo_rd_ptr[0]``
     - ``g_engine[1].u_engine.u_unpack/u_ctx/ctx_stop_q[0]``
     - +612.3
   * - u_engine/u_array
     - u_engine/u_array/u_pe
     - 13,488
     - ``g_engine[0].u_engine.u_array/g_copy[1].first_q``
     - ``g_engine[0].u_engine.u_array/g_cell[10].u_pe/pe_h_q[1]``
     - +628.8
   * - u_rdma/u_seq/u_queue
     - u_rdma
     - 39
     - ``u_rdma/u_seq/g_client[0].g_shallow.u_queue.fifo_rd_ptr[0]``
     - ``u_rdma/rdma_free_q[30]``
     - +634.7

Measured figures
----------------

The README gives the main figures. The table below lists every figure that the simulation and proof targets
measured, each with the target that measured it. Simulation figures come from Verilator at the default
build (four engines of 64 cells). The layout figures follow under Layout runs.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - by
   * - doorbell to completion write, score-only 64 x 64 global DNA job, idle engines, 100-cycle memory latency
     - 500 cycles or fewer
     - 417 cycles
     - ``make test`` (``test_latency``)
   * - throughput, 400 semi-global 250 x 400 CIGAR jobs, adaptive band of 64, 200-cycle latency, 10% backpressure on every channel
     - 80% of peak
     - 87.8% (15,001,600 cell updates in 66,768 cycles)
     - ``make test`` (``test_throughput``)
   * - throughput, the same workload with a two-piece profile (second piece open 24, extend 1), every job spanning two tiles of 512 steps
     - about 45% of peak (budget), reported beside the single-piece target
     - 83.3% (15,001,600 cell updates in 70,344 cycles), job switch 44 cycles on all 396 switches, 92.3% of each engine's cycles stepping
     - ``make test`` (``test_throughput_two_piece``)
   * - read DMA output rate, one client, byte offsets 0, 5 and 31
     - 
     - above 0.99 beats per cycle (asserted)
     - ``make test`` (``rdma.test_throughput``)
   * - traceback walker rate, result taken to result offered, runs of 511 M, 1,016 I and 1,016 D
     - close to 2 moves per cycle
     - 1.94, 1.97 and 1.97 moves per cycle (1.9 asserted)
     - ``make test`` (``tb.test_walker_rate``)
   * - traceback walker rate on two-piece jobs, result taken to result offered, a diagonal run of 255 moves and an insertion or deletion run of 509
     - 1 move per cycle, 2 for gap moves
     - 0.97 moves per cycle (255 moves in 262 cycles, of which 7 start and end the walk, as for single-piece walks) and 1.94
     - ``make test`` (``tb.test_two_piece_rate``)
   * - backward pass of tiled CIGAR jobs, last row of one recomputed tile of 1,024 steps to the last row of the next, 100-cycle read latency
     - 
     - median 1,358 cycles over 38 intervals (1,202 to 8,890, the longest with a group refill)
     - ``make test`` (``test_tiled_cigar``)
   * - backward pass of two-piece global CIGAR jobs of 6 to 16 tiles, the same interval over tiles of 512 steps
     - 
     - median 734.5 cycles over 48 intervals (695 to 859)
     - ``make test`` (``test_two_piece_backward_rate``)
   * - job switch, back-to-back semi-global 250 x 400 score-only jobs, last step to the next job's step 0
     - a few cycles
     - 1 cycle on all 28 switches
     - ``make test`` (``test_job_switch``)
   * - job switch in the throughput run, CIGAR jobs, last step to the next job's step 0 on the same engine
     - a few cycles
     - 9 cycles on all 396 switches
     - ``make test`` (``test_throughput``)
   * - share of the throughput run's cycles per engine: stepping, waiting for the walker, waiting for main stream data, other (the start band among them), idle
     - 
     - 97.2%, 1.0%, 0.0%, 1.1 to 1.4%, 0.4 to 0.7% on each engine
     - ``make test`` (``test_throughput``)
   * - job switch after a Z-drop stop, same jobs, stop to the next job's step 0
     - a few cycles
     - 1 to 36 cycles, median 11, 9 of 28 switches in 1 cycle
     - ``make test`` (``test_job_switch_after_stop``, known issue)
   * - queue abort, request to the engine's result for its running job, in the forward pass of 20,000 x 20,000 score-only and 3,000 x 3,000 CIGAR jobs and in a held walk of 1,018 steps
     - 64 cycles
     - 14, 14 and 10 cycles (asserted)
     - ``make test`` (``test_abort_running``)
   * - queue abort, request to the last ```ABORTED``` completion of the running jobs, same rounds, 100-cycle write latency
     - not specified
     - 29, 29 and 120 cycles (the walk round waits for the responses of CIGAR writes issued before the abort)
     - ``make test`` (``test_abort_running``)
   * - queue abort and queue reset of a tiled CIGAR job in its forward pass, its backward pass and the group refill of a 33-tile job, request to the engine's result
     - 64 cycles
     - 14, 8 and 8 cycles for both (asserted)
     - ``make test`` (``test_abort_tiled``, ``test_reset_tiled``)
   * - park in the backward pass while tile 0 of a 3-tile CIGAR job, tiles 1 and 2 of 4-tile jobs and the group refill of a 33-tile job recompute, running job's result taken to the end of the ``ENG_STATUS`` read that shows the park
     - 32 cycles
     - 8, 19, 4 and 13 cycles (asserted on the cycle each read was issued)
     - ``make test`` (``test_park_backward_pass``)
   * - park written 2 to 46 cycles after the last forward step of 2-tile CIGAR jobs, before the first recomputed item, same figure
     - 32 cycles
     - 3 to 20 cycles (asserted)
     - ``make test`` (``test_park_at_rewind``)
   * - queue abort and queue reset written 2 to 46 cycles after the last forward step of 2-tile CIGAR jobs, request to the engine's result
     - 64 cycles
     - 8 to 14 cycles for the abort and 8 or 9 for the reset, with no read of the job's sequences later than 64 cycles after the request (asserted)
     - ``make test`` (``test_abort_at_rewind``, ``test_reset_at_rewind``)
   * - queue reset to acknowledge, by the stage of the queue's jobs (descriptor read, waiting, bound, running, tracing, CIGAR writes, completion write)
     - not specified
     - 3,028, 25, 25, 25, 130, 3,007 and 3,007 cycles
     - ``make test`` (``test_queue_reset_every_stage``)
   * - profile commits and park and unpark cycles under full traffic, 1,543 jobs
     - 200 commits and 50 park cycles, no job lost, duplicated or scored with the wrong generation, each park within the longest running job's remaining cycles plus 32
     - 200 commits (137 done, 32 busy, 31 rejected), 50 parks, every completion checked against the model with its generation, longest park 1,851 cycles against its bound of 2,420, closest to its bound 296 of 314 cycles
     - ``make test`` (``test_reconfiguration``)
   * - jobs in flight with every engine parked, 40 jobs on one queue
     - 19, as the specification states
     - 19
     - ``make test`` (``test_parked_queue_in_flight``)
   * - park of an engine while a bound job's start band and lead reads are in flight, 200-cycle read latency, 10% backpressure, 30 parks
     - every job matches the model
     - 16 parks met reads in flight, 24 handed-back jobs read their sequences again, every job matched the model
     - ``make test`` (``test_park_handback_reads_in_flight``)
   * - RTL lines and branches hit, cover points hit
     - 90%, every point
     - lines 99.6%, branches 99.7%, 17 of 17, in the last CI run
     - ``make coverage``
   * - wall-clock time of ``.ci/run`` from a clean clone with an empty home directory, 8 cores
     - about 30 minutes
     - 37 minutes 58 seconds beside one proof run
     - ``make ci`` (``/usr/bin/time -v bash .ci/run``)
   * - processor time (user and system) of the same run
     - under 200 minutes
     - 241.1 minutes beside one proof run (missed)
     - ``make ci`` (``/usr/bin/time -v bash .ci/run``)
   * - rows of the mutant table (62), each on the top or testbench of its suite
     - killed, proved equivalent or waived (two at most)
     - 41 killed, 19 proved equivalent (m07, m16, m17, m18, m19, m21, m25, m33, m38, m40, m43, m45, m48, m51, m55, m56, m59, m61 and m62, each proof run by the target and the row not simulated), 2 waived (m31 and m41, each with its check or proof run by the target)
     - ``make mutants``
   * - tasks of ``make formal``, the proof and the cover task of each of the 12 harnesses
     - every task passes
     - all 24 tasks pass in the last CI run
     - ``make formal``
   * - synthesized netlist, one engine of 64 cells (739,009 standard cells, arrays of the RAM wrappers behavioural), Icarus from an all-x start, on the RTL that ships
     - control outputs known from reset release, ``test_latency`` passes
     - both pass, control outputs known at every falling edge of the 256 cycles after release, 417 cycles from doorbell to completion, in 11 minutes 53 seconds and 8.8 GB at most
     - ``make gls``

Layout runs
-----------

The whole engine of 16 cells (about 209,000 cells after synthesis) never finished detailed routing, so
``make pnr`` lays the engine out unit by unit, each unit as the design's top with the parameters that
``cln_engine`` gives it at 16 cells, from one config (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/constraint.sdc``). The array is laid out at 4 cells. Every port of a unit is timed with maximum
and minimum delays against a virtual clock that stands for the neighbouring registers. Its source latency is
the shortest BC insertion delay that clock tree synthesis gives the unit's own registers, and the inputs'
minimum delay is lowered by a hold guard band, the gap between that value and the shortest BC insertion
delay of the unit's last routed tree. The clock period is 2,080 ps and every slack has a target of 0 ps or
more.

The unpacker and the checkpoint store repair hold with up to 40% of their instances as buffers, against the
flow's 20%, because the guard band on their wide inputs needs more (``syn/pnr/hold_repair.tcl``). Routing
shortens the unpacker's tree after its last hold repair by about 46 ps more than the repair saw, so its
registers launch the outputs earlier than the repair assumed while the neighbour's capture stays on the
virtual clock. Its outputs are therefore repaired with a hold uncertainty of 60 ps on the virtual clock,
which is removed before each stage writes its constraints, so the reports time them at 0 ps.

The table gives the figures of ``make pnr-unit`` and ``make pnr-report`` on the engine RTL that ships, and
every unit meets every figure. The band, array and termination unit were laid out on the release 1.1 RTL,
whose engine units other than the lane are unchanged since. The traceback unit was laid out again with the
guard band of its release 1.1 tree (160 against 116.0 ps, so 44 ps), and its new tree has 116.9 ps at BC,
within that band. The checkpoint store takes the full gap of its release 1.0 tree (58 ps), and its new
tree's gap (167 against 119.6 ps) is within it. The unpacker's neighbour latency is 217 ps, the shortest BC
insertion delay at clock tree synthesis of its layout on this RTL, and its guard band is the gap to its
routed tree of that layout (130.0 ps), so 87 ps. Its new tree starts at 130.5 ps.

.. list-table::
   :header-rows: 1

   * - unit (cells)
     - size
     - setup WC, BC
     - hold WC, BC
     - DRC, unrouted
     - hold buffers, BC insertion delay
   * - ``cln_band`` (16)
     - 9,587 cells, 1,128 µm²
     - +99.04, +500.23 ps
     - +19.41, +19.01 ps
     - 0, 0
     - 238, 62.8 to 80.5 ps
   * - ``cln_array`` (4)
     - 33,902 cells, 4,101 µm²
     - +1.44, +708.49 ps
     - +41.52, +7.99 ps
     - 0, 0
     - 3,651, 104.0 to 144.6 ps
   * - ``cln_term`` (16)
     - 15,476 cells, 2,248 µm²
     - +278.68, +771.41 ps
     - +38.06, +20.78 ps
     - 0, 0
     - 754, 83.1 to 102.2 ps
   * - ``cln_ckpt`` (16)
     - 17,332 cells, 4,767 µm²
     - +648.60, +945.61 ps
     - +49.58, +4.50 ps
     - 0, 0
     - 4,868, 119.6 to 146.4 ps
   * - ``cln_tb`` (16)
     - 25,639 cells, 5,394 µm²
     - +91.70, +937.90 ps
     - +68.16, +24.78 ps
     - 0, 0
     - 2,134, 116.9 to 196.6 ps
   * - ``cln_unpack`` (16)
     - 39,823 cells, 7,848 µm²
     - +338.50, +614.55 ps
     - +75.24, +9.63 ps
     - 0, 0
     - 7,679, 130.5 to 218.9 ps

The traceback unit's run took 36 minutes on 4 cores, 26 minutes of it in detailed routing at a peak of
9.5 GB. The guard band of the termination unit (29 ps) is 2.9 ps short of the gap of its routed tree (115
against 83.1 ps), which its BC hold slack of 20.78 ps covers. The array keeps the band of its release 1.0
tree (58 ps), wider than the gap of its release 1.1 tree (47 ps).

The checkpoint store's run took 55 minutes on 2 cores, its detailed routing at a peak of 7.3 GB, and
the unpacker's 80 minutes on 4 cores, 56 minutes of it in detailed routing at a peak of 13.5 GB. Both ran
beside each other and beside ``make synth``. The first detailed routing of the checkpoint store was stopped
to leave memory to the unpacker and was run again from its global route.

The unpacker took three runs on this RTL. With half its earlier gap as guard band (101 ps) it missed hold at
BC by 43.06 ps, and with the gap of that run's tree (144 ps) and the higher buffer limit by 46.27 ps. The
second miss was on its outputs alone (793 endpoints), and the endpoints of the first were not kept. The
neighbour latency of 269 ps came from an earlier RTL, while clock tree synthesis on this RTL gives 217.4 ps,
and routing had shortened the tree after the repair that followed global routing. The third run took the new neighbour
latency, its guard band and the output margin above. Before these runs the checkpoint store's clock tree
synthesis stopped at the flow's buffer limit (RSZ-0060) in three runs, with hold margins of 30 and 15 ps
and guard bands of 58 and 29 ps, and the unpacker's with the full guard band of 203 ps of an earlier RTL.

Earlier runs of the units, the whole engine and the full top:

.. list-table::
   :header-rows: 1

   * - run
     - result
     - by
   * - units on the release 1.0 RTL, before the two-piece gap model and the lane's cuts
     - ``cln_band`` 8,780 cells, setup +199.57 and +543.90 ps, hold +15.30 and +32.61 ps. ``cln_term``
       15,134 cells, setup +285.56 and +766.89 ps, hold +38.04 and +21.03 ps. ``cln_tb`` 18,926 cells, setup
       +90.74 and +946.53 ps, hold +54.86 and +9.27 ps. ``cln_array`` (4 cells) 23,355 cells, setup +120.65
       and +721.91 ps, hold +27.63 and +18.80 ps. ``cln_ckpt`` 10,862 cells, hold at BC −3.73 ps, and
       −0.40 ps (its best figure) with hold repaired to a 10 ps margin, failing on two write data inputs of
       its RAM macro, which has a 50 ps hold time. ``cln_unpack`` 63,292 cells, stopped after clock tree
       synthesis with 11,505 hold buffers at a neighbour latency of 100 ps, and at 269 ps missed BC hold by
       85.18 ps after global routing, its detailed routing stopped at 18.6 GB. Every routed unit had 0 DRC
       and 0 unrouted nets
     - ``make pnr-unit``
   * - whole engine of 16 cells, release 1.0 RTL, neighbour latency 455 ps
     - setup +29.89 ps (WC) after detailed placement and +9.73 ps after clock tree synthesis (minimum period 2,070.27 ps), no hold violation (BC and WC) after 14,897 hold buffers, setup +0.87 ps after global routing (minimum period 2,079.13 ps) with one hold violation counted, detailed routing not finished in two runs
     - ``make pnr-unit UNIT=cln_engine``, placement, CTS and global route stages
   * - full top (four engines of 64 cells), release 1.0 RTL
     - 2,332,292 instances, 410,482 µm² before placement with 217 macros, setup +88.5 ps (WC) with none of 310,942 endpoints failing when the reset release is left out, and -65,059.6 ps on the reset release paths, one unbuffered net of 11,999 loads (known issue)
     - ``make synth``
   * - full top (four engines of 64 cells), two-piece RTL with the kept tile
     - 2,872,559 instances, 484,213 µm² before placement with 221 macros, setup +84.1 ps (WC) with none of 325,709 endpoints failing when the reset release is left out, the cell loop +804.2 ps over 24 cells, and −69,702.2 ps on the reset release paths, one unbuffered net of 12,823 loads (known issue). An earlier run failed by 48.3 ps from the band to the traceback store, which now counts its rows in words
     - ``make synth`` (timing by ``make synth-timing``)
   * - full top (four engines of 64 cells), RTL with the map stage
     - 3,245,710 instances, 557,698 µm² before placement with 318 macros, setup −53.7 ps (WC) with 19 of 372,161 endpoints failing, on the loop from the dispatcher's completion handshake through the writer's intake arbiter into the pin counters
     - ``make synth``
   * - full top (four engines of 64 cells), RTL with the map stage and the writer's completion queue
     - 3,122,134 instances, 545,535 µm² before placement with 319 macros, setup +165.9 ps (WC) with none of 368,285 endpoints failing when the reset release is left out, +491.8 ps on the worst path that ends in the map stage, the cell loop +854.3 ps over 26 cells, and −116,305.2 ps on the reset release paths, one unbuffered net of 21,211 loads (known issue)
     - ``make synth`` (timing by ``make synth-timing``)


Map stage parts
~~~~~~~~~~~~~~~

``make pnr-map`` lays out the parts of the map stage with the same config and constraint file. The stage as
a whole is far past 40,000 cells, and so were the seeder and the chainer at 34,412 and 50,754 generic Yosys
cells, because the flow's synthesis gives 1.6 to 2.0 times the generic count of a part. Both were split into parts that are laid out on their own: the seeder into
``cln_map_seed_fetch``, ``cln_map_seed_hash`` and ``cln_map_seed_window``, the chainer into
``cln_map_chain_ctrl`` and two instances of ``cln_map_chain_score`` (laid out once, with lanes 0 to 7). The
picker shrank from 49,271 to 7,904 generic cells when its mark array moved into a register file and is laid
out whole. The map table
counts 41,575 cells after synthesis and is laid out whole. ``cln_map_route`` is left out, because its 1,016
ports do not fit the die's edge at 40% utilization, and it holds a single register.

Each part's neighbour latency is the shortest BC insertion delay of its own tree at clock tree synthesis,
measured by a run of the flow up to that stage (``make ... cts`` in the unit's run folder and a
``report_clock_latency`` of ``4_cts.odb``): table 107, contexts 59, lookup 75, sort 67, picker 79, seeder
parts 67, 60 and 91, chainer parts 76 and 68 ps. The first layouts of the lookup and the sort used a common
value of 150 ps. The sort then missed hold at BC by 17.34 ps on its outputs (``sort_wr_data``), because its
routed tree (81.4 ps at BC) was far shorter than 150 ps, and the lookup met every figure (25,604 cells,
3,705 µm², setup +439.69 and +653.13 ps, hold +49.53 and +2.16 ps). Unlike the engine's units, the routed
trees of both came out longer than at clock tree synthesis (81.4 against 67.7 ps and 101.4 against 75.3
ps), which delays the unit's own capture against a neighbour on the virtual clock, so the inputs of the
parts take a hold guard band of 30 ps. On the contexts (guard bands 30, 10 and 0 ps) and the lookup (30 ps)
the hold repair at clock tree synthesis stopped at the flow's buffer limit (RSZ-0060), so they take none.

The detailed routing of the map table was stopped by the machine's memory at 14.8 GB, 80% through with
6,288 violations and their count rising, and the first detailed routing of ``cln_map_seed_window`` at 10.1
GB, while a run of ``.ci/run`` shared the machine. The seeder window's routing was run again from its
global route. The table's was not run again.

The seeder window's second routing finished with no violation and met every figure (29,566 cells, setup
+318.15 and +596.78 ps, hold +62.79 and +25.58 ps). The chainer's scoring part met every figure as well. The lookup's
layout with no guard band was stopped before it finished, to leave the machine to CI, so the lookup's only
routed figure is that of its first layout with 150 ps, on the RTL before its shared burst
count. The README's layout table gives the figures of every part that finished.

The layout flow and the worst path between each pair of units of the synthesized top are described in the
Synthesis and layout section of doc/verification.rst.

Known issues in detail
----------------------

The README lists each known issue in one line. The longer account of each follows.

Each line is a target that is missed, a test that fails, a check that is not met or a weakness that is
known. None of them corrupts data or hangs the block, as far as the tests and proofs listed here show.

- The abort, queue reset and commit tests of map jobs see at the ports only that a job is in the back
  context, between the header requests of the two jobs behind it. Whether a strike meets the sort, the
  chaining or the selection follows from the cycle counts that :doc:`design` gives for the sort and the
  chainer and from the span measured before the rounds, so a change of those counts can move a strike into
  a neighbouring part without failing the test.
- A semi-global job keeps the tile in which its last query row enters the band, where its result cell
  most often lies. A result in a later tile is recomputed from its own tile, as before, so such jobs gain
  nothing from the kept tile.
- The traceback testbench imitates the kept tile by stopping the forward rows after a chosen tile. Which
  tile the band keeps is checked at the top level only (``test_recompute_rows``, the two-piece tests and the
  band checker's ``kept_tile_is_last``), and the testbench has no kept tile that opens a group, no kill or
  read error in a kept tile's walk and no stop during a recompute.
- The equivalence proof of m18 takes 1,035 to 1,504 s of its 1,800 s limit on a loaded machine (`make
  mutants`), because the cell carries the second gap piece.
- The unpacker meets hold at BC only through an output margin that is fitted to the tree shrink of one run
  (46 ps against a margin of 60 ps), and its BC hold slack is 9.63 ps. The whole engine, laid out twice on
  the release 1.0 RTL, never finished detailed routing.
- Each unit's hold guard band is taken from its last routed tree, so a layout whose new tree comes out
  shorter again is not covered by its own band. The termination unit's band is 2.9 ps short of its tree's
  gap, within its BC hold slack.
- ``.ci/run`` used 241.1 minutes of processor time in its last run (``make ci``, one proof run beside it),
  past its limit of 200 minutes, and 246.4 minutes beside a layout run. The run of the previous landing,
  without the three stop tests added since, used 192.4 minutes beside a layout run.
- The synthesized full top is timed only before placement (``make synth``), with an ideal clock and no wire
  parasitics, and the synchronized reset is one net of about 22,300 loads there, so its release paths are
  reported apart and fail until placement buffers them. Whether the full top meets 480 MHz is open until it
  is placed.
- After a job that stops early (Z-drop or rejection), the next job's step 0 comes 1 to 36 cycles after the
  stop in ``test_job_switch_after_stop`` (median 11, ``make test``). The next job is bound only when the job
  before the stopped one leaves the lane, and at a read latency of 200 its start band returns about 250
  cycles later. The shadow then takes about one item per cycle over both streams, because the array has one
  row input and one symbol input for the running job and the shadow, so a job that stops within about 66
  cycles of that return leaves the rest of the start band to be taken after the stop. The test fails and is
  listed in ``KNOWN_FAIL``. It is left because a second array input per stream would widen the cell's load
  path, and the throughput target is met.
- Between CIGAR jobs the next job's step 0 comes 9 cycles after the last step (``make test``,
  ``test_throughput``), because the band waits for the previous job's result to reach the traceback unit
  before it starts a job at the other store end (``tb_start_ok``). Score-only jobs switch in 1 cycle
  (``test_job_switch``). It is left because the throughput run meets its target with it.
- The backward pass takes a median of 1,358 cycles per tile of 1,024 steps at a read latency of 100 cycles
  (``make test``, ``test_tiled_cigar``), and 734.5 per two-piece tile of 512 steps
  (``test_two_piece_backward_rate``). Besides the steps, 64 cycles of fill and 3 of load, restore and
  rewind, about 250 cycles of a single-piece tile go to the lane's refetch of the tile's start band, whose
  fourth chunk read waits until the lane's reads in flight leave room within the 8 burst slots of its read
  client. No target is set for it.
- Reads of a job that a park hands back which are still in flight arrive at the old engine's lane and are
  dropped there, so the job's sequences are read twice. ``test_park_handback_reads_in_flight`` shows that they
  never reach a later job on that engine.
- The read DMA's 32 reorder slots are shared by every client, so under load from the other engines a lane's
  read issued before a kill can still reach ``m_axi`` more than 64 cycles after the request. No test covers it.
- Mutants m41 and m31 are waived in ``dv/mutants/waivers.tsv``, the two waivers that the table allows. m41 is
  proved to leave the backward pass unchanged only while every restored checkpoint lies above the query
  end. ``dv/formal/cln_band_rows.sby`` proves that rule on the band, and the rules it assumes are proved by
  other proofs except two, which are asserted in simulation only: an engine ends a job only after the band
  has taken it, on which the band width rule rests (``width_in_range``), and the traceback unit starts its
  walk on a step that the forward pass took (``walk_on_forward_step``). The profile store's part of the width
  rule is proved at two engines, and the step from the dispatcher's pins to the engine's hold of a job is a
  written argument over three proofs, one of them bounded at 22 steps. m31 does not build, because at the
  last level of the profile store's minimum tree it names a generate block that does not exist, so no test
  or proof can judge its fault. Its waiver is backed by a check that slang stops on it at the changed line
  alone.
- m38 is proved equivalent at the default ``ROW_W`` of 256 only. In the build without protein (``ROW_W`` 40) it
  changes the substitution score of symbol codes 5 to 31, which DNA jobs do not use, but no proof or test
  shows that no such code reaches a cell there, and the mutant rows run on the default build only.
- The equivalence proof of m18 (``equiv.py --step --top cln_engine``) lets the cell's ``pe_diag_v_q`` differ
  only while no job steps and every copy of the band's next-job valid bit equals the original, and it takes
  about 8 minutes, the longest proof of ``make mutants``. The step proofs give the flops without reset the
  same start value on both sides. The proof of m17 on ``cln_top`` cuts the four engines out and relies on each
  of them giving the same outputs from the same state and inputs, and its guarded form sets undefined bits
  to 0 on both sides, as m18's does.
- m55 is proved equivalent under the rule that a header beat reaches the map stage only while its header read
  is pending and that the first beat of that read is not its last. The read DMA's interface gives the rule,
  and ``header_beat_pending`` of ``cln_map_checker`` asserts it in simulation only. The proofs of m55 and m62
  on ``cln_map`` cut out the seeder, sort, chainer and selection and rely on each of them giving the same
  outputs from the same state and inputs.
- The top of one engine of 16 cells (``tests_small``), on which 19 mutant rows run, refuses the profiles of
  band 64 that most tests commit, so only ``test_random_global``, ``test_chunked_sequences`` and the four tests
  of ``test_write_lines.py`` reach the engine there, and of these only ``test_cigar_lines`` and
  ``test_cigar_lines_high`` run CIGAR jobs, while no hand-back runs on it. A fault in those paths on a row of
  that suite could go unseen.
- The generation wrap from 65,535 to 1 is checked by ``test_generation_wrap`` on a top of one engine of 16
  cells (``dv/run.py tests_one_engine``). The suite sets ``MANUAL`` in its configuration and is not part of CI,
  because its 3.9 million cycles took 22 minutes on the shared build machine. Whether the profile store's
  table row requests stall cannot be seen at the top's ports, so ``test_profile_read_stall`` holds the read
  address and data channels during commits and four-engine traffic without showing that a request waited.
- The netlist run of ``make gls`` covers the reset and one test, without the bound checkers and without
  delays.
- The engine proof of ``make formal`` is bounded at 22 steps from reset, on one engine of four cells with the
  RAM wrappers, the array, the multipliers and the variable part-selects cut. The bound holds one short job
  with CIGAR words and a hand-back behind it. Longer jobs and sequences of jobs on one engine are checked
  only by the concurrent assertions of ``cln_engine_checker`` in simulation. No proof states that every job
  ends, and the rules of the engine's table row and read response ports are assumed by the engine proof and
  asserted only in simulation. The writer's cover task fixes the data fields that no assertion reads, and it
  shows an intake after a payload write and a release after an entry write in separate traces, because one
  trace of both (18 cycles) does not finish within the 300 s limit. The sequence fetch proof ties off the
  start band read ports, so the start band reads are checked only by simulation.
- The map count of the dispatcher and its limit of eight are proved only within 16 steps
  (``cln_disp_maps``), which reach one map job, because the unbounded tag proof follows one tag and the
  count is a sum over all of them. The map table of ``cln_map`` has no proof, so the rules of its extension
  offers and map completions that ``cln_disp_tags``, ``cln_disp_maps`` and ``cln_wr_tags`` assume are
  checked only by ``cln_map_host_checker`` and ``cln_wr_checker`` in simulation. No cover trace of
  ``cln_disp_tags`` reaches a drop, which needs eight map jobs in flight. The writer's cover task shows an
  extension's record and a map completion's entry in separate traces, because one trace of both (about 17
  cycles) had not finished after 10 minutes. The twins added with the map paths of the proofs have not been
  shown to fail on a planted fault.
- The proofs of ``make formal`` and the model's ``test_speed`` are limited in wall-clock time, so a heavily
  loaded machine can fail them. The engine proof, the longest task, took 213 to 278 s of processor time and
  215 to 473 s of its 900 s limit in four runs on its own at load averages up to 48 (`make
  formal-cln_engine_ends_prove`). No faster solver or cut was found for it.
- Nine of the simulation twins of the proofs' properties have not been seen to fail on a planted fault
  (``bind_or_complete``, ``back_cpl_dropped``, ``rebind_same_copy`` and ``back_marked``, which need a hand-back,
  ``release_after_payload`` and ``no_payload_after_intake``, which an earlier check beat on the one fault tried,
  and ``idle_empty``, ``hold_in_run`` and ``run_on_taken_job``, for which none was tried). The manual build of one
  engine (``tests_one_engine``) is built without the bound checkers. ``no_overflow`` of ``cln_prof_checker`` lets
  a pin and an unpin of the same copy in one cycle pass at a count of 63, where the proof does not, and
  ``pin_one_per_tag`` keeps the count at 32 or below.
- The lane proof ``cln_lane_jobs`` states the checks of ``cln_unpack_ctx_checker`` again in its harness as
  immediate assertions under the same names, because ``read_slang`` stops on the checker's implications, so
  the two copies can drift apart. The proof assumes that the band holds at most one next job, is ready only
  without one and hands back only that job, which ``cln_band_checker.back_next_job`` checks in simulation.
  Its band hand-back is otherwise free and not tied to a park or a kill.
- The stop tests meet a kill at the band's take at read latencies of 12 to 24 cycles
  (``test_stop_behind_cigar_job``) and of 40 and 80 cycles (``test_stop_sweep_around_take``). After an abort
  the sweep requires one ``ABORTED`` completion, because the ports do not show which job the kill met.
  ``test_reset_waits_for_map_reads`` assigns reads to the reset queue by address, so a read that the block
  has requested but not yet presented on AR is not seen.
- ``test_stop_storm`` bounds the clearing of ``STATUS[2]`` and ``STATUS[3]`` only while every engine is
  parked, and a stop with a running engine fails only as a hang after 20,000 cycles. Its park check counts
  every queue reset that overlaps a park, every map job and every aborted job as a possible end on every
  engine, so a job held until a reset would pass it. It does not check the 64-cycle limit on a killed job's
  reads, that ``COUNT`` leaves out squashed entries, drain, weights or queues 4 to 7.
