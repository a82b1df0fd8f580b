Alignment algorithm
===================

Each engine evaluates the affine-gap edit graph of one job on a band of up to 64 cells that moves one
anti-diagonal per step. This document defines every value that leaves the engine: score, spans, status,
flags, CIGAR and the number of cell updates. The reference model follows it step for step, so a result that
differs between the model and the RTL is a fault in one of them.

The edit graph and its longest-path reading follow the Race Logic paper on dynamic programming (Madhavan,
Sherwood and Strukov, "Race Logic: A Hardware Acceleration for Dynamic Programming Algorithms", ISCA 2014,
section 2). The engine maximizes a score, so the paper's shortest-path DNA matrix is used negated.

Recurrence
----------

The query q has N symbols and the target t has M symbols. Cell (i, j) holds the best score of an alignment
that ends with q[i] and t[j] consumed, for −1 ≤ i < N and −1 ≤ j < M. Row −1 and column −1 are the edges,
and (−1, −1) is the origin. With the table entry s(a, b), gap open o and gap extend e, write
O = o + e for the first symbol of a gap and X = e for each further symbol.

::

   I(i,j) = max( H(i-1,j) - O , I(i-1,j) - X )            insertion, moving down
   D(i,j) = max( H(i,j-1) - O , D(i,j-1) - X )            deletion, moving right
   H(i,j) = max( H(i-1,j-1) + s(q[i], t[j]) , I(i,j) , D(i,j) )

A term whose operand is outside the band or outside the region −1 ≤ i < N, −1 ≤ j < M is −∞. The origin
has H = 0 and I = D = −∞. An edge cell (row −1 or column −1) has no diagonal term, so row −1 carries
H(−1, j) = D(−1, j) = −(o + (j + 1)e) and column −1 carries H(i, −1) = I(i, −1) = −(o + (i + 1)e), both
with the other gap state at −∞. These values come out of the recurrence itself once the origin is seeded.

In local mode H is max(0, ...) on every cell, including the edges, so the edges hold H = 0.

Ties
~~~~

H takes the diagonal term when it is at least the others, otherwise the insertion when it is at least the
deletion, otherwise the deletion. In local mode, when the largest of the three terms is 0 or less, H is 0
and its source is the zero floor. I and D open (take the H term) when H − O is at least the extend term, so
opening wins ties.

Pointers
~~~~~~~~

Every band cell of every step records four bits: the H source in [1:0] (0 diagonal, 1 insertion,
2 deletion, 3 zero floor), the deletion open flag in [2] and the insertion open flag in [3]. An open flag
is set only when its gap value is finite and came from the H term. A cell that is not live, and the
origin, record 0. On the edges the pointer follows the recurrence, so (−1, j) points to deletion and (i, −1)
to insertion.

Band
----

Step t holds the cells of anti-diagonal i + j = t. The band of step t has a top row i0(t) and a top column
j0(t) = t − i0(t), and its cell k is (i0 + k, j0 − k) for 0 ≤ k < 64. The profile's band width w enables
cells 0 to w − 1. With c = ⌊w/2⌋, step 0 places cell c on (0, 0), so i0(0) = −c.

Each step after step 0 moves the band right (i0 unchanged, a new target symbol enters at cell 0) or down
(i0 grows by one, a new query symbol enters at the bottom). With moves chosen this way, cell k of step t
has its up neighbour (i − 1, j) in cell k of step t − 1 after a down move and in cell k − 1 after a right
move, its left neighbour (i, j − 1) in cell k + 1 after a down move and in cell k after a right move, and
its diagonal neighbour in cell k − 1, k or k + 1 of step t − 2 for two rights, one of each, or two downs.

Two steps precede step 0 and are loaded with the job, not computed. Step −1 has i0 = −c, its cell c − 1 is
(−1, 0) and its cell c is (0, −1), with H = −O on both (0 in local mode). Step −2 has i0 = −c − 1 and its
cell c is the origin. The move into step −1 counts as down and the move into step 0 as right. When c = 0 the
cell (−1, 0) falls outside the band and is −∞.

A cell is live when it is enabled (k < w) and lies in the region −1 ≤ i < N, −1 ≤ j < M. Every other cell is
−∞. A live cell with i ≥ 0 and j ≥ 0 is a matrix cell. Only matrix cells take part in the band maximum, the
best cell and Z-drop, and only they count as cell updates.

Moves
~~~~~

The move into step t (t ≥ 1) is decided from step t − 1, in this order:

1. When the bottom cell lies on or below the last query row (i0 + w − 1 ≥ N − 1), the band moves right.
2. Otherwise, when the top cell lies on or beyond the last target column (j0 ≥ M − 1), it moves down.
3. Otherwise adaptive steering decides, when the profile asks for it and t ≥ L, with the lag L = 4. Let
   kmax be the band-maximum index of step t − L (defined below). When step t − L has no matrix cell the
   rule does not apply. When kmax < c the band moves right, when kmax > c it moves down.
4. Otherwise the static pattern applies, the opposite of the previous move. Static steering therefore moves
   down into odd steps and right into even steps until a clamp takes over.

Rules 1 and 2 keep the band on the matrix. Once rule 1 holds it holds for the rest of the job, and the band
slides along the last query row. Once rule 2 holds, the band slides down the last target column until rule 1
takes over. When both hold, rule 1 wins. With these rules the cell (N − 1, M − 1) is live at step
N + M − 2, which is the last step of every job.

Band maximum
~~~~~~~~~~~~

The band maximum of a step is the matrix cell of largest H, taking the lowest k among equals. A step without
matrix cells has none.

Modes and results
-----------------

Global
~~~~~~

The edges carry gap costs. The job runs to step N + M − 2 and reports H(N − 1, M − 1) with query span
[0, N) and target span [0, M). Should that cell not be live, the job ends with ``END_UNREACHABLE``. The
move rules make this impossible, so the status only reports an internal fault.

Semi-global extension
~~~~~~~~~~~~~~~~~~~~~

The edges carry gap costs and the alignment starts at the origin. The end is the best cell on the last
query row, with the target end free. The engine tracks the best cell over all matrix cells (largest H, the
earliest step, then the lowest k) and, separately, the best cell on row N − 1 (largest H, then the
earliest step). The last row counts as reached from the first step whose band maximum lies on it.

The job stops at the first step at which Z-drop holds, or after step N + M − 2. When it stops by Z-drop
before the last row is reached, the result is the best cell seen so far, flagged clipped. Otherwise the
result is the best cell on row N − 1. The query span is [0, i + 1) and the target span [0, j + 1) for the
result cell (i, j).

Local
~~~~~

Every H is floored at zero. The job stops at the first step at which Z-drop holds, or after step N + M − 2,
and reports the best matrix cell seen (largest H, earliest step, lowest k). The alignment starts after the
last zero-floor cell on its traced path. When the best score is 0 the job reports score 0, all spans 0 and
an empty CIGAR. A score-only local job reports query start and target start as 0.

Z-drop
~~~~~~

In semi-global and local modes with Z > 0, Z-drop holds at step t when the best cell (ib, jb, Hb), updated
with step t, and the band maximum (im, jm, Hm) of step t satisfy

::

   Hb - Hm > Z + e * | (im - ib) - (jm - jb) |

A step without matrix cells never holds Z-drop. A job ended by Z-drop carries flag [2].

Minimum score and early rejection
---------------------------------

A result below the profile's minimum score completes with ``BELOW_MIN`` and no CIGAR, reporting the score
and spans it found.

Early rejection ends a job as soon as no cell still to come can reach the minimum. Let smax be the largest
table entry over the rows and columns of the job's alphabet, floored at 0, and for step t let

::

   R(t) = max over matrix cells of step t of H  +  smax * floor((N + M - 2 - t) / 2)

with R(t) = −∞ for a step without matrix cells. Rejection holds at step t ≥ 1 when R(t − 1) and R(t) are
both below the minimum, because every path visits step t − 1 or step t. It is tested at steps 1 to
N + M − 3, so a job that reaches its last step reports the score it found. It applies only while no result
that could be reported reaches the minimum: in global mode always, and in the other modes only while the
best cell so far is below the minimum. A rejected job completes with ``BELOW_MIN``, score 0, spans 0 and
flag [1].

The result of a job is fixed by the first step at which a stop condition holds, never by when the hardware
reacts to it. When rejection and Z-drop hold at the same step, rejection decides. Steps that the array evaluates after that step do not count as cell updates.

Difference encoding and the range check
---------------------------------------

The cell loop keeps H, I and D as residues modulo 512 and compares two values by the sign of their 9-bit
difference. This is exact as long as every pair of values that the recurrence compares, and every pair of
neighbouring H values, differ by at most 255. A commit therefore accepts a table and gap pair only when

::

   max(smax_all, 0) - min(smin_all, 0) + 4 * (o + e)  <=  255

where smax_all and smin_all are the largest and smallest of all 1,024 table entries. The reference model
checks every compared difference against ±255 and fails when one is exceeded. The engine also carries
a 24-bit residue of each cell's H beside the loop. Its low 20 bits rebuild 32-bit absolute scores at every
step through the band maximum, so absolute scores are exact for any length. A local H lies between 0 and
65,535 × 127, below 2^23, so in local mode the 24-bit residue is the exact value and decides the zero floor
for every job.

Traceback and CIGAR
-------------------

The walk starts at the result cell in state H and follows the pointers:

* state H: diagonal emits M and moves to (i − 1, j − 1) in state H, insertion switches to state I at the
  same cell, deletion switches to state D, and the zero floor ends the walk.
* state I: emits I, then moves to (i − 1, j) in state H when the insertion open flag of (i, j) is set,
  otherwise in state I.
* state D: emits D, then moves to (i, j − 1) in state H when the deletion open flag is set, otherwise
  in state D.

Steps −1 and −2 have no pointer rows, so their pointers are fixed: (−1, 0) points to deletion and
(0, −1) to insertion, each with its open flag set, and in local mode both point to the zero floor. The
walk ends at the origin or at a zero-floor cell. Runs of one operation are merged, and the CIGAR is the
reversed walk. The query start is the row after the cell where the walk ended, and likewise for the target.
Because the pointers are those of the band, the CIGAR rescored under the pinned profile equals the score.

Tiles
-----

A CIGAR job reports exactly what the same job without CIGAR reports: the same score, result cell, spans,
status, flags and cell updates. Its CIGAR is the walk above over the pointers of that same band, at any
length and in every mode. Only the start of a local job differs, because the walk finds it.

A tile is 1,024 consecutive steps, the capacity of the pointer store. Tile k holds steps 1,024k to
1,024k + 1,023. A CIGAR job whose steps all fall in tile 0 (its last step is at most 1,023) runs once. The
array writes the pointer row of every step as it computes it, and the walk starts from the result cell as
soon as the job ends.

A longer CIGAR job runs in two passes.

* The forward pass runs the job as a score-only job, with steering, Z-drop, early rejection and the
  minimum score, and so fixes the result cell, score, spans, status and flags. Before the first step of
  every tile it saves a checkpoint, which is the complete state that the cells and the band controller
  carry from one step to the next: both H vectors that the next two steps read, the I and D vectors, the
  live bits, the wide residues, the band position and every move already decided. It also writes the
  pointer row of every step as a single pass does, and the rows of each tile take the place of those of
  the tile before. A semi-global job writes no rows after the tile in which its last query row enters
  the band, that is after the tile of the first step whose band holds a matrix cell of row N − 1. When
  the pass ends, the store holds the rows of the last tile that it wrote, the kept tile.
* The backward pass takes the tiles from the one that holds the result cell down to tile 0. When the
  result cell lies in the kept tile, the walk starts on its rows at once, and the backward pass begins
  with the tile below. Every other tile is recomputed. For each the backward pass restores the tile's
  checkpoint, recomputes the tile with steering and without any stop condition, and writes its pointer
  rows. The walk crosses into the tile below once its rows are written.
  Because a restore is exact, every recomputed row equals the row of a single pass, and the CIGAR is that
  of a single pass. The walk ends at the origin or, in local mode, at a zero-floor cell, and tiles below
  that cell are not recomputed.

A global job ends at its last step, which holds its result cell, so its result lies in the kept tile and a
job of two tiles recomputes only tile 0. The result of a semi-global job lies on row N − 1, at or after the
step where that row enters the band, and most often close to it, so the tile of that step is kept. A local
job keeps the tile of its last step. Every job that Z-drop stops before it reaches the kept tile of its
mode keeps the tile of the step where it stopped, and one that stops within tile 0 recomputes nothing. A
result outside the kept tile is recomputed from its own tile as before, and a job that is not walked (a
status other than ``OK``, or a local score of 0) recomputes nothing.

A job has at most T = ⌈(N + M − 1) / 1,024⌉ tiles. The checkpoint store holds 32 checkpoints. When T is at
most 32 the forward pass saves a checkpoint for every tile. Otherwise it saves one for every eighth tile,
and the backward pass takes each group of eight tiles last to first, recomputes the group from its
checkpoint to save the checkpoints of its tiles, and then recomputes and walks those tiles. When the result
lies in the kept tile, the backward pass starts with the tile below it, in the group below when the kept
tile is the first of its group.

Z-drop and early rejection are decided in the forward pass only. A recompute never changes a result.

Cell updates
------------

A job's cell updates are the matrix cells of its steps 0 to the step that ends it, counted in its single
or forward pass only. Recomputed steps do not count. The block sums them in
``CELLS_LO`` and ``CELLS_HI``. The peak is 64 cell updates per engine per cycle.

Two-piece gaps
--------------

A profile with the two-piece flag scores a gap of length g as min(o1 + g·e1, o2 + g·e2), the lower of two
affine costs. The first piece is the profile's gap open and extend, and the second is read from the same
profile. Every rule of the sections above holds for a two-piece job, with the changes given here. A job of a
profile without the flag is a single-piece job and follows the sections above alone.

Recurrence
~~~~~~~~~~

With O1 = o1 + e1, X1 = e1, O2 = o2 + e2 and X2 = e2, every cell keeps two insertion and two deletion
states.

::

   I1(i,j) = max( H(i-1,j) - O1 , I1(i-1,j) - X1 )
   I2(i,j) = max( H(i-1,j) - O2 , I2(i-1,j) - X2 )
   D1(i,j) = max( H(i,j-1) - O1 , D1(i,j-1) - X1 )
   D2(i,j) = max( H(i,j-1) - O2 , D2(i,j-1) - X2 )
   H(i,j)  = max( H(i-1,j-1) + s(q[i], t[j]) , I1 , I2 , D1 , D2 )

The origin has H = 0 and every gap state at −∞. The edges come out of the recurrence, so row −1 carries
D_p(−1, j) = max(H(−1, j − 1) − O_p, D_p(−1, j − 1) − X_p) and H(−1, j) = max(D1, D2), which is
−min(o1 + (j + 1)·e1, o2 + (j + 1)·e2). Column −1 carries the insertion states in the same way. Every gap
state therefore stays within O_p of the H it was opened from, and neither piece follows its own cost alone
along an edge. In local mode H is floored at 0 on every cell as before.

Step −1 holds (−1, 0) with D_p = −O_p and H = −min(O1, O2), and (0, −1) with I_p = −O_p and the same H
(H = 0 in local mode). The other gap states of both cells are −∞.

Ties and pointers
~~~~~~~~~~~~~~~~~

H takes the first of diagonal, I1, I2, D1 and D2 that is at least every later one, so insertion still wins
over deletion and the first piece over the second. Within each gap state opening wins ties. The zero floor
applies as before over the five terms.

A two-piece cell records 8 bits per step.

.. list-table:: Two-piece pointer
   :header-rows: 1
   :widths: 15 85

   * - bits
     - contents
   * - [2:0]
     - H source: 0 diagonal, 1 I1, 2 I2, 3 D1, 4 D2, 5 zero floor
   * - [3]
     - I1 open
   * - [4]
     - I2 open
   * - [5]
     - D1 open
   * - [6]
     - D2 open
   * - [7]
     - 0

An open flag is set only when its gap value is finite and came from the H term. A cell that is not live,
and the origin, record 0. The fixed pointer of (−1, 0) has source D1 when O1 ≤ O2 and D2 otherwise, with both
deletion open flags set, and (0, −1) has source I1 or I2 by the same rule with both insertion open flags set.
In local mode both have the zero floor as source.

Walk
~~~~

The walk has the states H, I1, I2, D1 and D2. In state H the source selects the next state as before (I1
or I2 for an insertion, D1 or D2 for a deletion). In state I_p the walk emits I and moves to (i − 1, j),
in state H when the I_p open flag of (i, j) is set and otherwise in state I_p. State D_p emits D and moves
to (i, j − 1) in the same way. Runs of one operation are merged as before.

Rescored under the two-piece cost, where a run of g insertions or deletions costs min(o1 + g·e1,
o2 + g·e2), every CIGAR equals the reported score. A path that closes a gap and opens another in the same
direction at the same cell never scores more than the single merged gap, so the merged runs rescore
exactly.

Z-drop and early rejection
~~~~~~~~~~~~~~~~~~~~~~~~~~

Z-drop uses e = min(e1, e2) in its inequality. Early rejection is unchanged, because its bound depends on
the table alone.

Range check
~~~~~~~~~~~

A two-piece profile is accepted when

::

   max(smax_all, 0) - min(smin_all, 0) + 4 * max(o1 + e1, o2 + e2)  <=  255

so every pair of values that the two-piece recurrence compares, and every pair of neighbouring H values,
differs by at most 255. For a single-piece profile the inequality of the section on the difference encoding
stands, and the second piece's bytes are ignored. The reference model checks every compared difference of
both models against ±255.

Tiles
~~~~~

A two-piece pointer row is 512 bits, twice a single-piece row, so the pointer store holds 512 rows of a
two-piece job and its tiles are 512 steps. Tile k holds steps 512k to 512k + 511, and a two-piece job has at
most T = ⌈(N + M − 1) / 512⌉ tiles, up to 256. A CIGAR job whose last step is at most 511 runs once.

The forward pass writes the rows of every two-piece tile and keeps the last one by the same rule as a
single-piece job. When T is at most 32 the forward pass saves a checkpoint for every tile, as for
single-piece jobs. Beyond
32 tiles a group spans 8,192 steps in both models, that is eight single-piece tiles or sixteen two-piece
tiles. The forward pass saves a checkpoint for the first tile of every group, at most 16, and the backward
pass refills the up to 15 other checkpoints of a group before it recomputes and walks its tiles, so at most
31 of the 32 entries are in use and no entry is overwritten while a later restore still needs it.

Worked example
--------------

Under the paper's shortest-path DNA matrix (match 1, mismatch 2, gap 1 per symbol) ACTGAGA against GATTCGA
has a shortest path of 10. The engine uses the negated matrix (match −1, mismatch −2, gap open 0, gap
extend 1), for which the global score is −10. Under that matrix every global score equals the longest common
subsequence minus the two lengths, as long as the band holds the optimal path.

Read mapping
------------

A map job finds where a DNA read lies on a reference and extends each place it keeps with a local job. The
read is reduced to its minimizers, the minimizers are looked up in an index of the reference, the hits are
sorted and chained, and the best chains are extended. The method is the usual minimizer chaining of
read mappers. The sections below fix every value, so the reference model and the stage agree exactly.
The index format and the fields of the index header are given in :doc:`interface`.

Minimizers
~~~~~~~~~~

The read x has n symbols with codes 0 to 4 (A, C, G, T, N) after decoding. For a position i with
i ≥ k − 1 the k-mer of i is x[i − k + 1] to x[i]. It is valid when none of its symbols is N. A valid k-mer
has the forward value and the reverse-complement value

::

   fwd(i) = sum over m = 0 .. k-1 of  x[i-k+1+m] * 4^(k-1-m)
   rev(i) = sum over m = 0 .. k-1 of  (3 - x[i-m]) * 4^(k-1-m)

Its canonical value is c(i) = min(fwd, rev), and its strand s(i) is 1 when rev < fwd and 0 otherwise, so a
k-mer equal to its own reverse complement has strand 0. Its hash h(i) is the 64-bit invertible integer hash
customary for minimizer indexes, applied to c(i) with the mask M = 2^(2k) − 1 and every step taken modulo
2^64 before the mask:

::

   h = (~c + (c << 21)) & M
   h = h ^ (h >> 24)
   h = (h + (h << 3) + (h << 8)) & M
   h = h ^ (h >> 14)
   h = (h + (h << 2) + (h << 4)) & M
   h = h ^ (h >> 28)
   h = (h + (h << 31)) & M

A segment is a maximal run of consecutive positions whose k-mers are all valid, so an N ends a segment and
the next segment starts k positions after it. In a segment [a, b] of L = b − a + 1 positions the windows
are [p − w + 1, p] for p = a + w − 1 to b when L ≥ w, and the single window [a, b] when L < w. The minimizer
of a window is its position with the smallest hash, ties to the smallest position. The read's minimizers are
the distinct minimizer positions of all windows in increasing position order, each with its hash h, its
query position q = i (the k-mer's last symbol) and its strand s. A read shorter than k, or without a
valid k-mer, has no minimizer.

Lookup
~~~~~~

With b bucket bits, the bucket of a minimizer is h mod 2^b and its key is (h >> b) mod 2^31. The bucket
entry gives an offset o and a count c into the position table. A bucket with c = 0 or c above the repeat
limit gives no hit. Otherwise entries o to o + c − 1 are read, and an entry is a hit when its key equals
the minimizer's key and its reference position r is below the reference length. A hit of an entry with
strand s_r makes an anchor with strand t = s XOR s_r, reference position r and query position

::

   q' = q                 when t = 0
   q' = n + k - 2 - q     when t = 1

so that a minus-strand anchor is placed in the coordinates of the read's reverse complement, where the
k-mer's last symbol lies at n + k − 2 − q and matches reference position r. Hits are numbered in arrival
order, which is minimizer order and, within a minimizer, position table order. The first 4,096 hits become
the job's anchors. When a later hit is dropped the job's anchors-truncated flag is set.

Sort
~~~~

Anchors are sorted in ascending order of the key (t, r, q'), and anchors with equal keys keep their
arrival order. The stage uses a natural merge sort, which is stable, so the model may use any stable
sort.

Chaining
~~~~~~~~

For the sorted anchors a[0] to a[N − 1], anchor i takes its candidates among a[j] for
max(0, i − 64) ≤ j < i. A candidate has the same strand as a[i] and

::

   dr = r_i - r_j,  dq = q'_i - q'_j,  0 < dr <= max distance,  0 < dq <= max distance,
   g = |dr - dq| <= max gap

With the linear weight Wl and the logarithmic weight Wg of the index header, the gap cost is

::

   beta(g) = ((Wl * g) >> 6) + ((Wg * bitlen(g)) >> 1)

where bitlen(0) = 0 and bitlen(g) = floor(log2 g) + 1 for g > 0. A candidate scores
sc(j) = f(j) + min(dq, dr, k) − beta(g). When some candidate has sc(j) > k, f(i) is the largest sc(j) and
the predecessor p(i) is that candidate, ties to the largest j. Otherwise f(i) = k and a[i] has no
predecessor. Every f is between k and 4,096 · k, below 2^17.

An anchor is a chain end when no later anchor has it as its predecessor.

Chain selection
~~~~~~~~~~~~~~~

The chain ends are ordered by f, highest first, ties to the lower index, and at most the first 16 of them
are tried, in that order, until the header's number of chains R is kept. A try walks back from its end e
through the predecessors and marks every anchor it visits as used. The walk stops at an anchor without a
predecessor, after marking it, or before an anchor that is already used. The chain is the anchors marked by
this walk. Its score is f(e) when the walk ended at an anchor without a predecessor, and f(e) − f(u) when it
stopped before a used anchor u. The chain is kept when its score reaches the header's minimum chain score
and its anchor count reaches the minimum anchor count. A chain that is not kept leaves its marks. Kept chains
are numbered 0 to R − 1 in the order they are kept, and their extensions run in that order.

The first anchor of a chain, (r0, q0), is the last one its walk marked, and its last anchor, (r1, q1), is
its end. Both are in the coordinates of the chain's strand t.

Extension window
~~~~~~~~~~~~~~~~

Chain c is extended by a local job of the read (its reverse complement when t = 1) against a reference
window. With read length n, margin m and reference length Lr:

::

   ws0 = r0 - q0 - m                      window start before the clip, signed
   we0 = r1 + (n - 1 - q1) + m            window end before the clip, inclusive
   ws  = max(ws0, 0)
   qoff = max(0, q0 - r0)   when ws0 < 0,   else 0
   we  = min(we0, Lr - 1, ws + 65534)

The job's query is symbols qoff to n − 1 of the read in the chain's strand, n − qoff symbols, and its target
is reference symbols ws to we, we − ws + 1 symbols. For t = 0 the job reads the stored read from symbol qoff
on, and for t = 1 it reads stored symbols 0 to n − qoff − 1 with reverse complement. A four-bit read takes
its symbol offset from bit 16 of the descriptor alone, as for other jobs. Without a clip the chain lies m diagonals right of the
job's diagonal 0. When the start is clipped, the query starts at the symbol that puts the chain's first anchor
on the job's diagonal 0, or at symbol 0 when the chain lies right of that diagonal already. The record
flags a clip at the start (ws0 < 0) and a clip at the end (we < we0). The margin may be at most half the
band width of the pinned profile, rounded down, so the chain's diagonal lies inside the band at step 0.

The extension is an ordinary local job under the map job's pinned profile, with a CIGAR when the map job
asks for one, and its score, spans, status, flags and CIGAR follow the rest of this document. Its spans are
in the coordinates of the job, so the read symbol of query position i is qoff + i in the chain's strand and
the reference symbol of target position j is ws + j.
