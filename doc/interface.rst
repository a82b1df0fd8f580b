Interface
=========

Coastline-SWA is a memory-mapped accelerator. The host places descriptors in submission rings, sequences
and profile images in memory, and writes doorbells through the AXI4-Lite slave. The block reads what it
needs through its AXI4 master and writes CIGAR words and completion entries back through the same master.
Everything runs on one clock. This document gives everything that is visible at the ports and in memory.
The alignment arithmetic that produces scores, spans and CIGARs is defined in :doc:`algorithm`.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port
     - dir
     - function
   * - ``clk``
     - in
     - the only clock, 480 MHz nominal
   * - ``rst_n``
     - in
     - asynchronous active-low reset, released through a two-flop synchronizer
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - slave
     - AXI4-Lite write, 12-bit address, 32-bit data, ``awprot`` ignored
   * - ``s_axil_ar*``, ``s_axil_r*``
     - slave
     - AXI4-Lite read, 12-bit address, 32-bit data, ``arprot`` ignored
   * - ``m_axi_ar*``, ``m_axi_r*``
     - master
     - AXI4 read, 64-bit address, 256-bit data, 5-bit ID
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - master
     - AXI4 write, 64-bit address, 256-bit data, 5-bit ID
   * - ``irq``
     - out
     - level interrupt, high while any enabled cause is set

The master drives ``arsize`` and ``awsize`` to 5 (32 bytes), ``arburst`` and ``awburst`` to INCR,
``arlock`` and ``awlock`` to 0, ``arcache`` and ``awcache`` to 4'b0011 and ``arprot`` and ``awprot`` to 0.
A read burst has at most four beats and never crosses a 128-byte boundary. Up to 32 read bursts are
outstanding, each under its own ARID. Writes use AWID 0, so their responses return in issue order. A
write burst never crosses a 4 KB boundary. Any ``rresp`` or ``bresp`` other than OKAY is an error.
The block places no other requirement on the interconnect and accepts any latency and any
backpressure.

Reset
-----

``rst_n`` resets the whole block. It is asserted asynchronously and released synchronously after two
rising edges of ``clk``. While the internal reset is asserted, every valid and ready output is low,
``irq`` is low, and no transfer is accepted on either port. A transfer that the host presents in the
first cycle after ``rst_n`` rises is held by the host, as AXI requires, and is accepted within three
cycles, after which it sees the reset values of every register. The master issues nothing until a
queue is enabled or a commit is started. All rings, pins, generations, job tags and counters return to
their reset values. A reset in mid-traffic abandons every outstanding transfer, so the interconnect must be
reset with the block.

Register map
------------

Registers are 32 bits wide at 4-byte aligned offsets. Reads of unlisted offsets return zero and writes to
them are ignored. Writes honour ``wstrb`` byte by byte. Every access gets an OKAY response. A read and a
write that are accepted in the same cycle are ordered read first. Fields not listed read as zero.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 12 22 8 58

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``VERSION``
     - RO
     - [31:16] major release, [15:0] minor release, 0x00010002 for release 1.2, which adds map jobs to release 1.1 (0x00010001, the two-piece gap model) and release 1.0 (0x00010000)
   * - 0x004
     - ``BUILD``
     - RO
     - [0] traceback present, [1] protein alphabet present, [2] adaptive banding present,
       [11:8] engines, [23:16] cells per engine
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - [7:0] queue causes, [8] commit done, [9] commit failed (rejected or read error),
       [10] fatal error on a queue
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - same layout, ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``
   * - 0x020
     - ``PROF_ADDR_LO``
     - RW
     - profile image address [31:0]
   * - 0x024
     - ``PROF_ADDR_HI``
     - RW
     - profile image address [63:32]
   * - 0x028
     - ``PROF_CMD``
     - WO
     - [2:0] slot, [31] go. A write with go set starts a commit
   * - 0x02C
     - ``PROF_STATUS``
     - RO
     - [0] commit in progress, [7:4] last result, [10:8] slot of last result,
       [31:16] generation made active by the last successful commit
   * - 0x030
     - ``ENG_PARK``
     - RW
     - [n] park request for engine n
   * - 0x034
     - ``ENG_STATUS``
     - RO
     - [n] engine n parked, [8+n] engine n holds a job
   * - 0x038
     - ``CELLS_LO``
     - RO
     - cell updates since reset [31:0]. A read latches [63:32] for ``CELLS_HI``
   * - 0x03C
     - ``CELLS_HI``
     - RO
     - cell updates [63:32] as latched by the last ``CELLS_LO`` read
   * - 0x040 + 4s
     - ``PROF_SLOT[s]``
     - RO
     - [15:0] generation of the active copy (0 while the slot is empty), [16] active copy index, 0 after reset,
       [17] commit in progress on this slot
   * - 0x060 + 4s
     - ``PROF_PINS[s]``
     - RO
     - [5:0] pins on copy 0, [13:8] pins on copy 1

Queue q has its registers at 0x100 + 0x40·q.

.. list-table:: Queue registers
   :header-rows: 1
   :widths: 12 22 8 58

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``SQ_BASE_LO``
     - RW
     - submission ring address [31:6], bits [5:0] read as zero
   * - 0x04
     - ``SQ_BASE_HI``
     - RW
     - submission ring address [63:32]
   * - 0x08
     - ``CQ_BASE_LO``
     - RW
     - completion ring address [31:5], bits [4:0] read as zero
   * - 0x0C
     - ``CQ_BASE_HI``
     - RW
     - completion ring address [63:32]
   * - 0x10
     - ``SIZE``
     - RW
     - [3:0] log2 of submission ring entries, [11:8] log2 of completion ring entries, each 1 to 12
   * - 0x14
     - ``SQ_TAIL``
     - RW
     - [15:0] submission tail doorbell
   * - 0x18
     - ``SQ_HEAD``
     - RO
     - [15:0] index of the next descriptor whose data the dispatcher has not yet taken
   * - 0x1C
     - ``CQ_HEAD``
     - RW
     - [15:0] completion head doorbell
   * - 0x20
     - ``CQ_TAIL``
     - RO
     - [15:0] index of the next completion entry to be written, [31] its phase
   * - 0x24
     - ``CTRL``
     - RW
     - [0] enable, [1] drain, [2] abort (write 1, reads 0), [3] reset (write 1, reads 0),
       [15:8] weight
   * - 0x28
     - ``STATUS``
     - RO
     - [0] idle, [2] abort in progress, [3] reset in progress, [4] fatal,
       [13:8] jobs in flight
   * - 0x2C
     - ``COAL``
     - RW
     - [7:0] completion count threshold, [31:8] timer in cycles (0 disables the timer)
   * - 0x30
     - ``COUNT``
     - RO
     - completion entries written since reset, wrapping

Ring indices are masked to the ring size. Base and size registers take writes only while the queue is
disabled and idle, and ignore them otherwise. A queue with a log2 size of 0 or over 12 is never fetched
from. A weight of 0 counts as 1.

Rings
-----

A submission ring holds 2^n descriptors of 64 bytes. The host writes descriptors at the tail and then
writes ``SQ_TAIL``. The ring is empty when ``SQ_HEAD`` equals ``SQ_TAIL`` and holds at most 2^n − 1
descriptors. A descriptor slot may be reused once ``SQ_HEAD`` has passed it, because ``SQ_HEAD`` advances
only when the dispatcher takes the descriptor's data. This can be well after the data has crossed the read
data channel, because the read DMA keeps it in its reorder buffer while the dispatcher has no room.

A completion ring holds 2^m entries of 32 bytes. The block writes an entry at ``CQ_TAIL`` and advances
``CQ_TAIL`` when the entry's write response returns. Bit 255 of an entry is its phase. The phase is 1 on
the first pass through the ring after reset or queue reset and toggles at each wrap, so the host clears the
ring to zero before enabling the queue. The host consumes entries and writes ``CQ_HEAD``. The block never
holds more than 2^m − 1 entries in the ring, counting those it has reserved.

Before it fetches a descriptor the block reserves one completion entry for it (a credit), so a result never
waits for ring space. A queue is fetched from only while it is enabled, not draining, not aborting, not
resetting and not fatal, holds a descriptor, a job tag is free, and
``(CQ_TAIL − CQ_HEAD) mod 2^m + reserved < 2^m − 1``. The 32 job tags are shared by all queues.
The dispatcher holds at most 19 jobs that have been fetched but not yet bound to an engine, counted over
all queues. While every engine is parked, fetching therefore stops once 19 jobs wait, and the jobs in
flight of all queues add up to at most 19 plus the jobs that the park handed back.

Eligible queues are served in weighted round robin. A pointer visits the queues in index order. The queue
under the pointer gets up to its weight of descriptor fetches in a row while it stays eligible, then the
pointer moves on. An ineligible queue is skipped at once. A free tag is not part of eligibility: while no
tag is free the pointer stays, and the queue under it continues its run.

Completions of one queue may be written in any order. Each descriptor that has been fetched gets exactly one
completion entry unless its queue is reset first.

Descriptor
----------

Descriptors and all other memory structures are little-endian.

.. list-table:: Descriptor, 64 bytes
   :header-rows: 1
   :widths: 12 20 68

   * - byte
     - field
     - meaning
   * - 0
     - cookie (64)
     - returned unchanged in the completion entry
   * - 8
     - query address (64)
     - byte address of the byte that holds query symbol 0
   * - 16
     - target address (64)
     - byte address of the byte that holds target symbol 0
   * - 24
     - result address (64)
     - start of the CIGAR buffer, 4-byte aligned
   * - 32
     - query length (32)
     - symbols, 1 to 65,535
   * - 36
     - target length (32)
     - symbols, 1 to 65,535
   * - 40
     - result size (32)
     - bytes available at the result address
   * - 44
     - control (32)
     - see below
   * - 48
     - reserved (128)
     - ignored

.. list-table:: Descriptor control word
   :header-rows: 1
   :widths: 12 20 68

   * - bits
     - field
     - meaning
   * - [1:0]
     - mode
     - 0 global, 1 semi-global extension, 2 local, 3 map (see Map jobs)
   * - [2]
     - alphabet
     - 0 DNA, 1 protein
   * - [3]
     - CIGAR
     - 1 requests a CIGAR, 0 score only
   * - [6:4]
     - slot
     - profile slot
   * - [7]
     - query reverse complement
     - DNA only
   * - [8]
     - query encoding
     - DNA: 0 two-bit packed, 1 four-bit codes. Ignored for protein
   * - [9]
     - target encoding
     - as query encoding
   * - [17:16]
     - query offset
     - symbols to skip in the first byte: 0 to 3 for two-bit, 0 or 1 (bit 16) for four-bit
   * - [19:18]
     - target offset
     - as query offset

Sequence encodings
~~~~~~~~~~~~~~~~~~

Symbols are numbered A = 0, C = 1, G = 2, T = 3 and N = 4 for DNA, and 0 to 31 for protein.

Two-bit DNA packs four symbols per byte, the first in bits [7:6]. Field f of a sequence lies in byte
f >> 2 at bits [7 − 2(f mod 4) : 6 − 2(f mod 4)], and symbol n is field n + offset. Codes 0 to 3 are A, C,
G and T.

Four-bit DNA packs two symbols per byte, the first in bits [7:4]. Field f lies in byte f >> 1, in the high
nibble when f is even, and symbol n is field n + offset. The codes are the usual IUPAC bit masks: 1 is A,
2 is C, 4 is G, 8 is T, and every other code, ambiguity codes included, is N.

Protein uses one byte per symbol, of which bits [4:0] are the symbol. Offsets do not apply.

With reverse complement set, the aligned query is the reverse of the stored query with A and T swapped
and C and G swapped (N stays N). All spans and CIGARs refer to the aligned query.

Descriptor checks
~~~~~~~~~~~~~~~~~

The block checks each descriptor in the order below and completes a failing one at once with the first
status that applies. It makes no further read for that descriptor.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - status
     - condition
   * - ``BAD_MODE``
     - the protein alphabet with reverse complement or with mode 3
   * - ``BAD_LENGTH``
     - query length 0 or over 65,535, or for modes 0 to 2 target length 0 or over 65,535
   * - ``BAD_PROFILE``
     - the slot is empty (its generation is 0)
   * - ``BAD_BUFFER``
     - a CIGAR job of modes 0 to 2 whose result address is not 4-byte aligned or whose result size is
       under 4, or a map job whose result address is not 32-byte aligned or whose result size is under 64
   * - ``UNSUPPORTED``
     - the build lacks a feature the descriptor asks for (CIGAR without traceback, protein without
       the protein alphabet)

A job whose pinned profile asks for adaptive steering in a build without it completes with
``UNSUPPORTED`` when its engine starts it.

Completion entry
----------------

.. list-table:: Completion entry, 32 bytes
   :header-rows: 1
   :widths: 12 14 74

   * - byte
     - bits
     - field
   * - 0
     - 63:0
     - cookie of the descriptor, 0 after a descriptor read error
   * - 8
     - 95:64
     - score, signed
   * - 12
     - 111:96
     - query start (first aligned query symbol)
   * - 14
     - 127:112
     - query end (one past the last aligned query symbol)
   * - 16
     - 143:128
     - target start
   * - 18
     - 159:144
     - target end
   * - 20
     - 191:160
     - CIGAR words of the alignment
   * - 24
     - 199:192
     - status
   * - 25
     - 207:200
     - flags: [0] clipped, [1] early rejection, [2] Z-drop ended the job
   * - 26
     - 223:208
     - submission ring index of the descriptor
   * - 28
     - 239:224
     - profile generation pinned by the job, 0 if it never pinned
   * - 30
     - 242:240
     - profile slot
   * - 30
     - 246:244
     - queue
   * - 31
     - 249:248
     - engine that ran the job, 0 if none did
   * - 31
     - 255
     - phase

A job that ends with any status other than ``OK`` has CIGAR words 0, and its score and spans are 0, with
two exceptions. ``BELOW_MIN`` reached without early rejection reports the score and spans it found, and
``CIGAR_OVERFLOW`` reports the score, the spans and the number of words the CIGAR needs. Score-only
local jobs report query start and target start as 0 because no traceback locates the start. The flags are
0 for every status but ``OK``, ``BELOW_MIN`` and ``CIGAR_OVERFLOW``, and bits that the table does not list
are 0.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 10 28 62

   * - code
     - name
     - meaning
   * - 0x00
     - ``OK``
     - alignment reported
   * - 0x01
     - ``BELOW_MIN``
     - the score is under the profile's minimum, or early rejection ended the job (flag [1])
   * - 0x02
     - ``ABORTED``
     - the queue was aborted
   * - 0x10
     - ``BAD_MODE``
     - descriptor check
   * - 0x11
     - ``BAD_LENGTH``
     - descriptor check
   * - 0x12
     - ``BAD_PROFILE``
     - descriptor check
   * - 0x13
     - ``BAD_BUFFER``
     - descriptor check
   * - 0x14
     - ``UNSUPPORTED``
     - the build or the current engine lacks the feature
   * - 0x15
     - ``BAD_INDEX``
     - a map job's index header is out of range, see Map jobs
   * - 0x20
     - ``DESC_READ_ERR``
     - the descriptor read returned an error
   * - 0x21
     - ``SEQ_READ_ERR``
     - a sequence read returned an error
   * - 0x22
     - ``WRITE_ERR``
     - a CIGAR write returned an error
   * - 0x23
     - ``CIGAR_OVERFLOW``
     - the CIGAR needs more words than the result size holds
   * - 0x24
     - ``END_UNREACHABLE``
     - the global end cell held no score when the band reached it
   * - 0x25
     - ``INDEX_READ_ERR``
     - a read of a map job's index header, bucket table or position table returned an error

CIGAR words
-----------

A word holds the run length in [31:4] and the operation in [3:0]: 0 is M (a query symbol against a target
symbol, match or mismatch), 1 is I (a query symbol against a gap) and 2 is D (a target symbol against a
gap). Consecutive runs have different operations. The words are 32-bit little-endian and in forward order,
and the last word lies at the end of the result buffer. With W = ⌊result size / 4⌋ words of room and a
CIGAR of C words, word c (0 ≤ c < C) is written at result address + 4 (W − C + c). The completion entry
gives C, so the CIGAR starts at result address + 4 (W − C). A local job that scores 0 has C = 0 and writes
nothing.

When C exceeds W the job completes with ``CIGAR_OVERFLOW``, its score, its spans and C. The buffer then
holds the last W words of the CIGAR, word c at result address + 4 (W − C + c) for c ≥ C − W. No write
falls outside result address to result address + 4W − 1, and bytes of the buffer below the CIGAR are not
written.

A long CIGAR job whose sequence read fails while its tiles are recomputed completes with ``SEQ_READ_ERR``,
score, spans and words 0, and the words of its buffer are undefined. A job whose CIGAR write returns SLVERR or DECERR completes with ``WRITE_ERR``, score, spans and words 0.
The words of the buffer are then undefined, the job makes no further write to its buffer, and its
completion entry is written as usual. Every CIGAR word write of a job receives its response before the
job's completion entry is written.

Profile image
-------------

A commit copies a 1,056-byte image from ``PROF_ADDR`` into the slot's shadow copy.

.. list-table:: Profile image
   :header-rows: 1
   :widths: 12 20 68

   * - byte
     - field
     - meaning
   * - 0
     - gap open (8)
     - unsigned, added once per gap
   * - 1
     - gap extend (8)
     - unsigned, added per gap symbol, so a gap of length g costs open + g · extend
   * - 2
     - band width (8)
     - cells 1 to the cells per engine
   * - 3
     - flags (8)
     - [0] adaptive steering, [1] two-piece gaps
   * - 4
     - Z-drop (32)
     - unsigned, 0 disables Z-drop
   * - 8
     - minimum score (32)
     - signed
   * - 12
     - second gap open (8)
     - unsigned, open of the second gap piece, ignored unless flags [1] is set
   * - 13
     - second gap extend (8)
     - unsigned, extend of the second gap piece, ignored unless flags [1] is set. With both pieces a gap of
       length g costs min(open + g · extend, second open + g · second extend)
   * - 14
     - reserved (144)
     - ignored
   * - 32
     - table (8192)
     - signed 8-bit entry for query symbol a and target symbol b at byte 32 + 32a + b

The commit rejects an image whose band width is 0 or above the cells per engine, or whose table and gaps
could overflow the 9-bit difference form with either gap piece in use. The bound is the range check of
:doc:`algorithm`, given under Difference encoding and the range check for one piece and under Two-piece
gaps for two. DNA jobs use rows and columns 0 to 4.

Profile commit
--------------

A write to ``PROF_CMD`` with go set either starts a commit or is refused at once. It is refused with result
``BUSY`` when a commit is in progress on any slot or when the slot's shadow copy has a pin. A refused
commit changes nothing else. Otherwise the image is read into the shadow copy, checked, and either rejected
(the active copy is unchanged) or made active with the next generation in one cycle. Generations count
1, 2, ... per slot and wrap from 65,535 to 1. ``PROF_STATUS[0]`` is set from the cycle after a command is
accepted until the result fields hold that command's result, so a read that sees it clear also sees the
result.

.. list-table:: Commit results (``PROF_STATUS[7:4]``)
   :header-rows: 1
   :widths: 10 20 70

   * - code
     - name
     - meaning
   * - 0
     - ``NONE``
     - no commit since reset
   * - 1
     - ``DONE``
     - the image is active under the generation in ``PROF_STATUS[31:16]``
   * - 2
     - ``REJECTED``
     - the image failed the checks
   * - 3
     - ``BUSY``
     - the command was refused
   * - 4
     - ``READ_ERR``
     - the image read returned an error, the active copy is unchanged

A job pins the copy that is active in the cycle it is first bound to an engine and releases the pin when
its completion entry's write response returns. A job that a park hands back keeps its pin and is never
pinned again. A commit never waits for jobs and jobs never wait for a commit.

Queue controls
--------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - control
     - effect
   * - enable
     - while set, the queue's descriptors may be fetched. Clearing it stops fetching only
   * - drain
     - while set, nothing more is fetched and jobs in flight complete normally. ``STATUS.idle`` is set
       when none remain
   * - abort
     - nothing more is fetched until the abort is done. Jobs that are fetched but not started, and jobs
       that are running, end with ``ABORTED``, each with exactly one completion. A running job is stopped
       on its engine as described below. ``STATUS[2]`` clears once the completion entry of every such job
       has its write response
   * - reset
     - enable and drain clear, nothing more is fetched, and every job of the queue is squashed at whatever
       stage it is in, without a completion, releasing its pin, tag and credit. Reads for squashed jobs are
       discarded when they return. A read that the block has asked for remains until it has been accepted
       on AR and all its data has returned, whether it still waits in the block, is presented on AR or is
       in flight. ``STATUS[3]`` clears once no squashed job, read or write remains. From then on no read or
       write is made for those jobs, and ``SQ_TAIL``, ``SQ_HEAD``, ``CQ_HEAD``, ``CQ_TAIL`` and the phase
       are back at their reset values. The weight is kept. ``COUNT``, ``COAL`` and the coalescing count and
       timer are kept. A running job is stopped on its engine as described below
   * - weight
     - fetches per visit of the round-robin pointer

A ``CTRL`` write reaches the dispatcher as an ``SQ_TAIL`` write does, two cycles after the later of its AW
and W handshakes. Descriptors reserved before then are still read, and their jobs count as in flight.

An abort or a queue reset stops every running job of the queue on its engine, whether it is in its
forward pass, its backward pass or its traceback walk. Within 64 cycles of the AXI4-Lite write that requests it, the job
takes no further step or traceback move and its lane stops fetching for it. Reads already issued for the
job still return and are discarded. CIGAR words that the engine has not handed to
the writer are dropped, and the up to 4 words queued at the engine's output are discarded by the writer.
The job then leaves its engine with its result marked ``ABORTED``, behind at most the result of one job
ahead of it on the same engine. An aborted job gets its one ``ABORTED`` completion, and a job of a reset
queue is released without a write. In a backward pass the recompute ends once the checkpoint load or the
refetch of a start band in progress is complete, and the reads of that refetch count as reads already
issued. A job of the queue that is bound to an engine but has not started is handed back by the engine
within the same 64 cycles and completes from the dispatcher, so it does not wait for the job ahead of it.
Jobs of other queues on the engine are not affected.

A completion entry whose write returns an error sets the queue's fatal bit and ``IRQ_STATUS[10]``. The
tail still moves past that entry, and ``COUNT`` and coalescing do not count it. A fatal
queue fetches nothing more and its remaining jobs complete as usual, until a queue reset clears the bit.

Parking
-------

Setting ``ENG_PARK[n]`` stops engine n from taking new jobs. Every job bound to the engine that has not
reached its step 0 is handed back to the dispatcher and is bound again to an engine that is not parked
(the same engine, once it is unparked), with the tag, pin, copy and generation of its first binding, and
reads its sequences again there. Its completion entry names the
engine that ran it. A handed-back job waits while every engine is parked, unless its queue is aborted or
reset. ``ENG_STATUS[n]`` sets when the
engine holds no job, within the remaining cycles of its running job plus 32. Clearing the bit unparks the
engine.

Interrupts
----------

A queue counts the completion entries it writes. Its cause bit sets when the count reaches the threshold in
``COAL[7:0]`` (0 counts as 1), or when ``COAL[31:8]`` cycles have passed since the first completion that
has not yet been signalled. Either event restarts the count and stops the timer. An entry is counted in the
cycle after ``CQ_TAIL`` moves past it, and an entry counted in the cycle in which the timer expires is
signalled with that batch. A completion entry whose write response returns after a reset of its queue was
requested is not counted in ``COUNT`` or for coalescing. The commit and fatal causes
set as described above. Writing 1 to a bit of ``IRQ_STATUS`` clears it. A cause that sets in the same cycle
as its clear stays set.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests that meet
     - outcome
   * - ``SQ_TAIL`` write and a descriptor fetch
     - the dispatcher sees the new tail two cycles after the later of the AW and W handshakes. A fetch
       already issued is unaffected
   * - ``CQ_HEAD`` write and a completion
     - the credit check uses the head as last written. The order is free, and a late head only delays
       fetching
   * - commit swap and a pin
     - a pin in the swap cycle takes the copy that was active before the swap and counts on that copy,
       which is now the shadow, so the next commit to the slot is refused until the pin is released
   * - unpin and a commit command
     - the busy check sees the pin count before the unpin, so the command is refused
   * - park and a binding
     - a binding in the cycle the park bit is written completes. The job is then handed back if it
       has not started
   * - abort and a completion
     - a job whose result has reached the result writer completes with its own status. Every other job
       of the queue completes with ``ABORTED``
   * - abort or queue reset and a running job
     - the job stops within 64 cycles of the request, in its forward pass, backward pass or walk. Its
       reads already issued return and are discarded
   * - queue reset and writes in flight
     - the reset waits for the responses of every write it cannot cancel, and only then clears
       ``STATUS[3]``
   * - two commits
     - the second is refused with ``BUSY`` until the first has a result
   * - commit end and a refused command
     - a command refused in the cycle a commit ends has its ``BUSY`` reported before that commit's result, so
       the first read that sees ``PROF_STATUS[0]`` clear shows the commit's result
   * - base or size write while enabled
     - ignored

Map jobs
--------

A descriptor with mode 3 is a map job. The block computes the read's minimizers, looks them up in an index
of a reference in host memory, chains the hits and runs one local extension job per kept chain on the
engines. The map job gets one completion entry once every extension has ended and every write of its
result buffer has its response. The arithmetic is given under Read mapping in :doc:`algorithm`.

.. list-table:: Map descriptor fields
   :header-rows: 1
   :widths: 22 78

   * - field
     - use in a map job
   * - cookie
     - returned in the map job's completion entry and in every chain record
   * - query address, query length, control [8], control [17:16]
     - the read, DNA in either encoding at any symbol offset, 1 to 65,535 symbols
   * - target address
     - byte address of the 64-byte index header
   * - result address, result size
     - the result buffer, 32-byte aligned, at least 64 bytes
   * - control [3]
     - extension jobs produce CIGARs
   * - control [6:4]
     - profile slot that scores every extension job
   * - target length, control [7], [9] and [19:18]
     - ignored

The map job pins the active copy of its slot when it passes its descriptor checks, and keeps that pin,
copy and generation until its completion entry's write response returns. Every extension job runs with
that copy, so a commit to the slot affects only later jobs.

Index
~~~~~

The index is built by host software. Its header is read once per map job. The header, the bucket table
and the position table may each start at any byte address, so an entry may span two beats or two bursts.

.. list-table:: Index header, 64 bytes
   :header-rows: 1
   :widths: 10 26 64

   * - byte
     - field
     - range and meaning
   * - 0
     - reference address (64)
     - byte address of reference symbol 0
   * - 8
     - reference length (32)
     - symbols, 1 to 2^32 − 1
   * - 12
     - reference encoding (8)
     - [0]: 0 two-bit, 1 four-bit, as for sequences. Other bits are ignored
   * - 13
     - k (8)
     - k-mer length, 10 to 28
   * - 14
     - w (8)
     - window, 1 to 32 k-mers
   * - 15
     - bucket bits b (8)
     - 8 to 28, at most 2k
   * - 16
     - bucket table address (64)
     - byte address of bucket 0
   * - 24
     - position table address (64)
     - byte address of position entry 0
   * - 32
     - repeat limit (16)
     - 1 to 65,535, a bucket with more entries gives no hit
   * - 34
     - maximum gap (16)
     - 0 to 65,535
   * - 36
     - maximum distance (16)
     - 1 to 65,535
   * - 38
     - linear gap weight Wl (8)
     - any value, in 1/64 per gap symbol
   * - 39
     - logarithmic gap weight Wg (8)
     - any value, in 1/2 per bit of the gap
   * - 40
     - minimum chain score (16)
     - signed
   * - 42
     - minimum anchors (8)
     - 1 to 255
   * - 43
     - chains R (8)
     - 1 to 4
   * - 44
     - margin (16)
     - 0 to half the band width of the pinned profile, rounded down
   * - 46
     - reserved (144)
     - ignored

.. list-table:: Bucket table entry, 8 bytes, 2^b entries, entry v at bucket table address + 8v
   :header-rows: 1
   :widths: 14 86

   * - bits
     - field
   * - [31:0]
     - offset o of the bucket's first position entry
   * - [63:32]
     - count c of the bucket's position entries

.. list-table:: Position table entry, 8 bytes, entry e at position table address + 8e
   :header-rows: 1
   :widths: 14 86

   * - bits
     - field
   * - [31:0]
     - reference position r of the k-mer's last symbol
   * - [62:32]
     - key, (h >> b) mod 2^31 of the k-mer's canonical hash h
   * - [63]
     - strand, 1 when the k-mer's reverse complement is its canonical form

A k-mer of the reference with canonical hash h is listed in bucket h mod 2^b. The entries of a bucket may
come in any order, and the stage takes them in table order. The stage looks up only the read's minimizers,
so the index normally lists the minimizers of the reference, found with the header's k and w exactly as for
a read.

Result buffer
~~~~~~~~~~~~~

With R chains, the buffer holds R chain records of 64 bytes at the result address A, followed by R CIGAR
shares of Wc words each, where

::

   Wc = floor( floor((result size - 64 R) / 4) / R )

Record c lies at A + 64c and share c at A + 64R + 4c·Wc. A map job whose buffer is smaller than 64R bytes, or
for a CIGAR job smaller than 64R + 4R bytes, completes with ``BAD_BUFFER`` after its header is read. A
score-only map job writes no CIGAR words, and its records still give Wc as computed above, which may be 0. Chain
c's extension writes its CIGAR into share c exactly as a job of modes 0 to 2 writes into a result buffer of
4·Wc bytes at its address, ending at the end of the share, with ``CIGAR_OVERFLOW`` when it does not fit.

.. list-table:: Chain record, 64 bytes
   :header-rows: 1
   :widths: 12 14 74

   * - byte
     - bits
     - field
   * - 0
     - 31:0
     - window start ws on the reference
   * - 4
     - 47:32
     - window length we − ws + 1, the extension's target length
   * - 6
     - 63:48
     - query offset qoff
   * - 8
     - 95:64
     - first anchor reference position r0
   * - 12
     - 111:96
     - first anchor query position q0, in the chain's strand
   * - 14
     - 127:112
     - last anchor query position q1, in the chain's strand
   * - 16
     - 159:128
     - last anchor reference position r1
   * - 20
     - 191:160
     - chain score, signed
   * - 24
     - 207:192
     - anchors in the chain
   * - 26
     - 215:208
     - flags: [0] minus strand, [1] window start clipped, [2] window end clipped
   * - 27
     - 223:216
     - chain index c
   * - 28
     - 255:224
     - share words Wc
   * - 32
     - 511:256
     - the extension's result in the layout of a completion entry, with phase 0

The result half carries the map job's cookie, submission ring index, queue, slot and generation, and the
extension's score, spans (in the extension job's coordinates), CIGAR words, status, flags and engine. A
record is written after its extension ends and after every CIGAR word write of that extension has its
response.

Map completion
~~~~~~~~~~~~~~

.. list-table:: Fields of a map job's completion entry that differ from other jobs
   :header-rows: 1
   :widths: 12 14 74

   * - byte
     - bits
     - field
   * - 8
     - 95:64
     - best extension score among the chains whose extension ended with ``OK``, 0 if none
   * - 12
     - 127:96
     - 0
   * - 16
     - 143:128
     - minimizers of the read, saturating at 65,535
   * - 18
     - 159:144
     - anchors kept, 0 to 4,096
   * - 20
     - 191:160
     - chains kept, 0 to R, each with its record
   * - 25
     - 207:200
     - flags: [4] no chain kept, [5] anchors truncated, [6] a window was clipped
   * - 31
     - 249:248
     - 0

A map job with a status other than ``OK`` reports score, counts, chains and flags as 0, and the contents of
its result buffer are undefined. Extension statuses other than ``SEQ_READ_ERR``, ``WRITE_ERR``,
``UNSUPPORTED`` and ``ABORTED`` stay in the chain record, and the map job continues with its next chain.

.. list-table:: Map job statuses, first that applies
   :header-rows: 1
   :widths: 24 76

   * - status
     - condition
   * - descriptor checks
     - as for every descriptor, see Descriptor checks
   * - ``INDEX_READ_ERR``
     - the header read returned an error
   * - ``BAD_INDEX``
     - a header field is outside its range
   * - ``BAD_BUFFER``
     - the buffer is smaller than the records and shares need
   * - ``SEQ_READ_ERR``
     - the read's fetch returned an error. No extension is issued
   * - ``INDEX_READ_ERR``
     - a bucket or position read returned an error. No extension is issued
   * - ``SEQ_READ_ERR``, ``WRITE_ERR``, ``UNSUPPORTED``
     - the first extension that ends with one of these, after which no further extension is issued
   * - ``WRITE_ERR``
     - a chain record write returned an error
   * - ``ABORTED``
     - the queue was aborted while the map job was in flight
   * - ``OK``
     - otherwise, including a read that keeps no chain (flag [4])

A read error in the seeding and one in the lookup can both occur. The status is that of the earlier read
in the order of the table. An abort is the exception to this order. A map job whose queue is aborted before
its completion entry is written completes with ``ABORTED``, whatever error it has met, as other jobs do.

The read and the index tables are read only after the header has passed its checks, so a map job that ends
with a header read error, ``BAD_INDEX`` or ``BAD_BUFFER`` reads nothing more.

Limits and ordering
~~~~~~~~~~~~~~~~~~~

The stage holds two map jobs from their header read to the end of their chain selection, and every map job
past that point waits for or runs its extensions. At most eight map jobs hold job tags at once, counting
those that wait for the stage, those in the stage and those in their extensions, so host jobs always keep 24
tags. A map descriptor whose data arrives while eight map jobs hold tags is dropped with its tag and its
credit. Its queue's ``SQ_HEAD`` does not move past it, every later descriptor of that queue whose read is in
flight is dropped in the same way, and the queue is fetched from again, starting at that descriptor, once a
map job releases its tag. Other queues are not held. A map job that waits for the stage never holds back a
host job. A descriptor with mode 3 counts as a map descriptor for the drop whatever its checks would give,
and one whose read returned an error does not. A map job whose descriptor has arrived and waits for its
checks counts among the eight until its checks fail.

An extension job is bound to an engine like a host job, under the map job's tag, with priority over jobs
that have not been bound yet and behind jobs that a park handed back. It takes no tag, credit or pin of its
own. The extensions of one map job run one after the other, and those of different map jobs may run side by
side. ``STATUS`` counts a map job as one job in flight, and ``ENG_STATUS`` counts an engine that runs an
extension as holding a job.

.. list-table:: A map job meets another request
   :header-rows: 1
   :widths: 35 65

   * - request
     - outcome
   * - abort, map job waiting for the stage or in it
     - the map job stops issuing reads, drops its reads as they return and completes with ``ABORTED``
   * - abort, map job in an extension
     - the extension stops as any job does, and the map job completes with ``ABORTED`` once the extension
       has left its engine. No further extension is issued
   * - abort, extension issued but not yet bound to an engine (every engine parked, for example)
     - the extension is dropped without running, and the map job completes with ``ABORTED`` at once. It does
       not wait for an engine
   * - queue reset, map job in any phase
     - the map job and its extension are squashed without a completion and release the pin, tag and credit
       once every read and write of the map job has returned. An extension that no engine has taken is
       dropped, so the reset does not wait for an engine
   * - park of the engine that holds an extension that has not started
     - the extension is handed back and bound again, as any job
   * - commit to the map job's slot
     - refused with ``BUSY`` while the map job pins the shadow copy, as for any pin
   * - write error on a CIGAR word or a chain record
     - the map job completes with ``WRITE_ERR`` once the writes issued so far have their responses
