Design
======

The block is split into host-side units, which move jobs between memory and the engines, and four engines,
which compute. Every unit sits on the one clock and the synchronized reset.

::

              s_axil                                   m_axi (AR/R)          m_axi (AW/W/B)
                |                                           |                       |
           +----v-----+   queue state    +-----------+  +---v------+          +-----+-----+
           | cln_regs |----------------->| cln_disp  |->| cln_rdma |<-+       |  cln_wr   |
           +----+-----+<-----------------+--+--+--+--+  +--+---+---+  |       +--^-----^--+
                |  commit                   |  |  |        |   |      |          |     |
           +----v-----+   pin, unpin        |  |  |  jobs  |   |      |  results |     | completions
           | cln_prof |<--------------------+  |  +--------|---|------|----------|-----+ (bad descriptors)
           +----+-----+   table rows           |           |   |      |          |
                +----------------------+       v           v   |      |          |
                                  +----+---------------------+ |      |          |
                                  | cln_engine x 4           | |      |          |
                                  |  cln_unpack -> cln_band  |<+      |          |
                                  |  cln_array  -> cln_term  |--------+----------+
                                  |  cln_tb                  |
                                  +--------------------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - unit
     - files
     - function
   * - ``cln_top``
     - ``rtl/cln_top.v``
     - reset synchronizer, the units below, write-channel arbitration between nothing else
   * - ``cln_regs``
     - ``rtl/host/cln_regs.v``
     - AXI4-Lite slave, register file, doorbells, interrupt causes and coalescing, cell counter
   * - ``cln_disp``
     - ``rtl/host/cln_disp.v``, ``rtl/host/cln_disp_arb.v``, ``rtl/host/cln_disp_bind.v``,
       ``rtl/host/cln_disp_alloc.v``, ``rtl/host/cln_disp_park.v``
     - round robin, descriptor fetch and checks, job tags and tag table, credits, pin at first binding or
       map dispatch, engine binding of jobs and extensions, the limit of eight map jobs, park, abort and
       queue reset sequencing
   * - ``cln_rdma``
     - ``rtl/host/cln_rdma.v``
     - AXI4 read master for every client, reorder buffer, byte extraction
   * - ``cln_wr``
     - ``rtl/host/cln_wr.v``, ``rtl/host/cln_wr_lane.v``
     - completion ring tails and phases, CIGAR payload writes, completion entries, chain records, map
       completions, releases
   * - ``cln_prof``
     - ``rtl/prof/cln_prof.v``
     - profile slots, commit fetch and check, generations, pin counts, table reads
   * - ``cln_map``
     - ``rtl/map/cln_map*.v``
     - map jobs from header read to completion, see Map stage
   * - ``cln_engine``
     - ``rtl/engine/cln_engine.v``
     - one lane, band, array, checkpoint store, termination and traceback
   * - ``cln_unpack``
     - ``rtl/engine/cln_unpack.v``, ``rtl/engine/cln_unpack_ctx.v``, ``rtl/engine/cln_unpack_stream.v``,
       ``rtl/engine/cln_unpack_lead.v``, ``rtl/engine/cln_unpack_fetch.v``, ``rtl/engine/cln_unpack_window.v``,
       ``rtl/engine/cln_unpack_start.v``
     - job intake, table copy, sequence fetch, translation, query-profile rows, symbol streams
   * - ``cln_band``
     - ``rtl/engine/cln_band.v``, ``rtl/engine/cln_band_step.v``, ``rtl/engine/cln_band_backward.v``
     - move selection, live-cell interval, symbol intake, job switch
   * - ``cln_array``, ``cln_pe``
     - ``rtl/engine/cln_array.v``, ``rtl/engine/cln_pe.v``
     - the cells and their shadow start band
   * - ``cln_ckpt``
     - ``rtl/engine/cln_ckpt.v``
     - staging register and checkpoint store of tiled jobs

   * - ``cln_term``
     - ``rtl/engine/cln_term.v``, ``rtl/engine/cln_term_tree.v``, ``rtl/engine/cln_term_decision.v``
     - band maximum tree, absolute scores, best cell, stop conditions, result
   * - ``cln_tb``
     - ``rtl/engine/cln_tb.v``, ``rtl/engine/cln_tb_store.v``, ``rtl/engine/cln_tb_walk.v``
     - pointer store, move bits, walker, CIGAR words, start cell of local jobs

Top parameters are ``NUM_ENGINES`` (4) and ``NUM_CELLS`` (64). Build options come from the defines
``CLN_NO_TRACEBACK``, ``CLN_NO_PROTEIN`` and ``CLN_NO_ADAPTIVE``, which ``rtl/include/cln_defs.vh`` turns
into localparams. Every shared width, code and offset is a localparam of that file.

The ports of ``cln_top`` are those of :doc:`interface`. The protection inputs of the AXI4-Lite slave,
``m_axi_bid`` and ``m_axi_rlast`` are not used.

.. list-table:: ``cln_top``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, and the reset that ``cln_reset_sync`` releases on the clock
   * - ``s_axil_awaddr[11:0]``, ``s_axil_awprot[2:0]``, ``s_axil_awvalid``, ``s_axil_awready``
     - in, in, in, out
     - AXI4-Lite write address
   * - ``s_axil_wdata[31:0]``, ``s_axil_wstrb[3:0]``, ``s_axil_wvalid``, ``s_axil_wready``
     - in, in, in, out
     - AXI4-Lite write data
   * - ``s_axil_bresp[1:0]``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, out, in
     - AXI4-Lite write response
   * - ``s_axil_araddr[11:0]``, ``s_axil_arprot[2:0]``, ``s_axil_arvalid``, ``s_axil_arready``
     - in, in, in, out
     - AXI4-Lite read address
   * - ``s_axil_rdata[31:0]``, ``s_axil_rresp[1:0]``, ``s_axil_rvalid``, ``s_axil_rready``
     - out, out, out, in
     - AXI4-Lite read data
   * - ``m_axi_awid[4:0]``, ``m_axi_awaddr[63:0]``, ``m_axi_awlen[7:0]``, ``m_axi_awsize[2:0]``,
       ``m_axi_awburst[1:0]``, ``m_axi_awlock``, ``m_axi_awcache[3:0]``, ``m_axi_awprot[2:0]``,
       ``m_axi_awvalid``
     - out
     - AXI4 write address of the writer
   * - ``m_axi_awready``
     - in
     - AXI4 write address ready
   * - ``m_axi_wdata[255:0]``, ``m_axi_wstrb[31:0]``, ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
     - out, out, out, out, in
     - AXI4 write data
   * - ``m_axi_bid[4:0]``, ``m_axi_bresp[1:0]``, ``m_axi_bvalid``, ``m_axi_bready``
     - in, in, in, out
     - AXI4 write response
   * - ``m_axi_arid[4:0]``, ``m_axi_araddr[63:0]``, ``m_axi_arlen[7:0]``, ``m_axi_arsize[2:0]``,
       ``m_axi_arburst[1:0]``, ``m_axi_arlock``, ``m_axi_arcache[3:0]``, ``m_axi_arprot[2:0]``,
       ``m_axi_arvalid``
     - out
     - AXI4 read address of the read DMA
   * - ``m_axi_arready``
     - in
     - AXI4 read address ready
   * - ``m_axi_rid[4:0]``, ``m_axi_rdata[255:0]``, ``m_axi_rresp[1:0]``, ``m_axi_rlast``, ``m_axi_rvalid``,
       ``m_axi_rready``
     - in, in, in, in, in, out
     - AXI4 read data
   * - ``irq``
     - out
     - level interrupt

``cln_regs`` holds the register file of :doc:`interface` and passes its fields to the units as flat
vectors, queue q in slice q.

.. list-table:: ``cln_regs``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``s_axil_awaddr[11:0]``, ``s_axil_awvalid``, ``s_axil_awready``
     - in, in, out
     - AXI4-Lite write address
   * - ``s_axil_wdata[31:0]``, ``s_axil_wstrb[3:0]``, ``s_axil_wvalid``, ``s_axil_wready``
     - in, in, in, out
     - AXI4-Lite write data
   * - ``s_axil_bresp[1:0]``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, out, in
     - AXI4-Lite write response
   * - ``s_axil_araddr[11:0]``, ``s_axil_arvalid``, ``s_axil_arready``
     - in, in, out
     - AXI4-Lite read address
   * - ``s_axil_rdata[31:0]``, ``s_axil_rresp[1:0]``, ``s_axil_rvalid``, ``s_axil_rready``
     - out, out, out, in
     - AXI4-Lite read data
   * - ``irq``
     - out
     - level interrupt
   * - ``regs_q_enable[q]``, ``regs_q_drain[q]``, ``regs_q_weight[8q +: 8]``
     - out
     - enable, drain and weight of ``CTRL``
   * - ``regs_q_abort[q]``, ``regs_q_reset[q]``
     - out
     - a single-cycle request from a ``CTRL`` write with abort or reset set
   * - ``regs_sq_base[64q +: 64]``, ``regs_cq_base[64q +: 64]``, ``regs_sq_size[4q +: 4]``,
       ``regs_cq_size[4q +: 4]``
     - out
     - ring addresses and log2 sizes
   * - ``regs_sq_tail[16q +: 16]``, ``regs_cq_head[16q +: 16]``
     - out
     - doorbells, cleared at the end of a queue reset
   * - ``regs_eng_park[NUM_ENGINES-1:0]``
     - out
     - ``ENG_PARK``
   * - ``disp_sq_head[16q +: 16]``, ``disp_q_inflight[6q +: 6]``, ``disp_q_idle[q]``, ``disp_q_abort_busy[q]``,
       ``disp_q_reset_busy[q]``
     - in
     - ``SQ_HEAD`` and ``STATUS`` from the dispatcher
   * - ``disp_q_reset_done[q]``
     - in
     - the queue reset is complete, which clears the doorbells
   * - ``wr_cq_tail[16q +: 16]``, ``wr_cq_phase[q]``, ``wr_q_fatal[q]``
     - in
     - ``CQ_TAIL`` and the fatal bit of ``STATUS`` from the writer
   * - ``wr_cpl_done[q]``
     - in
     - a completion entry was written, for ``COUNT`` and coalescing
   * - ``eng_busy[NUM_ENGINES-1:0]``, ``eng_cells[7*NUM_ENGINES-1:0]``
     - in
     - for ``ENG_STATUS`` and the cell counter
   * - ``regs_prof_addr[63:0]``, ``regs_prof_cmd_valid``, ``regs_prof_cmd_slot[2:0]``
     - out
     - ``PROF_ADDR`` and a ``PROF_CMD`` write with go set, as at ``cln_prof``
   * - ``prof_busy``, ``prof_result_*``, ``prof_slot_committing``, ``prof_pins``, ``prof_slot_gen``,
       ``prof_slot_copy``
     - in
     - ``PROF_STATUS``, ``PROF_SLOT`` and ``PROF_PINS``, as at ``cln_prof``

Signals between units

---------------------

Per-engine and per-queue signals are flat vectors with engine or queue n in slice n. A handshake moves data
when valid and ready are both high. Every valid holds its payload until it is accepted.

A table titled with a module's name lists every port of that module, with the direction at the module. A
row that names several signals gives one direction for all of them or one for each. A name ending in ``*``
stands for every port of the module with that prefix, and a width, where given, is the port's width. The
other tables give signals between units, and the text before each table names the unit at which its
directions are given.

Read DMA clients
~~~~~~~~~~~~~~~~

Client 0 is the dispatcher, client 1 the profile store and client 2 + n the lane of engine n. The four
clients of the map stage follow the lanes, as given under Map stage. Directions in this table are at the
read DMA.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``rdma_req_valid[c]``, ``rdma_req_ready[c]``
     - in, out
     - request handshake
   * - ``rdma_req_addr[64c +: 64]``
     - in
     - byte address, any alignment
   * - ``rdma_req_len[20c +: 20]``
     - in
     - bytes, at least 1
   * - ``rdma_rsp_valid[c]``, ``rdma_rsp_ready[c]``
     - out, in
     - response handshake, at most one client valid per cycle
   * - ``rdma_rsp_data[255:0]``
     - out
     - request bytes in order, byte 0 in bits [7:0]
   * - ``rdma_rsp_bytes[5:0]``
     - out
     - valid bytes in this beat, 32 except on the last beat
   * - ``rdma_rsp_last``
     - out
     - last beat of the request
   * - ``rdma_rsp_error``
     - out
     - the beat holds bytes of a failed AXI beat, or follows one in this request

Requests of one client are answered in order. A client that stalls its stream stalls only itself.

Dispatcher and engines
~~~~~~~~~~~~~~~~~~~~~~

Directions in this table are at the dispatcher. The busy flags and cell counts of the engines go to the
register file.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``disp_job_valid[n]``, ``eng_job_ready[n]``
     - out, in
     - binding handshake, at most one engine per cycle
   * - ``disp_job_tag[4:0]``
     - out
     - job tag
   * - ``disp_job_mode[1:0]``, ``disp_job_protein``, ``disp_job_cigar``
     - out
     - descriptor fields
   * - ``disp_job_qrc``, ``disp_job_qenc``, ``disp_job_tenc``
     - out
     - descriptor fields
   * - ``disp_job_qoff[1:0]``, ``disp_job_toff[1:0]``
     - out
     - descriptor fields
   * - ``disp_job_qaddr[63:0]``, ``disp_job_taddr[63:0]``
     - out
     - descriptor fields
   * - ``disp_job_qlen[15:0]``, ``disp_job_tlen[15:0]``
     - out
     - descriptor fields
   * - ``disp_job_slot[2:0]``, ``disp_job_copy``
     - out
     - pinned profile slot and copy
   * - ``disp_park[n]``
     - out
     - ``ENG_PARK[n]``, the engine starts no job and hands back those it has not started
   * - ``eng_handback_valid[n]``, ``eng_handback_tag[5n +: 5]``
     - in
     - a job handed back, at most one per engine per cycle, taken in the cycle it is offered
   * - ``eng_busy[n]``
     - in
     - the engine holds a job in any stage, not counting a flushed lane context, for ``ENG_STATUS``
   * - ``eng_cells[7n +: 7]``
     - in
     - cell updates counted this cycle, for ``CELLS_LO`` and ``CELLS_HI``
   * - ``disp_tag_kill[31:0]``
     - out
     - per tag, the job's queue was aborted or reset, so an engine stops the job wherever it holds it

``eng_job_ready`` is high while the lane has room for a job. The dispatcher binds to the lowest-numbered
ready engine that is not parked.

Jobs that passed their checks wait for an engine in the job queue, in fetch order. While the job queue
is full and its head cannot be bound, the head is written into a job table of 32 entries, one per tag,
and its tag is marked as waiting. Once a job waits there, every later job follows it, so the job queue,
the check register and the descriptors behind them in the read DMA never stall behind a job that waits
for an engine. For each waiting tag the dispatcher keeps the set of tags that were already waiting when it
arrived, so the oldest waiting job of a live queue is found without a search. That job is read from the
job table into the return register and stands at the head in place of the job queue's own head, so
binding stays in fetch order.

At its first binding a job pins the active copy of its slot, and the dispatcher writes the job with that
copy and its generation into the job table. A parked engine hands back the job in its band's next-job slot
and then, one per cycle in binding order, the jobs its lane holds that it has not offered to the band. The
dispatcher marks each tag it takes back, reads the lowest marked tag of a live queue from the job table into
the return register, and binds that job ahead of the waiting and queued jobs to the next engine that is
ready and not parked. A waiting job that sits in the return register and cannot be bound gives way to a
handed-back job and is marked as waiting again. The rebinding takes no pin and keeps the copy and
generation, and the tag table entry is rewritten with the new engine.

A job whose tag is aborted or squashed is never bound again and does not wait behind another job.
Handed-back and waiting jobs of a stopped queue complete from their marks. A stop register takes the lowest
such tag, offers ``ABORTED`` through the completion path without an engine, and clears the mark when the
completion is taken. Their tag table entries are complete already, because a job's own fields are written
when it enters the job table. A job of a stopped queue at the head of the job queue, or in the return
register, completes from there in the same way, and the writer drops the completion for a squashed tag.

A job handed back by the lane is marked as offered and flushed, and one handed back by the band has its
lane context flushed, so both streams drop the job's reads as they return, in request order, before they
move on to the next job. The band's hand-back flushes the context that the lane recorded when the band took
the job, because a kill can make the lane hand back its own job in between. The sequence number of a
handed-back next job goes to the job after it. Flushed contexts, of handed-back and of stopped jobs, do not
count toward ``eng_busy``, so a park completes while they drain, and a read of a handed-back job never
reaches the band. They still report their reads in flight on ``eng_tag_reads``, as described under Results
and completions.

A job is stopped on its engine when the kill bit of its tag is set. ``disp_tag_kill`` is the OR of the
abort and squash marks of busy tags, registered in the dispatcher and again at each engine. The band
samples the bit of its running job one cycle later and, while the job is running, treats it as a stop
(``kill_now`` joins ``stop_now``). No further step is taken, the lane drops the rest of the job's streams,
and ``band_tok_kill`` carries one last token to the termination unit without advancing the array. The
termination unit ends the job on that token unless an earlier step has already ended it, and reports
``ABORTED`` with zero score and spans. The job counts as holding an end of the pointer store only when it
sent its step 0 row. The kill of a freshly loaded job is ignored for its first cycle, because the sampled
bit still belongs to the job before it.

A killed job that has not started leaves the engine as a parked one does. The band hands back a killed
job from its next-job slot, and the lane hands back a killed job that it has not offered to the band. Each
samples the kill bit of its own job one cycle after the engine's register and ignores it for the first
cycle after the job arrives. The dispatcher then completes the job as described above, so a job bound
behind a long job of another queue leaves within the bound of a waiting job.

The walker samples the kill bit of its walk in the same way. A killed walk is cut in the next cycle, after
at most one more move, pushes no further word, frees its end of the store and offers its result as
``ABORTED`` with zero fields once the words already queued have been taken. A result that is taken for a
walk while its tag is killed is cut two cycles later.

The abort or reset mark is set 2 cycles after the CTRL write handshake, and the kill vector adds two
registers and the band, walker or lane one more. A killed forward pass reaches the result queue of the
termination unit 8 cycles after its last token, so an engine that holds nothing ahead of the job offers
its result about 15 cycles after the request, well inside the 64 cycles of the specification. A job that
has not started is handed back about 6 cycles after the request.

Dispatcher modules
^^^^^^^^^^^^^^^^^^

``cln_disp`` only connects four modules. Signals that cross between them and end in ``_q`` are register
outputs. The job queue, the binding, the completion path and the tag table write are kept in one module,
so the path from the job queue to the tag table, the closest path of the dispatcher, crosses no module
boundary of its own.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``cln_disp_arb``
     - queue state, credits and eligibility, held queues and their rewind, weighted round robin, descriptor
       fetch address, request queue (4 deep), order queue of outstanding fetches (16 deep)
   * - ``cln_disp_bind``
     - descriptor beats and checks, drops, map dispatch, job queue (2 deep), failed-descriptor queue (2 deep),
       count of fetched jobs, waiting marks and their age, engine binding of jobs and extensions, return
       register and job table, stop register, completions without an engine, tag table
   * - ``cln_disp_alloc``
     - tag allocation, per-tag queue, abort, squash and map marks, map tag count, pin records, unpin
   * - ``cln_disp_park``
     - hand-back marks and their lowest tag of a live queue, park outputs, kill vector

The ports of ``cln_disp`` are those of its parts that leave the dispatcher.

.. list-table:: ``cln_disp``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``regs_*``
     - in
     - queue registers and park requests, as at ``cln_regs``
   * - ``disp_sq_head``, ``disp_q_*``
     - out
     - queue state, as at ``cln_disp_arb``
   * - ``wr_cq_tail``, ``wr_q_fatal``
     - in
     - completion ring state of the writer
   * - ``disp_rdma_*``, ``rdma_*``
     - out, in
     - descriptor reads of read client 0
   * - ``disp_job_*``, ``eng_job_ready``
     - out, in
     - engine binding, as in the table of the dispatcher and engines
   * - ``disp_park``, ``eng_handback_valid``, ``eng_handback_tag``
     - out, in, in
     - park and hand-back, as in the table of the dispatcher and engines
   * - ``prof_slot_gen``, ``prof_slot_copy``
     - in
     - generations and active copies of the slots
   * - ``disp_pin_*``, ``disp_unpin_*``
     - out
     - pin and unpin, as at ``cln_prof``
   * - ``disp_cpl_*``, ``wr_cpl_ready``
     - out, in
     - completions without an engine, as in the table of results and completions
   * - ``wr_tag_rd_tag``, ``disp_tag_*``
     - in, out
     - tag table read and entry, per-tag marks and the kill vector
   * - ``wr_release_valid``, ``wr_release_tag``
     - in
     - release of a tag
   * - ``wr_tag_reads[31:0]``
     - in
     - tags whose last job still has a lane read in flight, as in the table of results and completions
   * - ``disp_map_*``, ``map_ready``
     - out, in
     - map jobs to the map stage, as at ``cln_map``
   * - ``map_ext_*``, ``disp_ext_ready``
     - in, out
     - extension jobs from the map stage, as at ``cln_map``

A fetch holds its entry in the order queue until the last beat of its response is taken, so at most 16
descriptor reads are outstanding. A response is taken only while the check register is free, and the check
register empties into the job queue, the failed-descriptor queue or the map stage. Because the job table
takes any job that cannot be bound, ``cln_disp_bind`` counts the jobs that are fetched and have not yet been
bound for the first time, dispatched, dropped or completed, and a fetch is made only while the count is
below 19 (``disp_fetch_room_q``, which ``cln_disp`` ANDs into ``disp_tag_free_q`` at ``cln_disp_arb``).

.. list-table:: ``cln_disp_arb``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``regs_q_*``, ``regs_sq_*``, ``regs_cq_*``, ``wr_cq_tail``, ``wr_q_fatal``
     - in
     - queue registers, and the completion ring state of the writer
   * - ``disp_sq_head``, ``disp_q_inflight``, ``disp_q_idle``, ``disp_q_abort_busy``,
       ``disp_q_reset_busy``, ``disp_q_reset_done``
     - out
     - per queue the submission head, the jobs in flight, idle, abort and reset in progress, and the end of
       a reset
   * - ``disp_rdma_req_valid``, ``rdma_req_ready``
     - out, in
     - descriptor read request handshake of read client 0
   * - ``disp_rdma_req_addr[63:0]``, ``disp_rdma_req_len[19:0]``
     - out
     - descriptor read address and length
   * - ``disp_rsp_done``
     - in
     - the last beat of a descriptor response is taken, which pops the order queue
   * - ``disp_drop``
     - in
     - the descriptor of that beat is dropped, which frees its credit and holds its queue
   * - ``disp_q_held[7:0]``
     - out
     - per queue, descriptors are dropped as they arrive and the queue is not fetched from
   * - ``disp_map_full``
     - in
     - eight tags carry the map bit, so a held queue stays held
   * - ``disp_tag_free_q``, ``disp_free_tag_q[4:0]``
     - in
     - a tag is free and the dispatcher has room for a fetch, and the lowest free tag
   * - ``disp_decide``, ``disp_sel[2:0]``
     - out
     - a descriptor of queue ``disp_sel`` is fetched in this cycle under ``disp_free_tag_q``
   * - ``disp_meta_queue[2:0]``, ``disp_meta_sqidx[15:0]``, ``disp_meta_tag[4:0]``
     - out
     - queue, ring index and tag of the oldest outstanding fetch
   * - ``wr_release_valid``, ``disp_rel_queue[2:0]``
     - in
     - a tag is released, and its queue, which loses one job in flight

.. list-table:: ``cln_disp_bind``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``rdma_rsp_valid``, ``disp_rdma_rsp_ready``
     - in, out
     - descriptor response handshake of read client 0
   * - ``rdma_rsp_data[255:0]``, ``rdma_rsp_last``, ``rdma_rsp_error``
     - in
     - descriptor response beat
   * - ``disp_rsp_done``
     - out
     - the last beat of a descriptor response is taken
   * - ``disp_meta_queue``, ``disp_meta_sqidx``, ``disp_meta_tag``
     - in
     - queue, ring index and tag of the response
   * - ``disp_decide``, ``disp_fetch_room_q``
     - in, out
     - a fetch is made, and fewer than 19 jobs are fetched and not yet bound or ended
   * - ``disp_q_held[7:0]``, ``disp_map_count_q[3:0]``
     - in
     - held queues, and the tags that carry the map bit
   * - ``disp_drop``
     - out
     - the descriptor whose last beat is taken is dropped
   * - ``regs_eng_park[NUM_ENGINES-1:0]``, ``eng_job_ready[NUM_ENGINES-1:0]``
     - in
     - park requests, and the engines that can take a job
   * - ``disp_job_*``
     - out
     - engine binding, as in the table of the dispatcher and engines
   * - ``prof_slot_gen[127:0]``, ``prof_slot_copy[7:0]``
     - in
     - generations and active copies of the slots
   * - ``disp_pin_valid``, ``disp_pin_slot[2:0]``, ``disp_pin_tag[4:0]``
     - out
     - the pin at a first binding or a map dispatch, and the tag that takes it
   * - ``disp_map_valid``, ``map_ready``
     - out, in
     - a map job that passed its checks goes to the map stage
   * - ``disp_map_go``
     - out
     - the map job is taken, pinned and marked
   * - ``disp_map_tag[4:0]``, ``disp_map_qaddr[63:0]``, ``disp_map_qlen[15:0]``, ``disp_map_qenc``,
       ``disp_map_qoff[1:0]``, ``disp_map_taddr[63:0]``, ``disp_map_raddr[63:0]``, ``disp_map_rsize[31:0]``,
       ``disp_map_cigar``, ``disp_map_slot[2:0]``, ``disp_map_copy``
     - out
     - the map job, as at ``cln_map``
   * - ``map_ext_valid``, ``disp_ext_ready``
     - in, out
     - an extension job is bound
   * - ``map_ext_tag``, ``map_ext_cigar``, ``map_ext_slot``, ``map_ext_copy``, ``map_ext_qaddr``,
       ``map_ext_qoff``, ``map_ext_qenc``, ``map_ext_qrc``, ``map_ext_qlen``, ``map_ext_taddr``,
       ``map_ext_toff``, ``map_ext_tenc``, ``map_ext_tlen``, ``map_ext_raddr``, ``map_ext_rsize``
     - in
     - the extension job, as at ``cln_map``
   * - ``disp_tag_abort_q[31:0]``, ``disp_tag_squash_q[31:0]``
     - in
     - per tag, the queue was aborted or reset, so the job or extension completes without an engine
   * - ``disp_new_bind``, ``disp_head_tag[4:0]``, ``disp_head_slot[2:0]``
     - out
     - the job at the head, the oldest waiting job or else the job queue's head, is bound for the first
       time, with its tag and slot
   * - ``disp_tag_back_q[31:0]``, ``disp_back_tag[4:0]``
     - in
     - handed-back tags, and the lowest of them whose queue is neither aborted nor reset
   * - ``disp_ret_load``
     - out
     - the job of ``disp_back_tag`` is read from the job table into the return register
   * - ``disp_stop_take``, ``disp_stop_tag[4:0]``
     - out
     - the completion of a marked job of a stopped queue is taken, and its tag
   * - ``disp_cpl_*``, ``wr_cpl_ready``
     - out, in
     - completions without an engine, as in the table of results and completions
   * - ``wr_tag_rd_tag[4:0]``
     - in
     - tag table read address
   * - ``disp_tag_cookie`` to ``disp_tag_rsize``
     - out
     - tag table entry, as in the table of results and completions

.. list-table:: ``cln_disp_alloc``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``disp_decide``, ``disp_sel[2:0]``
     - in
     - the lowest free tag is allocated to queue ``disp_sel``
   * - ``disp_free_tag_q[4:0]``, ``disp_tag_free_q``
     - out
     - the lowest free tag and whether any tag is free, one cycle behind the busy bits and
       ``wr_tag_reads``
   * - ``regs_q_abort``, ``regs_q_reset``
     - in
     - abort and reset requests of the queues
   * - ``disp_tag_busy_q[31:0]``, ``disp_tag_abort_q[31:0]``, ``disp_tag_squash_q[31:0]``
     - out
     - per tag, busy, queue aborted and queue reset
   * - ``disp_pin_valid``, ``disp_pin_tag[4:0]``, ``disp_pin_slot[2:0]``, ``prof_slot_copy``
     - in
     - a pin, which records the pinned slot and copy of the tag
   * - ``disp_map_go``, ``disp_map_tag[4:0]``
     - in
     - a map job goes to the map stage, which sets the map bit of its tag
   * - ``disp_tag_map_q[31:0]``, ``disp_map_count_q[3:0]``
     - out
     - per tag the map bit, and the number of tags that carry it
   * - ``disp_drop``, ``disp_drop_tag[4:0]``
     - in
     - a dropped descriptor, whose tag is freed
   * - ``wr_release_valid``, ``wr_release_tag[4:0]``
     - in
     - release of a tag
   * - ``wr_tag_reads[31:0]``
     - in
     - tags whose last job still has a lane read in flight, which are not free while the bit is set
   * - ``disp_rel_queue[2:0]``
     - out
     - queue of the released tag
   * - ``disp_unpin_valid``, ``disp_unpin_slot[2:0]``, ``disp_unpin_copy``
     - out
     - unpin, one cycle after the release of a pinned tag

.. list-table:: ``cln_disp_park``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``regs_eng_park``, ``disp_park``
     - in, out
     - park requests, passed on to the engines

   * - ``eng_handback_valid``, ``eng_handback_tag``
     - in
     - hand-backs, each marked in the cycle it is offered
   * - ``disp_ret_load``
     - in
     - ``disp_back_tag`` is taken into the return register and its mark cleared
   * - ``disp_stop_take``, ``disp_stop_tag[4:0]``
     - in
     - a marked job of a stopped queue has completed, so its mark is cleared
   * - ``disp_tag_back_q[31:0]``, ``disp_back_tag[4:0]``
     - out
     - handed-back tags, and the lowest of them whose queue is neither aborted nor reset
   * - ``disp_tag_busy_q``, ``disp_tag_abort_q``, ``disp_tag_squash_q``
     - in
     - tag state for the kill vector
   * - ``disp_tag_kill[31:0]``
     - out
     - registered kill vector, as in the table of the dispatcher and engines

Profile store
~~~~~~~~~~~~~

.. list-table:: ``cln_prof``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``regs_prof_addr[63:0]``
     - in
     - image address, ``PROF_ADDR``
   * - ``regs_prof_cmd_valid``, ``regs_prof_cmd_slot[2:0]``
     - in
     - a ``PROF_CMD`` write with go set, and its slot
   * - ``prof_busy``
     - out
     - a commit is in progress
   * - ``prof_result_valid``, ``prof_result_code[3:0]``, ``prof_result_slot[2:0]``,
       ``prof_result_gen[15:0]``
     - out
     - a command has its result, with the code, slot and generation of ``PROF_STATUS``
   * - ``prof_slot_committing[s]``
     - out
     - a commit of slot s is in progress
   * - ``prof_pins[12s +: 12]``
     - out
     - pin counts of slot s, 6 bits per copy with copy 0 low
   * - ``prof_slot_gen[16s +: 16]``
     - out
     - generation of slot s, 0 while empty
   * - ``prof_slot_copy[s]``
     - out
     - active copy of slot s
   * - ``disp_pin_valid``, ``disp_pin_slot[2:0]``
     - in
     - pin the active copy of the slot in this cycle
   * - ``disp_unpin_valid``, ``disp_unpin_slot[2:0]``, ``disp_unpin_copy``
     - in
     - release one pin
   * - ``eng_tbl_req_valid[n]``, ``prof_tbl_req_ready[n]``
     - in, out
     - table row read handshake
   * - ``eng_tbl_req_slot[3n +: 3]``, ``eng_tbl_req_copy[n]``, ``eng_tbl_req_row[6n +: 6]``
     - in
     - row 0 to 31 of the table, or 32 for the header
   * - ``prof_tbl_rsp_valid[n]``, ``prof_tbl_rsp_data[255:0]``
     - out
     - the row, in request order per engine, at most one engine per cycle, never stalled
   * - ``map_tbl_req_valid``, ``prof_map_tbl_req_ready``
     - in, out
     - header row read handshake of the map stage, arbitrated after the engines
   * - ``map_tbl_req_slot[2:0]``, ``map_tbl_req_copy``
     - in
     - the copy whose header row 32 is read
   * - ``prof_map_tbl_rsp_valid``
     - out
     - the header row is on ``prof_tbl_rsp_data``
   * - ``prof_rdma_req_valid``, ``rdma_req_ready``
     - out, in
     - image read request handshake of read client 1
   * - ``prof_rdma_req_addr[63:0]``, ``prof_rdma_req_len[19:0]``
     - out
     - image address and length, 1,056 bytes
   * - ``rdma_rsp_valid``, ``prof_rdma_rsp_ready``
     - in, out
     - image response handshake
   * - ``rdma_rsp_data[255:0]``, ``rdma_rsp_bytes[5:0]``, ``rdma_rsp_last``, ``rdma_rsp_error``
     - in
     - image response beat, whose byte count is not used because every beat of an image is full

The dispatcher takes ``prof_slot_copy`` and ``prof_slot_gen`` of the slot in the cycle it pins. Table row
r holds entries (r, 0) to (r, 31), entry b in bits [8b + 7 : 8b]. Header row 32 holds gap open [7:0], gap
extend [15:8], band width [23:16], flags [31:24], Z-drop [63:32], minimum score [95:64], the largest entry
of rows and columns 0 to 4 [103:96], the largest entry of the whole table [111:104], the second gap open
[119:112] and the second gap extend [127:120]. The two largest entries are signed. The second piece is
stored as 0 when the image leaves the two-piece flag (flags [1]) clear, and bits [255:128] read 0. A row
arrives three cycles after its request is accepted.

A commit writes the table rows into the shadow copy as they arrive, reduces each row to its largest and
smallest entry in a tree of five register stages and keeps the running extremes of the rows. The open plus
extend of each gap piece is registered from the header fields, with the second at 0 for a single-piece image,
and the larger of the two forms the gap term of the range check. In the cycle after the last row leaves the
tree, the table's span and the gap term are registered. The next cycle compares their sum with the limit and
swaps or rejects.

Results and completions
~~~~~~~~~~~~~~~~~~~~~~~

The writer takes the results and CIGAR words of the engines and the completions of the dispatcher, and it
reads the dispatcher's tag table. Directions in this table are at the writer.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``eng_res_valid[n]``, ``wr_res_ready[n]``
     - in, out
     - engine result handshake
   * - ``eng_res_tag[5n +: 5]``, ``eng_res_status[8n +: 8]``, ``eng_res_flags[8n +: 8]``
     - in
     - the job, its status and flags
   * - ``eng_res_score[32n +: 32]``, ``eng_res_words[32n +: 32]``
     - in
     - score and CIGAR words
   * - ``eng_res_qstart[16n +: 16]``, ``eng_res_qend[16n +: 16]``, ``eng_res_tstart[16n +: 16]``,
       ``eng_res_tend[16n +: 16]``
     - in
     - spans
   * - ``eng_cig_valid[n]``, ``wr_cig_ready[n]``
     - in, out
     - CIGAR word handshake
   * - ``eng_cig_tag[5n +: 5]``, ``eng_cig_first[n]``, ``eng_cig_word[32n +: 32]``
     - in
     - the job, its first word, and the word as written to memory
   * - ``disp_cpl_valid``, ``wr_cpl_ready``
     - in, out
     - completion without an engine (descriptor check or descriptor read error). ``wr_cpl_ready`` comes
       from the writer's registers alone and is low in reset
   * - ``disp_cpl_tag[4:0]``, ``disp_cpl_status[7:0]``
     - in
     - its tag and status
   * - ``wr_tag_rd_tag[4:0]``
     - out
     - tag table read address, data one cycle later
   * - ``disp_tag_cookie[63:0]``, ``disp_tag_queue[2:0]``, ``disp_tag_sqidx[15:0]``
     - in
     - tag table entry
   * - ``disp_tag_slot[2:0]``, ``disp_tag_gen[15:0]``, ``disp_tag_engine[1:0]``
     - in
     - tag table entry, generation 0 when the job never pinned
   * - ``disp_tag_raddr[63:0]``, ``disp_tag_rsize[31:0]``
     - in
     - result buffer of the job
   * - ``disp_tag_abort[31:0]``, ``disp_tag_squash[31:0]``
     - in
     - per tag, the job's queue was aborted (its result becomes ``ABORTED``) or reset (its completion is
       dropped and the tag released without a write)
   * - ``disp_q_reset_done[q]``
     - in
     - the queue reset is complete, so the writer clears the ring tail, phase and fatal bit
   * - ``eng_tag_reads[32n +: 32]``
     - in
     - per tag, the lane of engine n has a read of the tag's job in flight, from the second cycle after its
       issue until the second cycle after its last response beat
   * - ``wr_release_valid``, ``wr_release_tag[4:0]``
     - out
     - the completion entry's write response returned, or a squashed job ended and no lane reports a read
       of it. The dispatcher frees the tag and the credit and releases the pin
   * - ``wr_tag_reads[31:0]``
     - out
     - ``eng_tag_reads`` of all engines ORed and registered, so the dispatcher hands out no tag whose last
       job still has a read in flight
   * - ``wr_cq_tail[16q +: 16]``, ``wr_cq_phase[q]``
     - out
     - completion ring state for ``CQ_TAIL`` and the credit check
   * - ``wr_cpl_done[q]``
     - out
     - one pulse per completion entry written, for ``COUNT`` and coalescing
   * - ``wr_q_fatal[q]``
     - out
     - a completion write of the queue returned an error

Map jobs
~~~~~~~~

The dispatcher, the writer and the profile store meet the map stage through the ports of ``cln_map``,
listed under Map stage. The dispatcher also tells the writer which tags belong to map jobs. Directions in
this table are at the writer.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``disp_tag_map[31:0]``
     - in
     - per tag, the tag carries the map bit from the map job's dispatch to its release, so an engine result
       under it is an extension and a completion comes from ``map_cpl_*``

Engine internals
~~~~~~~~~~~~~~~~

``cln_engine`` connects the lane, the band, the array, the checkpoint store, the termination unit and the
traceback unit of one engine, and registers ``disp_park`` and ``disp_tag_kill`` before they reach its units.
A build without traceback leaves out the checkpoint store and the traceback unit. Its ports are slices of
the signals between units.

.. list-table:: ``cln_engine``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``disp_job_*``, ``eng_job_ready``
     - in, out
     - binding, as in the table of the dispatcher and engines
   * - ``disp_park``, ``disp_tag_kill[31:0]``
     - in
     - park request and kill vector
   * - ``eng_handback_valid``, ``eng_handback_tag[4:0]``, ``eng_busy``, ``eng_cells[6:0]``
     - out
     - hand-back, busy and cell updates, as in the table of the dispatcher and engines
   * - ``eng_tag_reads[31:0]``
     - out
     - tags with a lane read in flight, as in the table of results and completions
   * - ``eng_tbl_req_*``, ``prof_tbl_*``
     - out, in
     - table row reads, as at ``cln_prof``
   * - ``eng_rdma_req_valid``, ``rdma_req_ready``, ``eng_rdma_req_addr[63:0]``, ``eng_rdma_req_len[19:0]``
     - out, in, out, out
     - requests of the engine's read client
   * - ``rdma_rsp_*``, ``eng_rdma_rsp_ready``
     - in, out
     - responses of the engine's read client
   * - ``eng_res_*``, ``wr_res_ready``
     - out, in
     - results, as in the table of results and completions
   * - ``eng_cig_*``, ``wr_cig_ready``
     - out, in
     - CIGAR words, as in the table of results and completions

The lane hands each job to the band controller with its profile header and then sends the job's
query-profile rows and target symbols, exactly N rows and M symbols, in order. The rows and symbols of the
start band come on the start band streams, and the band places them in the shadow start band while the job
before runs. The rest come on the main streams. The band takes a start band item in a cycle in which the
running job takes no item of that stream, and takes none while a tiled job may still fill the array from
the main streams. Each main stream moves on to the next job as soon as the band has taken the last item
of the current one.

The first 8 items of each stream after the start band are the lead items. They are read with the start band
and offered on the main streams as soon as the main streams of the job before have sent or dropped its items,
so they do not wait for the lane to drop the rest of a stopped job. When the next job's start band is in the
shadow, its step 0 follows the last step or the stop of the job before on the next cycle. Because the running
job takes a row or a symbol in almost every cycle, the shadow takes about one item per cycle over both
streams, and a start band of 32 rows and 33 symbols (band width 64) needs about 66 cycles of the running job
after its read has returned. Whatever is missing at a stop is taken at one row and one symbol per cycle before
step 0. Directions in the table below are at the lane.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``lane_job_valid``, ``band_job_ready``
     - out, in
     - job handshake
   * - ``lane_job_tag``, ``lane_job_mode``, ``lane_job_cigar``, ``lane_job_protein``
     - out
     - from the descriptor
   * - ``lane_job_qlen``, ``lane_job_tlen``
     - out
     - N and M
   * - ``lane_job_header[127:0]``
     - out
     - header row 32 of the pinned copy
   * - ``lane_job_status[7:0]``
     - out
     - ``OK``, or ``UNSUPPORTED`` when the build lacks what the job needs
   * - ``lane_qrow_valid``, ``band_qrow_ready``
     - out, in
     - query-profile row handshake
   * - ``lane_qrow_data[ROW_W-1:0]``, ``lane_qrow_error``
     - out
     - table row of the next query symbol, and its read-error mark
   * - ``lane_tsym_valid``, ``band_tsym_ready``
     - out, in
     - target symbol handshake
   * - ``lane_tsym_data[4:0]``, ``lane_tsym_error``
     - out
     - next target symbol and its read-error mark
   * - ``lane_qstart_valid``, ``band_qstart_ready``
     - out, in
     - start band row handshake
   * - ``lane_qstart_data[ROW_W-1:0]``, ``lane_qstart_error``
     - out
     - next table row of the start band, and its read-error mark
   * - ``lane_tstart_valid``, ``band_tstart_ready``
     - out, in
     - start band symbol handshake
   * - ``lane_tstart_data[4:0]``, ``lane_tstart_error``
     - out
     - next target symbol of the start band, and its read-error mark
   * - ``band_flush``
     - in
     - the job has stopped, so the lane drops the rest of its streams
   * - ``band_back``, ``band_back_tag[4:0]``
     - in
     - the next job leaves the band unstarted because of a park, so the lane drops its streams
   * - ``band_rewind_valid``, ``lane_rewind_ready``
     - in, out
     - restart both streams of the running job, for the recompute of a tile
   * - ``band_rewind_qrow[15:0]``, ``band_rewind_tsym[15:0]``
     - in
     - the first query-profile row and the first target symbol that the restarted streams deliver

The start band holds min(N, NUM_CELLS − c) rows and min(M, c + 1) symbols, where c is half the band
width rounded down, as the band counts them. After a rewind the lane drops what is left of the running
job's streams, including lead items not yet taken, and delivers its rows from ``band_rewind_qrow`` and its
symbols from ``band_rewind_tsym`` onward on the main streams, in order, up to N and M or the next rewind or
flush. The reads of a rewind belong to the running job and go ahead of any main stream read for the next
job. A bound job that has not started fetches its start band and at most two chunks of the rest of each
stream, and a lane issues a read only when reorder-buffer and window space is reserved for its data.

The band passes one token per step to the termination unit. The token has no ready, because the
termination unit takes one per cycle. Directions in the table below are at the band.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``band_tok_valid``
     - out
     - the array has advanced one step of the running job
   * - ``band_tok_first``, ``band_tok_last``
     - out
     - the step is the job's step 0, or its last step
   * - ``band_tok_empty``
     - out
     - pulses without ``band_tok_valid`` for a job that does not run in the array (its lane status is not
       ``OK``, or the build lacks what it needs), which completes with that status
   * - ``band_tok_err``
     - out
     - the band has used a symbol with a read-error mark
   * - ``band_tok_step[15:0]``, ``band_tok_i0[15:0]``
     - out
     - low 16 bits of the step number and of the query index of the band's cell 0, which give every
       position of a matrix cell

A job whose band uses a symbol with a read-error mark completes with ``SEQ_READ_ERR``, which wins over every
other status. Its cell updates still count to its last step. A symbol of the start band counts as used at
step 0. The band uses the
query symbols below N up to i0(T) + NUM_CELLS − 1 and the target symbols below M up to j0(T), where T is
the job's last step, so a global job uses every symbol.

The band and the array hold one copy of each step control for every group of ``CLN_STEP_COPY_CELLS`` (8)
cells. These are the moves into the current and the next step, the first-step flag, the local flag, the gap
terms and the start flags of step 0. Every copy is loaded on the same edge as the band's own register, so
the cells see the same values in the same cycles as with a single register. The step, load, restore and fill
enables of a group are formed in the band from the group's own copies of the running and the waiting job's
valid bits and of the checkpoint read and fill states. Only the late terms (stream valid, store stall, stop,
store end free, checkpoint read done) are shared between the groups, and the array checker asserts that
every copy equals the band's own enable. The engine registers
``disp_park`` before the band and the lane see it, so a job that the band starts in the cycle the park bit
reaches the engine still runs there.

Band controller
~~~~~~~~~~~~~~~

``cln_band`` keeps the next job and decides when it starts. Two modules below it run the job once it has
started. Every register stage is where it was when the band was one module.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``cln_band``
     - next-job registers and header decode, shadow intake of the start band, job start and hand-back,
       stream readies, result credits, job record for the termination unit, load enable copies
   * - ``cln_band_step``
     - running job registers, move rules and steering, live and matrix masks of the next step and of the
       next job's step 0, move and step enable copies, step token, pointer row flags, checkpoint data
   * - ``cln_band_backward``
     - backward pass state, checkpoint save and load entries, restore, rewind and start band fill, restore
       and fill enable copies, replay of the band maxima saved with a checkpoint

.. list-table:: ``cln_band``
   :header-rows: 1
   :widths: 40 10 50

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``lane_job_*``, ``band_job_ready``
     - in, out
     - job handshake and fields, as under engine internals
   * - ``lane_qrow_*``, ``band_qrow_ready``
     - in, out
     - main query-profile row stream
   * - ``lane_tsym_*``, ``band_tsym_ready``
     - in, out
     - main target symbol stream
   * - ``lane_qstart_*``, ``band_qstart_ready``
     - in, out
     - start band row stream
   * - ``lane_tstart_*``, ``band_tstart_ready``
     - in, out
     - start band symbol stream
   * - ``band_flush``, ``band_rewind_valid``, ``band_rewind_qrow[15:0]``, ``band_rewind_tsym[15:0]``
     - out
     - flush and rewind of the running job's streams, as under engine internals
   * - ``lane_rewind_ready``
     - in
     - the lane takes the rewind
   * - ``band_busy``
     - out
     - the band holds a next job, a running job or a backward pass, or a result of its jobs has not reached
       the traceback unit, for ``eng_busy``
   * - ``disp_park``, ``eng_tag_kill[31:0]``
     - in
     - park request and the kill bit of every tag, both registered in the engine
   * - ``band_back``, ``band_back_tag[4:0]``
     - out
     - the next job is handed back unstarted
   * - ``arr_adv``, ``arr_load``, ``arr_restore``, ``arr_fill``, ``arr_restore_first``, ``arr_pipe_adv``
     - out
     - step, load, restore and fill enables, the restore of tile 0, and the enable of the stages behind the
       loop
   * - ``arr_adv_copy[COPIES-1:0]``, ``arr_load_copy[COPIES-1:0]``, ``arr_restore_copy[COPIES-1:0]``,
       ``arr_fill_copy[COPIES-1:0]``, ``arr_move_cur_copy[COPIES-1:0]``, ``arr_move_next_copy[COPIES-1:0]``
     - out
     - the same enables and the moves, one copy per group of cells
   * - ``arr_move_cur``
     - out
     - move into the current step, read by the tile checker
   * - ``arr_load_*``
     - out
     - load constants of the next job, as in the table below
   * - ``arr_live[NUM_CELLS-1:0]``
     - out
     - live cells of the current step
   * - ``arr_row_data[ROW_W-1:0]``, ``arr_sym_data[4:0]``
     - out
     - stream item for the array, the start band item during a shadow write
   * - ``arr_shadow_row_we``, ``arr_shadow_row_idx[5:0]``, ``arr_shadow_sym_we``, ``arr_shadow_sym_idx[5:0]``
     - out
     - shadow start band writes of the next job
   * - ``band_info_*``, ``band_tok_*``
     - out
     - job record and step token, as at ``cln_term``
   * - ``term_kmax_valid``, ``term_kmax[5:0]``, ``term_kmax_has``, ``term_stop``, ``term_stop_seq[1:0]``
     - in
     - band maximum and stop, as at ``cln_term``
   * - ``term_res_done``
     - in
     - the traceback unit took a result, which returns a result credit
   * - ``tb_start_ok``, ``tb_row_stall``, ``tb_tile_ok``, ``tb_bwd_*``
     - in
     - from the traceback unit, as listed in its section
   * - ``tb_row_valid``, ``tb_row_first``, ``tb_row_move``, ``tb_row_last``, ``tb_row_two``
     - out
     - pointer row flags, as at ``cln_tb``
   * - ``band_bwd_err``, ``band_bwd_end``, ``band_keep_valid``, ``band_keep_tile[7:0]``
     - out
     - backward pass and kept tile, as at ``cln_tb``
   * - ``ckpt_save``, ``ckpt_save_idx[4:0]``, ``ckpt_late``, ``ckpt_late_data[6:0]``, ``ckpt_load``,
       ``ckpt_load_idx[4:0]``, ``ckpt_next_valid``, ``ckpt_next_idx[4:0]``
     - out
     - checkpoint requests, as at ``cln_ckpt``
   * - ``ckpt_band[CKPT_W-1:0]``, ``ckpt_band_in[CKPT_W-1:0]``
     - out, in
     - the band's fields of a checkpoint, saved and loaded
   * - ``ckpt_load_done``, ``ckpt_busy``
     - in
     - as at ``cln_ckpt``

The band reads the gap model from the flags of the header it takes with the job. A two-piece job
(``CLN_PROF_FLAG_TWO_PIECE`` set) brings its second gap open and extend, and the band hands the array both
pieces with the job's other load constants. Each of them is a register of the next job, so the array latches
them on ``arr_load`` as it does the first piece. Z-drop of a two-piece job scales the skew by the smaller
extend, which the band forms at the job take and registers, so the step token still carries one extend.
Directions in the table below are at the band.

.. list-table:: Job model and load constants
   :header-rows: 1
   :widths: 40 10 50

   * - signal
     - dir
     - meaning
   * - ``arr_load_local``, ``arr_load_center[5:0]``
     - out
     - local mode and the center cell c of the next job
   * - ``arr_load_gap_open[7:0]``, ``arr_load_gap_extend[7:0]``
     - out
     - first gap piece, o1 and e1
   * - ``arr_load_gap_two``
     - out
     - the next job has two gap pieces
   * - ``arr_load_gap_open2[7:0]``, ``arr_load_gap_extend2[7:0]``
     - out
     - second gap piece, o2 and e2, as the header holds them (0 for a single-piece job)
   * - ``band_tok_gap_extend[7:0]``
     - out
     - extend that scales the Z-drop skew, e1 or min(e1, e2)
   * - ``band_info_two``, ``band_info_edge2``
     - out
     - model of the job in the record for the termination unit, and the second piece opens more cheaply
       (o2 + e2 below o1 + e1), which selects the fixed pointers of step −1 for the walk
   * - ``tb_row_two``
     - out
     - model of the job whose pointer row is on ``tb_row_ptr``, valid with ``tb_row_valid``

A two-piece job has tiles of 512 steps and a single-piece job tiles of 1,024, so the tiled and grouped
decisions, the checkpoint entries and the first row of each recomputed tile all follow the job's model.

``cln_band_step`` takes the next job's fields on ``arr_load`` and a loaded checkpoint on ``arr_restore``.
Its band maximum comes from the termination unit, except for the first two steps after a restore, which
use the values saved with the checkpoint (``bwd_replay``).

.. list-table:: ``cln_band_step``
   :header-rows: 1
   :widths: 40 10 50

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``arr_load``
     - in
     - the next job starts
   * - ``nj_seq_q``, ``nj_tag_q``, ``nj_qlen_q``, ``nj_tlen_q``, ``nj_width_q``, ``nj_adaptive_q``,
       ``nj_mode_q``, ``nj_cigar_q``, ``nj_tiled_q``, ``nj_grouped_q``, ``nj_two_q``, ``nj_smax_q``,
       ``nj_bound_q``, ``nj_drop_extend_q``
     - in
     - fields of the next job
   * - ``nj_err_q``, ``nj_rows_got_q[6:0]``, ``nj_syms_got_q[6:0]``
     - in
     - read-error mark of the shadow start band, and the rows and symbols it holds
   * - ``lane_qrow_valid``, ``lane_qrow_error``, ``lane_tsym_valid``, ``lane_tsym_error``
     - in
     - main stream items on offer
   * - ``eng_tag_kill[31:0]``
     - in
     - kill bit of every tag
   * - ``term_stop``, ``term_stop_seq[1:0]``
     - in
     - stop of the job with that sequence number
   * - ``term_kmax_valid``, ``term_kmax[5:0]``, ``term_kmax_has``
     - in
     - band maximum of step t − 2
   * - ``tb_row_stall``
     - in
     - the pointer store cannot take the next row
   * - ``bwd_idle``, ``bwd_run``, ``bwd_stop_q``, ``bwd_refill_q``
     - in
     - backward pass state
   * - ``bwd_leave``, ``bwd_tile_last``
     - in
     - the backward pass ends, and the step is the last one of a recomputed tile
   * - ``bwd_replay``, ``bwd_replay_kmax[6:0]``
     - in
     - band maximum and valid bit replayed from the checkpoint
   * - ``arr_restore``, ``load_step[17:0]``
     - in
     - restore the running job from the checkpoint, at that step
   * - ``ckpt_i0``, ``ckpt_next_i0``, ``ckpt_next_j0``, ``ckpt_rows_left``, ``ckpt_syms_left``,
       ``ckpt_move_cur``, ``ckpt_move_next``, ``ckpt_live``, ``ckpt_mat``
     - in
     - fields of the loaded checkpoint
   * - ``cj_active_q``, ``cj_tiled_q``, ``cj_grouped_q``, ``cj_two_q``
     - out
     - a job is in its forward pass, it is tiled or grouped, and it has two gap pieces
   * - ``cj_step_q[17:0]``, ``cj_qlen_q[15:0]``, ``cj_tlen_q[15:0]``
     - out
     - step, N and M of the running job
   * - ``tb_pend_q``
     - out
     - a CIGAR job has started and its step 0 row has not been sent
   * - ``fwd_rows_q``
     - out
     - the forward pass of a CIGAR job sends the row of its next step
   * - ``cj_done``, ``stop_now``
     - out
     - the last step advances, and the job stops on a termination stop or a kill
   * - ``cj_items_left``
     - out
     - the job still has rows or symbols on the main streams
   * - ``row_need``, ``sym_need``
     - out
     - the next step takes a query-profile row or a target symbol
   * - ``arr_adv``, ``arr_adv_copy``, ``arr_pipe_adv``
     - out
     - step enable, its copies per group of cells, and the enable of the pipeline stages behind the loop
   * - ``arr_move_cur``, ``arr_move_cur_copy``, ``arr_move_next_copy``, ``arr_live[NUM_CELLS-1:0]``
     - out
     - moves into the current and the next step, and the live cells of the current step
   * - ``band_tok_valid``, ``band_tok_first``, ``band_tok_last``, ``band_tok_kill``, ``band_tok_err``,
       ``band_tok_step``, ``band_tok_i0``, ``band_tok_diag``, ``band_tok_kend``, ``band_tok_row``,
       ``band_tok_bound``, ``band_tok_gap_extend``, ``band_tok_mat``
     - out
     - step token to the termination unit
   * - ``tb_row_valid``, ``tb_row_first``, ``tb_row_move``, ``tb_row_last``, ``tb_row_two``
     - out
     - pointer row flags to the traceback unit
   * - ``ckpt_band[CKPT_W-1:0]``, ``ckpt_late_data[6:0]``
     - out
     - state saved at the first step of a tile, and its late field

``cln_band_backward`` holds the backward pass state machine of the section on tiled jobs. It also names the
checkpoint entries of the forward pass saves, because a refill saves its tiles the same way.

.. list-table:: ``cln_band_backward``
   :header-rows: 1
   :widths: 40 10 50

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``arr_load``, ``arr_adv``
     - in
     - a job starts, and the array takes a step
   * - ``stop_now``, ``cj_done``
     - in
     - the forward pass stops or ends
   * - ``cj_active_q``, ``cj_tiled_q``, ``cj_grouped_q``, ``cj_two_q``, ``cj_step_q[17:0]``, ``cj_qlen_q``,
       ``cj_tlen_q``
     - in
     - running job, from ``cln_band_step``
   * - ``fwd_rows_q``
     - in
     - the forward pass sends the row of its next step, from ``cln_band_step``
   * - ``row_need``, ``sym_need``
     - in
     - the step takes a query-profile row or a target symbol
   * - ``lane_qrow_valid``, ``lane_qrow_error``, ``lane_tsym_valid``, ``lane_tsym_error``
     - in
     - main stream items on offer, for the fill and the read-error marks of a recompute
   * - ``band_rewind_valid``, ``lane_rewind_ready``
     - out, in
     - rewind handshake
   * - ``band_rewind_qrow[15:0]``, ``band_rewind_tsym[15:0]``
     - out
     - first row and symbol of the tile's start band
   * - ``tb_tile_ok``, ``tb_bwd_valid``, ``tb_bwd_walk``, ``tb_bwd_keep``, ``tb_bwd_step[16:0]``,
       ``tb_bwd_stop``
     - in
     - from the traceback unit, as listed in its section
   * - ``band_keep_valid``, ``band_keep_tile[7:0]``
     - out
     - the forward pass of a tiled job has sent a pointer row, and the tile of the last step that sent one,
       whose rows the store holds, both held until the next job starts
   * - ``band_bwd_err``, ``band_bwd_end``
     - out
     - a recompute used a symbol with a read-error mark, and the backward pass has ended
   * - ``bwd_idle``, ``bwd_run``
     - out
     - no backward pass is in progress, and a tile is being recomputed
   * - ``bwd_stop_q``
     - out
     - the pass stops after the end of the walk or a read error
   * - ``bwd_refill_q``
     - out
     - the run in progress is a group refill, which sends no pointer rows
   * - ``bwd_leave``
     - out
     - the pass ends, once the checkpoint store is idle
   * - ``bwd_tile_last``
     - out
     - the array takes the last step of the tile or refill
   * - ``bwd_replay``, ``bwd_replay_kmax[6:0]``
     - out
     - band maximum of one of the two steps before the checkpoint, for the first two steps after a restore
   * - ``load_step[17:0]``
     - out
     - first step of the tile or refill to be restored
   * - ``arr_restore``, ``arr_restore_copy``, ``arr_restore_first``
     - out
     - restore enable, its copies per group of cells, and the restore of tile 0
   * - ``arr_fill``, ``arr_fill_copy``
     - out
     - start band fill enable and its copies
   * - ``fill_row_in``, ``fill_sym_in``
     - out
     - the fill position lies inside the matrix, so the fill takes an item of that stream
   * - ``ckpt_save``, ``ckpt_save_idx[4:0]``, ``ckpt_late``
     - out
     - checkpoint save, its entry, and the late field one cycle later
   * - ``ckpt_load``, ``ckpt_load_idx[4:0]``
     - out
     - checkpoint load and its entry
   * - ``ckpt_next_valid``, ``ckpt_next_idx[4:0]``
     - out
     - entry of the next load, named ahead
   * - ``ckpt_load_done``, ``ckpt_busy``
     - in
     - the load is answered, and the store is writing or reading
   * - ``ckpt_i0[18:0]``, ``ckpt_kmax[13:0]``
     - in
     - fields of the loaded checkpoint

Array
~~~~~

``cln_array`` holds ``NUM_CELLS`` cells (``cln_pe``) in a column, cell k below cell k − 1. Cell 0 takes a
new target symbol from ``arr_sym_data`` after a right move, and the bottom cell takes a new query-profile
row from ``arr_row_data`` after a down move. The array keeps one copy of the job constants and of the
first-step flag for each group of ``CLN_STEP_COPY_CELLS`` cells, and forms every sum that the cells compare
against at the job load, so the cell loop adds only one registered constant to two registered operands. The
constants are O1 = o1 + e1, O2 = o2 + e2, the flag O1 ≤ O2, and k_oo = O2 − O1, k_oe = e2 − O1,
k_eo = O2 − e1 and k_ee = e2 − e1, all modulo 512. The start flags of cells c − 1 and c, which hold (−1, 0)
and (0, −1) at step −1, are registered at the load as well.

.. list-table:: ``cln_array``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``arr_adv``, ``arr_pipe_adv``
     - in
     - step enable, and the enable of the residue token behind the loop
   * - ``arr_load``, ``arr_restore``, ``arr_fill``
     - in
     - the band's own load, restore and fill enables, read only by the array checker
   * - ``arr_adv_copy[COPIES-1:0]``, ``arr_load_copy[COPIES-1:0]``, ``arr_restore_copy[COPIES-1:0]``,
       ``arr_fill_copy[COPIES-1:0]``
     - in
     - step, load, restore and fill enables of each group of cells
   * - ``arr_restore_first``
     - in
     - the restore is of tile 0, so the first-step flag is set again
   * - ``arr_move_cur_copy[COPIES-1:0]``, ``arr_move_next_copy[COPIES-1:0]``
     - in
     - moves into the current and the next step, per group of cells
   * - ``arr_load_local``, ``arr_load_center[5:0]``
     - in
     - local mode and the center cell c of the job being loaded
   * - ``arr_load_gap_open[7:0]``, ``arr_load_gap_extend[7:0]``
     - in
     - first gap piece, o1 and e1
   * - ``arr_load_gap_two``, ``arr_load_gap_open2[7:0]``, ``arr_load_gap_extend2[7:0]``
     - in
     - the job has two gap pieces, and the second piece, o2 and e2
   * - ``arr_live[NUM_CELLS-1:0]``
     - in
     - live cells of the current step
   * - ``arr_row_data[ROW_W-1:0]``, ``arr_sym_data[4:0]``
     - in
     - query-profile row for the bottom cell and target symbol for cell 0, also the data of the shadow writes
   * - ``arr_shadow_row_we``, ``arr_shadow_row_idx[5:0]``, ``arr_shadow_sym_we``, ``arr_shadow_sym_idx[5:0]``
     - in
     - write of a start band row or symbol into the shadow of one cell
   * - ``arr_ckpt_in[CKPT_W-1:0]``, ``arr_ckpt[CKPT_W-1:0]``
     - in, out
     - the cells' fields of a checkpoint, cell k in bits [96k +: 96], loaded and saved
   * - ``arr_res_valid``
     - out
     - ``arr_adv`` registered on ``arr_pipe_adv``, which marks the step whose residues are on ``arr_rel``,
       read by the array testbench
   * - ``arr_h[9*NUM_CELLS-1:0]``, ``arr_hv[NUM_CELLS-1:0]``
     - out
     - H of every cell and its valid bit, read by the array checker and the array testbench
   * - ``arr_rel[20*NUM_CELLS-1:0]``
     - out
     - the low 20 bits of every cell's residue, by which the band maximum orders the cells of one step
   * - ``arr_ptr[8*NUM_CELLS-1:0]``
     - out
     - pointer of every cell in the last step, which is ``tb_row_ptr``

The cells of one group see the same step controls in the same cycle. A cell receives the H, I1 and I2 of
cell k − 1 and the H, D1 and D2 of cell k + 1, and takes its up and left neighbours from these and from its
own values by the move into the step. At step 0 every cell shows the start values of step −1 in place of
its own, and the edge cells receive invalid neighbours.

.. list-table:: ``cln_pe``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``pe_adv``, ``pe_load``, ``pe_restore``, ``pe_fill``
     - in
     - step, load, restore and fill enables of the cell's group
   * - ``pe_first``
     - in
     - the step being computed is step 0, so the cell shows the start values of step −1
   * - ``pe_move_cur``, ``pe_move_next``
     - in
     - moves into the current and the next step
   * - ``pe_local``
     - in
     - local mode, which floors H at 0
   * - ``pe_gap_o[8:0]``, ``pe_gap_e[8:0]``, ``pe_gap_oe[8:0]``
     - in
     - o1, e1 and O1
   * - ``pe_two``
     - in
     - the job has two gap pieces, without which I2 and D2 stay invalid
   * - ``pe_gap_o2[8:0]``, ``pe_gap_e2[8:0]``, ``pe_gap_oe2[8:0]``
     - in
     - o2, e2 and O2
   * - ``pe_gap_le``
     - in
     - O1 ≤ O2, which orders the open arms of the two pieces
   * - ``pe_gap_k_oo[8:0]``, ``pe_gap_k_oe[8:0]``, ``pe_gap_k_eo[8:0]``, ``pe_gap_k_ee[8:0]``
     - in
     - k_oo, k_oe, k_eo and k_ee, which compare an arm of the first piece with an arm of the second
   * - ``pe_live``
     - in
     - the cell is live in the step being computed, otherwise its new values are invalid and its pointer is 0
   * - ``pe_load_origin``
     - in
     - the cell is the center cell of the job being loaded, whose step 0 diagonal term is the origin
   * - ``pe_start_del``, ``pe_start_ins``
     - in
     - the cell holds (−1, 0) or (0, −1) in step −1
   * - ``pe_start_h[8:0]``, ``pe_start_gap[8:0]``, ``pe_start_gap2[8:0]``
     - in
     - H of those cells in step −1 (−O1, or −min(O1, O2) for a two-piece job, and 0 in local mode), and the
       first and second gap values −O1 and −O2
   * - ``prev_view_h[8:0]``, ``prev_view_hv``, ``prev_view_i[8:0]``, ``prev_view_iv``, ``prev_view_i2[8:0]``,
       ``prev_view_i2v``, ``prev_view_small``
     - in
     - H, I1 and I2 of cell k − 1 with their valid bits, and its small flag
   * - ``next_view_h[8:0]``, ``next_view_hv``, ``next_view_d[8:0]``, ``next_view_dv``, ``next_view_d2[8:0]``,
       ``next_view_d2v``, ``next_view_small``
     - in
     - H, D1 and D2 of cell k + 1 with their valid bits, and its small flag
   * - ``next_row[ROW_W-1:0]``, ``prev_sym[4:0]``
     - in
     - row of cell k + 1 and symbol of cell k − 1, which move in on a down or a right move and on a fill
   * - ``pe_shadow_row_we``, ``pe_shadow_row[ROW_W-1:0]``, ``pe_shadow_sym_we``, ``pe_shadow_sym[4:0]``
     - in
     - write of the cell's shadow row and symbol, which the next job's load takes
   * - ``prev_rel[CELL_REL_W-1:0]``, ``next_rel[CELL_REL_W-1:0]``
     - in
     - residues of cells k − 1 and k + 1, the source of this cell's residue when its own H was invalid
   * - ``pe_ckpt_in[CKPT_W-1:0]``, ``pe_ckpt[CKPT_W-1:0]``
     - in, out
     - the cell's checkpoint fields, H in the low bits and D2 with its valid bit on top
   * - ``view_h[8:0]``, ``view_hv``, ``view_i[8:0]``, ``view_iv``, ``view_d[8:0]``, ``view_dv``,
       ``view_i2[8:0]``, ``view_i2v``, ``view_d2[8:0]``, ``view_d2v``, ``view_small``
     - out
     - the cell's values of the step before as the neighbours see them, and whether H is exactly 128 or less
   * - ``pe_row_q[ROW_W-1:0]``, ``pe_sym_q[4:0]``
     - out
     - the cell's query-profile row and target symbol
   * - ``pe_h_q[8:0]``, ``pe_hv_q``
     - out
     - H of the last step and its valid bit
   * - ``pe_rel_d[CELL_REL_W-1:0]``
     - out
     - the cell's residue, its source's residue plus the 9-bit step of H since the source
   * - ``pe_ptr_q[7:0]``
     - out
     - pointer of the last step, a single-piece pointer in the low 4 bits

Lane
~~~~

``cln_unpack`` holds two job contexts, the running job and the job bound behind it. A context takes the
descriptor at binding, copies the header and the table rows of the pinned copy into its half of a local table,
and then starts its sequence reads. A context is freed when the band holds the job and its streams and start
band streams have ended. A tiled CIGAR job (N + M − 1 above 1,024, or above 512 when the header's two-piece
flag is set) can still be rewound after that, so its context is kept until the band flushes it. The band must
therefore flush every such job once when it ends, whether or not items remain, and it can rewind no other job.
With the parameter ``REWIND`` at 0 the lane takes no rewind and keeps no context after its streams end.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``cln_unpack``
     - the parts below, the local table and its read port, the main outputs shared by the main streams and
       the lead items
   * - ``cln_unpack_ctx``
     - both contexts, binding order, table copy, job offer and hand-back, flush and retire, rewind handshake
   * - ``cln_unpack_stream``
     - control of both main streams, their windows, an output queue of 2 rows and one of 4 symbols, filler
       items of a stopped job
   * - ``cln_unpack_lead``
     - start band reads and streams, their units, an output queue of 2 rows and one of 4 symbols, lead items,
       start band outputs
   * - ``cln_unpack_fetch``
     - chunk state per context and stream, read order, request bookkeeping (12 reads)
   * - ``cln_unpack_window``
     - one per stream: 4 chunk slots, beat reader, symbol extraction, complement
   * - ``cln_unpack_start``
     - one per stream: start band reads, and a window of 2 slots for them, sized by ``NUM_CELLS``

A sequence is read in chunks of 256 bytes counted from its start address, and the last chunk ends at the
byte that holds the last symbol. A reversed query is read from its top chunk down, and its window reads
every chunk from the top beat down and complements the symbols. A read is issued only when a slot of its
window is free, and the slot stays reserved until its last beat has been read out. A read is also issued
only when its bursts fit beside the bursts of the lane's reads in flight within the 8 that the read DMA
holds for a client, counting 3 for a chunk and 2 for a start band read until the read's last response beat.
Every read the lane makes therefore goes out without waiting in the read DMA's queues for the lane's own
earlier reads. The lane takes a response beat in every cycle, so it never stalls the read DMA and never
leaves data waiting in the reorder buffer.

Each stream's start band unit issues one read per job, in binding order, as soon as the job's header has
arrived and a slot of its window is free. The read covers the bytes that hold the start band and the lead
items, at most 72 items and so at most 3 beats, and ends at the last symbol for a reversed query. The unit
then extracts the jobs one at a time in the same order, and a job dropped after its read was issued is
still started so that its slot is released. Start band reads go first, then the running job's reads,
and otherwise the query and the target take turns. The query holds the turn after reset, and the turn
passes to the other stream after every chunk read of either stream, for whichever job, while start band
reads leave it where it is. A job bound behind the running job reads at most the
first two chunks of the rest of each stream and reads the remainder once it is the running job. The main
streams of a job begin after its lead items, and a main stream offers no item of a job until the start
band unit has finished with that job. The start band rows are looked up in the table in cycles that the
main query stream leaves free.

A rewind is taken while no earlier rewind is still clearing, and the band never raises ``band_flush`` in
the cycle of a rewind. Both windows and output queues are then cleared, and every chunk already asked for
is discarded when it arrives. The running job is read again from the chunk that holds row
``band_rewind_qrow`` or symbol ``band_rewind_tsym``. When a stream had already moved to the next job, that
job later continues from its first item that the band has not taken, read again after the running job. A
rewind to N or M delivers nothing on that stream. Read-error marks of the symbols read again come from
the new reads.

A job stops reading once the kill bit of its tag is set or the writer takes the engine's result for its tag
(``eng_res_valid``, ``wr_res_ready`` and ``eng_res_tag``, which the lane also receives). From the next cycle
its context asks for no chunk, and a start band read of the job that has not been issued is withdrawn, as it
is for a job that is handed back or flushed. The windows drop the job's chunks as they return. The band may
meet the stop in the fill of a start band refetch, which needs an item for every row and column inside the
matrix. Each main stream of a stopped job therefore offers filler items (undefined data without a read-error
mark) once none of the job's items is left between its window and its output queue, until the band flushes
the job. A stopped stream moves on to the next job only at that flush, after its window has released every
chunk it asked for, so the fill ends without new reads and the job's last reads are those issued before the
stop.

Reads of a job that is handed back or stopped are never taken by another job. A response goes to the window
slot or start band slot that its read reserved, in request order, and a stream moves on from a dropped job
only when its window has released every chunk issued for that job. A context is freed only when all four
streams have passed its job, so a context is bound again only once every read of its previous job has
returned. Tags route no data in the lane.

The fetch marks every entry of its request book with the context of the read and counts the reads of each
context from issue to last response beat. A read counts as soon as it is issued, so one that is presented
on the read client but not yet accepted, or queued in the read DMA, or waiting on AR, counts as well. The
lane registers the tags of the contexts that have reads in flight as ``lane_tag_reads``, whether the job
runs, waits, was handed back or was stopped. A job behind a running one can hold its context long after its
reads have returned, because its chunks wait in the windows, and such a job is not reported.

Size of the lane
^^^^^^^^^^^^^^^^

The table gives the cells of ``cln_unpack`` in a generic Yosys synthesis at the parameters of the layout
flow (``NUM_CELLS`` 16, ``ROW_W`` 256, ``REWIND`` 1). The lane's sources and the common RAM and FIFO files
were read with ``read_slang -D CLN_ASAP7_MACROS --keep-hierarchy``, with the four ASAP7 macros as empty
black boxes, and measured with ``synth -top cln_unpack`` and ``stat``. Each part includes its FIFOs and RAM
wrappers, and a macro counts as one cell. Both builds place the local table and the two main windows in 12
macros of 64 x 64 bits. The earlier build kept 2 beats in a queue behind each window and 4 rows in each row
queue, registered every response beat and copied the start band fields into each start band unit, and
sized the start band windows for 64 cells at every cell count.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - part
     - cells, earlier build
     - cells
   * - ``cln_unpack`` itself, with the burst queue and the local table
     - 524
     - 524
   * - ``cln_unpack_ctx``
     - 5,246
     - 5,258
   * - ``cln_unpack_fetch``, with the request book
     - 3,654
     - 2,830
   * - ``cln_unpack_stream``, with its output queues
     - 2,343
     - 1,557
   * - ``cln_unpack_window`` of the two main streams, with their RAM wrappers
     - 3,917
     - 2,524
   * - ``cln_unpack_lead``, with its output queues
     - 2,547
     - 1,763
   * - ``cln_unpack_start`` of both streams, with their windows
     - 13,333
     - 4,556
   * - total
     - 31,564
     - 19,012
   * - flip-flops in the total
     - 11,939
     - 4,882

The same synthesis gives 18,325 cells at 8 cells and 26,166 at 64, where each start band window holds 2
slots of 4 beats in flip-flops (2,056 bits, below the 4,096 bits from which an array is placed in macros).

Parts of the lane
^^^^^^^^^^^^^^^^^

``cln_unpack`` instantiates the parts and connects them by name. Signals that carry a value for each context
place context 0 in the low half (``ctx_qaddrs`` holds the query address of context 0 in [63:0]), and flag
vectors such as ``ctx_held_q`` hold context n in bit n.

.. list-table:: ``cln_unpack``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``disp_job_*``, ``eng_job_ready``
     - in, out
     - binding, as in the table of the dispatcher and engines
   * - ``disp_park``, ``eng_tag_kill[31:0]``
     - in
     - park request and the kill bit of every tag, registered in the engine
   * - ``eng_handback_valid``, ``eng_handback_tag[4:0]``
     - out
     - a job handed back to the dispatcher, by the lane or for the band
   * - ``eng_tbl_req_valid``, ``prof_tbl_req_ready``
     - out, in
     - table row read handshake, as at ``cln_prof``
   * - ``eng_tbl_req_slot[2:0]``, ``eng_tbl_req_copy``, ``eng_tbl_req_row[5:0]``
     - out
     - slot, copy and row of the read
   * - ``prof_tbl_rsp_valid``, ``prof_tbl_rsp_data[255:0]``
     - in
     - the row read, of which a build without protein keeps entries 0 to 4
   * - ``eng_rdma_req_valid``, ``rdma_req_ready``
     - out, in
     - sequence read request handshake of the engine's read client
   * - ``eng_rdma_req_addr[63:0]``, ``eng_rdma_req_len[19:0]``
     - out
     - byte address and length of a chunk or start band read
   * - ``rdma_rsp_valid``, ``eng_rdma_rsp_ready``
     - in, out
     - response handshake, ready in every cycle after reset
   * - ``rdma_rsp_data[255:0]``, ``rdma_rsp_bytes[5:0]``, ``rdma_rsp_last``, ``rdma_rsp_error``
     - in
     - response beat, whose byte count is not used because every beat but the last of a read is full and
       the window needs no more
   * - ``lane_job_*``, ``band_job_ready``
     - out, in
     - job handshake and fields, as under engine internals
   * - ``lane_qrow_*``, ``band_qrow_ready``, ``lane_tsym_*``, ``band_tsym_ready``
     - out, in, out, in
     - main streams, as under engine internals
   * - ``lane_qstart_*``, ``band_qstart_ready``, ``lane_tstart_*``, ``band_tstart_ready``
     - out, in, out, in
     - start band streams, as under engine internals
   * - ``band_flush``, ``band_back``, ``band_back_tag[4:0]``
     - in
     - flush and hand-back by the band, as under engine internals
   * - ``band_rewind_valid``, ``band_rewind_qrow[15:0]``, ``band_rewind_tsym[15:0]``
     - in
     - rewind of the running job, as under engine internals
   * - ``lane_rewind_ready``
     - out
     - the lane takes the rewind
   * - ``lane_busy``
     - out
     - a context holds a job that is not flushed, for ``eng_busy``
   * - ``lane_tag_reads[31:0]``
     - out
     - per tag, a context of the tag's job has a read in flight, for ``eng_tag_reads``
   * - ``eng_res_valid``, ``wr_res_ready``, ``eng_res_tag[4:0]``
     - in
     - the engine's result handshake, which stops the reads of the result's job

``cln_unpack_ctx`` holds both job contexts and the binding order.

.. list-table:: ``cln_unpack_ctx``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``disp_job_*``, ``eng_job_ready``
     - in, out
     - binding, as at the engine
   * - ``eng_tbl_req_*``, ``prof_tbl_*``
     - out, in
     - table copy from the profile store
   * - ``lane_job_*``, ``band_job_ready``
     - out, in
     - job offer to the band, as at ``cln_unpack``
   * - ``band_flush``
     - in
     - the band ends the running job's streams, as at ``cln_unpack``
   * - ``lane_busy``
     - out
     - a context holds a job that is not flushed, for ``eng_busy``
   * - ``disp_park``, ``eng_tag_kill[31:0]``, ``band_back``, ``band_back_tag[4:0]``
     - in
     - park, kill marks and the band's hand-back
   * - ``eng_handback_valid``, ``eng_handback_tag[4:0]``
     - out
     - hand-back to the dispatcher
   * - ``lane_back``, ``band_back_held``
     - out
     - a hand-back by the lane, and one by the band of a job the lane holds, read by the checkers only
   * - ``eng_res_valid``, ``wr_res_ready``, ``eng_res_tag[4:0]``
     - in
     - the engine's result handshake, which stops the reads of the result's job
   * - ``band_rewind_*``, ``lane_rewind_ready``
     - in, out
     - rewind handshake
   * - ``rewind``, ``run_ctx``, ``head_ptr_q``
     - out
     - a rewind is taken, the running context, the oldest context
   * - ``tbl_rsp_row``, ``copy_ptr_q``, ``tbl_rsp_index_q[5:0]``, ``tbl_rsp_row_data[ROW_W-1:0]``
     - out
     - table row write into the context's half of the local table
   * - ``init_valid``, ``init_ctx``, ``init_*``
     - out
     - fetch setup of one context
   * - ``ctx_go[1:0]``, ``ctx_wait[1:0]``
     - out
     - the context may issue chunk reads, or its setup is not known yet
   * - ``ctx_held_q``, ``ctx_presented_q``, ``ctx_hdr_done_q``, ``ctx_tbl_done_q``, ``ctx_flush_q``, ``ctx_ok``,
       ``ctx_settled``, ``ctx_stopped``, ``ctx_q_reverse`` (each [1:0])
     - out
     - context state
   * - ``ctx_q_done_q``, ``ctx_t_done_q``, ``ctx_qs_done_q``, ``ctx_ts_done_q``, ``ctx_qr_done_q``,
       ``ctx_tr_done_q``, ``ctx_qr_sent_q``, ``ctx_tr_sent_q`` (each [1:0])
     - out
     - the streams and start band reads that have passed the context's job, and the start band reads issued
   * - ``ctx_qaddrs``, ``ctx_taddrs``, ``ctx_qlens``, ``ctx_tlens``, ``ctx_q_widths``, ``ctx_t_widths``,
       ``ctx_q_offs``, ``ctx_t_offs``, ``ctx_tags``
     - out
     - descriptor fields of both contexts
   * - ``ctx_q_counts``, ``ctx_t_counts``, ``ctx_q_bytes``, ``ctx_t_bytes``, ``ctx_q_first_bytes``,
       ``ctx_t_first_bytes``, ``ctx_q_first_fields``, ``ctx_t_first_fields``, ``ctx_qs_counts``,
       ``ctx_ts_counts``, ``ctx_qs_totals``, ``ctx_ts_totals``
     - out
     - items of the main streams, their last byte, first byte and first field, and the start band and lead
       counts
   * - ``q_ptr_q``, ``t_ptr_q``, ``q_run_q``, ``t_run_q``, ``q_left_q[15:0]``, ``t_left_q[15:0]``, ``q_take``,
       ``t_take``, ``q_pass``, ``t_pass``, ``q_clear_q``, ``t_clear_q``
     - in
     - main stream state and events
   * - ``qs_ptr_q``, ``ts_ptr_q``, ``qr_ptr_q``, ``tr_ptr_q``, ``qs_pass``, ``ts_pass``, ``qr_pass``, ``tr_pass``,
       ``qs_req_take``, ``ts_req_take``
     - in
     - start band state and events

``cln_unpack_stream`` runs the main query and target streams. Its parameters ``SLOTS``, ``SLOT_W``,
``CHUNK_BEATS`` and ``BEAT_SEL_W`` size the windows.

A query row is read from the local table in the cycle after its symbol is extracted and is offered in the
cycle after that. While the row queue is empty the row goes to the output straight from the table's read
data, and it is queued only if the band does not take it in that cycle. A symbol is extracted when the rows
in the queue and in flight number fewer than 2 plus the row taken in that cycle, so the 2 entries of the
queue keep up with one row per cycle. The start band rows of ``cln_unpack_lead`` are queued in the same way.
The target symbols need no table read and keep a queue of 4.

.. list-table:: ``cln_unpack_stream``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``ctx_*``
     - in
     - context flags and fields from ``cln_unpack_ctx``, by the names above
   * - ``rewind``, ``run_ctx``
     - in
     - a rewind is taken, and the running context
   * - ``q_ptr_q``, ``t_ptr_q``, ``q_run_q``, ``t_run_q``, ``q_left_q[15:0]``, ``t_left_q[15:0]``,
       ``q_clear_q``, ``t_clear_q``
     - out
     - context of each stream, whether it runs a job, items left, clearing after a rewind
   * - ``q_pass``, ``t_pass``, ``q_take``, ``t_take``
     - out
     - the stream passes its job, the band takes a main stream item
   * - ``q_lead_turn``, ``t_lead_turn``, ``band_qrow_ready``, ``band_tsym_ready``
     - in
     - the main outputs carry lead items, and the band's ready
   * - ``q_win_free``, ``q_win_slot[SLOT_W-1:0]``, ``t_win_free``, ``t_win_slot[SLOT_W-1:0]``
     - out
     - the window has a free slot, and the slot that the stream's next chunk read reserves
   * - ``q_win_alloc``, ``t_win_alloc``
     - in
     - the fetch issues a chunk read into that slot
   * - ``head_q_issued[8:0]``, ``head_t_issued[8:0]``
     - in
     - chunks issued for the job at the head of each stream
   * - ``fetch_q_wr_valid``, ``fetch_t_wr_valid``, ``fetch_wr_slot[SLOT_W-1:0]``,
       ``fetch_wr_beat[BEAT_SEL_W-1:0]``, ``fetch_wr_data[255:0]``, ``fetch_wr_error``, ``fetch_wr_last``
     - in
     - a response beat written into a slot of either window, its read-error mark and the last beat of the
       chunk
   * - ``q_sym_valid``, ``q_sym_data[4:0]``
     - out
     - query symbol looked up in the local table
   * - ``tbl_rd_data[ROW_W-1:0]``
     - in
     - the table row of that symbol, one cycle later
   * - ``q_sym_want``, ``q_credit``
     - out
     - the query window has a symbol and room for it, so the start band leaves the table port free
   * - ``q_main_valid``, ``q_out_valid``, ``q_out_entry[ROW_W:0]``, ``t_main_valid``, ``t_out_valid``,
       ``t_out_entry[5:0]``
     - out
     - item offered on each main stream, head of its output queue, and the item with its read-error mark

``cln_unpack_lead`` issues the start band reads and runs the start band streams with their lead items.

.. list-table:: ``cln_unpack_lead``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``ctx_*``
     - in
     - context flags and fields from ``cln_unpack_ctx``, by the names above
   * - ``rewind``, ``run_ctx``, ``head_ptr_q``, ``q_ptr_q``, ``t_ptr_q``
     - in
     - a rewind, the running and the oldest context, and the context of each main stream
   * - ``q_sym_want``, ``q_credit``
     - in
     - the main query stream's claim on the table port
   * - ``qr_ptr_q``, ``tr_ptr_q``, ``qs_ptr_q``, ``ts_ptr_q``, ``qr_pass``, ``tr_pass``, ``qs_pass``,
       ``ts_pass``
     - out
     - context of the start band reads and streams, and their passes
   * - ``qs_req_valid``, ``qs_req_take``, ``ts_req_valid``, ``ts_req_take``
     - out, in, out, in
     - start band read request to the fetch of each stream
   * - ``qs_req_addr[63:0]``, ``qs_req_len[6:0]``, ``qs_win_slot``, ``ts_req_addr[63:0]``, ``ts_req_len[6:0]``,
       ``ts_win_slot``
     - out
     - byte address and length of the read, and the start band slot that it fills
   * - ``fetch_qs_wr_valid``, ``fetch_ts_wr_valid``, ``fetch_wr_slot``, ``fetch_wr_beat[1:0]``, ``fetch_wr_*``
     - in
     - start band beats written
   * - ``qs_sym_valid``, ``qs_sym_data[4:0]``
     - out
     - start band symbol looked up in the local table
   * - ``tbl_rd_data[ROW_W-1:0]``
     - in
     - the table row of that symbol, one cycle later
   * - ``band_qrow_ready``, ``band_tsym_ready``
     - in
     - the band's ready on the main outputs, for lead items
   * - ``q_lead_turn``, ``t_lead_turn``, ``qs_avail``, ``ts_avail``, ``qs_out_entry[ROW_W:0]``,
       ``ts_out_entry[5:0]``
     - out
     - the main outputs carry lead items, and the start band item offered
   * - ``lane_qstart_*``, ``band_qstart_ready``
     - out, in
     - start band rows, as at ``cln_unpack``
   * - ``lane_tstart_*``, ``band_tstart_ready``
     - out, in
     - start band symbols, as at ``cln_unpack``

``cln_unpack_fetch`` keeps the chunk state of both contexts and streams, picks the next read and routes
the response beats to the windows in request order. ``cln_unpack`` holds back the window's free flags and
the start band requests unless the read's bursts fit among the 8 of the lane's read client.

.. list-table:: ``cln_unpack_fetch``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``init_valid``, ``init_ctx``
     - in
     - fetch setup of that context
   * - ``init_qaddr[63:0]``, ``init_taddr[63:0]``
     - in
     - sequence start addresses
   * - ``init_q_first_chunk[8:0]``, ``init_t_first_chunk[8:0]``
     - in
     - first chunk that the main stream reads, counted from the sequence address, the top one for a
       reversed query
   * - ``init_q_last_byte[16:0]``, ``init_t_last_byte[16:0]``
     - in
     - offset from the sequence address of the highest byte that the stream reads, chunk in [16:8] and
       byte in [7:0]
   * - ``init_q_empty``, ``init_t_empty``, ``init_q_reverse``
     - in
     - the main stream has no chunk to read, and the query is reversed
   * - ``ctx_go[1:0]``, ``ctx_wait[1:0]``, ``run_ctx``
     - in
     - contexts that may read and whose setup is not known yet, and the running context
   * - ``q_head_ctx``, ``t_head_ctx``
     - in
     - context of each main stream
   * - ``head_q_issued[8:0]``, ``head_t_issued[8:0]``
     - out
     - chunks issued for the job of each main stream
   * - ``q_win_free``, ``q_win_slot[SLOT_W-1:0]``, ``t_win_free``, ``t_win_slot[SLOT_W-1:0]``
     - in
     - window slot that the next chunk read takes, free and with room for its bursts
   * - ``q_win_alloc``, ``t_win_alloc``
     - out
     - a chunk read is issued into that slot
   * - ``qs_req_valid``, ``qs_req_addr[63:0]``, ``qs_req_len[6:0]``, ``qs_win_slot``, ``ts_req_valid``,
       ``ts_req_addr[63:0]``, ``ts_req_len[6:0]``, ``ts_win_slot``
     - in
     - start band read requests, with room for their bursts
   * - ``qs_req_take``, ``ts_req_take``
     - out
     - the start band read is issued
   * - ``qr_ptr_q``, ``tr_ptr_q``
     - in
     - context of the start band read of each stream
   * - ``ctx_reads_q[1:0]``
     - out
     - the context has a read in flight, from the cycle after its issue until the cycle after its last
       response beat
   * - ``fetch_q_wr_valid``, ``fetch_t_wr_valid``, ``fetch_qs_wr_valid``, ``fetch_ts_wr_valid``
     - out
     - a response beat for the window of that stream or start band unit, in the cycle of the beat
   * - ``fetch_wr_slot[SLOT_W-1:0]``, ``fetch_wr_beat[BEAT_SEL_W-1:0]``, ``fetch_wr_data[255:0]``,
       ``fetch_wr_error``, ``fetch_wr_last``
     - out
     - slot and beat of the read, data, read-error mark and last beat
   * - ``eng_rdma_req_valid``, ``rdma_req_ready``
     - out, in
     - request handshake of the engine's read client
   * - ``eng_rdma_req_addr[63:0]``, ``eng_rdma_req_len[19:0]``
     - out
     - byte address and length, 256 bytes for a whole chunk
   * - ``rdma_rsp_valid``, ``eng_rdma_rsp_ready``
     - in, out
     - response handshake, ready in every cycle after reset
   * - ``rdma_rsp_data[255:0]``, ``rdma_rsp_bytes[5:0]``, ``rdma_rsp_last``, ``rdma_rsp_error``
     - in
     - response beat, whose byte count is not used

``cln_unpack_start`` reads and extracts the start band and lead items of one stream. Its read side and
its extraction side each work out the span of bytes for their own job, because a job's read is issued before
the job before it has been extracted. Neither side copies the job's fields. The read fields must stay at
their ports from ``read_load`` until the read is issued or withdrawn, and the job fields from ``job_load``
until ``start_done``, which the context's fields do because a context is freed only after all four streams
have passed its job. The window has 2 slots of 1, 2 or 4 beats, the smallest of these that holds
``NUM_CELLS`` + 8 bytes (slots of 4 beats at 64 cells), and a window of one beat keeps only the first
``NUM_CELLS`` + 8 bytes of it.

.. list-table:: ``cln_unpack_start``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``read_load``, ``read_addr[63:0]``, ``read_len[15:0]``, ``read_count[6:0]``, ``read_off[1:0]``,
       ``read_width[1:0]``, ``read_reverse``
     - in
     - the next job to read, with its sequence address and length, the number of start band and lead
       items, the symbol offset, the symbol width code and whether the query is reversed
   * - ``read_drop``
     - in
     - the job to read was dropped before its read was issued, so the read is withdrawn
   * - ``start_req_valid``, ``start_req_take``
     - out, in
     - read request to the fetch, offered once four setup stages have passed and a slot of the window is
       free
   * - ``start_req_addr[63:0]``, ``start_req_len[6:0]``, ``start_win_slot``
     - out
     - byte address and length of the read, and the slot that it fills
   * - ``job_load``, ``job_len[15:0]``, ``job_count[6:0]``, ``job_off[1:0]``, ``job_width[1:0]``,
       ``job_reverse``
     - in
     - the next job to extract, with the same fields, of whose length only the low 2 bits are used
   * - ``job_drop``
     - in
     - the job being extracted was dropped, so its slot is released without extraction
   * - ``fetch_wr_valid``, ``fetch_wr_slot``, ``fetch_wr_beat[1:0]``, ``fetch_wr_data[255:0]``,
       ``fetch_wr_error``, ``fetch_wr_last``
     - in
     - a response beat for the window
   * - ``sym_credit``, ``start_sym_want``
     - in, out
     - the output queue has room, and the window has a symbol to extract
   * - ``start_sym_valid``, ``start_sym_data[4:0]``, ``start_sym_error``
     - out
     - an extracted symbol, one cycle after it is taken, and its read-error mark
   * - ``start_done``
     - out
     - the job has been extracted or dropped and its slot released

``cln_unpack_window`` is a ring of ``SLOTS`` slots of ``CHUNK_BEATS`` beats, each beat keeping its low
``BEAT_BYTES`` bytes. The main streams use it with 4 slots of 8 beats of 32 bytes, and each start band unit
with 2 slots of up to 4 beats. A job's reads fill the slots in order, and the window reads them out in order,
a reversed job from the top beat of each chunk down. The extractor takes its symbols from the read data of
the window's RAM, which holds the beat while no other is read. The next beat is read in the cycle in which
the last symbol of the held beat is taken, so the extractor loses no cycle between beats of full slots.

.. list-table:: ``cln_unpack_window``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``win_free``, ``win_alloc_slot[SLOT_W-1:0]``
     - out
     - a slot is free, and the slot that the next read reserves
   * - ``fetch_alloc``
     - in
     - a read is issued into that slot
   * - ``fetch_wr_valid``, ``fetch_wr_slot[SLOT_W-1:0]``, ``fetch_wr_beat[BEAT_SEL_W-1:0]``,
       ``fetch_wr_data[255:0]``, ``fetch_wr_error``, ``fetch_wr_last``
     - in
     - a response beat written into a slot, with its read-error mark and the last beat of the read
   * - ``win_clear``, ``win_clear_done``
     - in, out
     - discard every slot taken so far, including reads still in flight, and the discards are done
   * - ``job_start``
     - in
     - the next job starts with the fields below
   * - ``job_first_beat[11:0]``, ``job_last_beat[11:0]``
     - in
     - first and last beat that the job reads, each as chunk × ``CHUNK_BEATS`` + beat
   * - ``job_first_field[6:0]``, ``job_count[15:0]``, ``job_width[1:0]``
     - in
     - position of the first symbol in its beat, the number of symbols and the symbol width code
   * - ``job_reverse``, ``job_complement``
     - in
     - the symbols are read from the top down, and complemented
   * - ``job_drop``
     - in
     - the job is dropped, so its chunks are released as they arrive
   * - ``job_issued[8:0]``
     - in
     - chunks issued for the job
   * - ``sym_credit``, ``win_sym_want``
     - in, out
     - the consumer has room, and the window has a symbol to extract
   * - ``win_sym_valid``, ``win_sym_data[4:0]``, ``win_sym_error``
     - out
     - an extracted symbol, one cycle after it is taken, and its read-error mark
   * - ``win_done``
     - out
     - the job has released every chunk issued for it and has nothing left to extract

Termination unit
~~~~~~~~~~~~~~~~

``cln_term`` follows each step of the band through six stages. The s1 and t1 stages move with the array
(``arr_pipe_adv``), so a held band also holds them. Stages p1 to p4 always advance. The band maximum is
found in a tree of four-input nodes, the first level ahead of t1 and the other two behind it, and its
index goes back to the band as ``term_kmax``. The p1 stage rebuilds the absolute band maximum from the
previous one, and p2 adds its position and skew. The decisions follow from p2 onward: the best cell and
the cell of the last query row are updated, Z-drop and rejection are tested in p3, and the result leaves
p4 for a queue of ``RES_DEPTH`` entries.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``cln_term``
     - p1 and p2 stages, absolute band maximum, its position and skew
   * - ``cln_term_tree``
     - s1 and t1 stages, band maximum tree, matrix cell count
   * - ``cln_term_decision``
     - job record queue, best cell and last-row cell, p3 and p4 stages, Z-drop, rejection and end of job,
       result cell and status, result queue

The tree's second and third levels are combinational between the t1 registers of ``cln_term_tree`` and the
p1 registers of ``cln_term``, as they were inside one module.

.. list-table:: ``cln_term``
   :header-rows: 1
   :widths: 40 10 50

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``arr_pipe_adv``, ``arr_rel[20*NUM_CELLS-1:0]``
     - in
     - enable of the s1 and t1 stages, and the relative score of every cell
   * - ``band_info_valid``, ``band_info_seq[1:0]``, ``band_info_tag[4:0]``, ``band_info_mode[1:0]``,
       ``band_info_cigar``, ``band_info_status[7:0]``
     - in
     - job record, pushed when the band starts a job, with the job's sequence number, tag, mode, CIGAR flag and
       lane status
   * - ``band_info_qlen[15:0]``, ``band_info_tlen[15:0]``, ``band_info_zdrop[31:0]``, ``band_info_min[31:0]``
     - in
     - N, M, the Z-drop threshold and the minimum score of the job
   * - ``band_info_two``, ``band_info_edge2``
     - in
     - the job has two gap pieces, and O2 < O1
   * - ``band_tok_valid``, ``band_tok_empty``, ``band_tok_first``, ``band_tok_last``, ``band_tok_err``,
       ``band_tok_step[15:0]``, ``band_tok_i0[15:0]``
     - in
     - step token, as under engine internals
   * - ``band_tok_kill``
     - in
     - the last token of a killed job, without a step of the array
   * - ``band_tok_diag[18:0]``
     - in
     - i0 − j0 of the step
   * - ``band_tok_kend[5:0]``, ``band_tok_row``
     - in
     - band index of the cell on the last query row, and whether that cell lies in the matrix
   * - ``band_tok_bound[24:0]``
     - in
     - most that the remaining steps can add to a score
   * - ``band_tok_gap_extend[7:0]``
     - in
     - extend that scales the Z-drop skew
   * - ``band_tok_mat[NUM_CELLS-1:0]``
     - in
     - cells of the step that lie in the matrix
   * - ``term_kmax_valid``, ``term_kmax[5:0]``, ``term_kmax_has``
     - out
     - band index of the band maximum of the step in t1, valid with a step that has a matrix cell, and
       whether the band has a matrix cell
   * - ``term_stop``, ``term_stop_seq[1:0]``, ``term_cells[6:0]``
     - out
     - from ``cln_term_decision``
   * - ``term_res_valid``, ``tb_res_ready``, ``term_res_done``
     - out, in, out
     - result handshake to the traceback unit, and the result taken
   * - ``term_res_*``
     - out
     - result fields, as listed in the section on the traceback unit

.. list-table:: ``cln_term_tree``
   :header-rows: 1
   :widths: 40 10 50

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``arr_pipe_adv``
     - in
     - the s1 and t1 stages advance
   * - ``arr_rel[20*NUM_CELLS-1:0]``
     - in
     - relative score of every cell
   * - ``band_tok_valid``, ``band_tok_empty``, ``band_tok_first``, ``band_tok_last``, ``band_tok_kill``,
       ``band_tok_err``, ``band_tok_step``, ``band_tok_i0``, ``band_tok_diag``, ``band_tok_kend``,
       ``band_tok_row``, ``band_tok_bound``, ``band_tok_gap_extend``, ``band_tok_mat``
     - in
     - step token from the band
   * - ``t1_valid_q``, ``t1_empty_q``, ``t1_kill_q``
     - out
     - a step, an empty job or a kill token is in t1
   * - ``t1_first_q``, ``t1_last_q``, ``t1_err_q``, ``t1_step_q[15:0]``, ``t1_i0_q[15:0]``,
       ``t1_kend_q[5:0]``, ``t1_row_q``, ``t1_bound_q[24:0]``, ``t1_gap_extend_q[7:0]``
     - out
     - token fields in t1
   * - ``t1_skew_base_q[27:0]``
     - out
     - e · (i0 − j0) of the step
   * - ``t1_cells_q[6:0]``
     - out
     - matrix cells of the step
   * - ``t1_rel_row_q[19:0]``
     - out
     - relative score of the cell on the last query row
   * - ``max_valid``, ``max_index[5:0]``, ``max_rel[19:0]``
     - out
     - band maximum of the step in t1, its band index and relative score

.. list-table:: ``cln_term_decision``
   :header-rows: 1
   :widths: 40 10 50

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``band_info_valid``, ``band_info_seq``, ``band_info_tag``, ``band_info_mode``, ``band_info_cigar``,
       ``band_info_status``, ``band_info_qlen``, ``band_info_tlen``, ``band_info_zdrop``, ``band_info_min``,
       ``band_info_two``, ``band_info_edge2``
     - in
     - job record, pushed when the band starts a job
   * - ``p2_valid_q``, ``p2_empty_q``, ``p2_kill_q``, ``p2_first_q``, ``p2_last_q``, ``p2_err_q``
     - in
     - token kind and flags in p2
   * - ``p2_kend_q[5:0]``, ``p2_kmax_q[5:0]``, ``p2_step_q[15:0]``
     - in
     - band index of the last query row and of the band maximum, and the step
   * - ``p2_row_q``, ``p2_reach_q``, ``p2_has_q``
     - in
     - the step holds a cell of the last query row, the band maximum is that cell, and the step has a
       matrix cell
   * - ``p2_abs_max_q[31:0]``, ``p2_row_offset_q[19:0]``
     - in
     - absolute band maximum, and the last-row cell relative to it
   * - ``p2_bound_q[24:0]``
     - in
     - most that the remaining steps can add to a score
   * - ``p2_max_i_q[15:0]``, ``p2_max_j_q[15:0]``, ``p2_skew_q[27:0]``
     - in
     - position of the band maximum and e times its skew
   * - ``p2_cells_q[6:0]``
     - in
     - matrix cells of the step
   * - ``term_stop``, ``term_stop_seq[1:0]``
     - out
     - the job with that sequence number stops early
   * - ``term_cells[6:0]``
     - out
     - cell updates counted this cycle
   * - ``term_res_valid``, ``tb_res_ready``, ``term_res_done``
     - out, in, out
     - result handshake, and the result taken
   * - ``term_res_tag``, ``term_res_status``, ``term_res_flags``, ``term_res_score``, ``term_res_qend``,
       ``term_res_tend``, ``term_res_rows``, ``term_res_tiled``, ``term_res_walk``, ``term_res_local``,
       ``term_res_step``, ``term_res_k``, ``term_res_two``, ``term_res_edge2``
     - out
     - result fields, as listed in the section on the traceback unit

The job record carries the gap model to the result as ``term_res_two`` and ``term_res_edge2``. A CIGAR
result is tiled when its job's last step lies beyond the first tile of that model (N + M above 1,025, or 513
for a two-piece job). Z-drop takes its extend from the step token, so it needs no model of its own.

The parameter ``NUM_CELLS`` of ``cln_term_decision`` sets no logic. The bound checker reads it to bound
``term_cells``.

Traceback unit
~~~~~~~~~~~~~~

``cln_tb`` sits between the termination unit and the writer. Every result of the engine passes through
it in order. A CIGAR job with status ``OK`` and a positive score, or any score outside local mode, is
walked first. Its words leave on the CIGAR stream last run first, one word per run, and its result follows
its last word with the word count and, for a local job, the start cell. Every other result passes
unchanged. The words of one job are never interleaved with those of another job of the same engine.

The array sends the pointer row of every step of a CIGAR job one cycle after the step's advance, in a single
pass, in the forward pass of a tiled job and in every recompute. A group refill sends no rows.

.. list-table:: ``cln_tb``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``eng_tag_kill[31:0]``
     - in
     - kill bit of every tag, registered in the engine, which cuts the walk of a killed job
   * - ``tb_row_valid``
     - in
     - pointer row of one step of a CIGAR job, never stalled
   * - ``tb_row_first``
     - in
     - the row is step 0 of a new job
   * - ``tb_row_move``
     - in
     - the move into this step (step 0 counts as right)
   * - ``tb_row_ptr[8*NUM_CELLS-1:0]``
     - in
     - cell k in bits [8k + 7 : 8k] as defined in :doc:`algorithm`, a single-piece pointer in the low 4 bits
   * - ``tb_row_two``
     - in
     - the row belongs to a two-piece job, valid with ``tb_row_valid``
   * - ``tb_start_ok``
     - out
     - a CIGAR job may start, because the end of the store that it will take is free
   * - ``tb_row_stall``
     - out
     - the band must not advance a CIGAR job in this cycle
   * - ``term_res_valid``, ``tb_res_ready``
     - in, out
     - result handshake from the termination unit
   * - ``term_res_tag``, ``term_res_status``, ``term_res_flags``, ``term_res_score``
     - in
     - as on the engine result port
   * - ``term_res_qend``, ``term_res_tend``
     - in
     - ends of the spans, so the result cell is (qend − 1, tend − 1)
   * - ``term_res_rows``
     - in
     - the job sent pointer rows and holds an end of the store until its result passes
   * - ``term_res_walk``
     - in
     - the result is to be walked
   * - ``term_res_step[16:0]``, ``term_res_k[5:0]``
     - in
     - step and band index of the result cell
   * - ``term_res_local``
     - in
     - the job is local, which sets the pointers of step −1 and reports the start cell
   * - ``term_res_two``
     - in
     - the job uses two-piece gaps
   * - ``term_res_edge2``
     - in
     - O2 < O1 for a two-piece job, so the fixed pointers of step −1 take the second piece
   * - ``tb_busy``
     - out
     - a walk is in progress or a result is held, and counts toward ``eng_busy``
   * - ``tb_row_last``
     - in
     - the row is the last one of a recomputed tile
   * - ``term_res_tiled``
     - in
     - the result belongs to a tiled job
   * - ``band_keep_valid``, ``band_keep_tile[7:0]``
     - in
     - the tile of the last forward step of a tiled job that sent a pointer row, valid once the pass has
       sent one
   * - ``tb_bwd_valid``, ``tb_bwd_walk``, ``tb_bwd_step[16:0]``
     - out
     - the result of a tiled job was taken, whether it is walked, and its result step
   * - ``tb_bwd_keep``
     - out
     - valid with ``tb_bwd_valid``, the walk starts on the kept tile, so the backward pass begins below it
   * - ``tb_bwd_stop``
     - out
     - the walk of a tiled job has ended while its backward pass runs, so the pass stops
   * - ``tb_tile_ok``
     - out
     - the end that the next recomputed tile will take is free
   * - ``band_bwd_err``, ``band_bwd_end``
     - in
     - a recompute used a symbol with a read-error mark, and the backward pass has ended
   * - ``eng_cig_valid``, ``wr_cig_ready``
     - out, in
     - CIGAR word handshake to the writer
   * - ``eng_cig_tag[4:0]``, ``eng_cig_first``, ``eng_cig_word[31:0]``
     - out
     - the job, its first word, and the word as written to memory
   * - ``eng_res_valid``, ``wr_res_ready``
     - out, in
     - result handshake to the writer
   * - ``eng_res_tag[4:0]``, ``eng_res_status[7:0]``, ``eng_res_flags[7:0]``, ``eng_res_score[31:0]``
     - out
     - the termination unit's fields, or for a walk cut by a kill or a read error the new status with
       zero fields
   * - ``eng_res_qstart[15:0]``, ``eng_res_tstart[15:0]``
     - out
     - start cell of a walked local job, otherwise 0
   * - ``eng_res_qend[15:0]``, ``eng_res_tend[15:0]``
     - out
     - ends of the spans from the termination unit

   * - ``eng_res_words[31:0]``
     - out
     - CIGAR words of the walk, 0 for a result that is not walked

The store holds
 512 words of 512 bits. Successive CIGAR jobs take its two ends in turn, and both ends are
counted in words, so jobs of the two models can follow each other in any order. A single-piece job keeps the
low 4 bits of each cell, 256 bits a row at 64 cells. Step t of such a job at the low end is row t, and at the
high end row 1,023 − t, and row r lies in word ⌊r / 2⌋, in bits [256 (r mod 2) +: 256]. A two-piece row is
a whole word, so step t of a two-piece job is word t at the low end and word 511 − t at the high end. Word w
lies in bank w mod 2 at address ⌊w / 2⌋, so one read of each bank at address a returns single-piece rows 4a
to 4a + 3 or two-piece rows 2a and 2a + 1. Every row writes its word whole, the first single-piece row of a
word with zeros in the other half and the second together with the first, so the last word of a job with
an odd number of rows carries one row and zeros, and an end is reserved in whole words. The move of step t
is kept in a 1,024-entry flop array at the row's index, and a two-piece row sets the entries of both halves
of its word.

The forward pass of a tiled job writes at one end like a single-pass job. A row that is not a first row and
follows a full tile (1,024 single-piece or 512 two-piece rows) is written as step 0 of the same end, so
step t lies at the index of t modulo the tile size and the rows of each tile take the place of those of the
tile before. A recomputed tile starts with a first row and so never runs past its tile.

A CIGAR job may start at an end only after the walk of the job that last used that end has finished
(``tb_start_ok``). The array never writes a word that the walker has still to read (``tb_row_stall``).
Both stalls hold the band before the step advances, so a row is never refused.

A held band also freezes the first stages of the termination unit, which would keep back the result of the
job before it. ``tb_start_ok`` is therefore also low while the CIGAR job at the other end has not yet
handed its result to the unit, so a stall only ever waits for a walk that is running. The band starts no
CIGAR job while the step 0 row of the previous CIGAR job is still on its way, because the unit switches
ends on that row. Both outputs are registers.

A word counts as still to be read until the cycle after its read is issued. The stall is computed for the
word of the row two steps beyond the last row received, which covers the row in flight and the step of the
next cycle, and for the first two words of a job that may start at the other end before its first row
arrives. The model of a job is known only from its first row, so those two words stand for four
single-piece rows or two two-piece rows. A job starts only on ``tb_start_ok``, which rises no earlier than
the first cycle in which the walk at the other end reads, so the registered stall holds before the job's
first step advances.

The walker keeps four groups in registers, each the four single-piece or two two-piece rows of one read:
the group holding its step, the group below, and two more fetched ahead. A read of both banks is issued
while fewer than four groups are held or in flight, and its address counts down from the group of the
result cell, so the read never depends on the moves of the same cycle. The second move of a cycle is taken
from the six cells that the first move can reach. It waits a cycle when it would close a second run, so at
most one word enters the 4-word output queue per cycle. The result of a walk is offered once every word has
been accepted, and the next result is taken only after that, so the words and result of one job never
overlap those of the next. A walk of 511 diagonal moves takes 263 cycles from result taken to result
offered.

A single-piece walk reads four rows per cycle and retires up to two moves per cycle, a diagonal move
spanning two rows and a gap move one. A two-piece walk reads two rows per cycle. Its second move is taken
only when it ends no lower than the group below, so it retires two gap moves per cycle, a diagonal and a
gap move when the walk starts from the upper row of a group, and one diagonal move otherwise. A walk of 255
two-piece diagonal moves, and one of 509 insertions or deletions, each take 262 cycles from result taken to
result offered.

In the first group of a tile above tile 0 the group below belongs to the tile below, whose rows may not
have been recomputed yet. There the walker moves without that group as long as its moves read only rows and
move bits of its own group. It takes the first move of a cycle from any step of the group except the lowest,
and the second move only from the top row of a single-piece group. A zero-floor cell in that group therefore
ends the walk without waiting for the tile below. In every other group the walker waits for the group below
before it moves.

The walker has the states H, I1, I2, D1 and D2. A single-piece pointer is read as a two-piece pointer on the
first piece, so a single-piece walk uses H, I1 and D1 only and keeps its CIGAR and timing. Runs merge on the
CIGAR operation, so adjacent gaps of the two pieces make one run. The walker keeps the cell as its row, its
band index and its absolute (i, j), and follows the band index back through the move bits: a diagonal move
from band index k in step t lands on index k − 1 + d(t) + d(t − 1) in step t − 2, an insertion on
k − 1 + d(t) and a deletion on k + d(t) in step t − 1, where d(t) is 1 when the move into step t was down.
Cells of steps −1 and −2 have the fixed pointers of :doc:`algorithm`. For a two-piece job the walker takes
their piece from ``term_res_edge2``, the second piece when it is set.

A tile fills the store in both models. The walker and the store take the result tile from
``term_res_step`` bits [16:10] for a single-piece job and bits [16:9] for a two-piece job, and the walk moves
to the tile below when its step falls below 0.

``cln_tb`` only connects the store writer ``cln_tb_store`` and the walker ``cln_tb_walk``. The store writer
takes the pointer rows and holds the two banks, the move flops, the ends of the store and the count of
recomputed tiles written, and it forms ``tb_start_ok``, ``tb_row_stall`` and ``tb_tile_ok``. The walker
takes the results, reads groups from the store, retires the moves, writes the CIGAR words and the results
and drives the backward-pass outputs to the band. Signals that cross between them and end in ``_q`` are
register outputs. The walk events that free an end (``walk_done``, ``walk_abort``, ``walk_cut``,
``fetch_cross``) cross combinationally, as do the group read address and enable, which go straight to
the bank RAMs.

.. list-table:: ``cln_tb_store``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``tb_row_valid``, ``tb_row_first``, ``tb_row_move``, ``tb_row_last``, ``tb_row_ptr``, ``tb_row_two``
     - in
     - pointer rows, as on ``cln_tb``
   * - ``tb_start_ok``, ``tb_row_stall``, ``tb_tile_ok``
     - out
     - as on ``cln_tb``
   * - ``fetch_issue``, ``fetch_addr[7:0]``
     - in
     - read both banks at this group address
   * - ``fetch_rows_raw[16*NUM_CELLS-1:0]``
     - out
     - the group read in the cycle before, bank 1 above bank 0
   * - ``fetch_pend_addr_q[7:0]``, ``fetch_moves_raw[3:0]``
     - in, out
     - group address of that read, and its four move bits
   * - ``term_res_rows``, ``term_res_walk``, ``term_res_tiled``, ``term_res_two``, ``term_res_step[16:0]``
     - in
     - result fields that claim or free an end, and the result tile
   * - ``res_take``, ``res_walk``, ``res_keep``
     - in
     - a result is taken, it is walked, and its walk starts on the kept tile
   * - ``walk_run``, ``walk_done``, ``walk_abort``, ``walk_cut``, ``fetch_cross``
     - in
     - walk events that free the end being read
   * - ``walk_reading``, ``walk_end_q``, ``need_word[8:0]``
     - in
     - the walk still reads its end, from word ``need_word`` of that end downward
   * - ``next_end_q``, ``result_end_q``
     - out
     - end that the next first row takes, and end of the next single-pass result
   * - ``walk_tiled_q``, ``bwd_open_q``, ``band_bwd_end``
     - in
     - the walk belongs to a tiled job, its backward pass is open, and the pass has ended
   * - ``wr_tile_q[7:0]``, ``wr_done_q``
     - out
     - tile that the recompute writes, and its last row has arrived

.. list-table:: ``cln_tb_walk``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``eng_tag_kill[31:0]``
     - in
     - as on ``cln_tb``
   * - ``term_res_valid``, ``tb_res_ready``
     - in, out
     - result handshake, as on ``cln_tb``
   * - ``term_res_*`` except ``term_res_rows``
     - in
     - result fields, as on ``cln_tb``
   * - ``tb_busy``
     - out
     - as on ``cln_tb``
   * - ``fetch_issue``, ``fetch_addr[7:0]``, ``fetch_pend_addr_q[7:0]``
     - out
     - group reads, as in the table above
   * - ``fetch_rows_raw[16*NUM_CELLS-1:0]``, ``fetch_moves_raw[3:0]``
     - in
     - rows and move bits of the group read in the cycle before
   * - ``res_take``, ``res_walk``, ``res_keep``, ``walk_run``, ``walk_done``, ``walk_abort``, ``walk_cut``,
       ``walk_reading``, ``walk_end_q``, ``need_word``, ``fetch_cross``
     - out
     - walk state for the store writer
   * - ``band_keep_valid``, ``band_keep_tile``
     - in
     - as on ``cln_tb``
   * - ``next_end_q``, ``result_end_q``, ``wr_tile_q``, ``wr_done_q``
     - in
     - store state for the start of a walk and the tile check of its reads
   * - ``walk_tiled_q``, ``bwd_open_q``
     - out
     - the walk belongs to a tiled job, and its backward pass is open
   * - ``tb_bwd_valid``, ``tb_bwd_walk``, ``tb_bwd_keep``, ``tb_bwd_step[16:0]``, ``tb_bwd_stop``
     - out
     - backward-pass signals, as on ``cln_tb``
   * - ``band_bwd_err``, ``band_bwd_end``
     - in
     - the end of the backward pass, as on ``cln_tb``
   * - ``eng_cig_*``, ``wr_cig_ready``
     - out, in
     - CIGAR words, as on ``cln_tb``
   * - ``eng_res_*``, ``wr_res_ready``
     - out, in
     - results, as on ``cln_tb``

Tiled jobs
~~~~~~~~~~

A tile is 1,024 steps of a single-piece job or 512 steps of a two-piece job, and a CIGAR job whose last step
lies beyond tile 0 is tiled. Its forward pass runs like a score-only job, except that it writes its pointer
rows, as described under the kept tile below. At the
advance into the first step of every tile (steps 0, 1,024, 2,048 and so on, or 0, 512, 1,024 for two pieces)
the band writes the state before that step into a staging register in ``cln_ckpt``, without holding the
array. The last field follows one cycle later, and the register is then written to the checkpoint store in
8 beats, each an eighth of the checkpoint rounded up (798 bits at 64 cells and 210 at 16). The store is one
``cln_ram_1p`` of 256 words per engine, 8 words for each of 32 checkpoints. A job of up to 32 tiles keeps tile k in entry k.

.. list-table:: Checkpoint, 6,379 bits at 64 cells
   :header-rows: 1
   :widths: 40 15 45

   * - field
     - bits
     - contents
   * - per cell: H, I1, D1 and their valid bits
     - 30
     - the step before the tile
   * - per cell: I2, D2 and their valid bits
     - 20
     - the second gap piece of the step before the tile, invalid for a single-piece job
   * - per cell: diagonal term, valid, small flag
     - 11
     - the H of two steps before, with the substitution score of the first step added
   * - per cell: residue source H, residue, two class flags
     - 35
     - the wide residue beside the loop
   * - i0, i0 and j0 of the next step
     - 57
     - band position
   * - rows and symbols still to come
     - 34
     - stream positions
   * - moves into the first step and the next
     - 2
     - moves already decided
   * - live and matrix masks
     - 128
     - the first step of the tile
   * - band maximum index and valid of the two steps before
     - 14
     - the steering-lag pipeline, the second captured one cycle late

After reset, and until the first step or restore, the H, I1, D1, I2 and D2 valid bits of every cell read 0 on
the array's checkpoint output (``arr_ckpt``), and the diagonal valid bit reads 0 until the first load.

A job of more than 32 tiles (N + M above 32,769, or 16,385 for two pieces) is grouped. A group spans 8,192
steps in both models, so it holds G = 8 single-piece or 16 two-piece tiles, and a job has at most 16 groups.
The forward pass saves only the first tile of each group, tile Gg in entry g. Before the backward pass
recomputes the highest tile k of group g that it needs, and k is not Gg itself, it refills the group. It
restores entry g and runs from step 8,192g to the first step of tile k without rows, saving tiles Gg + 1 to
k in entries 16 + (k mod G) as the forward pass does. The tiles of the group are then recomputed from those
entries as in a shorter job. Group checkpoints take entries 0 to 15 and refills entries 17 to 23, or 17 to
31 for two pieces, so a refill writes only over the tiles of the group above, which have all been restored.
The band checker asserts that no save writes over an entry whose tile may still be restored
(``ckpt_entry_kept``) and that every load finds the step it restores (``ckpt_load_step``).

The forward pass starts like a single-pass CIGAR job, on ``tb_start_ok`` and after the step 0 row of the
CIGAR job before, and sends the pointer row of every step, so it stalls on ``tb_row_stall`` like a single
pass. Its first row takes the next end of the store, and the rows of each later tile are written over those
of the tile before at the same end. Because a tile fills the store, the walk of the job before at the other
end has read all of its words before the forward pass completes tile 0. The band registers the tile of
every forward step that sends a row (``band_keep_tile``, valid with ``band_keep_valid`` from the first
step), so when the pass ends it names the tile whose rows the store holds. Both are held until the next
job starts.

A semi-global job sends no rows after the tile in which the last query row enters the band. The band marks
the row from the first step token with ``band_tok_row`` set and, at the advance of the last step of that
tile, clears the row enable of the forward pass (``fwd_rows_q``) for the rest of the pass. Global and local
jobs send the rows of every forward step.

The walker keeps that tile when it takes a walked result of a tiled job whose result step lies in
``band_keep_tile``, and reports it with ``tb_bwd_keep``. It starts the walk at the end of the forward pass,
as for a single-pass result, counts the tile as written and marks its end as one that holds tiles, so the
end is freed by the same events as the ends of recomputed tiles. The backward pass starts at the tile below,
or ends at once when the kept tile is tile 0. A walked result in another tile, and a result that is not
walked, free the end of the forward pass when they are taken. Every tiled result carries
``term_res_rows`` like a single-pass result, so the end of the next result stays in step with the first
rows.

A kept tile hands over to the tile below as a recomputed result tile does. The first recomputed tile takes
the other end, and ``tb_row_stall`` checks its first two words and then its rows in flight against the walk
of the kept tile. When the kept tile is the first tile of its group, the tile below lies in the group below,
and the backward pass refills that group before it recomputes the tile.

A forward pass that Z-drop stops keeps the last tile that it wrote, by the same rule. A job that is
aborted, killed by a queue reset, rejected, below the minimum score or ended by a read error in its forward
pass is not walked and frees its end when its result is taken. A job killed before its step 0 has sent no
row, so its result carries no ``term_res_rows``, and a tiled one still carries ``term_res_tiled``, which
releases the band from its hold. A park hands back only a job that has not started, so it never meets a
forward pass. A kill or a read error after the result is taken ends the walk and the backward pass as
below. A build without traceback runs no CIGAR job, so it has no tiled job and no kept tile.

When the forward pass ends, the band holds the job and starts no other job until the traceback unit has
taken its result. A result that is not walked ends the job at once. Otherwise the backward pass takes the
tiles from the one holding the result cell, or from the tile below a kept tile, down to tile 0. For each
tile the band waits for ``tb_tile_ok``, loads the checkpoint through the staging register, restores the
cells and its own registers in one cycle, and rewinds the lane to the first query row and target symbol of the tile's start
band. The start band is then filled through the cells' normal row and symbol shift, one row
and one symbol per cycle for 64 cycles, taking a stream item only where its row or column lies inside the
matrix. The shadow start band is not touched, because the band does not preload the next job while a tiled
job is in either pass. The tile is recomputed with steering and without any stop condition, sends no step
tokens to the termination unit and so counts no cell updates. For the first two steps the band maximum
comes from the checkpoint, and after that from the maximum tree, which runs on the recomputed steps. The
tile holding the result ends at the result step and every other tile at its last step.

The staging register keeps the entry that it last wrote or read. A load of that entry is answered in the
next cycle, and a load of any other entry reads its 8 beats and is answered after 10 cycles. While the band
recomputes a tile that saves no checkpoint, it names the entry of its next load (``ckpt_next_valid``,
``ckpt_next_idx``) and the store reads that entry ahead. A tile below the result tile is therefore restored
2 cycles after the last step of the tile above, and after a group refill once the last save of the refill
has been written.

The engine instantiates ``cln_ckpt`` with ``DATA_W`` set to the checkpoint width and ``LATE_W`` at 7. The
band's fields lie above the cells' fields in ``ckpt_save_data`` and ``ckpt_data``, and the late field is
the top ``LATE_W`` bits.

.. list-table:: ``cln_ckpt``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``ckpt_save``, ``ckpt_save_idx[4:0]``, ``ckpt_save_data[DATA_W-1:0]``
     - in
     - write the checkpoint into the staging register for that entry, taken only while the store is idle
   * - ``ckpt_late``, ``ckpt_late_data[LATE_W-1:0]``
     - in
     - the late field of the save, one cycle later, after which the 8 beats are written
   * - ``ckpt_load``, ``ckpt_load_idx[4:0]``
     - in
     - load that entry, a single-cycle request that the band makes only while ``ckpt_busy`` is low
   * - ``ckpt_next_valid``, ``ckpt_next_idx[4:0]``
     - in
     - entry of the next load, read ahead while the store is idle and no save or load is asked for
   * - ``ckpt_load_done``
     - out
     - ``ckpt_data`` holds the loaded entry, one cycle after the load when the staging register already
       held it
   * - ``ckpt_data[DATA_W-1:0]``
     - out
     - the staging register
   * - ``ckpt_busy``
     - out
     - a save is waiting for its late field or the store is writing or reading

A tile of 1,024 steps below the result tile takes its steps, the 64 cycles of the fill, 3 cycles of load,
restore and rewind, and the wait for the start band. The lane clears in about 5 cycles, and the first chunk
of each stream then arrives about 45 cycles plus the read latency later. A start band that spans two chunks
of each stream needs four chunk reads. Unless the sequence starts on a 128-byte line they take 12 bursts,
more than the 8 that the lane's read client may hold in flight, so the last chunk arrives about one read
latency after the others. At a read latency of 100 cycles a tile takes about 1,240 cycles when its start
band lies in one chunk of each stream and about 1,340 cycles when it spans two.

Tile 0 restores the state before step 0, including the cells' step-0 view of steps −1 and −2, so every
tile is recomputed the same way.

Successive tiles take alternate ends of the pointer store. A kept tile stays at the end of the forward pass,
and a recomputed result tile takes the next end, the one that the forward pass left. The walker starts
reading a tile once its last row has arrived, and when it has fetched group 0 of a tile above tile 0 it
moves to the top group of the tile below at the other end and frees the end it leaves. Its registered window keeps the rows and moves of both sides of the boundary, so
a diagonal move across the boundary needs nothing of the tile above once it has been read. The recompute
of tile k − 1 runs while tile k is walked and stalls only on words of tile k that the walker has still to
read. Runs merge across tile boundaries as within a tile. The walk ends at the origin or at a zero-floor
cell, and ``tb_bwd_stop`` then ends the backward pass, so lower tiles are not recomputed. A zero-floor cell
on the first steps of a tile is reached without the tile below, so the pass stops while that tile is
recomputed.
The result is the forward pass's, with the start cell and word count of the walk.

A recompute that takes a symbol with a read-error mark ends the backward pass and the walk. The result
then completes with ``SEQ_READ_ERR``, flags, score, spans and words 0. The ends that hold tiles are free
once the walk and the backward pass have both ended.

The next CIGAR job can start once the backward pass has ended, while the walker still reads tile 0, and
writes its rows at the other end. The walker counts a tile as written only when it is kept or from the rows
of the backward pass, and the end of the walk frees only the ends that hold tiles, so the next job's rows and end are
left alone.

A tiled job that follows starts like a single-pass job, at the end that the walk of tile 0 does not hold,
and can run its whole forward pass while that walk is still held. The band then holds it until the unit takes its result, which happens only after the walk ahead
has ended. A walk that ends after its own backward pass raises no ``tb_bwd_stop``, because the band would
take it as the stop of the job that it holds.

The lane keeps a tiled job until the band flushes it, so a stop in the forward pass does not flush, and
the band flushes the job once, when it leaves the backward pass or releases a result that is not walked.

Read DMA
~~~~~~~~

``cln_rdma`` turns client requests into AXI4 read bursts, collects the returning beats in a reorder buffer
and hands every client its bytes in request order. Its parameters are ``NUM_CLIENTS`` (6), ``DEEP_CLIENTS``
(0, a bit per client that may hold 16 bursts instead of 8), ``ID_W`` (5),
``ADDR_W`` (64), ``LEN_W`` (20) and ``DATA_W`` (256). Only a data width of 256 bits is supported.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``cln_rdma``
     - read data capture, slot table, reorder buffer RAM
   * - ``cln_rdma_issue``
     - request queue (2 deep) and burst splitter per client, burst arbiter, AR queue
   * - ``cln_rdma_seq``
     - burst queue per client (8 deep, or 16 for a client set in ``DEEP_CLIENTS``), read sequencer, output
       credits
   * - ``cln_rdma_pack``
     - byte rotate, merge with the held beat, staging queue (4 beats) per client, response arbiter
   * - ``cln_rdma_arb``
     - round-robin arbiter, used for bursts, reads and responses

.. list-table:: ``cln_rdma``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``rdma_req_valid[c]``, ``rdma_req_ready[c]``, ``rdma_req_addr[64c +: 64]``, ``rdma_req_len[20c +: 20]``
     - in, out, in, in
     - client requests, as in the table of read DMA clients
   * - ``rdma_rsp_valid[c]``, ``rdma_rsp_ready[c]``
     - out, in
     - response handshake of each client
   * - ``rdma_rsp_data[DATA_W-1:0]``, ``rdma_rsp_bytes[5:0]``, ``rdma_rsp_last``, ``rdma_rsp_error``
     - out
     - response beat, shared by the clients
   * - ``m_axi_arid[ID_W-1:0]``, ``m_axi_araddr[ADDR_W-1:0]``, ``m_axi_arlen[7:0]``, ``m_axi_arsize[2:0]``,
       ``m_axi_arburst[1:0]``, ``m_axi_arlock``, ``m_axi_arcache[3:0]``, ``m_axi_arprot[2:0]``,
       ``m_axi_arvalid``
     - out
     - AXI4 read address
   * - ``m_axi_arready``
     - in
     - AXI4 read address ready
   * - ``m_axi_rid[ID_W-1:0]``, ``m_axi_rdata[DATA_W-1:0]``, ``m_axi_rresp[1:0]``, ``m_axi_rlast``,
       ``m_axi_rvalid``, ``m_axi_rready``
     - in, in, in, in, in, out
     - AXI4 read data, of which RLAST is not used

A request is split into bursts that cover the aligned 32-byte beats holding its bytes. A burst never
crosses a 128-byte line, so it has at most 4 beats and never crosses a 4 KB page. The first burst starts at
the beat of the first byte, and every later burst starts on a line. Each client splits one request at a
time while up to two more wait in its request queue. The burst arbiter issues at most one burst per cycle
and only when a reorder buffer slot is free and the client holds fewer than 8 slots, or 16 for a client
set in ``DEEP_CLIENTS``. The top sets it for the bucket and position clients of the map stage, whose lookup
keeps the two to 16 bursts together, so at least 16 slots remain for the other clients.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - AR field
     - value
   * - ``ARID``
     - reorder buffer slot
   * - ``ARADDR``
     - 32-byte aligned
   * - ``ARLEN``
     - 0 to 3
   * - ``ARSIZE``, ``ARBURST``
     - 5, INCR
   * - ``ARLOCK``, ``ARCACHE``, ``ARPROT``
     - 0, 4'b0011, 3'b000

The reorder buffer has 32 slots of 4 beats in one ``cln_ram_1r1w`` of 128 x 256 bits. A slot is taken when
its burst is issued and is released when its last beat has been read out, so an ID is never used twice in
flight. Read data may return in any order across IDs and may interleave. RREADY stays high after reset,
because every burst in flight owns its slot. A beat is written to the next free beat of its slot, and a
count per slot tells the sequencer how far the slot is filled. RRESP other than OKAY sets an error bit kept
with the beat. RLAST is not used.

Each client has a queue of its bursts in issue order. In every cycle the read sequencer picks one client,
round robin among those whose next beat has arrived and that hold an output credit, and reads that beat.
The beat is rotated by the start offset of the request (``addr[4:0]``) and merged with the previous beat
of the same client, which is kept in rotated form in a hold register per client. Output beat j takes bytes
``offset`` to 31 of aligned beat j and bytes 0 to ``offset - 1`` of aligned beat j + 1. An unaligned request
therefore starts with a read that produces no output. When the last output beat lies entirely inside the
last aligned beat, a flush step sends the held beat alone. A flush is combined with the first read of the
next request of that client when this request is unaligned as well. A single client thus receives one beat per
cycle, except that a request whose bytes span one more aligned beat than it has output beats costs one
cycle more.

Output beats wait in a staging queue of 4 beats per client. The sequencer gives each client 4 credits, so
a staging queue never overflows and a client that stops taking beats stops only its own reads. The
response arbiter offers a beat only to a client whose ``rdma_rsp_ready`` is high in that cycle, so
``rdma_rsp_valid[c]`` is never high without ``rdma_rsp_ready[c]``. Valid and the payload depend
combinationally on ``rdma_rsp_ready``. A client must therefore raise ready without waiting for valid, and
it should drive ready from a register.

An output beat carries ``rdma_rsp_error`` when one of its bytes comes from a failed AXI beat or when an
earlier beat of the same request carried it. The request still delivers its full length and ends with
``rdma_rsp_last``. Bytes of a failed beat are passed on as the slave returned them. Bytes above
``rdma_rsp_bytes`` in a last beat are undefined.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - latency, no stalls
     - cycles
   * - request handshake to ARVALID
     - 3
   * - R handshake to the response beat it completes
     - 5
   * - same, when that response beat is a flush
     - 6

While ``rst_n`` is low, ARVALID, RREADY, ``rdma_req_ready`` and ``rdma_rsp_valid`` are low. In the first
cycle after reset they are still low, and ``rdma_req_ready`` and RREADY rise in the second cycle. A request
presented in the first cycle is accepted in the second. The AXI slave must be reset together with the
block, because a beat of a burst issued before the reset would land in a slot that is free again.

A request must not run past the top of the 64-bit address space. The line address is split at bit 32, and
the upper half switches to a precomputed increment when the lower part wraps, to keep the 57-bit add out
of the burst loop. The rotate works on the RAM output register and the merge on the following stage.

Inside the read DMA, a burst is described by its client, its beats minus one (``len``), whether it is the
first and the last burst of its request, the request's byte offset (``addr[4:0]``), the bytes of its last
output beat (``tail``, 1 to 32) and whether its bytes span one more aligned beat than it has output beats
(``extra``). The sequencer hands each beat to the packer as a step.

.. list-table:: ``cln_rdma_issue``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``issue_run``
     - in
     - requests are taken, from the second cycle after reset
   * - ``rdma_req_valid[c]``, ``rdma_req_ready[c]``, ``rdma_req_addr[64c +: 64]``, ``rdma_req_len[20c +: 20]``
     - in, out, in, in
     - client requests
   * - ``issue_slot_free``, ``issue_slot[ID_W-1:0]``
     - in
     - a reorder buffer slot is free, and the lowest free slot
   * - ``issue_queue_ready[c]``
     - in
     - the client holds fewer than 8 slots
   * - ``issue_alloc``, ``issue_alloc_client[c]``
     - out
     - a burst of that client is issued and takes the slot
   * - ``issue_alloc_len[1:0]``, ``issue_alloc_first``, ``issue_alloc_last``, ``issue_alloc_offset[4:0]``,
       ``issue_alloc_tail[5:0]``, ``issue_alloc_extra``
     - out
     - the burst, for the client's burst queue
   * - ``m_axi_arid[ID_W-1:0]``, ``m_axi_araddr[ADDR_W-1:0]``, ``m_axi_arlen[7:0]``, ``m_axi_arsize[2:0]``,
       ``m_axi_arburst[1:0]``, ``m_axi_arlock``, ``m_axi_arcache[3:0]``, ``m_axi_arprot[2:0]``,
       ``m_axi_arvalid``, ``m_axi_arready``
     - out, out, out, out, out, out, out, out, out, in
     - AXI4 read address, from the AR queue

.. list-table:: ``cln_rdma_seq``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``seq_push``, ``seq_push_client[c]``, ``seq_push_slot[ID_W-1:0]``
     - in
     - an issued burst, pushed into the client's burst queue with its slot
   * - ``seq_push_len[1:0]``, ``seq_push_first``, ``seq_push_last``, ``seq_push_offset[4:0]``,
       ``seq_push_tail[5:0]``, ``seq_push_extra``
     - in
     - the burst
   * - ``seq_held[5c +: 5]``
     - out
     - slots that the client holds
   * - ``seq_arrived[3*(1<<ID_W)-1:0]``
     - in
     - beats of each slot that have arrived, slot s in bits [3s +: 3]
   * - ``seq_credit_return[c]``
     - in
     - a beat left the client's staging queue
   * - ``seq_release``, ``seq_release_slot[ID_W-1:0]``
     - out
     - the last beat of the slot was read, so the slot is free
   * - ``seq_rd_en``, ``seq_rd_addr[ID_W+1:0]``
     - out
     - reorder buffer read at slot and beat
   * - ``seq_step_valid``, ``seq_step_client[c]``
     - out
     - a step of that client
   * - ``seq_step_read``
     - out
     - the step reads a beat, which a flush alone does not
   * - ``seq_step_hold``
     - out
     - the held beat supplies the low bytes of the output, for an unaligned request after its first beat
   * - ``seq_step_flush``
     - out
     - the held beat is sent alone
   * - ``seq_step_start``
     - out
     - the first beat of a request
   * - ``seq_step_out``
     - out
     - the step gives an output beat, which the first read of an unaligned request does not
   * - ``seq_step_offset[4:0]``, ``seq_step_bytes[5:0]``, ``seq_step_last``
     - out
     - the request's offset, the bytes of the output beat, and its last beat

.. list-table:: ``cln_rdma_pack``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``pack_step_*``
     - in
     - the step, as at ``cln_rdma_seq``
   * - ``pack_rd_data[DATA_W-1:0]``, ``pack_rd_error``
     - in
     - the beat read for the step and its error bit
   * - ``pack_credit_return[c]``
     - out
     - a beat left the client's staging queue
   * - ``rdma_rsp_valid[c]``, ``rdma_rsp_ready[c]``
     - out, in
     - response handshake of each client
   * - ``rdma_rsp_data[DATA_W-1:0]``, ``rdma_rsp_bytes[5:0]``, ``rdma_rsp_last``, ``rdma_rsp_error``
     - out
     - response beat

.. list-table:: ``cln_rdma_arb``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``arb_request[N-1:0]``, ``arb_grant[N-1:0]``
     - in, out
     - requests, and the one-hot grant to the first requester after the last winner
   * - ``arb_advance``
     - in
     - the grant is used, so the requesters after it go first in the next cycle


Result writer
~~~~~~~~~~~~~

``cln_wr`` writes the CIGAR words of every walked job into its result buffer and then the job's completion
entry, both through the AXI4 write master. It also keeps the completion ring tails, phases and fatal bits,
and releases job tags.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``cln_wr``
     - completion queue, result intake, tag table reads, status replacement, entry allocation, write issue,
       response queue, payload counts and error bits per tag, ring state, releases
   * - ``cln_wr_lane``
     - one per engine: word intake, buffer setup, beat assembly

.. list-table:: ``cln_wr``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``regs_cq_base[64q +: 64]``, ``regs_cq_size[4q +: 4]``
     - in
     - completion ring addresses and log2 sizes
   * - ``eng_res_*``, ``wr_res_ready``, ``eng_cig_*``, ``wr_cig_ready``
     - in, out, in, out
     - results and CIGAR words, as in the table of results and completions
   * - ``disp_cpl_*``, ``wr_cpl_ready``
     - in, out
     - completions without an engine
   * - ``wr_tag_rd_tag[4:0]``, ``disp_tag_*``
     - out, in
     - tag table read, and the abort, squash and map marks
   * - ``map_cpl_*``, ``wr_map_cpl_ready``
     - in, out
     - map job completions, as at ``cln_map``
   * - ``wr_rec_rd_tag[4:0]``, ``map_rec_addr[63:0]``, ``map_rec_data[255:0]``
     - out, in, in
     - chain record read, as at ``cln_map``
   * - ``wr_ext_done_*``
     - out
     - extension ends, as at ``cln_map``
   * - ``disp_q_reset_done[q]``
     - in
     - the end of a queue reset
   * - ``wr_release_valid``, ``wr_release_tag[4:0]``, ``wr_cq_tail[16q +: 16]``, ``wr_cq_phase[q]``,
       ``wr_cpl_done[q]``, ``wr_q_fatal[q]``
     - out
     - releases and completion ring state, as in the table of results and completions
   * - ``m_axi_awid[4:0]``, ``m_axi_awaddr[63:0]``, ``m_axi_awlen[7:0]``, ``m_axi_awsize[2:0]``,
       ``m_axi_awburst[1:0]``, ``m_axi_awlock``, ``m_axi_awcache[3:0]``, ``m_axi_awprot[2:0]``,
       ``m_axi_awvalid``
     - out
     - AXI4 write address
   * - ``m_axi_awready``
     - in
     - AXI4 write address ready
   * - ``m_axi_wdata[255:0]``, ``m_axi_wstrb[31:0]``, ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
     - out, out, out, out, in
     - AXI4 write data
   * - ``m_axi_bresp[1:0]``, ``m_axi_bvalid``, ``m_axi_bready``
     - in, in, out
     - AXI4 write response

A lane waits for the first word of a job before it accepts it, reads the job's result address and size

from the tag table and forms the address of buffer word W − 1 in the three cycles after the read. The upper 32 address bits
are kept apart and change only when the buffer crosses a 4 GB boundary. The lane then accepts one word per
cycle and places each word one slot below the one before, so word n lands at result address + 4 (W − 1 − n).
A beat leaves the lane when its slot 0 is filled, when the last word of room is filled, or when the job ends,
which the lane sees as the job's result on the engine's port or as the next job's first word. The lane holds
one beat under assembly and one beat waiting for the channel, and while the second is full it accepts only
words that do not complete a beat.
Words past the room are accepted and dropped. The first word of a job is accepted 6 cycles after it is
presented when the tag table port is free.

.. list-table:: ``cln_wr_lane``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``eng_cig_valid``, ``wr_cig_ready``
     - in, out
     - CIGAR word handshake of the lane's engine
   * - ``eng_cig_tag[4:0]``, ``eng_cig_first``, ``eng_cig_word[31:0]``
     - in
     - the job, its first word and the word
   * - ``eng_res_valid``, ``eng_res_tag[4:0]``
     - in
     - the engine's result on offer, which ends the job's last beat
   * - ``lane_res_clear``
     - out
     - no word of the result's job is on the stream, under assembly or waiting for the channel
   * - ``lane_rd_req``, ``lane_rd_tag[4:0]``, ``lane_rd_grant``
     - out, out, in
     - tag table lookup of the job's buffer
   * - ``disp_tag_raddr[63:0]``, ``disp_tag_rsize[31:0]``
     - in
     - result address and size, in the cycle after the grant
   * - ``lane_kill[31:0]``
     - in
     - tags whose words are dropped (aborted, squashed or with a payload write error)
   * - ``lane_out_valid``, ``lane_out_take``
     - out, in
     - payload beat handshake with the issue arbiter
   * - ``lane_out_tag[4:0]``, ``lane_out_addr[63:0]``, ``lane_out_data[255:0]``, ``lane_out_strb[31:0]``
     - out
     - tag, 32-byte aligned address, data and byte strobes of the beat

Completions of the dispatcher wait in a queue of two entries ahead of the intake. ``wr_cpl_ready`` is high
while the queue has room, from the first cycle after reset, and does not depend on ``disp_cpl_valid`` or on
the other sources of the intake. This keeps the dispatcher's decisions after a completion, and the pins they
take, off the path through the intake arbiter. The head of the queue takes the dispatcher's place in the
intake's round robin, so a completion reaches stage 1 no earlier than the cycle after it is taken.

The tag table has one read port. A lane lookup takes it ahead of stage 1, which reads again in the next free

cycle. A lane looks up once per job, so stage 1 is delayed by a few cycles at most.

Every write is a single-beat burst under ID 0, so a payload beat can leave as soon as it is assembled, no
burst can cross a 4 KB boundary, and responses return in issue order. WSTRB marks the words of a payload beat,
and a beat that the words fill is written whole. The issue arbiter serves the four lanes and the entry stage in
round robin and loads AW and W together in every cycle in which both registers are empty or being emptied.
The response queue holds 32 writes, each with its tag and a bit that tells payload from entry, so up to 32
writes are in flight.

Each tag has a count of payload writes without a response and an error bit that a failed payload response
sets. An engine result is offered to the intake only when its tag's count is zero and its engine's lane holds
no word of the job, whether on the stream, under assembly or waiting for the channel. A result therefore
reaches stage 1 only after every payload write of its job has its response, and a stalled word stream or a
slow response holds back the result of its own engine alone. Beats of a tag that is aborted, squashed or has
its error bit set are discarded instead of issued, and the lane drops that tag's remaining words.

.. list-table:: Status replacement, first match
   :header-rows: 1
   :widths: 30 20 50

   * - condition
     - status
     - entry fields
   * - abort mark of the tag when the result is taken
     - ``ABORTED``
     - score, spans, words and flags 0
   * - error bit of the tag when the result is taken
     - ``WRITE_ERR``
     - score, spans, words and flags 0
   * - ``eng_res_words`` above ⌊result size / 4⌋ in stage 1
     - ``CIGAR_OVERFLOW``
     - as the engine reported them
   * - otherwise
     - the engine's
     - as the engine reported them

The abort mark and error bit of a dispatcher completion are those of the cycle in which ``wr_cpl_ready`` takes
it, and its status is replaced as it enters the queue. The error bit of a tag is cleared when the tag is
released. A squashed result is released from stage 2 without a write. Because the intake has already waited
for the job's payload responses, the dispatcher never sees the release, and with it the end of a queue reset,
while a payload write of that job is in flight. An entry that was issued before its tag was squashed releases
the tag on its own response, as before.

A squashed tag is released only while no lane reports a read of it. The writer ORs ``eng_tag_reads`` of the
engines into a register, and a squashed release (stage 2 or an entry response) whose tag is set there is
deferred. The deferred tags are kept in a vector, and the lowest one whose reads have returned is released in
a cycle without another release. The queue keeps the job in flight meanwhile, so ``STATUS[3]`` clears only
after every read of its squashed jobs, including those of jobs handed back by the kill and of stopped jobs,
has returned. Other queues and other tags are not held back.

Every other release, that of an aborted job included, goes ahead with the entry response. Its tag may
still have reads in flight, so the dispatcher does not hand a tag out again while ``wr_tag_reads`` shows it.
A tag set in ``eng_tag_reads`` therefore always belongs to its current job, and a reset never waits for reads
of another queue's job. An aborted job gets its completion and frees its tag before its reads have returned,
as the abort rules allow, so ``STATUS[2]`` can clear while they are still in flight.

A read issued in cycle t shows in the writer's register from cycle t + 3. The lane issues no read of a job
after the cycle in which the writer takes its result, and a squashed result reaches stage 2 three cycles
after that at the earliest, so the register has seen every read of the job when the release is decided.

Common blocks
-------------

``cln_fifo`` is a queue of ``DEPTH`` entries in flops whose head is offered without a register stage.
``cln_ram_1p`` and ``cln_ram_1r1w`` are RAMs with a registered read, built from flops or, with
``CLN_ASAP7_MACROS`` defined, from SRAM macros where the size warrants it. ``cln_reset_sync`` releases the
reset two clock edges after ``rst_n_in`` rises.

.. list-table:: ``cln_fifo``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``in_valid``, ``in_ready``, ``in_data[DATA_W-1:0]``
     - in, out, in
     - push, ready while an entry is free
   * - ``out_valid``, ``out_ready``, ``out_data[DATA_W-1:0]``
     - out, in, out
     - the oldest entry, and its pop
   * - ``count[$clog2(DEPTH+1)-1:0]``
     - out
     - entries held

.. list-table:: ``cln_ram_1p``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``
     - in
     - clock
   * - ``en``, ``we``, ``addr[ADDR_W-1:0]``
     - in
     - access enable, write, and the word
   * - ``wr_data[DATA_W-1:0]``
     - in
     - data of a write
   * - ``rd_data[DATA_W-1:0]``
     - out
     - data of a read, in the cycle after it

.. list-table:: ``cln_ram_1r1w``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``
     - in
     - clock
   * - ``wr_en``, ``wr_addr[ADDR_W-1:0]``, ``wr_data[DATA_W-1:0]``
     - in
     - write port
   * - ``rd_en``, ``rd_addr[ADDR_W-1:0]``
     - in
     - read port
   * - ``rd_data[DATA_W-1:0]``
     - out
     - data of a read, in the cycle after it

.. list-table:: ``cln_reset_sync``
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n_in``
     - in
     - clock and the reset pin
   * - ``rst_n_out``
     - out
     - reset of every flop below the top, asserted with ``rst_n_in`` and released on the clock

Timing
------


The cell loop closes in one cycle on 9-bit quantities. The diagonal term and the substitution lookup are
formed a cycle ahead, because both depend only on values of the step before. The 24-bit residue is updated
one cycle behind the loop. The zero floor needs to know whether a neighbour's H is 128 or less, and the
loop finds that from two flags registered with the residue's source (source at most 128, source at most 383)
and the sign of the 9-bit step from the source. The band maximum is a pipelined tree, and the move that depends on it comes
``CLN_STEER_LAG`` steps later, so the tree never sits in the move loop. The band keeps the last query row
and the first target column that the cells of the next step can reach in registers that move with the
band, so the live and matrix masks and the edge rules of the moves are compares of registers against
constants. The range flags of a start band fill position are registered with the position, so the stream
handshakes of a fill start at a flop. Absolute scores, Z-drop and
rejection bounds are 32-bit quantities in pipeline stages of their own.

Map stage
~~~~~~~~~

The map stage (``cln_map``) takes map jobs from the dispatcher, computes their chains and hands one
extension job at a time per map job back to the dispatcher, which binds it to an engine under the map job's
tag. The writer writes each extension's CIGAR words and chain record and reports the extension's end to the
stage, and the stage finally asks the writer for the map job's completion entry.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - module
     - file
     - contents
   * - ``cln_map``
     - ``rtl/map/cln_map.v``
     - the table, the contexts, the three anchor banks and the parts
   * - ``cln_map_table``
     - ``rtl/map/cln_map_table.v``
     - map table of eight jobs in intake order, abort and squash marks, kept chains, extension ends, record
       port, completions
   * - ``cln_map_issue``
     - ``rtl/map/cln_map_issue.v``
     - extension issue, the address arithmetic of the query, target, share and record
   * - ``cln_map_ctx``
     - ``rtl/map/cln_map_ctx.v``
     - front and back contexts, header read and checks, share words, starts and cancels of the parts, bank
       roles
   * - ``cln_map_route``
     - ``rtl/map/cln_map_route.v``
     - the parts' bank ports routed to the physical banks by their roles
   * - ``cln_map_bank``
     - ``rtl/map/cln_map_bank.v``
     - one anchor bank of 4,096 words in 32 RAMs of 128 words
   * - ``cln_map_seed``
     - ``rtl/map/cln_map_seed.v``, ``rtl/map/cln_map_seed_fetch.v``, ``rtl/map/cln_map_seed_hash.v``,
       ``rtl/map/cln_map_seed_window.v``
     - read fetch, symbol decode, rolling canonical k-mers, hash pipeline, window minimizers
   * - ``cln_map_lookup``
     - ``rtl/map/cln_map_lookup.v``
     - bucket reads, repeat filter, position reads, key filter, anchor writes, 16 bursts in flight over both
       reads
   * - ``cln_map_sort``
     - ``rtl/map/cln_map_sort.v``
     - natural merge sort between two banks, one anchor per cycle per pass
   * - ``cln_map_chain``
     - ``rtl/map/cln_map_chain.v``, ``rtl/map/cln_map_chain_ctrl.v``, ``rtl/map/cln_map_chain_score.v``,
       ``rtl/map/cln_map_chain_lane.v``, ``rtl/map/cln_map_chain_max4.v``
     - chaining DP over 64 predecessors, scores and predecessors into a third bank
   * - ``cln_map_pick``
     - ``rtl/map/cln_map_pick.v``, ``rtl/map/cln_map_pick_window.v``
     - chain ends, the 16 best ends, backtrack with used marks, chain selection, windows and clips, cancel

Shared widths, codes and field offsets of the stage are localparams of ``rtl/include/cln_defs.vh`` with the
prefix ``CLN_MAP_``. Every anchor bank (``cln_map_bank``) holds 4,096 words of 64 bits in 32 ``cln_ram_1r1w``
of 128 words, one register file macro each, and its read data follows ``rd_en`` by one cycle and holds
until the next read. A single ``cln_ram_1r1w`` of 4,096 words would be built from flops, because the wrapper
tiles at most four macros. The parts see banks through the read and write ports of their own tables,
and ``cln_map`` routes each port to the physical bank that the part's job holds in that role.

An anchor word holds the query position q' in [15:0], the reference position r in [47:16] and the strand in
[48], with [63:49] zero, so its sort key is bits [48:0] as an unsigned number. A DP word holds f in [19:0],
the predecessor index in [31:20] and a valid predecessor in [32], with [63:33] zero.

Roles of the banks
^^^^^^^^^^^^^^^^^^

A job's lookup fills a free bank, its sort runs between that bank and a second free bank and ends in one of
them, and its chainer writes DP words into the other one. Chain selection reads both. The two banks of a
job are freed when its chain selection ends. The third bank is therefore free for the lookup of the other
context while a job sorts, chains and picks, and the sort of that job starts once a second bank is free.
No bank is written by one job while another job holds it.

Map table and contexts
^^^^^^^^^^^^^^^^^^^^^^

The map table has one entry per map job holding a tag, eight in all, so ``map_ready`` stays high while the
dispatcher keeps its limit. An entry takes the lowest free index at intake and holds the job's descriptor
fields, the header fields that its extensions need, its counts and status, and the record address of its
current extension. An 8 x 8 age matrix keeps the intake order of the entries, so the front context, the
extension issue and the completion each take the oldest entry that asks. The kept chains are written into two
RAMs of 32 words, one word per entry and chain. The window RAM is read by the extension issue and the record
RAM by the record port, which reads it in every cycle.

A context is the part of a job from its header read to the end of its chain selection. The front context
takes the oldest waiting entry, reads its header and the header row of its pinned copy, checks the header,
and runs the seeder and the lookup into a free bank. The back context takes the job from the front once it
is idle and runs the sort, the chainer and the picker. Both contexts follow the intake order, so the lookup
of one job runs beside the sort, chaining and selection of the job before it. A job whose lookup ended with
an error or without an anchor does not take the back context, and its bank is freed at once.

The header checks take two cycles after the last header beat and the row have arrived. The range flags are
registered in the first and combined in the order of the status table in the second. Share words
Wc = ((rsize − 64R) >> 2) / R come from a bit-serial divide by R of 30 cycles, which runs beside the seeding,
so the stage has no divider.

.. list-table:: Bank roles
   :header-rows: 1
   :widths: 28 72

   * - event
     - banks
   * - front starts its lookup
     - the lowest free bank becomes the front bank, written by the lookup
   * - front hands its job to the back
     - the front bank becomes logical bank 0 of the sort and the lowest other free bank logical bank 1
   * - sort ends
     - the bank named by ``sort_done_sel`` holds the sorted anchors, read by the chainer and the picker, and
       the other bank takes the DP words
   * - back ends, or the front ends without a handoff
     - the job's banks are freed

The extension issue serves one entry at a time. It takes the oldest entry in its extension phase that has no
extension in flight, no kill and no ending status, reads the chain's window and forms the addresses in five
register stages, with each 64-bit sum split into a 32-bit sum and a carry. The query field is the
descriptor's offset plus the window's query offset for a plus-strand chain, and the descriptor's offset alone
with reverse complement for a minus-strand chain. The share lies at A + 64R + 4c·Wc and the record at A + 64c.
The offer holds until ``disp_ext_ready`` takes it or the job is killed, and a taken extension counts as in
flight until the ``wr_ext_done`` of its tag. The record port matches ``wr_rec_rd_tag`` against the tags of the entries in their
extension phase and answers in the next cycle with the current chain's record word, its index and Wc.

An extension end is registered before its tag is matched. A status that ends the map job is kept as the job's
status, and an ``OK`` score above the job's best is kept as the best. An entry with no extension in flight
goes to its completion when it has a kill, an ending status or no chain left. The completion takes the
oldest such entry, gives ``ABORTED`` to a killed job whatever its status, zeroes the counts, score and flags
unless the status is ``OK``, and frees the entry when ``wr_map_cpl_ready`` takes it.

An entry samples the abort and squash marks of its tag in every cycle and keeps a kill once it sees one. A
waiting entry that is killed goes to its completion without a context. The front context finishes the reads
it has issued, cancels the seeder and the lookup once their start handshakes are done and before their last
beats, and ends the job after the lookup's done. The back context cancels the sort, the chainer or the
picker by the same rule. The cancel is a single pulse, sent once the part's start handshake is done and
never in a cycle in which the part offers its done handshake. The context then waits for that done and
skips the rest of the job. A job aborted in its sort has its completion offered within 24 cycles of the
abort. An extension offer that the dispatcher has not taken is withdrawn, so a killed job does
not wait for an engine, and an extension that was taken ends through the engine. A squashed job completes
in the same way, and the writer drops its completion.

Each control module was synthesized on its own in the ASAP7 flow and timed at WC before placement, with 30%
of the period taken on every input and output. ``cln_map_table``, ``cln_map_ctx``, ``cln_map_issue``,
``cln_map_route`` and ``cln_map_bank`` meet 2.08 ns with 540, 595, 981, 498 and 1,036 ps of slack. The worst
paths run from the record port's tag to the record RAM and through the bank routing's read data multiplexer.

.. list-table:: ``cln_map_table``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``disp_map_*``, ``map_ready``
     - in, out
     - map jobs from the dispatcher, as at ``cln_map``
   * - ``disp_tag_abort_q[31:0]``, ``disp_tag_squash_q[31:0]``
     - in
     - per tag, the queue was aborted or reset
   * - ``map_wait_*`` except ``map_wait_take``, ``map_wait_take``
     - out, in
     - the oldest waiting entry without a kill, with its descriptor fields, and its take by the front context
   * - ``map_entry_kill_q[7:0]``
     - out
     - per entry, the job's tag was aborted or reset
   * - ``map_info_*``
     - in
     - header fields, share words and lookup counts of the job whose front part ends
   * - ``map_front_end_*``
     - in
     - the job ends in the front context, with an error status or 0
   * - ``map_back_end_*``
     - in
     - the job leaves the back context, with the chains kept and whether a window was clipped
   * - ``map_chain_wr_en``, ``map_chain_wr_addr[4:0]``, ``pick_chain_*``
     - in
     - a kept chain for word {entry, chain} of the chain RAMs
   * - ``map_ext_*``, ``disp_ext_ready``
     - out, in
     - extension jobs, as at ``cln_map``
   * - ``wr_ext_done_*``
     - in
     - extension ends, as at ``cln_map``
   * - ``wr_rec_rd_tag[4:0]``, ``map_rec_addr[63:0]``, ``map_rec_data[255:0]``
     - in, out, out
     - record port, as at ``cln_map``
   * - ``map_cpl_*``, ``wr_map_cpl_ready``, ``map_busy``
     - out, in, out
     - map completions and the busy flag, as at ``cln_map``

.. list-table:: ``cln_map_ctx``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_wait_*`` except ``map_wait_take``, ``map_wait_take``, ``map_entry_kill_q[7:0]``
     - in, out, in
     - the oldest waiting entry and its take, and the kills of the entries
   * - ``map_hdr_rdma_*``, ``hdr_req_ready``, ``hdr_rsp_valid``
     - out, in, in
     - header read client
   * - ``rdma_rsp_data[255:0]``, ``rdma_rsp_last``, ``rdma_rsp_error``
     - in
     - response beats of the header client
   * - ``map_tbl_req_*``, ``prof_map_tbl_req_ready``, ``prof_map_tbl_rsp_valid``, ``prof_tbl_rsp_data[255:0]``
     - out, in, in, in
     - header row of the pinned copy
   * - ``map_seed_*``, ``seed_start_ready``, ``seed_min_valid``, ``look_min_ready``, ``seed_min_end``
     - out, in, in, in, in
     - seeder start and cancel, and the end beat of its minimizer stream
   * - ``map_look_*``, ``look_start_ready``, ``look_done_*``
     - out, in, in
     - lookup start, cancel and done
   * - ``map_sort_*``, ``sort_start_ready``, ``sort_done_valid``, ``sort_done_sel``
     - out, in, in, in
     - sort start, cancel and done
   * - ``map_chain_*``, ``chain_start_ready``, ``chain_done_valid``
     - out, in, in
     - chainer start, cancel and done, and the writes of kept chains into the table
   * - ``map_pick_*``, ``pick_start_ready``, ``pick_chain_valid``, ``pick_chain_clip_start``,
       ``pick_chain_clip_end``, ``pick_done_valid``, ``pick_done_chains[2:0]``
     - out, in, in, in, in, in, in
     - picker start, cancel, kept chains and done
   * - ``map_front_bank_q[1:0]``, ``map_front_bank_live_q``
     - out
     - the bank of the front context's lookup, and whether it holds one
   * - ``map_back_bank0_q[1:0]``, ``map_back_bank1_q[1:0]``, ``map_back_sorted_q``
     - out
     - logical banks 0 and 1 of the back context, and the one that holds the sorted anchors
   * - ``map_route_sort``, ``map_route_chain``, ``map_route_pick``
     - out
     - the back context is in its sort, chaining or selection
   * - ``map_info_*``, ``map_front_end_*``, ``map_back_end_*``
     - out
     - results of the contexts for the table

.. list-table:: ``cln_map_issue``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_issue_request``, ``map_issue_pick_entry[2:0]``, ``map_issue_pick_chain[1:0]``
     - in
     - an entry is ready, with the oldest ready entry and its next chain, read from the window RAM in this cycle
   * - ``map_issue_busy``, ``map_issue_entry_q[2:0]``, ``map_issue_chain_q[1:0]``
     - out
     - an issue is in progress, for this entry and chain
   * - ``map_entry_*``
     - in
     - descriptor and header fields and the kill of the entry being issued
   * - ``map_win_rd_data[64:0]``
     - in
     - the chain's window start, target length, query offset and strand
   * - ``map_ext_*``, ``disp_ext_ready``
     - out, in
     - extension jobs, as at ``cln_map``
   * - ``map_issue_rec_addr_q[63:0]``
     - out
     - the record address of the chain being issued

.. list-table:: ``cln_map_route``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_front_bank_q[1:0]``, ``map_front_bank_live_q``, ``map_back_bank0_q[1:0]``, ``map_back_bank1_q[1:0]``,
       ``map_back_sorted_q``, ``map_route_sort``, ``map_route_chain``, ``map_route_pick``
     - in
     - bank roles, as at ``cln_map_ctx``
   * - ``look_anc_wr_*``, ``sort_rd_en``, ``sort_rd_sel``, ``sort_rd_addr[11:0]``, ``sort_wr_*``, ``chain_rd_en``,
       ``chain_rd_addr[11:0]``, ``chain_wr_*``, ``pick_anc_rd_*``, ``pick_dp_rd_*``
     - in
     - bank ports of the parts
   * - ``map_sort_rd_data[63:0]``, ``map_chain_rd_data[63:0]``, ``map_pick_anc_rd_data[63:0]``,
       ``map_pick_dp_rd_data[63:0]``
     - out
     - read data of the parts, from the bank of each read
   * - ``map_bank_*`` except ``map_bank_rd_data``, ``map_bank_rd_data[191:0]``
     - out, in
     - the three physical banks, bank b in slice b

Anchor sort
^^^^^^^^^^^

``cln_map_sort`` sorts a job's anchors with a natural merge sort between logical banks 0 and 1. A run is a
maximal stretch of words in address order whose keys never fall. The sort compares the keys in bits [48:0]
and moves whole words, so bits [63:49] stay with their key.

The sort first scans bank 0 in address order and marks the first word of every run. When the scan finds one
run, the anchors are already sorted and stay in bank 0. Otherwise the sort runs merge passes. Each pass reads
the bank that the previous pass wrote (bank 0 for the first) and merges runs 0 and 1, 2 and 3 and so on into
words 0 to count − 1 of the other bank, taking the word of the left run when two keys are equal. A last run
without a partner is copied. Each pass marks the runs of the words it writes, and the sort ends after the
first pass that writes a single run, with ``sort_done_sel`` naming the bank that this pass wrote. After P
merge passes the anchors are therefore in bank P mod 2. A count of 0 or 1 raises ``sort_done_valid`` in the
cycle after the start and names bank 0.

The marks are kept one bit per anchor in words 0 to 63 of a ``cln_ram_1r1w`` of 128 words of 64 bits, which
the wrapper places as a register file macro, and a register of one bit per mark word shows which words hold a
mark. A pass reads only those words, so it finds the end of a run within a few cycles of its start however
long the run is, and it overwrites a mark word only after reading it. The scan and each merge pass read every
word once, one per cycle, and each merge pass writes every word once in address order. The two runs of a
merge share the read port of their bank. Each run has a prefetch buffer of four words, counting a read in
flight, and every cycle the read goes to the run with fewer words. This keeps one word per cycle flowing out
of the merge, also across the ends of runs. The time from the start handshake to ``sort_done_valid`` is the
sum of the steps below for n ≥ 2 anchors.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - step
     - cycles
   * - scan
     - n + 4
   * - each merge pass
     - at most n + 16

A random order of 4,096 anchors has about 2,048 runs, so it takes 11 or 12 merge passes and about 53,400
cycles.

A cancel in the scan or in a merge pass lets the current cycle end. From the next cycle the sort makes no
read and no write, drops the words of its prefetch buffers and run queues at one word per cycle, and then
offers ``sort_done_valid``, at most 6 cycles after the cycle of the cancel. ``sort_done_sel`` then names no
sorted bank. A cancel in the cycle of the start handshake stops the sort being started, and a cancel in any
other cycle has no effect.

.. list-table:: ``cln_map_bank``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``wr_en``, ``wr_addr[11:0]``, ``wr_data[63:0]``
     - in
     - write port
   * - ``rd_en``, ``rd_addr[11:0]``
     - in
     - read port
   * - ``rd_data[63:0]``
     - out
     - data of a read, in the cycle after it

Ports of the parts
^^^^^^^^^^^^^^^^^^

Each start handshake takes its fields in the cycle it completes, and each part is idle again after its
done handshake. A cancel pulse stops the part's current job at the next cycle boundary: it makes no further
request or write, takes and drops the responses of its requests that are still in flight, and then offers
its done handshake with the error flags it has seen.

.. list-table:: ``cln_map_seed``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_seed_start_valid``, ``seed_start_ready``
     - in, out
     - start of one read
   * - ``map_seed_addr[63:0]``, ``map_seed_len[15:0]``, ``map_seed_enc``, ``map_seed_off[1:0]``
     - in
     - read address, symbols, encoding (1 four-bit) and symbol offset, as in the descriptor
   * - ``map_seed_k[4:0]``, ``map_seed_w[5:0]``
     - in
     - k-mer length and window
   * - ``map_seed_cancel``
     - in
     - stop the current read
   * - ``seed_rdma_req_valid``, ``rdma_req_ready``, ``seed_rdma_req_addr[63:0]``,
       ``seed_rdma_req_len[19:0]``
     - out, in, out, out
     - read requests of its read client
   * - ``rdma_rsp_valid``, ``seed_rdma_rsp_ready``, ``rdma_rsp_data[255:0]``, ``rdma_rsp_bytes[5:0]``,
       ``rdma_rsp_last``, ``rdma_rsp_error``
     - in, out, in, in, in, in
     - response stream of its read client
   * - ``seed_min_valid``, ``look_min_ready``
     - out, in
     - minimizer stream, in increasing position order
   * - ``seed_min_hash[55:0]``, ``seed_min_pos[15:0]``, ``seed_min_strand``
     - out
     - hash h, query position q (the k-mer's last symbol) and strand s
   * - ``seed_min_end``, ``seed_min_error``, ``seed_min_count[15:0]``
     - out
     - the beat ends the read and carries no minimizer, with the fetch's error and the minimizer count,
       saturating at 65,535. The end beat is the seeder's done handshake

.. list-table:: ``cln_map_lookup``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_look_start_valid``, ``look_start_ready``
     - in, out
     - start of one job's lookup
   * - ``map_look_bucket_addr[63:0]``, ``map_look_pos_addr[63:0]``, ``map_look_bits[4:0]``,
       ``map_look_repeat[15:0]``, ``map_look_reflen[31:0]``, ``map_look_qlen[15:0]``, ``map_look_k[4:0]``
     - in
     - header fields, read length and k
   * - ``map_look_cancel``
     - in
     - stop the current lookup
   * - ``seed_min_*``, ``look_min_ready``
     - in, out
     - the seeder's minimizer stream, taken up to and including its end beat
   * - ``look_bkt_rdma_req_*``, ``rdma_bkt_req_ready``, ``look_bkt_rdma_rsp_ready``, ``rdma_bkt_rsp_*``
     - out, in, out, in
     - bucket reads of its own read client, 8 bytes each
   * - ``look_pos_rdma_req_*``, ``rdma_pos_req_ready``, ``look_pos_rdma_rsp_ready``, ``rdma_pos_rsp_*``
     - out, in, out, in
     - position reads of its own read client, 8c bytes per bucket in pieces of at most 128 bytes, in minimizer
       order
   * - ``look_anc_wr_en``, ``look_anc_wr_addr[11:0]``, ``look_anc_wr_data[63:0]``
     - out
     - anchor writes, hits 0 to 4,095 at their hit numbers
   * - ``look_done_valid``, ``map_look_done_ready``
     - out, in
     - end of the lookup, after the seeder's end beat and every read's last beat
   * - ``look_done_anchors[12:0]``, ``look_done_truncated``, ``look_done_minimizers[15:0]``
     - out
     - anchors written, a hit was dropped, and the seeder's minimizer count
   * - ``look_done_index_error``, ``look_done_seq_error``
     - out
     - a bucket or position read failed, and the seeder's fetch failed

.. list-table:: ``cln_map_sort``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_sort_start_valid``, ``sort_start_ready``, ``map_sort_count[12:0]``
     - in, out, in
     - start, with the anchors in words 0 to count − 1 of logical bank 0
   * - ``map_sort_cancel``
     - in
     - stop the current sort
   * - ``sort_rd_en``, ``sort_rd_sel``, ``sort_rd_addr[11:0]``, ``map_sort_rd_data[63:0]``
     - out, out, out, in
     - read of logical bank 0 or 1, data one cycle after ``sort_rd_en``
   * - ``sort_wr_en``, ``sort_wr_sel``, ``sort_wr_addr[11:0]``, ``sort_wr_data[63:0]``
     - out
     - write of logical bank 0 or 1
   * - ``sort_done_valid``, ``map_sort_done_ready``, ``sort_done_sel``
     - out, in, out
     - end of the sort, with the logical bank that holds the sorted anchors in words 0 to count − 1

.. list-table:: ``cln_map_chain``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_chain_start_valid``, ``chain_start_ready``, ``map_chain_count[12:0]``
     - in, out, in
     - start, with the sorted anchors in words 0 to count − 1
   * - ``map_chain_k[4:0]``, ``map_chain_maxdist[15:0]``, ``map_chain_maxgap[15:0]``,
       ``map_chain_wlin[7:0]``, ``map_chain_wlog[7:0]``
     - in
     - chaining parameters
   * - ``map_chain_cancel``
     - in
     - stop the current job
   * - ``chain_rd_en``, ``chain_rd_addr[11:0]``, ``map_chain_rd_data[63:0]``
     - out, out, in
     - anchor reads, data one cycle after ``chain_rd_en``
   * - ``chain_wr_en``, ``chain_wr_addr[11:0]``, ``chain_wr_data[63:0]``
     - out
     - DP word of anchor i at word i
   * - ``chain_done_valid``, ``map_chain_done_ready``
     - out, in
     - end of the DP, after the last DP write

.. list-table:: ``cln_map_pick``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_pick_start_valid``, ``pick_start_ready``, ``map_pick_count[12:0]``
     - in, out, in
     - start, with the sorted anchors and their DP words in words 0 to count − 1
   * - ``map_pick_chains[2:0]``, ``map_pick_min_score[15:0]``, ``map_pick_min_anchors[7:0]``
     - in
     - chains R and the minimums, the score signed
   * - ``map_pick_qlen[15:0]``, ``map_pick_margin[15:0]``, ``map_pick_reflen[31:0]``
     - in
     - read length, margin and reference length for the windows
   * - ``map_pick_cancel``
     - in
     - stop the current job
   * - ``pick_anc_rd_en``, ``pick_anc_rd_addr[11:0]``, ``map_pick_anc_rd_data[63:0]``
     - out, out, in
     - anchor reads, data one cycle after the enable
   * - ``pick_dp_rd_en``, ``pick_dp_rd_addr[11:0]``, ``map_pick_dp_rd_data[63:0]``
     - out, out, in
     - DP word reads, data one cycle after the enable
   * - ``pick_chain_valid``, ``map_pick_chain_ready``
     - out, in
     - a kept chain, in the order kept
   * - ``pick_chain_strand``, ``pick_chain_r0[31:0]``, ``pick_chain_q0[15:0]``, ``pick_chain_r1[31:0]``,
       ``pick_chain_q1[15:0]``
     - out
     - strand and first and last anchor
   * - ``pick_chain_score[20:0]``, ``pick_chain_anchors[12:0]``
     - out
     - chain score, signed, and anchor count
   * - ``pick_chain_ws[31:0]``, ``pick_chain_tlen[15:0]``, ``pick_chain_qoff[15:0]``,
       ``pick_chain_clip_start``, ``pick_chain_clip_end``
     - out
     - window start, target length, query offset and clips
   * - ``pick_done_valid``, ``map_pick_done_ready``, ``pick_done_chains[2:0]``
     - out, in, out
     - end of selection, after the last chain, with the number kept

Seeder
^^^^^^

The seeder reads the read in requests of 128 bytes from its address, the last one shorter. A request is
issued only when the beat buffer of 8 beats has room for all of its beats, counting those of the requests
in flight, so the response ready stays high and the seeder never holds beats in the read DMA. The decoder
copies the head beat into a register when it starts on it and selects one field per cycle by its index,
which starts at the symbol offset in the first beat and at 0 in every other beat. The first symbol of a byte
is in its high bits.

Each symbol enters a pipeline without stalls: the rolling forward and reverse-complement values, a compare
and a select stage for the canonical value, one stage per hash step, a window of the last 32 hashes and a
minimum tree of five stages. The tree picks the smallest hash among the live entries of the window, the older
entry on equal hashes. An entry is live when it lies within w − 1 positions of the newest and within its
segment. Only the two newest entries are compared as a pair. The result moves along the window with the
entries, so the first tree level selects from the stored order of each pair and its dead marks, and the
levels above it compare the hashes. The last stage counts the items of the read, and the position of an
item is the number of items before it. The last stage sends the minimizer of a full window when its position differs from the one sent
before, and keeps the minimizer of a window that is still shorter than w until the segment ends or reaches w
k-mers. The read ends with an N, which closes the last segment, and the end beat.

Minimizers leave through a queue of 32 entries. The decoder issues a symbol only while the pipeline and the
queue together hold fewer than 32 items, so the queue never overflows. With the minimizer stream ready, a
read of n symbols sends its end beat n + L + 24 cycles after its start at a read latency of L cycles, for
latencies of 40 and 250 cycles in both encodings.

A cancel, or a response beat with the error bit, stops the seeder. It issues no further request, drops the
beats still to come and the symbols in the pipeline, and sends the end beat with the error flag and the
count of the minimizers it sent. Minimizers already in the queue go out before the end beat. A cancel in
the cycle of the start handshake stops the read being started. The seeder takes its next start once the
end beat has been taken.

Parts of the seeder
^^^^^^^^^^^^^^^^^^^

``cln_map_seed`` instantiates three parts and connects them by name. Its only logic is the start handshake
that the hash pipeline and the window take from the fetch's ready.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``cln_map_seed_fetch``
     - busy, stop and error flags, chunk requests, beat buffer of 8 beats, symbol decode, the break and end
       items, and the count of items held in the pipeline and the output queue
   * - ``cln_map_seed_hash``
     - k and w, rolling forward and reverse-complement values, segment runs and window spans, canonical
       value, hash pipeline of seven stages
   * - ``cln_map_seed_window``
     - window of 32 entries with the order of each neighbouring pair, minimum tree, minimizer choice and
       count, output queue of 32 entries

The parts are laid out one by one, each as the design's top. The table gives their cells in a generic Yosys
synthesis, each read and measured on its own with ``yosys -p "read_slang --top <part> -D CLN_ASAP7_MACROS
-f rtl/cln_common.f -f rtl/cln_map.f; synth -flatten -top <part>; stat"``. The earlier build decoded the
head beat by shifting a reordered copy of it, compared every pair of window entries in the first tree level,
and carried each item's position through the pipeline. Its undivided ``cln_map_seed`` had 34,412 cells.
The beat buffer and the output queue (``cln_fifo`` of 8 x 256 and 32 x 74 bits) take 5,828 and 7,364 cells.
The synthesis step of the ASAP7 flow (``syn/pnr/config.mk``) gives the fetch, the hash pipeline and the window
13,821, 4,543 and 29,614 cells. Timed at WC before placement, with 30% of the period taken on every input and
output, they meet 2.08 ns with 955, 1,096 and 607 ps of slack. The worst path of the window runs from
``seed_stop_q`` to the write of the output queue.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - part
     - cells, earlier build
     - cells
   * - ``cln_map_seed_fetch``, with the beat buffer
     - 8,504
     - 7,825
   * - ``cln_map_seed_hash``
     - 3,640
     - 3,480
   * - ``cln_map_seed_window``, with the output queue
     - 22,432
     - 18,230
   * - ``cln_map_seed``, with its parts
     - 34,396
     - 29,445
   * - flip-flops in ``cln_map_seed``
     - 9,889
     - 9,654

.. list-table:: ``cln_map_seed_fetch``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_seed_start_valid``, ``seed_start_ready``
     - in, out
     - start of one read, as at ``cln_map_seed``
   * - ``map_seed_addr[63:0]``, ``map_seed_len[15:0]``, ``map_seed_enc``, ``map_seed_off[1:0]``,
       ``map_seed_cancel``
     - in
     - read address, symbols, encoding, symbol offset and cancel, as at ``cln_map_seed``
   * - ``seed_rdma_req_valid``, ``rdma_req_ready``, ``seed_rdma_req_addr[63:0]``,
       ``seed_rdma_req_len[19:0]``
     - out, in, out, out
     - read requests, as at ``cln_map_seed``
   * - ``rdma_rsp_valid``, ``seed_rdma_rsp_ready``, ``rdma_rsp_data[255:0]``, ``rdma_rsp_last``,
       ``rdma_rsp_error``
     - in, out, in, in, in
     - response stream, as at ``cln_map_seed``
   * - ``seed_stop_q``, ``seed_error_q``
     - out
     - the read is stopped, and a response beat of the read carried the error bit
   * - ``dec_valid_q``, ``dec_end_q``, ``dec_sym_q[2:0]``
     - out
     - one item per cycle at most: a symbol (0 to 3, or 4 for N), then the break item (4) and the end item
   * - ``pick_valid``, ``out_push``, ``out_pop``
     - in
     - an item leaves the pipeline, an item enters the output queue, a beat leaves it
   * - ``out_end_pop``
     - in
     - the end beat is taken, which ends the read

.. list-table:: ``cln_map_seed_hash``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``seed_start``
     - in
     - start handshake of ``cln_map_seed``
   * - ``map_seed_k[4:0]``, ``map_seed_w[5:0]``
     - in
     - k-mer length and window, taken with the start
   * - ``dec_valid``, ``dec_end``, ``dec_sym[2:0]``
     - in
     - items of the decoder
   * - ``hash_valid``, ``hash_end``
     - out
     - the same item 10 cycles later
   * - ``hash_kmer``, ``hash_full``, ``hash_span[4:0]``
     - out
     - the item's symbol ends a k-mer, its segment has reached w k-mers, and the k-mers of its segment up to
       w, less one (the oldest live entry of the window)
   * - ``hash_value[55:0]``, ``hash_strand``
     - out
     - hash of the canonical k-mer, and 1 when the reverse complement is the smaller value

.. list-table:: ``cln_map_seed_window``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``seed_start``
     - in
     - start handshake of ``cln_map_seed``
   * - ``seed_stop_q``, ``seed_error_q``
     - in
     - flags of the fetch
   * - ``hash_*``
     - in
     - items of the hash pipeline
   * - ``pick_valid``, ``out_push``, ``out_pop``, ``out_end_pop``
     - out
     - an item leaves the last stage, an item enters the output queue, a beat leaves it, and the beat is the
       end beat
   * - ``seed_min_*``, ``look_min_ready``
     - out, in
     - minimizer stream, as at ``cln_map_seed``

Lookup
^^^^^^

The lookup forms the bucket, the key and the query position of a minus-strand hit of each minimizer in the
cycle it is taken, and loads the bucket request in the next stage. It takes a minimizer only while fewer
than 16 minimizers are in those stages or have a bucket read in flight. Each bucket read keeps its
minimizer in a queue of 16 entries until its response. The repeat filter and the low half of the position
address are computed in the stage after the response, and an entry that passes goes into a queue of 4
position requests. The bucket response ready is high only while that queue and that stage have room for
one more entry. The position read of a bucket leaves in queue order as pieces of 128 bytes, the last one
shorter, and each piece keeps its minimizer in a second queue of 16 entries.

Bucket and position reads share a count of 16 bursts (``CLN_MAP_BURSTS``), so the stage never holds more
than half of the read DMA's reorder slots. A request counts from its load into the request register until
its last beat is taken. It counts as one burst, or as two when its bytes cross a 128-byte line. A piece of
a read that does not start on a line crosses one, except possibly the last piece. Bucket reads may hold at most 12 of the 16,
and a position piece takes a free burst ahead of a bucket read in the same cycle. Position reads drain the
queue that bucket responses wait for, so this reserve keeps bucket responses from holding every burst while
their position reads wait.

A position beat holds four entries. The stage after the beat compares their keys and reference positions,
and a beat with at least one hit enters a queue of 4 hit groups, from which one anchor per cycle is written
at the next hit number. The position response ready is high only while fewer than 4 beats are held in these
stages and the queue. A beat without a hit therefore takes one cycle and a beat with h hits takes h cycles.

The first hit beyond 4,096 sets the truncated flag and stops the lookup, because no later hit can be kept. A
cancel or a response beat with the error bit stops it too. A stopped lookup issues no further read and no
further anchor write, drops responses as they arrive and takes the seeder's minimizers up to the end beat.
The done handshake is offered once the end beat and the last beat of every read have been taken, one cycle
after the last anchor write. A cancel in the cycle of the start handshake stops the lookup being started.

Chainer
^^^^^^^

``cln_map_chain`` takes one anchor every four cycles. Anchor i stays in a register for four phases, and the
64 anchors before it are held in a shift register of 64 entries with a valid bit each, which is cleared at the
start so that a[j] with j < 0 is never a candidate. In phase p, sixteen instances of ``cln_map_chain_lane``
take the candidates d = i − j from 16 (3 − p) + 1 to 16 (3 − p) + 16, so the oldest candidates come first.
A lane computes in six stages everything that does not depend on f(j): the strand test, dr and dq and their
limits, g and its limit, min(dq, dr, k), the product Wl · g and the product Wg · bitlen(g), beta(g), and the
cost min(dq, dr, k) − beta(g).

The chainer holds f in 17 bits, because every f is below 2^17. A lane drops a candidate whose beta(g) is 2^17
or more, because its sc is then below zero whatever f(j) is and never beats k. The cost therefore fits 18 bits
signed and sc 19 bits signed, and the DP word carries f with zeros in bits [19:17]. The lane tests whether dr
fits 16 bits from a 16-bit difference and the borrow into the high halves of r, instead of a 33-bit
difference.

The scores sc(j) = f(j) + cost of one phase are formed in the next stage from a history of the last 62
values of f, and a tree of two stages of four-input maxima picks the best of the sixteen, the lower lane
winning ties. Each four-input maximum compares two pairs and then their winners within its stage. A running
maximum over the four phases keeps a later phase on ties, because it holds the larger j. The candidate d = 1
is left out of this tree. Its cost is held until f(i − 1) is known, and the last two stages add f(i − 1) and
then compare it with the best of d = 2 to 64 and both with k in parallel, so the loop from f(i − 1) to f(i)
is an add and a compare with a register between them. d = 1 wins a tie. The history entry d − 2 holds
f(i − d) in phases 1 to 3, and entry d − 3 in phase 0, which is added before f(i − 2) is known.

The DP word of anchor i is written one cycle after its f. A DP word without a predecessor holds k in
[19:0] and zero in [32:20]. The chainer reads anchor i + 1 in the phases of anchor i and never stalls, so
``chain_done_valid`` rises 4N + 16 cycles after the start handshake of a job of N anchors, and one cycle
after it for a job without anchors. ``chain_done_valid`` is held until it is taken.

A ``map_chain_cancel`` pulse stops the job at the clock edge that samples it. From the next cycle until its
next start the chainer reads no anchor, finishes no f and writes no DP word, and ``chain_done_valid`` is high
from the cycle after the pulse. A DP write presented in the cycle of the pulse still takes place, so a
cancelled job has written words 0 to w − 1 for some w, each with the value of the full job. A cancel in the
cycle of the start handshake stops the job being started before its first read. A cancel while
``chain_done_valid`` is already high changes nothing.

The chainer is built from three parts so that each can be laid out on its own, and ``cln_map_chain`` holds
only their wiring. ``cln_map_chain_ctrl`` holds the job control, the anchor window with its candidate
selection, the f history, the last tree stage, the running maximum, the last two stages and the DP writes.
Two instances of ``cln_map_chain_score`` hold eight lanes each with their add stage and first tree stage,
lanes 0 to 7 in ``u_score_low`` and lanes 8 to 15 in ``u_score_high``. Each copies the chaining parameters
into registers of its own, so the products of its lanes start from a local register rather than a port. The
copies follow the control part's registers by one cycle, which is before the first lane uses them.
``cln_map_chain_max4`` is the combinational four-input maximum of both tree stages.

The generic cell counts below were taken with ``yosys -p "read_slang --top <module> -D CLN_ASAP7_MACROS -f
rtl/cln_common.f -f rtl/cln_map.f; synth -flatten -top <module>; stat"``. The chainer counted 50,754 cells
in one module before the split. Synthesized on their own in the ASAP7 flow (``synth`` of
``syn/pnr/config.mk``) and timed at WC before placement with 30% of the period on every input and output,
``cln_map_chain_ctrl`` has 23,094 cells and 663 ps of slack, and ``cln_map_chain_score`` has 14,938 cells
and 274 ps of slack, its worst path running from the candidate port to the test of whether dr fits 16 bits.
The parts have not been placed and routed.

.. list-table:: Generic cell counts of the chainer
   :header-rows: 1
   :widths: 40 20 40

   * - module
     - cells
     - instances in ``cln_map_chain``
   * - ``cln_map_chain``
     - 45,949
     - the whole chainer
   * - ``cln_map_chain_ctrl``
     - 12,250
     - 1
   * - ``cln_map_chain_score``
     - 16,844
     - 2
   * - ``cln_map_chain_lane``
     - 1,874
     - 8 in each ``cln_map_chain_score``
   * - ``cln_map_chain_max4``
     - 371
     - 2 in each ``cln_map_chain_score``, 1 in ``cln_map_chain_ctrl``

.. list-table:: ``cln_map_chain_ctrl``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``map_chain_*``, ``chain_start_ready``, ``chain_rd_*``, ``chain_wr_*``, ``chain_done_valid``
     - in, out
     - the ports of the same names at ``cln_map_chain``, except ``map_chain_rd_data``
   * - ``chain_rd_anchor[48:0]``
     - in
     - bits [48:0] of ``map_chain_rd_data``
   * - ``chain_cur_q[48:0]``
     - out
     - anchor i
   * - ``chain_cand[783:0]``, ``chain_cand_valid[15:0]``
     - out
     - the candidate of lane l in bits [49 l + 48 : 49 l] and bit l, for the phase in this cycle
   * - ``chain_k_q[4:0]``, ``chain_maxdist_q[15:0]``, ``chain_maxgap_q[15:0]``, ``chain_wlin_q[7:0]``,
       ``chain_wlog_q[7:0]``
     - out
     - chaining parameters of the job
   * - ``chain_add_valid``, ``chain_add_phase[1:0]``, ``chain_add_f[271:0]``
     - out
     - the add stage holds costs of this phase, and f(j) of lane l in bits [17 l + 16 : 17 l]
   * - ``score_first_ok``, ``score_first_cost[17:0]``
     - in
     - the output of lane 0, taken as the cost of d = 1 in phase 3
   * - ``score_mid_q[95:0]``
     - in
     - the best node of lanes 4 g to 4 g + 3 in bits [24 g + 23 : 24 g], as valid, lane and sc from the top

.. list-table:: ``cln_map_chain_score``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``FIRST_LANE``
     - parameter
     - lane number of the first of its eight lanes, 0 or 8
   * - ``clk``
     - in
     - clock, the part holds no control state
   * - ``chain_cur_q[48:0]``, ``chain_cand[391:0]``, ``chain_cand_valid[7:0]``
     - in
     - anchor i and the candidates of its eight lanes
   * - ``chain_k_q``, ``chain_maxdist_q``, ``chain_maxgap_q``, ``chain_wlin_q``, ``chain_wlog_q``
     - in
     - chaining parameters, as at ``cln_map_chain_ctrl``
   * - ``chain_add_valid``, ``chain_add_phase[1:0]``, ``chain_add_f[135:0]``
     - in
     - the add stage and f(j) of its eight lanes
   * - ``score_first_ok``, ``score_first_cost[17:0]``
     - out
     - the output of its first lane
   * - ``score_mid_q[47:0]``
     - out
     - the best node of its lanes 0 to 3 in [23:0] and of lanes 4 to 7 in [47:24], one cycle after the add
       stage

.. list-table:: ``cln_map_chain_max4``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``SC_W``, ``NODE_W``
     - parameter
     - width of sc and of a node
   * - ``max_nodes[4 NODE_W − 1:0]``
     - in
     - four nodes, node 0 in the low bits, each as valid, lane and sc from the top
   * - ``max_node[NODE_W − 1:0]``
     - out
     - the valid node with the largest sc, the lowest one on ties

.. list-table:: ``cln_map_chain_lane``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``
     - in
     - clock, the lane holds no control state
   * - ``chain_anc_r[31:0]``, ``chain_anc_q[15:0]``, ``chain_anc_strand``
     - in
     - anchor i
   * - ``chain_cand_valid``, ``chain_cand_r[31:0]``, ``chain_cand_q[15:0]``, ``chain_cand_strand``
     - in
     - candidate a[j], valid when j ≥ 0
   * - ``chain_k[4:0]``, ``chain_maxdist[15:0]``, ``chain_maxgap[15:0]``, ``chain_wlin[7:0]``,
       ``chain_wlog[7:0]``
     - in
     - chaining parameters of the job
   * - ``lane_ok_q``, ``lane_cost_q[17:0]``
     - out
     - six cycles later, the candidate passed every test and beta(g) is below 2^17, and
       min(dq, dr, k) − beta(g), signed

Chain picker
^^^^^^^^^^^^

``cln_map_pick`` first scans the DP words once, from anchor count − 1 down to anchor 0, one word per cycle.
Because every predecessor lies within the 64 anchors before its anchor, anchor i can be named only by
anchors i + 1 to i + 64, and all of them are scanned before i. The scan therefore keeps the named marks of
64 anchors in a shift register, which moves by one anchor with every DP word and sets the bit of the word's
predecessor, and anchor i is a chain end when its bit is still clear two cycles after its read. A DP word
that named a predecessor further back would leave that predecessor counted as an end. The chainer never
writes one, and the picker's checker asserts it on every DP word read. The ends enter a list of 16 entries
sorted by f, each entry comparing with the new end in parallel, and an end takes the place of entries with
an equal f, because it has the lower index.

The used marks are kept one bit per anchor in words 0 to 63 of a ``cln_ram_1r1w`` of 128 words of 64 bits,
which the wrapper places as a register file macro. A register of one bit per word records which words were
written in the current job, and a word not yet written is read as clear, so the bank is never cleared. The
ends are tried in list order. A walk step reads the DP word, the anchor word and the mark word of its anchor
in one cycle. In the data cycle it tests the anchor's bit and writes the word back with the bit set, and the
next step reads the predecessor in the cycle after, so a walk takes two cycles per anchor and every read
sees the write of the step before. A step that finds its anchor already used takes that anchor's f and
stops without counting it. The first anchor of the walk gives (r1, q1) and the strand, and the last counted
one (r0, q0). The score is f(e), or f(e) − f(u) after a stop, and the chain is kept when the score,
sign-extended from the header's 16 bits, and the anchor count reach their minimums. The window of a kept
chain is formed by ``cln_map_pick_window`` in six stages, and the chain is then offered with every field
held until ``map_pick_chain_ready``. The selection ends after R kept chains, after 16 tries, or at the end
of the list.

A job of N anchors whose walks visit M anchors in T tries takes about N + 2M + 10T cycles when its chains
are taken at once, such as 4,422 cycles from the start handshake to ``pick_done_valid`` for 4,096 anchors and
4 chains, and 12,303 cycles for one chain through 4,096 anchors. A job without anchors offers
``pick_done_valid`` with no chain in the cycle after the start.

A cancel pulse on ``map_pick_cancel`` ends the job at the next clock edge from any of its states.
``pick_done_valid`` is high in the cycle after the cancel, and from that cycle the picker makes no bank read
and no mark write, drops the DP words and windows in its pipelines and no longer offers a chain. A chain
whose handshake completes in the cycle of the cancel is counted in ``pick_done_chains``, and a chain that is
offered and not taken in that cycle is withdrawn. A cancel in the cycle of the start handshake ends the job
being started before its first read, with no chain, and a cancel while ``pick_done_valid`` waits for its
ready changes nothing. The cancel is given only during a job or in the cycle of its start handshake, and
never in the cycle in which the done handshake is taken.

Synthesized on its own with ``yosys -p "read_slang --top cln_map_pick -D CLN_ASAP7_MACROS -f
rtl/cln_common.f -f rtl/cln_map.f; synth -flatten -top cln_map_pick; stat"``, with a black box module for
the register file macro, the picker counts 7,904 generic cells beside its macro, of which
``cln_map_pick_window`` takes 2,281. Of the 1,817 flops, 781 are in the window's stages and 528 in the list
of ends. The synthesis step of the ASAP7 flow (``make pnr-unit UNIT=cln_map_pick`` stopped after
synthesis) gives 9,724 cells and the macro, and its netlist, timed at WC before placement with 30% of the
period on every port, meets 2.08 ns with 1,047 ps of slack. The picker is therefore laid out as one unit.

.. list-table:: ``cln_map_pick_window``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``pick_win_start``
     - in
     - a kept chain, its fields taken in this cycle
   * - ``pick_win_cancel``
     - in
     - drop the chains in the stages
   * - ``pick_win_r0[31:0]``, ``pick_win_q0[15:0]``, ``pick_win_r1[31:0]``, ``pick_win_q1[15:0]``
     - in
     - first and last anchor
   * - ``pick_win_qlen[15:0]``, ``pick_win_margin[15:0]``, ``pick_win_reflen[31:0]``
     - in
     - read length n, margin m and reference length Lr
   * - ``win_valid_q``
     - out
     - the window of the chain, six cycles after the start
   * - ``win_ws_q[31:0]``, ``win_tlen_q[15:0]``, ``win_qoff_q[15:0]``, ``win_clip_start_q``,
       ``win_clip_end_q``
     - out
     - window start, target length, query offset and clips, held until the next start

Ports of the stage
^^^^^^^^^^^^^^^^^^

Directions are at ``cln_map``. Its read clients are numbered after the lanes: header reads at
``CLN_RDMA_CLI_LANE0 + NUM_ENGINES``, the seeder one above it, then the bucket reads and the position
reads. The bucket and position clients together have at most 16 bursts in flight.

.. list-table:: ``cln_map``
   :header-rows: 1
   :widths: 34 10 56

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``disp_map_valid``, ``map_ready``
     - in, out
     - a map job that passed its checks and pinned its slot. ``map_ready`` is high while the map table has a
       free entry, which the dispatcher's limit of eight map jobs guarantees
   * - ``disp_map_tag[4:0]``, ``disp_map_qaddr[63:0]``, ``disp_map_qlen[15:0]``, ``disp_map_qenc``,
       ``disp_map_qoff[1:0]``
     - in
     - tag and read
   * - ``disp_map_taddr[63:0]``, ``disp_map_raddr[63:0]``, ``disp_map_rsize[31:0]``, ``disp_map_cigar``,
       ``disp_map_slot[2:0]``, ``disp_map_copy``
     - in
     - index header address, result buffer, CIGAR bit, and the pinned slot and copy
   * - ``map_tbl_req_valid``, ``prof_map_tbl_req_ready``, ``map_tbl_req_slot[2:0]``, ``map_tbl_req_copy``
     - out, in, out, out
     - read of header row 32 of the pinned copy, for the band width of the margin check
   * - ``prof_map_tbl_rsp_valid``, ``prof_tbl_rsp_data[255:0]``
     - in
     - the header row, as the profile store answers an engine
   * - ``disp_tag_abort_q[31:0]``, ``disp_tag_squash_q[31:0]``
     - in
     - per tag, the queue was aborted or reset
   * - ``map_hdr_rdma_*``, ``seed_rdma_*``, ``look_bkt_rdma_*``, ``look_pos_rdma_*``
     - out
     - requests and response ready of the four read clients
   * - ``rdma_req_ready[3:0]``, ``rdma_rsp_*``
     - in
     - request ready and response beats of the read DMA, with one ready and one valid per client, header
       reads in bit 0, the seeder in bit 1, bucket reads in bit 2 and position reads in bit 3
   * - ``map_ext_valid``, ``disp_ext_ready``
     - out, in
     - an extension job to bind, at most one per map job in flight. An offer is held until taken, except
       that it is withdrawn two cycles after the map job's tag is aborted or reset
   * - ``map_ext_tag[4:0]``, ``map_ext_cigar``, ``map_ext_slot[2:0]``, ``map_ext_copy``
     - out
     - the map job's tag, CIGAR bit and pinned slot and copy
   * - ``map_ext_qaddr[63:0]``, ``map_ext_qoff[1:0]``, ``map_ext_qenc``, ``map_ext_qrc``,
       ``map_ext_qlen[15:0]``
     - out
     - the extension's query, with reverse complement for a minus-strand chain
   * - ``map_ext_taddr[63:0]``, ``map_ext_toff[1:0]``, ``map_ext_tenc``, ``map_ext_tlen[15:0]``
     - out
     - the extension's target window
   * - ``map_ext_raddr[63:0]``, ``map_ext_rsize[31:0]``
     - out
     - the chain's CIGAR share, which the dispatcher writes into the tag table as the result buffer
   * - ``wr_ext_done_valid``, ``wr_ext_done_tag[4:0]``, ``wr_ext_done_status[7:0]``,
       ``wr_ext_done_score[31:0]``
     - in
     - an extension has ended and its record and CIGAR words have their responses, taken in the cycle
       offered. For a squashed tag nothing was written
   * - ``wr_rec_rd_tag[4:0]``, ``map_rec_addr[63:0]``, ``map_rec_data[255:0]``
     - in, out, out
     - record address and the chain half of the record of the tag's current extension, one cycle after
       the tag
   * - ``map_cpl_valid``, ``wr_map_cpl_ready``
     - out, in
     - the map job's completion
   * - ``map_cpl_tag[4:0]``, ``map_cpl_status[7:0]``, ``map_cpl_score[31:0]``,
       ``map_cpl_minimizers[15:0]``, ``map_cpl_anchors[12:0]``, ``map_cpl_chains[2:0]``,
       ``map_cpl_flags[7:0]``
     - out
     - its fields, already zero for a status other than ``OK``
   * - ``map_busy``
     - out
     - the stage holds a map job in its table

Changes to the host units
^^^^^^^^^^^^^^^^^^^^^^^^^

The dispatcher checks a mode 3 descriptor as the interface specifies. One that passes pins its slot as a
first binding would, writes its tag table entry with a map bit, and goes to ``cln_map`` instead of the job
queue. The dispatcher counts the tags that carry the map bit. A map descriptor whose data arrives while the
count is eight is dropped: its tag and credit are freed, its queue's fetch index returns to its ring index,
the queue's later descriptors in flight are dropped as they arrive, and the queue is not eligible until the
count falls. An extension is bound from ``map_ext_*`` behind the return register and ahead of the job queue,
takes no pin, rewrites the tag table's engine and result buffer, and writes the job table so that a
hand-back binds it again.

The writer treats an engine result whose tag carries the map bit as an extension. It writes the CIGAR words
into the buffer of the tag table as for any job, then the 64-byte record at ``map_rec_addr`` with the chain
half from ``map_rec_data`` and the result half in the layout of a completion entry, and after every
response offers ``wr_ext_done`` instead of a completion. It writes the map job's completion entry from
``map_cpl_*`` and the tag table, and releases the tag as for any job. A squashed map tag has its writes
dropped and still gets its ``wr_ext_done``.

The drop is decided as the last beat of a descriptor is taken, from the mode bits of that beat, and the
count then includes a map job that waits in the check register. A held queue drops every descriptor of its
own that arrives, frees each tag and credit and leaves ``SQ_HEAD`` in place. Once none of its reads is in
flight and fewer than eight tags carry the map bit, its fetch index is set back to ``SQ_HEAD`` and it is
eligible again. A held queue does not count as idle. A map job goes to the stage only in a cycle in which no
binding and no completion from the job queue writes the tag table, because a first binding also takes the
single pin port.

The tag table is kept in two RAMs of 32 entries. One holds the cookie, queue, ring index, slot and
generation, which are written when a host job is first bound or leaves without an engine, when a failed
descriptor arrives and when a map job goes to the stage. The other holds the engine and the result buffer,
which every binding rewrites, so the binding of an extension leaves its map job's fields in place and the
record and completion entry carry them. An extension is bound as a local DNA job (mode 2) with the fields of
``map_ext_*`` and the pinned copy it names. Its job table entry holds no cookie, ring index or generation,
because a rebinding after a hand-back writes only the engine and result buffer. No extension is bound while
its tag is aborted or squashed, and the map stage then withdraws its offer. An extension handed back under
such a tag completes from the return register with ``ABORTED``, as a host job does, and the writer ends it
as an extension with ``wr_ext_done``, because the map job's own completion comes from the stage.

The writer takes a map completion as a third source of its intake, after the dispatcher's completions. Its
entry carries the minimizer count in bits [143:128], the anchors in [159:144] and the chains in [191:160],
engine 0 and no CIGAR overflow check. An extension's result takes no ring entry. Stage 2 reads
``map_rec_addr`` and ``map_rec_data`` under its tag, and stage 3 writes the chain half at ``map_rec_addr``
and then the result half, with phase 0, at ``map_rec_addr`` + 32, each as a beat of its own. The status and
score of the result go into a queue of eight entries beside the response queue, and the response of the
second beat offers ``wr_ext_done`` with them, or with ``WRITE_ERR`` when either beat failed. An error on
either beat also marks the tag as a payload error does, so the map job's completion becomes ``WRITE_ERR``.
The record of an aborted extension is written as ``ABORTED``. A squash seen in stage 2 drops the record and
offers ``wr_ext_done`` at once, and the map stage must still offer the completion of a squashed map job,
which the writer drops and releases without a write.
