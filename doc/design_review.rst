Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan.
Each row below is a case that broke the plan, the fix now in the design or the reason for none, and the test
or run that covers it. A cover marked planned is specified in the test plan but does not pass yet. The
known-issues list in the README carries every such row.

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
     - A tile starts at an end of the pointer store only after the walker has finished the tile that last used
       that end, and the array never overwrites a row the walker still has to read. It stalls instead.
     - planned: ``test_cigar_long_then_short`` (rescoring every CIGAR)
   * - R2
     - One-port pointer banks with 256-bit rows cannot take an array write and two walker reads per cycle,
       and a row plus its move bit does not fit 512 times in 131,072 bits.
     - high
     - Banks are 1R1W, 256 words of 512 bits, two rows per word, alternating between banks. Move bits sit in
       a separate 1,024-entry register array.
     - planned: throughput measurement and the walker-rate check of the traceback testbench
   * - R3
     - A job handed back by a park is bound to another engine and pins the slot's new copy, so the old copy
       never drains or the job runs under the wrong generation.
     - high
     - A job pins once, at its first binding, and keeps pin, copy and generation when handed back.
     - planned: ``test_park_handback_keeps_pin``, pin-count proof
   * - R4
     - A queue reset is acknowledged while a job and a descriptor read of the queue are in flight, which
       later write into the new ring or leak a tag and a pin.
     - high
     - Each queue has an epoch. Old-epoch jobs are squashed at every stage, their reads dropped on return,
       and the reset completes only when nothing of the old epoch remains.
     - ``test_queue_reset`` (jobs of the reset queue in flight, pins returned). Planned:
       ``test_queue_reset_every_stage``
   * - R5
     - A semi-global job has already found a qualifying cell, its band then decays, and early rejection
       throws the result away.
     - high
     - Early rejection applies only while no reportable result reaches the minimum.
     - ``test_early_rejection`` (random jobs of all modes against the model). Planned:
       ``test_rejection_after_qualifying``
   * - R6
     - Two commits to one slot a few cycles apart both fill the shadow copy, so jobs pin a mix of two images
       under one generation.
     - medium
     - A commit is refused while another is in progress or the shadow copy is pinned, and the swap is one
       cycle after the check.
     - ``test_profile_commit_errors``, ``test_commit_under_traffic``
   * - R7
     - Local CIGAR jobs whose trace meets a zero cell inside the overlap, or whose alignment starts in a
       later tile than committed runs.
     - high
     - A zero cell in the overlap becomes the restart cell with H = 0. A zero cell in the committed part of a
       later tile starts the CIGAR again from the start of the result buffer.
     - planned: ``test_local_tile_zero_cells``
   * - R8
     - On a diagonal path both restart lines are in the band with different cells, and one line can hold up
       to 385 cells.
     - medium
     - Two one-port memories of 385 entries, one per line, each written at most once per step.
     - planned: ``test_cigar_gaps_at_restart_lines``
   * - R9
     - A 250 by 400 job that leaves the matrix through its exit ramp and refills the band per job reaches
       only 78.9% of peak.
     - high
     - The band slides along the last query row, and the next job's start band is preloaded so a switch
       costs no fill cycles.
     - planned: ``test_throughput``
   * - R10
     - A tiled CIGAR job whose optimal path misses a restart cell scores lower than the unbanded optimum
       although the band covered that path.
     - medium
     - No fix. A tiled job's band is the chain of its tile bands, and the invariant is checked where the
       optimal path passes every restart cell.
     - planned: ``test_banded_equals_unbanded`` over score-only, single-tile and tiled jobs
   * - S1
     - Identical 100-symbol sequences with a minimum just below the score. Step 1 holds only gap cells, so a
       rejection test of one step at a time rejects a job the diagonal path would pass.
     - high
     - Rejection needs the bound to fail on two consecutive steps, because every path visits one of them.
     - model self-test ``test_early_rejection_needs_two_steps``. Planned: ``test_rejection_two_steps``
   * - S2
     - A long local CIGAR job whose first tile holds only chance matches ends at that tile's best cell
       outside the overlap, far below the alignment the band holds later.
     - high
     - Open. The tiled CIGAR scheme must not end a local or extension job at an early tile. Listed as a
       known issue until the traceback unit lands.
     - planned: ``test_local_long_cigar``
   * - S3
     - Z-drop near the end of a read, after the band's bottom cell has touched the last row, reported a
       last-row cell with a false insertion instead of the clipped best cell.
     - medium
     - The last row counts as reached only from the first step whose band maximum lies on it.
     - model self-test ``test_semi_zdrop_clips_before_last_row``, and ``test_zdrop`` against the model.
       Planned: ``test_zdrop_read_end``
   * - S4
     - A gap that ends on a restart cell is charged two opens by the tiles but written as one merged run,
       so the CIGAR rescores higher than the reported score.
     - medium
     - When the restart value came from a gap state, the next tile loads that gap state too, so the gap
       continues without a second open.
     - planned: ``test_gap_across_restart``
   * - S5
     - A descriptor whose read fails gets a completion without its cookie, and completions are unordered,
       so the host cannot tell which job failed.
     - medium
     - Every completion carries the descriptor's submission-ring index. The cookie is 0 after a descriptor
       read error.
     - ``test_descriptor_read_error``
