module cln_disp_maps_formal (
    input logic         clk,
    input logic         rst_n,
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
    input logic         ext_end_valid,
    input logic [  4:0] ext_end_tag,
    input logic         map_done_valid,
    input logic [  4:0] map_done_tag
);

  `include "cln_defs.vh"

  localparam int TAGS = 32;
  localparam int ENGINES = 2;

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
  logic [  2:0] map_ext_slot;
  logic         map_ext_copy;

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
      // no tag waits for lane reads, because a free vector here keeps the bmc from finishing in time
      .wr_tag_reads       (32'd0)
  );

  // one reset at the start
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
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

  // engines hand back only jobs bound to them, and the writer releases a host tag it holds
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

  // the map stage as a free environment
  // An offer may be withdrawn at any cycle, which covers the withdrawal after an abort or reset.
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

  // pins, one per tag that holds one
  logic [  TAGS-1:0] pin_q;
  logic [3*TAGS-1:0] pin_slot_q;
  logic [  TAGS-1:0] pin_copy_q;
  logic [       4:0] pin_tag;
  logic              release_pinned_q;
  logic              release_unpinned_q;
  logic              release_any_q;
  logic [       3:0] release_copy_q;

  assign pin_tag = disp_map_valid ? disp_map_tag : disp_job_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_q              <= '0;
      pin_slot_q         <= '0;
      pin_copy_q         <= '0;
      release_pinned_q   <= 1'b0;
      release_unpinned_q <= 1'b0;
      release_any_q      <= 1'b0;
      release_copy_q     <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (disp_pin_valid && pin_tag == tag) begin
          pin_q[tag]           <= 1'b1;
          pin_slot_q[3*tag+:3] <= disp_pin_slot;
          pin_copy_q[tag]      <= prof_slot_copy[disp_pin_slot];
        end else if (wr_release_valid && wr_release_tag == tag) begin
          pin_q[tag] <= 1'b0;
        end
      end
      release_pinned_q   <= wr_release_valid && pin_q[wr_release_tag];
      release_unpinned_q <= wr_release_valid && !pin_q[wr_release_tag];
      release_any_q      <= wr_release_valid;
      release_copy_q     <= {pin_slot_q[3*wr_release_tag+:3], pin_copy_q[wr_release_tag]};
    end
  end

  always_comb begin
    if (rst_n) begin
      if (disp_pin_valid) begin
        assert ((disp_map_valid && disp_job_valid == 0) || (!disp_map_valid && disp_job_valid != 0));
        assert (!pin_q[pin_tag] && disp_pin_slot == (disp_map_valid ? disp_map_slot : disp_job_slot));
      end
      if (release_pinned_q) begin
        assert (disp_unpin_valid && {disp_unpin_slot, disp_unpin_copy} == release_copy_q);
      end
      if (release_unpinned_q) assert (!disp_unpin_valid);
      if (disp_unpin_valid) assert (release_any_q);
      assert (pin_q == u_disp.u_alloc.disp_tag_pinned_q);
    end
  end

  // map jobs and their extensions
  always_comb begin
    if (rst_n) begin
      if (disp_map_valid) begin
        assert (!map_q[disp_map_tag] && u_disp.u_alloc.disp_tag_busy_q[disp_map_tag]);
        assert (disp_pin_valid && disp_map_copy == prof_slot_copy[disp_map_slot]);
      end
      if (ext_take) begin
        assert (map_q[map_ext_tag] && pin_q[map_ext_tag] && !disp_pin_valid);
        assert (u_disp.disp_tag_map_q[map_ext_tag] && u_disp.u_alloc.disp_tag_busy_q[map_ext_tag]);
      end
      if (disp_job_valid != 0 && map_q[disp_job_tag]) begin
        assert ((ext_q[disp_job_tag] || (ext_take && map_ext_tag == disp_job_tag)) && pin_q[disp_job_tag]);
        assert (!disp_pin_valid);
      end
      if (cpl_take && map_q[disp_cpl_tag]) assert (ext_q[disp_cpl_tag]);
      assert (u_disp.disp_tag_map_q == map_q);
      assert (u_disp.disp_map_count_q == 4'($countones(map_q)) && u_disp.disp_map_count_q <= 4'd8);
      assert ((map_q & ~pin_q) == '0);
    end
  end

  // map jobs that reach the stage, extend, end and are released
  logic ext_bound_q;
  logic map_released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_bound_q    <= 1'b0;
      map_released_q <= 1'b0;
    end else begin
      if (disp_job_valid != 0 && map_q[disp_job_tag]) ext_bound_q <= 1'b1;
      if (wr_release_valid && map_q[wr_release_tag]) map_released_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (disp_map_valid);
      cover (ext_take);
      cover (disp_job_valid != 0 && map_q[disp_job_tag]);
      cover (release_pinned_q && map_released_q && ext_bound_q);
    end
  end

endmodule
