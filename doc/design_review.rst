Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan.
Each row below is a case that broke the plan, the fix now in the design or the reason for none, and the test
or run that covers it. Every test named runs in ``make test`` and passes. A name that starts with ``tb.`` is
a test of the traceback unit's testbench. The proofs named run in ``make formal`` and pass, and ``make ci``
runs that target beside ``make test``. A cover marked planned is specified in the test plan but does not
pass yet, and the known-issues list in the README carries every such row.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - cover
   * - R1
     - A long CIGAR job, a short one and then another long one on one engine. The third job writes pointer
       rows that the walker has not yet read for the first, which is then traced through foreign pointers.
     - high
     - Successive jobs take the two ends of the pointer store in turn. A job starts at an end only after the
       walker has finished the job that last used that end, and the array never writes a word the walker
       still has to read. It stalls instead.
     - ``test_cigar_long_then_short`` (rescoring every CIGAR), ``tb.test_long_short_long``
   * - R2
     - One-port pointer banks with 256-bit rows cannot take an array write and two walker reads per cycle,
       and a row plus its move bit does not fit 512 times in 131,072 bits.
     - high
     - Banks are 1R1W, 256 words of 512 bits, two rows per word, alternating between banks. Move bits sit in
       a separate 1,024-entry register array.
     - ``test_throughput`` (87.7% of peak), ``tb.test_walker_rate`` (at least 1.9 moves per cycle)
   * - R3
     - A job handed back by a park is bound to another engine and pins the slot's new copy, so the old copy
       never drains or the job runs under the wrong generation.
     - high
     - A job pins once, at its first binding, and keeps pin, copy and generation when handed back.
     - ``test_park_handback_keeps_pin`` (a job bound behind a long one, its copy swapped to the shadow by a
       commit, is handed back and completes on another engine under generation 1),
       ``test_reconfiguration`` (50 parks of random engines during 200 commits, every park within its
       bound and no pin left at the end), ``cln_tag_checker`` in every top-level test (a handed-back tag is
       bound again without a pin), and ``cln_disp_tags`` and ``cln_prof_pins`` of ``make formal`` (one pin
       per issue, released on the copy it took, counts conserved)
   * - R4
     - A queue reset is acknowledged while a job and a descriptor read of the queue are in flight, which
       later write into the new ring or leak a tag and a pin.
     - high
     - Each queue has an epoch. Old-epoch jobs are squashed at every stage, their reads dropped on return,
       and the reset completes only when nothing of the old epoch remains.
     - ``test_queue_reset`` (jobs of the reset queue in flight, pins returned), ``cln_disp_tags`` and
       ``cln_wr_tags`` of ``make formal`` (a squashed tag is released once, with its pin),
       ``test_queue_reset_every_stage``
   * - R5
     - A semi-global job has already found a qualifying cell, its band then decays, and early rejection
       throws the result away.
     - high
     - Early rejection applies only while no reportable result reaches the minimum.
     - ``test_early_rejection`` (random jobs of all modes against the model),
       ``test_rejection_after_qualifying``
   * - R6
     - Two commits to one slot a few cycles apart both fill the shadow copy, so jobs pin a mix of two images
       under one generation.
     - medium
     - A commit is refused while another is in progress or the shadow copy is pinned, and the swap is one
       cycle after the check.
     - ``test_profile_commit_errors``, ``test_commit_under_traffic``, ``cln_prof_pins`` of ``make formal``
       (the swap only with the shadow unpinned)
   * - R7
     - Local CIGAR jobs whose trace meets a zero cell inside the overlap, or whose alignment starts in a
       later tile than committed runs.
     - high
     - Moot under the exact scheme of S2, which has no restart cells. The walk ends at the first zero-floor
       cell of the single-pass walk, whichever tile holds it.
     - ``test_local_long_cigar``, ``test_tiled_cigar`` (local jobs)
   * - R8
     - On a diagonal path both restart lines are in the band with different cells, and one line can hold up
       to 385 cells.
     - medium
     - Moot under the exact scheme of S2, which keeps no boundary lines. Tile boundaries are carried by the
       checkpoints of whole band states.
     - ``test_gap_across_tile``
   * - R9
     - A 250 by 400 job that leaves the matrix through its exit ramp and refills the band per job reaches
       only 78.9% of peak.
     - high
     - The band slides along the last query row, and the next job's start band is preloaded so a switch
       costs no fill cycles.
     - ``test_throughput`` (87.7% of peak), ``test_job_switch``
   * - R10
     - A tiled CIGAR job whose optimal path misses a restart cell scores lower than the unbanded optimum
       although the band covered that path.
     - medium
     - Moot under the exact scheme of S2. A CIGAR job has the band of the same job without CIGAR, so the
       invariant holds for every job whose band holds the optimal path.
     - ``test_tiled_cigar`` (every CIGAR job compared with the same job without CIGAR)
   * - S1
     - Identical 100-symbol sequences with a minimum just below the score. Step 1 holds only gap cells, so a
       rejection test of one step at a time rejects a job the diagonal path would pass.
     - high
     - Rejection needs the bound to fail on two consecutive steps, because every path visits one of them.
     - model self-test ``test_early_rejection_needs_two_steps``, ``test_rejection_two_steps``
   * - S2
     - A long local CIGAR job whose first tile holds only chance matches ends at that tile's best cell
       outside the overlap, far below the alignment the band holds later.
     - high
     - The overlap restart is replaced by an exact scheme. A long CIGAR job runs a score-only forward pass
       that saves a checkpoint at every tile start, then recomputes the tiles backward from the checkpoints
       while the walker traces from the result cell. The 128-column overlap is dropped.
     - ``test_local_long_cigar``, ``test_tiled_cigar``
   * - S3
     - Z-drop near the end of a read, after the band's bottom cell has touched the last row, reported a
       last-row cell with a false insertion instead of the clipped best cell.
     - medium
     - The last row counts as reached only from the first step whose band maximum lies on it.
     - model self-test ``test_semi_zdrop_clips_before_last_row``, ``test_zdrop`` against the model, and
       ``test_zdrop_read_end``
   * - S4
     - A gap that ends on a restart cell is charged two opens by the tiles but written as one merged run,
       so the CIGAR rescores higher than the reported score.
     - medium
     - Moot under the exact scheme of S2, which carries the whole band state across a tile boundary.
     - ``test_gap_across_tile``
   * - S5
     - A descriptor whose read fails gets a completion without its cookie, and completions are unordered,
       so the host cannot tell which job failed.
     - medium
     - Every completion carries the descriptor's submission-ring index. The cookie is 0 after a descriptor
       read error.
     - ``test_descriptor_read_error``
   * - T1
     - A 1,500 by 1,500 global CIGAR job whose walker stands on the first row of tile 2 with a diagonal
       pointer needs a move of tile 1. Either the recompute of tile 1 waits for that row and hangs, or it
       overwrites the row and the walk lands one cell off.
     - high
     - Successive tiles are written from alternate ends. The walker keeps its position and the boundary
       moves before it leaves a tile, and the recompute and symbol fetch of the previous tile run during
       the walk of the current one.
     - ``test_gap_across_tile``, ``test_tiled_cigar`` (cycles per tile reported)
   * - T2
     - A checkpoint of one H, I and D vector does not restore the band, because step 1,024 needs H of step
       1,022 and the moves already decided, and 5 kbit cannot be written to a one-port store in one cycle.
     - medium
     - The checkpoint is the whole state before a tile's first step, captured in a staging register once
       the maximum tree has drained, written over several cycles and restored through the same register.
     - ``test_recompute_rows``
   * - T3
     - A long CIGAR job gets a write error while its last tile is walked. The writer completes it and frees
       the tag, while runs of further tiles land in a later job's CIGAR.
     - high
     - Every way a job ends stops its backward pass and walk and frees both stores. The tag and pin are
       released only after the engine reports the job gone.
     - ``test_backward_pass_end``
   * - T4
     - A long CIGAR job's tile refetch queues behind the prefetch of the job bound after it, which waits for
       the long job, and the reorder buffer fills.
     - high
     - A bound job prefetches only its starting band, a read is issued only with reorder-buffer and window
       space reserved, and a running job's refetch goes ahead of any prefetch.
     - ``test_refetch_with_prefetch``
   * - T5
     - A long CIGAR job evaluates every cell in the forward pass, the refill and the recompute, so the
       cell counters read up to three times the model's count.
     - medium
     - Cell updates are counted in the forward or single pass only.
     - ``test_tiled_cigar`` (cell counters against the model)
   * - G1
     - A global two-piece CIGAR job of 65,535 by 65,535 has 256 tiles of 512 steps. Saving every eighth
       tile fills all 32 checkpoint entries in the forward pass, and the refill of the top group overwrites
       a group checkpoint that a later restore still needs.
     - high
     - Beyond 32 tiles a group spans 8,192 steps in both models, sixteen two-piece tiles, so the forward
       pass keeps at most 16 group checkpoints and a refill at most 15 more. The band checker asserts that
       no entry is overwritten while a later restore still needs it.
     - ``test_two_piece_many_tiles``, ``test_two_piece_full_length``
   * - G2
     - The throughput workload with a two-piece profile ends at step 648, past the 512-step tile, so every
       job runs a forward and a backward pass, about 29% of peak with both tiles recomputed.
     - high
     - The pointer banks keep their size and the 512-step tile stands. The forward pass writes the
       pointer rows of its tiles and keeps one, for a semi-global job the tile in which its last query
       row enters the band, so a result in that tile is walked without a recompute. The target stays
       measured on the single-piece workload, and the two-piece figure is reported beside it.
     - ``test_throughput_two_piece``, ``test_recompute_rows``
   * - G3
     - With each gap state following its own piece along the edge, a 20 by 400 global two-piece job holds
       D1 and D2 280 apart at column 299, past the 9-bit form.
     - medium
     - The edge gap states come out of the recurrence, so every gap state stays within O_p of its H, and
       the range check is derived for the values the recurrence holds.
     - ``test_two_piece_edge_slides``, ``test_two_piece_range_limit``, the model's range self-tests
   * - M1
     - Map job A sorts its anchors between two banks while map job B, in the stage's other context, starts
       its lookup. With two banks B's anchors overwrite A's sort or chain data, or B waits and the stated
       overlap is lost.
     - high
     - Three anchor banks with rotating roles. A lookup fills a free bank while the other job sorts between
       two banks and its chainer writes DP words into the one that does not hold its sorted anchors. The
       map checker asserts that no bank is written by a job that does not hold it.
     - ``test_map_back_to_back``, ``map.test_random_reads`` (contexts overlapped), the map checker's bank assertions
   * - M2
     - Queue 0 holds 60 map descriptors and queue 1 the throughput workload at equal weights. Map jobs that
       wait for the stage or their extensions hold nearly all 32 tags, and the host jobs keep one or two.
     - high
     - At most eight map jobs hold tags. A map descriptor that arrives past the limit is dropped with its tag
       and credit, its queue's head does not move past it, and only its queue waits until a map job ends.
     - ``test_map_limit_eight``, ``test_map_mixed_traffic``, ``test_map_measure`` (host share of engine time)
   * - M3
     - A 1,000-symbol read whose first 200 symbols project before reference position 0, band 64, margin 32.
       Clipping the window to [0, 831] leaves the chain on job diagonal −200, outside the band at step 0.
     - high
     - The window starts at 0 and the query starts at the read symbol that puts the chain's first anchor on
       the job's diagonal 0, counted on the reverse complement for a minus-strand chain. The chain record
       gives the query offset.
     - ``test_map_overhang``, the model's window self-tests
   * - M4
     - A map job passes its margin check against band 64, and during its sort the host commits band 16 to
       the slot. A pin taken at the first extension would score the chains with a band that cannot reach
       them.
     - high
     - A map job pins the active copy when it passes its descriptor checks, its header checks use that copy,
       every extension runs with it, and the pin is released with the map job's completion.
     - ``test_map_commit_phases``
   * - M5
     - A 65,535-symbol read has about 52,000 hits at the short-read hit density, thirteen times the anchor
       store of 4,096.
     - medium
     - None in the store's size. Hits past 4,096 are dropped in arrival order and flagged, and the
       extension windows still span the whole read.
     - ``test_map_anchor_overflow``, ``map_seed.test_lookup_truncated``
   * - M6
     - The map budget left out chaining at four cycles an anchor and the dependent index reads of long
       reads.
     - low
     - Both terms are in the budget. No target is set, and the figures are reported.
     - ``test_map_measure``
