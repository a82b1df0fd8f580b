module cln_disp_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] watch_tag,
    input logic [  7:0] regs_q_enable,
    input logic [  7:0] regs_q_drain,
    input logic [ 63:0] regs_q_weight,
    input logic [  7:0] regs_q_abort,
    input logic [  7:0] regs_q_reset,
    input logic [511:0] regs_sq_base,
    input logic [ 31:0] regs_sq_size,
    input logic [ 31:0] regs_cq_size,
    input logic [127:0] regs_sq_tail,
    input logic [127:0] regs_cq_head,
    input logic [  1:0] regs_eng_park,
    input logic [127:0] wr_cq_tail,
    input logic [  7:0] wr_q_fatal,
    input logic         rdma_req_ready,
    input logic         rdma_rsp_valid,
    input logic [255:0] rdma_rsp_data,
    input logic         rdma_rsp_last,
    input logic         rdma_rsp_error,
    input logic [  1:0] eng_job_ready,
    input logic [  1:0] eng_handback_valid,
    input logic [  9:0] eng_handback_tag,
    input logic [127:0] prof_slot_gen,
    input logic [  7:0] prof_slot_copy,
    input logic         wr_cpl_ready,
    input logic [  4:0] wr_tag_rd_tag,
    input logic         wr_release_valid,
    input logic [  4:0] wr_release_tag,
    input logic [ 31:0] wr_tag_reads,
    input logic         map_ext_valid,
    input logic [  4:0] map_ext_tag,
    input logic         map_ext_cigar,
    input logic [ 63:0] map_ext_qaddr,
    input logic [  1:0] map_ext_qoff,
    input logic         map_ext_qenc,
    input logic         map_ext_qrc,
    input logic [ 15:0] map_ext_qlen,
    input logic [ 63:0] map_ext_taddr,
    input logic [  1:0] map_ext_toff,
    input logic         map_ext_tenc,
    input logic [ 15:0] map_ext_tlen,
    input logic [ 63:0] map_ext_raddr,
    input logic [ 31:0] map_ext_rsize,
    input logic [  2:0] map_ext_slot,
    input logic         map_ext_copy,
    input logic         ext_end_valid,
    input logic [  4:0] ext_end_tag,
    input logic         map_done_valid,
    input logic [  4:0] map_done_tag
);

  `include "cln_defs.vh"

  localparam int TAGS = 32;
  localparam int ENGINES = 2;

  // job table entry as the dispatcher lays it out
  localparam int JOB_SLOT_LSB = CLN_TAG_W + CLN_QUEUE_W + CLN_RING_IDX_W + CLN_CTRL_SLOT_LSB;
  localparam int JOB_W = CLN_TAG_W + CLN_QUEUE_W + CLN_RING_IDX_W + 20 + 2 * CLN_LEN_W + 32 + 4 * 64;
  localparam int TT_GEN_LSB = 64 + CLN_QUEUE_W + CLN_RING_IDX_W + CLN_SLOT_W;

  // dispatcher outputs
  logic [127:0] disp_sq_head;
  logic [ 47:0] disp_q_inflight;
  logic [  7:0] disp_q_idle;
  logic [  7:0] disp_q_abort_busy;
  logic [  7:0] disp_q_reset_busy;
  logic [  7:0] disp_q_reset_done;
  logic         disp_rdma_req_valid;
  logic [ 63:0] disp_rdma_req_addr;
  logic [ 19:0] disp_rdma_req_len;
  logic         disp_rdma_rsp_ready;
  logic [  1:0] disp_job_valid;
  logic [  4:0] disp_job_tag;
  logic [  1:0] disp_job_mode;
  logic         disp_job_protein;
  logic         disp_job_cigar;
  logic         disp_job_qrc;
  logic         disp_job_qenc;
  logic         disp_job_tenc;
  logic [  1:0] disp_job_qoff;
  logic [  1:0] disp_job_toff;
  logic [ 63:0] disp_job_qaddr;
  logic [ 63:0] disp_job_taddr;
  logic [ 15:0] disp_job_qlen;
  logic [ 15:0] disp_job_tlen;
  logic [  2:0] disp_job_slot;
  logic         disp_job_copy;
  logic [  1:0] disp_park;
  logic         disp_pin_valid;
  logic [  2:0] disp_pin_slot;
  logic         disp_unpin_valid;
  logic [  2:0] disp_unpin_slot;
  logic         disp_unpin_copy;
  logic         disp_cpl_valid;
  logic [  4:0] disp_cpl_tag;
  logic [  7:0] disp_cpl_status;
  logic [ 63:0] disp_tag_cookie;
  logic [  2:0] disp_tag_queue;
  logic [ 15:0] disp_tag_sqidx;
  logic [  2:0] disp_tag_slot;
  logic [ 15:0] disp_tag_gen;
  logic [  1:0] disp_tag_engine;
  logic [ 63:0] disp_tag_raddr;
  logic [ 31:0] disp_tag_rsize;
  logic [ 31:0] disp_tag_abort;
  logic [ 31:0] disp_tag_squash;
  logic [ 31:0] disp_tag_kill;
  logic         disp_map_valid;
  logic [  4:0] disp_map_tag;
  logic [  2:0] disp_map_slot;
  logic         disp_map_copy;
  logic         disp_ext_ready;

  cln_disp #(
      .NUM_ENGINES(ENGINES)
  ) u_disp (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_q_enable      (regs_q_enable),
      .regs_q_drain       (regs_q_drain),
      .regs_q_weight      (regs_q_weight),
      .regs_q_abort       (regs_q_abort),
      .regs_q_reset       (regs_q_reset),
      .regs_sq_base       (regs_sq_base),
      .regs_sq_size       (regs_sq_size),
      .regs_cq_size       (regs_cq_size),
      .regs_sq_tail       (regs_sq_tail),
      .regs_cq_head       (regs_cq_head),
      .regs_eng_park      (regs_eng_park),
      .disp_sq_head       (disp_sq_head),
      .disp_q_inflight    (disp_q_inflight),
      .disp_q_idle        (disp_q_idle),
      .disp_q_abort_busy  (disp_q_abort_busy),
      .disp_q_reset_busy  (disp_q_reset_busy),
      .disp_q_reset_done  (disp_q_reset_done),
      .wr_cq_tail         (wr_cq_tail),
      .wr_q_fatal         (wr_q_fatal),
      .disp_rdma_req_valid(disp_rdma_req_valid),
      .rdma_req_ready     (rdma_req_ready),
      .disp_rdma_req_addr (disp_rdma_req_addr),
      .disp_rdma_req_len  (disp_rdma_req_len),
      .rdma_rsp_valid     (rdma_rsp_valid),
      .disp_rdma_rsp_ready(disp_rdma_rsp_ready),
      .rdma_rsp_data      (rdma_rsp_data),
      .rdma_rsp_last      (rdma_rsp_last),
      .rdma_rsp_error     (rdma_rsp_error),
      .disp_job_valid     (disp_job_valid),
      .eng_job_ready      (eng_job_ready),
      .disp_job_tag       (disp_job_tag),
      .disp_job_mode      (disp_job_mode),
      .disp_job_protein   (disp_job_protein),
      .disp_job_cigar     (disp_job_cigar),
      .disp_job_qrc       (disp_job_qrc),
      .disp_job_qenc      (disp_job_qenc),
      .disp_job_tenc      (disp_job_tenc),
      .disp_job_qoff      (disp_job_qoff),
      .disp_job_toff      (disp_job_toff),
      .disp_job_qaddr     (disp_job_qaddr),
      .disp_job_taddr     (disp_job_taddr),
      .disp_job_qlen      (disp_job_qlen),
      .disp_job_tlen      (disp_job_tlen),
      .disp_job_slot      (disp_job_slot),
      .disp_job_copy      (disp_job_copy),
      .disp_park          (disp_park),
      .eng_handback_valid (eng_handback_valid),
      .eng_handback_tag   (eng_handback_tag),
      .prof_slot_gen      (prof_slot_gen),
      .prof_slot_copy     (prof_slot_copy),
      .disp_pin_valid     (disp_pin_valid),
      .disp_pin_slot      (disp_pin_slot),
      .disp_unpin_valid   (disp_unpin_valid),
      .disp_unpin_slot    (disp_unpin_slot),
      .disp_unpin_copy    (disp_unpin_copy),
      .disp_cpl_valid     (disp_cpl_valid),
      .wr_cpl_ready       (wr_cpl_ready),
      .disp_cpl_tag       (disp_cpl_tag),
      .disp_cpl_status    (disp_cpl_status),
      .wr_tag_rd_tag      (wr_tag_rd_tag),
      .disp_tag_cookie    (disp_tag_cookie),
      .disp_tag_queue     (disp_tag_queue),
      .disp_tag_sqidx     (disp_tag_sqidx),
      .disp_tag_slot      (disp_tag_slot),
      .disp_tag_gen       (disp_tag_gen),
      .disp_tag_engine    (disp_tag_engine),
      .disp_tag_raddr     (disp_tag_raddr),
      .disp_tag_rsize     (disp_tag_rsize),
      .disp_tag_abort     (disp_tag_abort),
      .disp_tag_squash    (disp_tag_squash),
      .disp_tag_kill      (disp_tag_kill),
      .disp_tag_map       (),
      .disp_map_valid     (disp_map_valid),
      .map_ready          (1'b1),
      .disp_map_tag       (disp_map_tag),
      .disp_map_qaddr     (),
      .disp_map_qlen      (),
      .disp_map_qenc      (),
      .disp_map_qoff      (),
      .disp_map_taddr     (),
      .disp_map_raddr     (),
      .disp_map_rsize     (),
      .disp_map_cigar     (),
      .disp_map_slot      (disp_map_slot),
      .disp_map_copy      (disp_map_copy),
      .map_ext_valid      (map_ext_valid),
      .disp_ext_ready     (disp_ext_ready),
      .map_ext_tag        (map_ext_tag),
      .map_ext_cigar      (map_ext_cigar),
      .map_ext_slot       (map_ext_slot),
      .map_ext_copy       (map_ext_copy),
      .map_ext_qaddr      (map_ext_qaddr),
      .map_ext_qoff       (map_ext_qoff),
      .map_ext_qenc       (map_ext_qenc),
      .map_ext_qrc        (map_ext_qrc),
      .map_ext_qlen       (map_ext_qlen),
      .map_ext_taddr      (map_ext_taddr),
      .map_ext_toff       (map_ext_toff),
      .map_ext_tenc       (map_ext_tenc),
      .map_ext_tlen       (map_ext_tlen),
      .map_ext_raddr      (map_ext_raddr),
      .map_ext_rsize      (map_ext_rsize),
      .wr_release_valid   (wr_release_valid),
      .wr_release_tag     (wr_release_tag),
      .wr_tag_reads       (wr_tag_reads)
  );

  // one reset at the start, and one watched tag
  logic       init_q = 1'b1;
  logic [4:0] watch_q;

  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    watch_q <= watch_tag;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n && watch_tag == watch_q);
    end
  end

  // descriptor reads, two beats each, answered in order and only while ready
  logic       desc_take;
  logic       desc_beat;
  logic [4:0] desc_open_q;
  logic       desc_second_q;

  assign desc_take = disp_rdma_req_valid && rdma_req_ready;
  assign desc_beat = rdma_rsp_valid && disp_rdma_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open_q   <= '0;
      desc_second_q <= 1'b0;
    end else begin
      desc_open_q <= desc_open_q + 5'(desc_take) - 5'(desc_beat && rdma_rsp_last);
      if (desc_beat) desc_second_q <= !rdma_rsp_last;
    end
  end

  always_comb begin
    if (rst_n && rdma_rsp_valid) begin
      assume (disp_rdma_rsp_ready && desc_open_q != 5'd0);
      assume (rdma_rsp_last == desc_second_q);
    end
  end

  // tags held by an engine, the writer or the map stage
  logic [TAGS-1:0] handed_q;
  logic [TAGS-1:0] on_engine_q;
  logic [TAGS-1:0] engine_q;
  logic [TAGS-1:0] map_q;
  logic [TAGS-1:0] ext_q;
  logic [TAGS-1:0] done_q;
  logic [TAGS-1:0] back;
  logic            cpl_take;
  logic            ext_take;

  assign cpl_take = disp_cpl_valid && wr_cpl_ready;
  assign ext_take = map_ext_valid && disp_ext_ready;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      back[tag] = 1'b0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (eng_handback_valid[engine] && eng_handback_tag[5*engine+:5] == tag) back[tag] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q    <= '0;
      on_engine_q <= '0;
      engine_q    <= '0;
      map_q       <= '0;
      ext_q       <= '0;
      done_q      <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (disp_job_valid != 0 && disp_job_tag == tag) begin
          handed_q[tag]    <= 1'b1;
          on_engine_q[tag] <= 1'b1;
          engine_q[tag]    <= disp_job_valid[1];
        end else if (cpl_take && disp_cpl_tag == tag) begin
          handed_q[tag] <= 1'b1;
        end else if ((wr_release_valid && wr_release_tag == tag) || back[tag] ||
                     (ext_end_valid && ext_end_tag == tag)) begin
          handed_q[tag]    <= 1'b0;
          on_engine_q[tag] <= 1'b0;
        end

        if (disp_map_valid && disp_map_tag == tag) map_q[tag] <= 1'b1;
        else if (wr_release_valid && wr_release_tag == tag) map_q[tag] <= 1'b0;

        if (ext_take && map_ext_tag == tag) ext_q[tag] <= 1'b1;
        else if (ext_end_valid && ext_end_tag == tag) ext_q[tag] <= 1'b0;

        if (map_done_valid && map_done_tag == tag) done_q[tag] <= 1'b1;
        else if (wr_release_valid && wr_release_tag == tag) done_q[tag] <= 1'b0;
      end
    end
  end

  // engines hand back only jobs bound to them, and the writer releases a host tag it holds and a map
  // tag after its map completion
  always_comb begin
    if (rst_n) begin
      if (wr_release_valid) begin
        if (map_q[wr_release_tag]) begin
          assume (done_q[wr_release_tag] && !ext_q[wr_release_tag]);
        end else begin
          assume (handed_q[wr_release_tag] && !back[wr_release_tag]);
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (eng_handback_valid[engine]) begin
          assume (on_engine_q[eng_handback_tag[5*engine+:5]] &&
                  engine_q[eng_handback_tag[5*engine+:5]] == 1'(engine));
        end
      end
    end
  end

  // the map stage offers an extension for a map tag with none open and no completion, with the slot and
  // copy the tag pinned, and may withdraw an offer in any cycle, which covers the withdrawal after an
  // abort or a reset
  always_comb begin
    if (rst_n) begin
      if (map_ext_valid) begin
        assume (map_q[map_ext_tag] && !ext_q[map_ext_tag] && !done_q[map_ext_tag]);
        assume (map_ext_slot == u_disp.u_alloc.disp_tag_slot_q[3*map_ext_tag+:3] &&
                map_ext_copy == u_disp.u_alloc.disp_tag_copy_q[map_ext_tag]);
      end
      if (ext_end_valid) begin
        assume (ext_q[ext_end_tag] && handed_q[ext_end_tag] && !back[ext_end_tag]);
        assume (!(wr_release_valid && wr_release_tag == ext_end_tag));
        if (disp_job_valid != 0) assume (disp_job_tag != ext_end_tag);
      end
      if (map_done_valid) begin
        assume (map_q[map_done_tag] && !ext_q[map_done_tag] && !done_q[map_done_tag]);
        assume (!(ext_take && map_ext_tag == map_done_tag));
      end
    end
  end

  // life of the watched tag in the dispatcher
  localparam logic [2:0] TAG_FREE = 3'd0;
  localparam logic [2:0] TAG_FETCHED = 3'd1;
  localparam logic [2:0] TAG_HANDED = 3'd2;
  localparam logic [2:0] TAG_BACK = 3'd3;
  localparam logic [2:0] TAG_MAP = 3'd4;

  logic [ 2:0] life_q;
  logic        pinned_q;
  logic [ 3:0] pin_copy_q;
  logic [15:0] pin_gen_q;
  logic        issue;
  logic        bind_watch;
  logic        cpl_watch;
  logic        release_watch;
  logic        back_watch;
  logic        map_go_watch;
  logic        drop_watch;
  logic        ext_end_watch;
  logic        map_watch;
  logic        ext_bound_q;

  assign issue = u_disp.disp_decide && u_disp.disp_free_tag_q == watch_q;
  assign bind_watch = disp_job_valid != 0 && disp_job_tag == watch_q;
  assign cpl_watch = cpl_take && disp_cpl_tag == watch_q;
  assign release_watch = wr_release_valid && wr_release_tag == watch_q;
  assign back_watch = back[watch_q];
  assign map_go_watch = disp_map_valid && disp_map_tag == watch_q;
  assign drop_watch = u_disp.disp_drop && u_disp.disp_meta_tag == watch_q;
  assign ext_end_watch = ext_end_valid && ext_end_tag == watch_q;
  assign map_watch = map_q[watch_q];

  // a handed-back job completed by the dispatcher keeps its pin until its release, or for an
  // extension until its end, off every engine
  logic ret_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_done_q <= 1'b0;
    end else if (cpl_watch && life_q == TAG_BACK) begin
      ret_done_q <= 1'b1;
    end else if (release_watch || ext_end_watch) begin
      ret_done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      life_q      <= TAG_FREE;
      pinned_q    <= 1'b0;
      pin_copy_q  <= '0;
      pin_gen_q   <= '0;
      ext_bound_q <= 1'b0;
    end else begin
      if (issue) life_q <= TAG_FETCHED;
      if (map_go_watch || ext_end_watch) life_q <= TAG_MAP;
      if (bind_watch || cpl_watch) life_q <= TAG_HANDED;
      if (release_watch || drop_watch) life_q <= TAG_FREE;
      if (back_watch) life_q <= TAG_BACK;

      if ((bind_watch || map_go_watch) && disp_pin_valid) begin
        pinned_q   <= 1'b1;
        pin_copy_q <= {disp_pin_slot, prof_slot_copy[disp_pin_slot]};
        pin_gen_q  <= prof_slot_gen[16*disp_pin_slot+:16];
      end else if (release_watch) begin
        pinned_q <= 1'b0;
      end

      if (bind_watch && map_watch) ext_bound_q <= 1'b1;
      else if (release_watch) ext_bound_q <= 1'b0;
    end
  end

  // jobs go only to a ready engine that is not parked, and a bound tag is off every engine
  always_comb begin
    if (rst_n) begin
      assert ((disp_job_valid & ~(eng_job_ready & ~disp_park)) == '0);
      assert ((disp_job_valid & (disp_job_valid - 1'b1)) == '0);
      if (bind_watch) assert (!on_engine_q[watch_q]);
    end
  end

  // a tag is issued only while free and leaves the dispatcher once per issue or hand-back, to an
  // engine, as a completion or to the map stage
  always_comb begin
    if (rst_n) begin
      if (issue) assert (life_q == TAG_FREE);
      if (bind_watch && life_q != TAG_BACK && life_q != TAG_MAP) begin
        assert (life_q == TAG_FETCHED && !pinned_q && disp_pin_valid);
      end
      // a handed-back job of an aborted or reset queue completes from the dispatcher
      if (cpl_watch) begin
        assert (life_q == TAG_FETCHED || (life_q == TAG_BACK &&
                (u_disp.disp_tag_abort_q[watch_q] || u_disp.disp_tag_squash_q[watch_q])));
      end
      if (map_go_watch) begin
        assert (life_q == TAG_FETCHED && !pinned_q && disp_pin_valid && disp_job_valid == 0);
        assert (disp_pin_slot == disp_map_slot && disp_map_copy == prof_slot_copy[disp_map_slot]);
      end
      if (drop_watch) assert (life_q == TAG_FETCHED);
      assert (!(bind_watch && cpl_watch));
      assert (u_disp.disp_tag_busy_q[watch_q] == (life_q != TAG_FREE));
    end
  end

  // an extension binds only under a map tag that holds its pin, without a pin of its own, and a map tag
  // reaches an engine or a dispatcher completion only as an extension
  always_comb begin
    if (rst_n) begin
      if (bind_watch && map_watch) begin
        assert ((life_q == TAG_MAP || life_q == TAG_BACK) && pinned_q && !disp_pin_valid);
        assert ({disp_job_slot, disp_job_copy} == pin_copy_q);
      end
      if (bind_watch && life_q == TAG_MAP) assert (map_watch && ext_take && map_ext_tag == watch_q);
      if (ext_take && map_ext_tag == watch_q) assert (map_watch && life_q == TAG_MAP && pinned_q);
      if (cpl_watch && map_watch) assert (life_q == TAG_BACK && ext_q[watch_q]);
    end
  end

  // a handed-back job is bound again without a pin, with the copy and, for a host job, the generation it
  // pinned
  always_comb begin
    if (rst_n && bind_watch && life_q == TAG_BACK) begin
      assert (pinned_q && !disp_pin_valid);
      assert ({disp_job_slot, disp_job_copy} == pin_copy_q);
      if (!map_watch) assert (u_disp.u_bind.disp_bind_gen == pin_gen_q);
    end
  end

  // every binding rewrites the engine, and a first binding the generation
  logic [15:0] bind_gen;

  assign bind_gen = life_q == TAG_BACK ? pin_gen_q : prof_slot_gen[16*disp_job_slot+:16];

  always_comb begin
    if (rst_n && bind_watch) begin
      assert (u_disp.u_bind.u_tag_bind.wr_en && u_disp.u_bind.u_tag_bind.wr_addr == watch_q);
      assert (u_disp.u_bind.u_tag_bind.wr_data[1:0] == 2'(disp_job_valid[1]));
      if (life_q == TAG_FETCHED) begin
        assert (u_disp.u_bind.u_tag_table.wr_en && u_disp.u_bind.u_tag_table.wr_addr == watch_q);
        assert (u_disp.u_bind.u_tag_table.wr_data[TT_GEN_LSB+:16] == bind_gen);
      end
    end
  end

  // the unpin follows the release of a pinned tag by one cycle, with the copy it pinned
  logic release_pinned_q;
  logic release_unpinned_q;
  logic release_any_q;
  logic [3:0] release_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pinned_q   <= 1'b0;
      release_unpinned_q <= 1'b0;
      release_any_q      <= 1'b0;
      release_copy_q     <= '0;
    end else begin
      release_pinned_q   <= release_watch && pinned_q;
      release_unpinned_q <= release_watch && !pinned_q;
      release_any_q      <= wr_release_valid;
      release_copy_q     <= pin_copy_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (disp_pin_valid) assert ((disp_job_valid != 0) != disp_map_valid);
      if (release_pinned_q) begin
        assert (disp_unpin_valid && {disp_unpin_slot, disp_unpin_copy} == release_copy_q);
      end
      if (release_unpinned_q) assert (!disp_unpin_valid);
      if (disp_unpin_valid) assert (release_any_q);
    end
  end

  // the watched tag goes round, pinned, completed by the dispatcher or as a map job, and is issued again
  logic reissue_q;
  logic rebound_q;
  logic map_released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_q      <= 1'b0;
      rebound_q      <= 1'b0;
      map_released_q <= 1'b0;
    end else begin
      if (release_watch) reissue_q <= 1'b1;
      if (bind_watch && life_q == TAG_BACK) rebound_q <= 1'b1;
      map_released_q <= release_watch && map_watch && ext_bound_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (release_pinned_q);
      cover (release_unpinned_q);
      cover (issue && reissue_q);
      cover (bind_watch && life_q == TAG_BACK);
      cover (release_pinned_q && rebound_q);
      cover (map_go_watch);
      cover (bind_watch && life_q == TAG_MAP);
      cover (release_pinned_q && map_released_q);
    end
  end

  // handed-back jobs, from the hand-back to the return register
  logic [4:0] ret_tag_q;
  logic [JOB_W+16:0] watch_entry;

  assign watch_entry = u_disp.u_bind.u_job_table.ram_array[watch_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_tag_q <= '0;
    end else if (u_disp.disp_ret_load) begin
      ret_tag_q <= u_disp.disp_back_tag;
    end
  end

  // every job table entry holds its own tag once written
  logic [TAGS-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (u_disp.disp_new_bind) written_q[u_disp.disp_head_tag] <= 1'b1;
      if (u_disp.u_bind.disp_ext_bind) written_q[map_ext_tag] <= 1'b1;
      if (u_disp.u_bind.disp_divert) written_q[u_disp.u_bind.disp_fifo_tag] <= 1'b1;
    end
  end

  // the waiting job read out of the job table
  logic [4:0] wait_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_tag_q <= '0;
    end else if (u_disp.u_bind.disp_wait_load) begin
      wait_tag_q <= u_disp.u_bind.disp_wait_tag;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (on_engine_q[tag] || u_disp.disp_tag_back_q[tag]) assert (written_q[tag]);
        if (written_q[tag]) assert (u_disp.u_bind.u_job_table.ram_array[tag][4:0] == 5'(tag));
      end
      if (u_disp.u_bind.disp_ret_valid_q) begin
        assert (written_q[ret_tag_q] && u_disp.u_bind.disp_ret_job[4:0] == ret_tag_q);
      end
      // waiting jobs, and the completion of a stopped job from its mark
      for (int tag = 0; tag < TAGS; tag++) begin
        if (u_disp.u_bind.disp_tag_wait_q[tag]) assert (written_q[tag]);
      end
      assert (!(u_disp.u_bind.disp_ret_valid_q && u_disp.u_bind.disp_wait_valid_q));
      if (u_disp.u_bind.disp_wait_valid_q) begin
        assert (written_q[wait_tag_q] && u_disp.u_bind.disp_ret_job[4:0] == wait_tag_q);
      end
      if (u_disp.u_bind.disp_stop_valid_q && u_disp.u_bind.disp_stop_tag_q == watch_q) begin
        assert ((u_disp.u_bind.disp_tag_wait_q[watch_q] || u_disp.disp_tag_back_q[watch_q]) &&
                (u_disp.disp_tag_abort_q[watch_q] || u_disp.disp_tag_squash_q[watch_q]));
      end
      if (on_engine_q[watch_q]) assert (life_q == TAG_HANDED && pinned_q);
    end
  end

  // where the watched tag sits, used as induction strengthening
  logic [4:0] meta_hits;
  logic [1:0] job_hits;
  logic [1:0] bad_hits;
  logic       chk_hit;
  logic [1:0] wait_hits;
  logic [5:0] hits;

  always_comb begin
    meta_hits = '0;
    for (int entry = 0; entry < 16; entry++) begin
      if (5'(entry) < u_disp.u_arb.u_meta_fifo.count &&
          u_disp.u_arb.u_meta_fifo.fifo_array[4'(u_disp.u_arb.u_meta_fifo.fifo_rd_ptr + 4'(entry))][4:0] == watch_q) begin
        meta_hits += 5'd1;
      end
    end
    job_hits = '0;
    bad_hits = '0;
    for (int entry = 0; entry < 2; entry++) begin
      if (2'(entry) < u_disp.u_bind.u_job_fifo.count &&
          u_disp.u_bind.u_job_fifo.fifo_array[1'(u_disp.u_bind.u_job_fifo.fifo_rd_ptr + 1'(entry))][4:0] == watch_q) begin
        job_hits += 2'd1;
      end
      if (2'(entry) < u_disp.u_bind.u_bad_fifo.count &&
          u_disp.u_bind.u_bad_fifo.fifo_array[1'(u_disp.u_bind.u_bad_fifo.fifo_rd_ptr + 1'(entry))][4:0] == watch_q) begin
        bad_hits += 2'd1;
      end
    end
  end

  assign chk_hit = u_disp.u_bind.disp_chk_valid_q && u_disp.u_bind.disp_chk_tag_q == watch_q;
  assign wait_hits = 2'(u_disp.u_bind.disp_tag_wait_q[watch_q]) +
      2'(u_disp.u_bind.disp_wait_valid_q && wait_tag_q == watch_q);
  assign hits = 6'(meta_hits) + 6'(job_hits) + 6'(bad_hits) + 6'(chk_hit) + 6'(wait_hits);

  always_comb begin
    if (rst_n) begin
      assert (u_disp.u_arb.u_meta_fifo.count <= 5'd16);
      assert (u_disp.u_arb.u_meta_fifo.count ==
              5'(4'(u_disp.u_arb.u_meta_fifo.fifo_wr_ptr - u_disp.u_arb.u_meta_fifo.fifo_rd_ptr)) ||
              (u_disp.u_arb.u_meta_fifo.count == 5'd16 &&
               u_disp.u_arb.u_meta_fifo.fifo_wr_ptr == u_disp.u_arb.u_meta_fifo.fifo_rd_ptr));
      assert (u_disp.u_arb.u_req_fifo.count <= 3'd4);
      assert (u_disp.u_bind.u_job_fifo.count <= 2'd2);
      assert (u_disp.u_bind.u_job_fifo.count ==
              2'(1'(u_disp.u_bind.u_job_fifo.fifo_wr_ptr - u_disp.u_bind.u_job_fifo.fifo_rd_ptr)) ||
              (u_disp.u_bind.u_job_fifo.count == 2'd2 &&
               u_disp.u_bind.u_job_fifo.fifo_wr_ptr == u_disp.u_bind.u_job_fifo.fifo_rd_ptr));
      assert (u_disp.u_bind.u_bad_fifo.count <= 2'd2);
      assert (u_disp.u_bind.u_bad_fifo.count ==
              2'(1'(u_disp.u_bind.u_bad_fifo.fifo_wr_ptr - u_disp.u_bind.u_bad_fifo.fifo_rd_ptr)) ||
              (u_disp.u_bind.u_bad_fifo.count == 2'd2 &&
               u_disp.u_bind.u_bad_fifo.fifo_wr_ptr == u_disp.u_bind.u_bad_fifo.fifo_rd_ptr));
      assert (u_disp.u_arb.disp_req_count_q == 3'(u_disp.u_arb.u_req_fifo.count) +
              3'(u_disp.u_arb.disp_fetch_valid_s1) + 3'(u_disp.u_arb.disp_fetch_valid_s2));
      assert (u_disp.u_arb.disp_decide_q == u_disp.u_arb.disp_fetch_valid_s1);
      assert (6'(u_disp.u_arb.u_meta_fifo.count) == 6'(u_disp.u_arb.disp_req_count_q) + 6'(desc_open_q));
      assert (u_disp.u_bind.disp_rsp_beat_q == desc_second_q);
      if (desc_second_q) assert (desc_open_q != 5'd0);
      if (u_disp.u_bind.disp_chk_free_q) assert (!u_disp.u_bind.disp_chk_valid_q);
      if (!u_disp.u_arb.disp_decide_q && u_disp.disp_tag_free_q) begin
        assert (!u_disp.disp_tag_busy_q[u_disp.disp_free_tag_q]);
      end
      assert (hits == ((life_q == TAG_FETCHED) ? 6'd1 : 6'd0));
      assert (u_disp.disp_fetch_room_q == (u_disp.u_bind.disp_wait_count_q < 5'd19));
      assert (handed_q[watch_q] == (life_q == TAG_HANDED));
      assert (pinned_q == u_disp.u_alloc.disp_tag_pinned_q[watch_q]);
      if (pinned_q) begin
        assert (life_q == TAG_HANDED || life_q == TAG_BACK || life_q == TAG_MAP);
        assert (pin_copy_q == {u_disp.u_alloc.disp_tag_slot_q[3*watch_q+:3], u_disp.u_alloc.disp_tag_copy_q[watch_q]});
        if (!map_watch || ext_bound_q) begin
          assert (pin_copy_q == {watch_entry[JOB_SLOT_LSB+:3], watch_entry[JOB_W]});
          assert ((map_watch ? 16'd0 : pin_gen_q) == watch_entry[JOB_W+1+:16]);
        end
      end
      if (life_q == TAG_HANDED) assert (on_engine_q[watch_q] == (pinned_q && !ret_done_q));
      if (ret_done_q) assert (life_q == TAG_HANDED && pinned_q);
      if (life_q == TAG_BACK) assert (pinned_q);
      assert (!(u_disp.disp_tag_back_q[watch_q] && u_disp.u_bind.disp_ret_valid_q && ret_tag_q == watch_q));
      assert ((life_q == TAG_BACK) ==
              (u_disp.disp_tag_back_q[watch_q] || (u_disp.u_bind.disp_ret_valid_q && ret_tag_q == watch_q)));
      if (u_disp.u_bind.disp_ret_valid_q && ret_tag_q == watch_q) begin
        assert (pin_copy_q == {u_disp.u_bind.disp_ret_entry[JOB_SLOT_LSB+:3], u_disp.u_bind.disp_ret_copy} &&
                (map_watch ? 16'd0 : pin_gen_q) == u_disp.u_bind.disp_ret_gen);
      end
      // the map bit, the open extension and the map completion of the watched tag
      assert (u_disp.disp_tag_map_q[watch_q] == map_watch);
      if (map_watch) assert (pinned_q && life_q != TAG_FREE && life_q != TAG_FETCHED);
      if (life_q == TAG_MAP) assert (map_watch);
      assert (ext_q[watch_q] == (map_watch && (life_q == TAG_HANDED || life_q == TAG_BACK)));
      if (done_q[watch_q]) assert (map_watch && life_q == TAG_MAP);
      if (ext_q[watch_q] || (map_watch && life_q != TAG_MAP)) assert (ext_bound_q);
      if (ext_bound_q) assert (map_watch);
    end
  end

endmodule
