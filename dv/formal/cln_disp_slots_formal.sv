module cln_disp_slots_formal (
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
    input logic [ 31:0] wr_tag_reads,
    input logic         map_ready
);

  `include "cln_defs.vh"

  localparam int TAGS = 32;
  localparam int ENGINES = 2;
  localparam int SLOTS = 8;
  localparam int SLOT_LSB = CLN_TAG_W + CLN_QUEUE_W + CLN_RING_IDX_W + CLN_CTRL_SLOT_LSB;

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
  logic [  2:0] disp_map_slot;
  logic         disp_map_copy;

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
      .map_ready          (map_ready),
      .disp_map_tag       (),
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
      .map_ext_valid      (1'b0),
      .disp_ext_ready     (),
      .map_ext_tag        (5'd0),
      .map_ext_cigar      (1'b0),
      .map_ext_slot       (3'd0),
      .map_ext_copy       (1'b0),
      .map_ext_qaddr      (64'd0),
      .map_ext_qoff       (2'd0),
      .map_ext_qenc       (1'b0),
      .map_ext_qrc        (1'b0),
      .map_ext_qlen       (16'd0),
      .map_ext_taddr      (64'd0),
      .map_ext_toff       (2'd0),
      .map_ext_tenc       (1'b0),
      .map_ext_tlen       (16'd0),
      .map_ext_raddr      (64'd0),
      .map_ext_rsize      (32'd0),
      .wr_release_valid   (wr_release_valid),
      .wr_release_tag     (wr_release_tag),
      .wr_tag_reads       (wr_tag_reads)
  );

  // one reset at the start
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  function automatic logic loaded(input logic [2:0] slot);
    return prof_slot_gen[16*slot+:16] != 16'd0;
  endfunction

  // a slot that holds a profile keeps one
  logic [SLOTS-1:0] loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (loaded(3'(slot))) loaded_q[slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (loaded_q[slot]) assume (loaded(3'(slot)));
      end
    end
  end

  // every pin, and the job bound with it
  always_comb begin
    if (rst_n && disp_pin_valid) begin
      assert (loaded(disp_pin_slot));
      if (disp_map_valid && map_ready) begin
        assert (disp_job_valid == '0);
        assert (disp_map_slot == disp_pin_slot && disp_map_copy == prof_slot_copy[disp_pin_slot]);
      end else begin
        assert (disp_job_valid != '0);
        assert (disp_job_slot == disp_pin_slot && disp_job_copy == prof_slot_copy[disp_pin_slot]);
      end
    end
  end

  // job queue
  logic [2:0] head_slot [2];
  logic [1:0] count;
  logic       read_ptr;
  logic       write_ptr;

  assign count = u_disp.u_bind.u_job_fifo.count;
  assign read_ptr = u_disp.u_bind.u_job_fifo.fifo_rd_ptr;
  assign write_ptr = u_disp.u_bind.u_job_fifo.fifo_wr_ptr;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      head_slot[entry] = u_disp.u_bind.u_job_fifo.fifo_array[entry][SLOT_LSB+:3];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (count <= 2'd2);
      assert (count == {1'b0, write_ptr ^ read_ptr} || (count == 2'd2 && write_ptr == read_ptr));
      if (count != 2'd0) assert (loaded(head_slot[read_ptr]));
      if (count == 2'd2) assert (loaded(head_slot[!read_ptr]));
      for (int tag = 0; tag < TAGS; tag++) begin
        if (u_disp.u_bind.disp_tag_wait_q[tag]) begin
          assert (u_disp.u_bind.u_job_table.ram_array[tag][4:0] == 5'(tag));
          assert (loaded(u_disp.u_bind.u_job_table.ram_array[tag][SLOT_LSB+:3]));
        end
      end
      assert (!(u_disp.u_bind.disp_ret_valid_q && u_disp.u_bind.disp_wait_valid_q));
      if (u_disp.u_bind.disp_wait_valid_q) begin
        assert (loaded(u_disp.u_bind.disp_ret_entry[SLOT_LSB+:3]));
        for (int tag = 0; tag < TAGS; tag++) begin
          if (u_disp.u_bind.disp_ret_tag == 5'(tag)) begin
            assert (u_disp.u_bind.u_job_table.ram_array[tag][4:0] == 5'(tag));
            assert (loaded(u_disp.u_bind.u_job_table.ram_array[tag][SLOT_LSB+:3]));
          end
        end
      end
    end
  end

  // reachable cases, a pin of either copy of a slot
  always_comb begin
    if (rst_n) begin
      cover (disp_pin_valid && !prof_slot_copy[disp_pin_slot]);
      cover (disp_pin_valid && prof_slot_copy[disp_pin_slot]);
    end
  end

endmodule
