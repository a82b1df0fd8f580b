module cln_disp #(
    parameter NUM_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    // queue configuration
    input wire [            7:0] regs_q_enable,
    input wire [            7:0] regs_q_drain,
    input wire [           63:0] regs_q_weight,
    input wire [            7:0] regs_q_abort,
    input wire [            7:0] regs_q_reset,
    input wire [          511:0] regs_sq_base,
    input wire [           31:0] regs_sq_size,
    input wire [           31:0] regs_cq_size,
    input wire [          127:0] regs_sq_tail,
    input wire [          127:0] regs_cq_head,
    input wire [NUM_ENGINES-1:0] regs_eng_park,

    // queue state
    output wire [127:0] disp_sq_head,
    output wire [ 47:0] disp_q_inflight,
    output wire [  7:0] disp_q_idle,
    output wire [  7:0] disp_q_abort_busy,
    output wire [  7:0] disp_q_reset_busy,
    output wire [  7:0] disp_q_reset_done,
    input  wire [127:0] wr_cq_tail,
    input  wire [  7:0] wr_q_fatal,

    // descriptor reads
    output wire         disp_rdma_req_valid,
    input  wire         rdma_req_ready,
    output wire [ 63:0] disp_rdma_req_addr,
    output wire [ 19:0] disp_rdma_req_len,
    input  wire         rdma_rsp_valid,
    output wire         disp_rdma_rsp_ready,
    input  wire [255:0] rdma_rsp_data,
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,

    // engines
    output wire [  NUM_ENGINES-1:0] disp_job_valid,
    input  wire [  NUM_ENGINES-1:0] eng_job_ready,
    output wire [              4:0] disp_job_tag,
    output wire [              1:0] disp_job_mode,
    output wire                     disp_job_protein,
    output wire                     disp_job_cigar,
    output wire                     disp_job_qrc,
    output wire                     disp_job_qenc,
    output wire                     disp_job_tenc,
    output wire [              1:0] disp_job_qoff,
    output wire [              1:0] disp_job_toff,
    output wire [             63:0] disp_job_qaddr,
    output wire [             63:0] disp_job_taddr,
    output wire [             15:0] disp_job_qlen,
    output wire [             15:0] disp_job_tlen,
    output wire [              2:0] disp_job_slot,
    output wire                     disp_job_copy,
    output wire [  NUM_ENGINES-1:0] disp_park,
    input  wire [  NUM_ENGINES-1:0] eng_handback_valid,
    input  wire [5*NUM_ENGINES-1:0] eng_handback_tag,

    // profile pins
    input  wire [127:0] prof_slot_gen,
    input  wire [  7:0] prof_slot_copy,
    output wire         disp_pin_valid,
    output wire [  2:0] disp_pin_slot,
    output wire         disp_unpin_valid,
    output wire [  2:0] disp_unpin_slot,
    output wire         disp_unpin_copy,

    // completions and tag table
    output wire        disp_cpl_valid,
    input  wire        wr_cpl_ready,
    output wire [ 4:0] disp_cpl_tag,
    output wire [ 7:0] disp_cpl_status,
    input  wire [ 4:0] wr_tag_rd_tag,
    output wire [63:0] disp_tag_cookie,
    output wire [ 2:0] disp_tag_queue,
    output wire [15:0] disp_tag_sqidx,
    output wire [ 2:0] disp_tag_slot,
    output wire [15:0] disp_tag_gen,
    output wire [ 1:0] disp_tag_engine,
    output wire [63:0] disp_tag_raddr,
    output wire [31:0] disp_tag_rsize,
    output wire [31:0] disp_tag_abort,
    output wire [31:0] disp_tag_squash,
    output wire [31:0] disp_tag_kill,
    input  wire        wr_release_valid,
    input  wire [ 4:0] wr_release_tag
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_QUEUES = CLN_NUM_QUEUES;
  localparam NUM_TAGS = CLN_NUM_TAGS;
  localparam TAG_W = CLN_TAG_W;
  localparam ENGINE_W = 2;
  localparam REQ_DEPTH = 4;
  localparam FETCH_DEPTH = 16;
  localparam JOB_DEPTH = 2;
  localparam BAD_DEPTH = 2;
  localparam META_W = CLN_QUEUE_W + CLN_RING_IDX_W + TAG_W;
  localparam [19:0] DESC_LEN = CLN_DESC_BYTES;

  // descriptor fields of the second beat
  localparam HI_QLEN_LSB = CLN_DESC_QLEN_LSB - 256;
  localparam HI_TLEN_LSB = CLN_DESC_TLEN_LSB - 256;
  localparam HI_RSIZE_LSB = CLN_DESC_RSIZE_LSB - 256;
  localparam HI_CTRL_LSB = CLN_DESC_CTRL_LSB - 256;
  localparam CTRL_W = 20;

  // job record
  localparam JOB_TAG_LSB = 0;
  localparam JOB_QUEUE_LSB = JOB_TAG_LSB + TAG_W;
  localparam JOB_SQIDX_LSB = JOB_QUEUE_LSB + CLN_QUEUE_W;
  localparam JOB_CTRL_LSB = JOB_SQIDX_LSB + CLN_RING_IDX_W;
  localparam JOB_QLEN_LSB = JOB_CTRL_LSB + CTRL_W;
  localparam JOB_TLEN_LSB = JOB_QLEN_LSB + CLN_LEN_W;
  localparam JOB_RSIZE_LSB = JOB_TLEN_LSB + CLN_LEN_W;
  localparam JOB_COOKIE_LSB = JOB_RSIZE_LSB + 32;
  localparam JOB_QADDR_LSB = JOB_COOKIE_LSB + 64;
  localparam JOB_TADDR_LSB = JOB_QADDR_LSB + 64;
  localparam JOB_RADDR_LSB = JOB_TADDR_LSB + 64;
  localparam JOB_W = JOB_RADDR_LSB + 64;

  // job table entry, the job as first bound with the copy and generation it pinned
  localparam JT_W = JOB_W + 1 + CLN_GEN_W;

  // tag table entry
  localparam TT_COOKIE_LSB = 0;
  localparam TT_QUEUE_LSB = TT_COOKIE_LSB + 64;
  localparam TT_SQIDX_LSB = TT_QUEUE_LSB + CLN_QUEUE_W;
  localparam TT_SLOT_LSB = TT_SQIDX_LSB + CLN_RING_IDX_W;
  localparam TT_GEN_LSB = TT_SLOT_LSB + CLN_SLOT_W;
  localparam TT_ENGINE_LSB = TT_GEN_LSB + CLN_GEN_W;
  localparam TT_RADDR_LSB = TT_ENGINE_LSB + ENGINE_W;
  localparam TT_RSIZE_LSB = TT_RADDR_LSB + 64;
  localparam TT_W = TT_RSIZE_LSB + 32;

  function [15:0] ring_mask;
    input [3:0] log2_size;
    begin
      ring_mask = ~(16'hffff << log2_size);
    end
  endfunction

  function size_valid;
    input [3:0] log2_size;
    begin
      size_valid = log2_size != 4'd0 && log2_size <= CLN_RING_LOG2_MAX;
    end
  endfunction

  // first set bit of the candidates after start, wrapping round to start itself
  function [2:0] next_queue;
    input [7:0] candidates;
    input [2:0] start;
    integer offset;
    reg [2:0] index;
    reg found;
    begin
      next_queue = start;
      found = 1'b0;
      for (offset = 1; offset <= NUM_QUEUES; offset = offset + 1) begin
        index = start + offset[2:0];
        if (!found && candidates[index]) begin
          next_queue = index;
          found = 1'b1;
        end
      end
    end
  endfunction

  // queue state
  reg [127:0] disp_head_q;
  reg [127:0] disp_copied_q;
  reg [47:0] disp_inflight_q;
  reg [127:0] disp_cq_used_q;
  reg [7:0] disp_elig_q;
  reg [7:0] disp_abort_busy_q;
  reg [7:0] disp_reset_busy_q;
  reg [7:0] disp_reset_done_q;

  // tag state
  reg [NUM_TAGS-1:0] disp_tag_busy_q;
  reg [3*NUM_TAGS-1:0] disp_tag_queue_q;
  reg [NUM_TAGS-1:0] disp_tag_abort_q;
  reg [NUM_TAGS-1:0] disp_tag_squash_q;
  reg [NUM_TAGS-1:0] disp_tag_pinned_q;
  reg [3*NUM_TAGS-1:0] disp_tag_slot_q;
  reg [NUM_TAGS-1:0] disp_tag_copy_q;
  reg [TAG_W-1:0] disp_free_tag_q;
  reg disp_tag_free_q;
  reg [TAG_W-1:0] disp_free_tag;
  reg [NUM_TAGS-1:0] disp_tag_back_q;
  reg [TAG_W-1:0] disp_back_tag;

  // round robin and fetch issue
  reg [2:0] disp_ptr_q;
  reg [7:0] disp_burst_q;
  reg disp_decide_q;
  reg [2:0] disp_req_count_q;
  reg disp_fetch_valid_s1;
  reg [2:0] disp_fetch_queue_s1;
  reg [11:0] disp_fetch_index_s1;
  reg disp_fetch_valid_s2;
  reg [12:0] disp_fetch_lo_s2;
  reg [45:0] disp_fetch_hi_s2;
  wire disp_meta_in_ready;
  wire [57:0] disp_req_fifo_out;

  // fifo status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire disp_req_fifo_in_ready;
  wire [2:0] disp_req_fifo_count;
  wire [4:0] disp_meta_count;
  wire disp_meta_out_valid;
  wire [1:0] disp_job_count;
  wire [1:0] disp_bad_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire disp_req_take = disp_rdma_req_valid && rdma_req_ready;
  wire disp_can_decide = !disp_decide_q && disp_req_count_q < REQ_DEPTH && disp_meta_in_ready;
  wire disp_decide = disp_can_decide && disp_tag_free_q && |disp_elig_q;
  wire disp_ptr_elig = disp_elig_q[disp_ptr_q];
  wire [2:0] disp_sel = disp_ptr_elig ? disp_ptr_q : next_queue(disp_elig_q, disp_ptr_q);
  wire [7:0] disp_sel_weight = regs_q_weight[8*disp_sel+:8];
  wire [8:0] disp_burst_next = disp_ptr_elig ? {1'b0, disp_burst_q} + 9'd1 : 9'd1;
  wire disp_burst_done = disp_burst_next >= {1'b0, disp_sel_weight} || disp_sel_weight == 8'd0;
  wire [127:0] disp_ring_head;
  wire [15:0] disp_sel_head = disp_ring_head[16*disp_sel+:16];

  // descriptor responses
  wire [META_W-1:0] disp_meta_out;
  wire disp_rsp_take = rdma_rsp_valid && disp_rdma_rsp_ready;
  wire disp_rsp_done = disp_rsp_take && rdma_rsp_last;

  // release
  wire [2:0] disp_rel_queue = disp_tag_queue_q[3*wr_release_tag+:3];

  // per-queue eligibility
  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire [15:0] disp_sq_mask = ring_mask(regs_sq_size[4*queue+:4]);
      wire [15:0] disp_cq_mask = ring_mask(regs_cq_size[4*queue+:4]);
      wire [5:0] disp_inflight = disp_inflight_q[6*queue+:6];
      wire disp_sq_size_ok = size_valid(regs_sq_size[4*queue+:4]);
      wire disp_cq_size_ok = size_valid(regs_cq_size[4*queue+:4]);
      wire [15:0] disp_ring_tail = regs_sq_tail[16*queue+:16] & disp_sq_mask;
      wire disp_nonempty = disp_ring_tail != disp_ring_head[16*queue+:16];
      wire [16:0] disp_cq_need = {1'b0, disp_cq_used_q[16*queue+:16]} + {11'd0, disp_inflight};
      wire disp_credit_ok = disp_cq_need < {1'b0, disp_cq_mask};
      wire disp_stopped = !regs_q_enable[queue] || regs_q_drain[queue] || wr_q_fatal[queue];
      wire disp_abort_reset = regs_q_abort[queue] || regs_q_reset[queue] ||
          disp_abort_busy_q[queue] || disp_reset_busy_q[queue];
      wire disp_add = disp_decide && disp_sel == queue;
      wire disp_sub = wr_release_valid && disp_rel_queue == queue;
      wire disp_copied = disp_rsp_done && disp_meta_out[META_W-1-:CLN_QUEUE_W] == queue;

      // a size written while the queue is idle must not leave an index outside the ring
      assign disp_ring_head[16*queue+:16] = disp_head_q[16*queue+:16] & disp_sq_mask;

      assign disp_q_idle[queue] = disp_inflight == 6'd0 && !disp_elig_q[queue] &&
          !disp_abort_busy_q[queue] && !disp_reset_busy_q[queue];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          disp_head_q[16*queue+:16] <= 16'd0;
          disp_copied_q[16*queue+:16] <= 16'd0;
          disp_inflight_q[6*queue+:6] <= 6'd0;
          disp_cq_used_q[16*queue+:16] <= 16'd0;
          disp_elig_q[queue] <= 1'b0;
          disp_abort_busy_q[queue] <= 1'b0;
          disp_reset_busy_q[queue] <= 1'b0;
          disp_reset_done_q[queue] <= 1'b0;
        end else begin
          disp_cq_used_q[16*queue+:16] <= (wr_cq_tail[16*queue+:16] - regs_cq_head[16*queue+:16]) &
              disp_cq_mask;
          disp_elig_q[queue] <= !disp_stopped && !disp_abort_reset && disp_sq_size_ok &&
              disp_cq_size_ok && disp_nonempty && disp_credit_ok;

          if (disp_add && !disp_sub) begin
            disp_inflight_q[6*queue+:6] <= disp_inflight + 6'd1;
          end else if (disp_sub && !disp_add) begin
            disp_inflight_q[6*queue+:6] <= disp_inflight - 6'd1;
          end

          // the visible head passes a descriptor only once its copy has arrived
          if (disp_reset_done_q[queue]) begin
            disp_head_q[16*queue+:16]   <= 16'd0;
            disp_copied_q[16*queue+:16] <= 16'd0;
          end else begin
            if (disp_add) begin
              disp_head_q[16*queue+:16] <= (disp_ring_head[16*queue+:16] + 16'd1) & disp_sq_mask;
            end
            if (disp_copied) begin
              disp_copied_q[16*queue+:16] <= (disp_copied_q[16*queue+:16] + 16'd1) & disp_sq_mask;
            end
          end

          // abort and queue reset end when the last job of the queue is released
          if (regs_q_abort[queue]) begin
            disp_abort_busy_q[queue] <= 1'b1;
          end else if (disp_inflight == 6'd0) begin
            disp_abort_busy_q[queue] <= 1'b0;
          end
          if (regs_q_reset[queue]) begin
            disp_reset_busy_q[queue] <= 1'b1;
          end else if (disp_reset_done_q[queue]) begin
            disp_reset_busy_q[queue] <= 1'b0;
          end
          disp_reset_done_q[queue] <= disp_reset_busy_q[queue] && !disp_reset_done_q[queue] &&
              !regs_q_reset[queue] && disp_inflight == 6'd0;
        end
      end
    end
  endgenerate

  assign disp_sq_head = disp_copied_q;
  assign disp_q_inflight = disp_inflight_q;
  assign disp_q_abort_busy = disp_abort_busy_q;
  assign disp_q_reset_busy = disp_reset_busy_q;
  assign disp_q_reset_done = disp_reset_done_q;

  // weighted round robin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_ptr_q <= 3'd0;
      disp_burst_q <= 8'd0;
      disp_decide_q <= 1'b0;
    end else begin
      disp_decide_q <= disp_decide;
      if (disp_decide) begin
        if (disp_burst_done) begin
          disp_ptr_q   <= disp_sel + 3'd1;
          disp_burst_q <= 8'd0;
        end else begin
          disp_ptr_q   <= disp_sel;
          disp_burst_q <= disp_burst_next[7:0];
        end
      end
    end
  end

  // fetch address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_fetch_valid_s1 <= 1'b0;
      disp_fetch_valid_s2 <= 1'b0;
      disp_req_count_q <= 3'd0;
    end else begin
      disp_fetch_valid_s1 <= disp_decide;
      disp_fetch_valid_s2 <= disp_fetch_valid_s1;
      if (disp_decide && !disp_req_take) begin
        disp_req_count_q <= disp_req_count_q + 3'd1;
      end else if (disp_req_take && !disp_decide) begin
        disp_req_count_q <= disp_req_count_q - 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (disp_decide) begin
      disp_fetch_queue_s1 <= disp_sel;
      disp_fetch_index_s1 <= disp_sel_head[11:0];
    end
    if (disp_fetch_valid_s1) begin
      disp_fetch_lo_s2 <= {1'b0, regs_sq_base[64*disp_fetch_queue_s1+6+:12]} +
          {1'b0, disp_fetch_index_s1};
      disp_fetch_hi_s2 <= regs_sq_base[64*disp_fetch_queue_s1+18+:46];
    end
  end

  // the request count keeps the fifo from overflowing
  cln_fifo #(
      .DATA_W(58),
      .DEPTH (REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_fetch_valid_s2),
      .in_ready (disp_req_fifo_in_ready),
      .in_data  ({disp_fetch_hi_s2 + {45'd0, disp_fetch_lo_s2[12]}, disp_fetch_lo_s2[11:0]}),
      .out_valid(disp_rdma_req_valid),
      .out_ready(rdma_req_ready),
      .out_data (disp_req_fifo_out),
      .count    (disp_req_fifo_count)
  );

  assign disp_rdma_req_addr = {disp_req_fifo_out, 6'd0};
  assign disp_rdma_req_len  = DESC_LEN;

  // outstanding fetches in request order
  cln_fifo #(
      .DATA_W(META_W),
      .DEPTH (FETCH_DEPTH)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_decide),
      .in_ready (disp_meta_in_ready),
      .in_data  ({disp_sel, disp_sel_head, disp_free_tag_q}),
      .out_valid(disp_meta_out_valid),
      .out_ready(disp_rsp_done),
      .out_data (disp_meta_out),
      .count    (disp_meta_count)
  );

  // descriptor beats
  reg              disp_rsp_beat_q;
  reg              disp_rsp_err_q;
  reg  [    255:0] disp_desc_lo_q;
  reg  [    127:0] disp_desc_hi_q;
  reg              disp_chk_valid_q;
  reg              disp_chk_err_q;
  reg  [      2:0] disp_chk_queue_q;
  reg  [     15:0] disp_chk_sqidx_q;
  reg  [TAG_W-1:0] disp_chk_tag_q;
  wire             disp_chk_push;

  reg              disp_chk_free_q;

  assign disp_rdma_rsp_ready = disp_chk_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_rsp_beat_q  <= 1'b0;
      disp_rsp_err_q   <= 1'b0;
      disp_chk_valid_q <= 1'b0;
      disp_chk_err_q   <= 1'b0;
      disp_chk_free_q  <= 1'b0;
    end else begin
      disp_chk_free_q <= !disp_rsp_done && (!disp_chk_valid_q || disp_chk_push);
      if (disp_rsp_take) begin
        disp_rsp_beat_q <= !rdma_rsp_last;
        disp_rsp_err_q  <= rdma_rsp_error;
      end
      if (disp_rsp_done) begin
        disp_chk_valid_q <= 1'b1;
        disp_chk_err_q   <= rdma_rsp_error || (disp_rsp_beat_q && disp_rsp_err_q);
      end else if (disp_chk_push) begin
        disp_chk_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (disp_rsp_take && !disp_rsp_beat_q) begin
      disp_desc_lo_q <= rdma_rsp_data;
    end
    if (disp_rsp_take && disp_rsp_beat_q) begin
      disp_desc_hi_q <= rdma_rsp_data[127:0];
    end
    if (disp_rsp_done) begin
      {disp_chk_queue_q, disp_chk_sqidx_q, disp_chk_tag_q} <= disp_meta_out;
    end
  end

  // descriptor checks
  wire [31:0] disp_chk_qlen = disp_desc_hi_q[HI_QLEN_LSB+:32];
  wire [31:0] disp_chk_tlen = disp_desc_hi_q[HI_TLEN_LSB+:32];
  wire [31:0] disp_chk_rsize = disp_desc_hi_q[HI_RSIZE_LSB+:32];
  wire [31:0] disp_chk_ctrl = disp_desc_hi_q[HI_CTRL_LSB+:32];
  wire [1:0] disp_chk_raddr = disp_desc_lo_q[CLN_DESC_RADDR_LSB+:2];
  wire [1:0] disp_chk_mode = disp_chk_ctrl[CLN_CTRL_MODE_LSB+:2];
  wire disp_chk_protein = disp_chk_ctrl[CLN_CTRL_PROTEIN];
  wire disp_chk_cigar = disp_chk_ctrl[CLN_CTRL_CIGAR];
  wire [2:0] disp_chk_slot = disp_chk_ctrl[CLN_CTRL_SLOT_LSB+:3];
  wire disp_bad_mode = disp_chk_mode == 2'd3 || (disp_chk_ctrl[CLN_CTRL_QRC] && disp_chk_protein);
  wire disp_bad_qlen = disp_chk_qlen == 32'd0 || disp_chk_qlen > CLN_MAX_LEN;
  wire disp_bad_tlen = disp_chk_tlen == 32'd0 || disp_chk_tlen > CLN_MAX_LEN;
  wire disp_bad_profile = prof_slot_gen[16*disp_chk_slot+:16] == 16'd0;
  wire disp_bad_buffer = disp_chk_cigar && (disp_chk_raddr != 2'd0 || disp_chk_rsize < 32'd4);
  wire disp_no_traceback = disp_chk_cigar && CLN_HAS_TRACEBACK == 0;
  wire disp_no_protein = disp_chk_protein && CLN_HAS_PROTEIN == 0;
  reg [7:0] disp_chk_status;

  always @* begin
    if (disp_chk_err_q) begin
      disp_chk_status = CLN_ST_DESC_READ_ERR;
    end else if (disp_bad_mode) begin
      disp_chk_status = CLN_ST_BAD_MODE;
    end else if (disp_bad_qlen || disp_bad_tlen) begin
      disp_chk_status = CLN_ST_BAD_LENGTH;
    end else if (disp_bad_profile) begin
      disp_chk_status = CLN_ST_BAD_PROFILE;
    end else if (disp_bad_buffer) begin
      disp_chk_status = CLN_ST_BAD_BUFFER;
    end else if (disp_no_traceback || disp_no_protein) begin
      disp_chk_status = CLN_ST_UNSUPPORTED;
    end else begin
      disp_chk_status = CLN_ST_OK;
    end
  end

  wire disp_chk_bad = disp_chk_status != CLN_ST_OK;
  wire [JOB_W-1:0] disp_chk_job = {
    disp_desc_lo_q[CLN_DESC_RADDR_LSB+:64],
    disp_desc_lo_q[CLN_DESC_TADDR_LSB+:64],
    disp_desc_lo_q[CLN_DESC_QADDR_LSB+:64],
    disp_desc_lo_q[CLN_DESC_COOKIE_LSB+:64],
    disp_chk_rsize,
    disp_chk_tlen[15:0],
    disp_chk_qlen[15:0],
    disp_chk_ctrl[CTRL_W-1:0],
    disp_chk_sqidx_q,
    disp_chk_queue_q,
    disp_chk_tag_q
  };

  // good jobs wait for an engine
  wire disp_good_in_ready;
  wire disp_head_valid;
  wire [JOB_W-1:0] disp_head;
  wire disp_head_pop;
  wire disp_tt_job;
  wire disp_good_push = disp_chk_valid_q && !disp_chk_bad && disp_good_in_ready;

  cln_fifo #(
      .DATA_W(JOB_W),
      .DEPTH (JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_chk_valid_q && !disp_chk_bad),
      .in_ready (disp_good_in_ready),
      .in_data  (disp_chk_job),
      .out_valid(disp_head_valid),
      .out_ready(disp_head_pop),
      .out_data (disp_head),
      .count    (disp_job_count)
  );

  // failed descriptors complete without waiting for the good jobs ahead of them, and their tag
  // table entry is written on the way in because the port is free in most cycles
  wire disp_bad_in_ready;
  wire disp_bad_valid;
  wire [TAG_W+7:0] disp_bad;
  wire disp_bad_push = disp_chk_valid_q && disp_chk_bad && disp_bad_in_ready && !disp_tt_job;
  wire disp_bad_pop;

  cln_fifo #(
      .DATA_W(TAG_W + 8),
      .DEPTH (BAD_DEPTH)
  ) u_bad_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_bad_push),
      .in_ready (disp_bad_in_ready),
      .in_data  ({disp_chk_status, disp_chk_tag_q}),
      .out_valid(disp_bad_valid),
      .out_ready(disp_bad_pop),
      .out_data (disp_bad),
      .count    (disp_bad_count)
  );

  assign disp_chk_push = disp_good_push || disp_bad_push;

  // binding, a handed-back job goes ahead of the queued ones and is not pinned again
  reg disp_ret_valid_q;
  wire [JT_W-1:0] disp_ret_entry;
  wire [JOB_W-1:0] disp_ret_job = disp_ret_entry[JOB_W-1:0];
  wire disp_ret_copy = disp_ret_entry[JOB_W];
  wire [CLN_GEN_W-1:0] disp_ret_gen = disp_ret_entry[JOB_W+1+:CLN_GEN_W];

  wire [TAG_W-1:0] disp_head_tag = disp_head[JOB_TAG_LSB+:TAG_W];
  wire [2:0] disp_head_slot = disp_head[JOB_CTRL_LSB+CLN_CTRL_SLOT_LSB+:3];
  wire disp_head_abort = disp_tag_abort_q[disp_head_tag] || disp_tag_squash_q[disp_head_tag];
  wire disp_head_cpl = disp_head_valid && disp_head_abort;
  wire disp_head_cpl_offered;
  wire disp_head_cpl_take;
  wire [NUM_ENGINES-1:0] disp_eng_free = eng_job_ready & ~regs_eng_park;
  wire [NUM_ENGINES-1:0] disp_eng_pick = disp_eng_free & (~disp_eng_free + 1'b1);
  // a handed-back job of an aborted or reset queue completes here instead of being bound again
  wire [TAG_W-1:0] disp_ret_tag = disp_ret_job[JOB_TAG_LSB+:TAG_W];
  wire disp_ret_cpl = disp_ret_valid_q && (disp_tag_abort_q[disp_ret_tag] || disp_tag_squash_q[disp_ret_tag]);
  wire disp_ret_cpl_take;
  wire disp_ret_bind = disp_ret_valid_q && !disp_ret_cpl && |disp_eng_free && !disp_head_cpl_offered;
  wire disp_new_bind = disp_head_valid && !disp_head_cpl && |disp_eng_free && !disp_ret_valid_q;
  wire disp_bind = disp_ret_bind || disp_new_bind;
  /* verilator lint_off UNUSEDSIGNAL */
  // the result buffer, cookie and ring index go to the tag table only
  wire [JOB_W-1:0] disp_bind_job = disp_ret_valid_q ? disp_ret_job : disp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTRL_W-1:0] disp_bind_ctrl = disp_bind_job[JOB_CTRL_LSB+:CTRL_W];
  wire [2:0] disp_bind_slot = disp_bind_ctrl[CLN_CTRL_SLOT_LSB+:3];
  wire [CLN_GEN_W-1:0] disp_bind_gen = disp_ret_valid_q ? disp_ret_gen : prof_slot_gen[16*disp_head_slot+:16];
  reg [ENGINE_W-1:0] disp_bind_engine;

  integer engine;
  always @* begin
    disp_bind_engine = {ENGINE_W{1'b0}};
    for (engine = NUM_ENGINES - 1; engine >= 0; engine = engine - 1) begin
      if (disp_eng_free[engine]) begin
        disp_bind_engine = engine[ENGINE_W-1:0];
      end
    end
  end

  assign disp_job_valid = disp_bind ? disp_eng_pick : {NUM_ENGINES{1'b0}};
  assign disp_job_tag = disp_bind_job[JOB_TAG_LSB+:TAG_W];
  assign disp_job_mode = disp_bind_ctrl[CLN_CTRL_MODE_LSB+:2];
  assign disp_job_protein = disp_bind_ctrl[CLN_CTRL_PROTEIN];
  assign disp_job_cigar = disp_bind_ctrl[CLN_CTRL_CIGAR];
  assign disp_job_qrc = disp_bind_ctrl[CLN_CTRL_QRC];
  assign disp_job_qenc = disp_bind_ctrl[CLN_CTRL_QENC];
  assign disp_job_tenc = disp_bind_ctrl[CLN_CTRL_TENC];
  assign disp_job_qoff = disp_bind_ctrl[CLN_CTRL_QOFF_LSB+:2];
  assign disp_job_toff = disp_bind_ctrl[CLN_CTRL_TOFF_LSB+:2];
  assign disp_job_qaddr = disp_bind_job[JOB_QADDR_LSB+:64];
  assign disp_job_taddr = disp_bind_job[JOB_TADDR_LSB+:64];
  assign disp_job_qlen = disp_bind_job[JOB_QLEN_LSB+:CLN_LEN_W];
  assign disp_job_tlen = disp_bind_job[JOB_TLEN_LSB+:CLN_LEN_W];
  assign disp_job_slot = disp_bind_slot;
  assign disp_job_copy = disp_ret_valid_q ? disp_ret_copy : prof_slot_copy[disp_head_slot];

  assign disp_pin_valid = disp_new_bind;
  assign disp_pin_slot = disp_head_slot;

  // parked engines hand back the jobs they have not started
  assign disp_park = regs_eng_park;

  integer back;
  always @* begin
    disp_back_tag = {TAG_W{1'b0}};
    for (back = NUM_TAGS - 1; back >= 0; back = back - 1) begin
      if (disp_tag_back_q[back]) begin
        disp_back_tag = back[TAG_W-1:0];
      end
    end
  end

  wire disp_ret_load = |disp_tag_back_q && (!disp_ret_valid_q || disp_ret_bind || disp_ret_cpl_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_ret_valid_q <= 1'b0;
    end else begin
      if (disp_ret_load) begin
        disp_ret_valid_q <= 1'b1;
      end else if (disp_ret_bind || disp_ret_cpl_take) begin
        disp_ret_valid_q <= 1'b0;
      end
    end
  end

  cln_ram_1r1w #(
      .DATA_W(JT_W),
      .DEPTH (NUM_TAGS),
      .ADDR_W(TAG_W)
  ) u_job_table (
      .clk    (clk),
      .wr_en  (disp_new_bind),
      .wr_addr(disp_head_tag),
      .wr_data({prof_slot_gen[16*disp_head_slot+:16], prof_slot_copy[disp_head_slot], disp_head}),
      .rd_en  (disp_ret_load),
      .rd_addr(disp_back_tag),
      .rd_data(disp_ret_entry)
  );

  // completions without an engine, the source is held while wr_cpl_ready is low
  reg  disp_cpl_hold_q;
  reg  disp_cpl_from_bad_q;
  reg  disp_cpl_from_ret_q;
  wire disp_cpl_from_bad = disp_cpl_hold_q ? disp_cpl_from_bad_q : disp_bad_valid;
  wire disp_cpl_from_ret = disp_cpl_hold_q ? disp_cpl_from_ret_q : disp_ret_cpl;
  wire disp_cpl_take = disp_cpl_valid && wr_cpl_ready;

  assign disp_cpl_valid = disp_cpl_from_bad ? disp_bad_valid : disp_cpl_from_ret ? disp_ret_cpl : disp_head_cpl;
  assign disp_cpl_tag = disp_cpl_from_bad ? disp_bad[0+:TAG_W] : disp_cpl_from_ret ? disp_ret_tag : disp_head_tag;
  assign disp_cpl_status = disp_cpl_from_bad ? disp_bad[TAG_W+:8] : CLN_ST_ABORTED;
  assign disp_bad_pop = disp_cpl_take && disp_cpl_from_bad;
  assign disp_ret_cpl_take = disp_cpl_take && !disp_cpl_from_bad && disp_cpl_from_ret;
  // a rebinding waits for an offered completion, which takes the tag table port when accepted
  assign disp_head_cpl_offered = disp_head_cpl && !disp_cpl_from_bad && !disp_cpl_from_ret;
  assign disp_head_cpl_take = disp_cpl_take && !disp_cpl_from_bad && !disp_cpl_from_ret;
  assign disp_head_pop = disp_new_bind || disp_head_cpl_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_cpl_hold_q <= 1'b0;
      disp_cpl_from_bad_q <= 1'b0;
      disp_cpl_from_ret_q <= 1'b0;
    end else begin
      disp_cpl_hold_q <= disp_cpl_valid && !wr_cpl_ready;
      disp_cpl_from_bad_q <= disp_cpl_from_bad;
      disp_cpl_from_ret_q <= disp_cpl_from_ret;
    end
  end

  // tag table, written when a job is bound or leaves without an engine, or a failed one arrives
  assign disp_tt_job = disp_head_pop || disp_ret_bind;
  /* verilator lint_off UNUSEDSIGNAL */
  // the sequence fields go to the engine only
  wire [JOB_W-1:0] disp_tt_job_rec = disp_ret_bind ? disp_ret_job : disp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TT_W-1:0] disp_tt_wr_data = disp_tt_job ? {
    disp_tt_job_rec[JOB_RSIZE_LSB+:32],
    disp_tt_job_rec[JOB_RADDR_LSB+:64],
    disp_bind ? disp_bind_engine : {ENGINE_W{1'b0}},
    disp_bind ? disp_bind_gen : 16'd0,
    disp_tt_job_rec[JOB_CTRL_LSB+CLN_CTRL_SLOT_LSB+:3],
    disp_tt_job_rec[JOB_SQIDX_LSB+:CLN_RING_IDX_W],
    disp_tt_job_rec[JOB_QUEUE_LSB+:CLN_QUEUE_W],
    disp_tt_job_rec[JOB_COOKIE_LSB+:64]
  } : {
    32'd0,
    64'd0,
    {ENGINE_W{1'b0}},
    16'd0,
    disp_chk_err_q ? 3'd0 : disp_chk_slot,
    disp_chk_sqidx_q,
    disp_chk_queue_q,
    disp_chk_err_q ? 64'd0 : disp_desc_lo_q[CLN_DESC_COOKIE_LSB+:64]
  };
  wire [TT_W-1:0] disp_tt_rd_data;

  cln_ram_1r1w #(
      .DATA_W(TT_W),
      .DEPTH (NUM_TAGS),
      .ADDR_W(TAG_W)
  ) u_tag_table (
      .clk    (clk),
      .wr_en  (disp_tt_job || disp_bad_push),
      .wr_addr(disp_tt_job ? disp_tt_job_rec[JOB_TAG_LSB+:TAG_W] : disp_chk_tag_q),
      .wr_data(disp_tt_wr_data),
      .rd_en  (1'b1),
      .rd_addr(wr_tag_rd_tag),
      .rd_data(disp_tt_rd_data)
  );

  assign disp_tag_cookie = disp_tt_rd_data[TT_COOKIE_LSB+:64];
  assign disp_tag_queue = disp_tt_rd_data[TT_QUEUE_LSB+:CLN_QUEUE_W];
  assign disp_tag_sqidx = disp_tt_rd_data[TT_SQIDX_LSB+:CLN_RING_IDX_W];
  assign disp_tag_slot = disp_tt_rd_data[TT_SLOT_LSB+:CLN_SLOT_W];
  assign disp_tag_gen = disp_tt_rd_data[TT_GEN_LSB+:CLN_GEN_W];
  assign disp_tag_engine = disp_tt_rd_data[TT_ENGINE_LSB+:ENGINE_W];
  assign disp_tag_raddr = disp_tt_rd_data[TT_RADDR_LSB+:64];
  assign disp_tag_rsize = disp_tt_rd_data[TT_RSIZE_LSB+:32];
  assign disp_tag_abort = disp_tag_abort_q;
  assign disp_tag_squash = disp_tag_squash_q;

  // tag allocation, pins and release
  reg           disp_unpin_valid_q;
  reg     [2:0] disp_unpin_slot_q;
  reg           disp_unpin_copy_q;

  integer       candidate;
  always @* begin
    disp_free_tag = {TAG_W{1'b0}};
    for (candidate = NUM_TAGS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (!disp_tag_busy_q[candidate]) begin
        disp_free_tag = candidate[TAG_W-1:0];
      end
    end
  end

  integer tag;
  integer source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_tag_busy_q <= {NUM_TAGS{1'b0}};
      disp_tag_queue_q <= {3 * NUM_TAGS{1'b0}};
      disp_tag_abort_q <= {NUM_TAGS{1'b0}};
      disp_tag_squash_q <= {NUM_TAGS{1'b0}};
      disp_tag_pinned_q <= {NUM_TAGS{1'b0}};
      disp_tag_slot_q <= {3 * NUM_TAGS{1'b0}};
      disp_tag_copy_q <= {NUM_TAGS{1'b0}};
      disp_tag_back_q <= {NUM_TAGS{1'b0}};
      disp_free_tag_q <= {TAG_W{1'b0}};
      disp_tag_free_q <= 1'b0;
      disp_unpin_valid_q <= 1'b0;
      disp_unpin_slot_q <= 3'd0;
      disp_unpin_copy_q <= 1'b0;
    end else begin
      disp_free_tag_q <= disp_free_tag;
      disp_tag_free_q <= !(&disp_tag_busy_q);

      for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
        if (disp_decide && disp_free_tag_q == tag[TAG_W-1:0]) begin
          disp_tag_busy_q[tag] <= 1'b1;
          disp_tag_queue_q[3*tag+:3] <= disp_sel;
          disp_tag_abort_q[tag] <= regs_q_abort[disp_sel];
          disp_tag_squash_q[tag] <= regs_q_reset[disp_sel];
          disp_tag_pinned_q[tag] <= 1'b0;
        end else begin
          if (wr_release_valid && wr_release_tag == tag[TAG_W-1:0]) begin
            disp_tag_busy_q[tag]   <= 1'b0;
            disp_tag_pinned_q[tag] <= 1'b0;
          end
          if (disp_tag_busy_q[tag] && regs_q_abort[disp_tag_queue_q[3*tag+:3]]) begin
            disp_tag_abort_q[tag] <= 1'b1;
          end
          if (disp_tag_busy_q[tag] && regs_q_reset[disp_tag_queue_q[3*tag+:3]]) begin
            disp_tag_squash_q[tag] <= 1'b1;
          end
          if (disp_new_bind && disp_head_tag == tag[TAG_W-1:0]) begin
            disp_tag_pinned_q[tag] <= 1'b1;
            disp_tag_slot_q[3*tag+:3] <= disp_head_slot;
            disp_tag_copy_q[tag] <= prof_slot_copy[disp_head_slot];
          end
        end
      end

      // hand-backs of every engine are taken in the cycle they are offered
      for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
        if (disp_ret_load && disp_back_tag == tag[TAG_W-1:0]) begin
          disp_tag_back_q[tag] <= 1'b0;
        end
        for (source = 0; source < NUM_ENGINES; source = source + 1) begin
          if (eng_handback_valid[source] && eng_handback_tag[5*source+:5] == tag[TAG_W-1:0]) begin
            disp_tag_back_q[tag] <= 1'b1;
          end
        end
      end

      disp_unpin_valid_q <= wr_release_valid && disp_tag_pinned_q[wr_release_tag];
      if (wr_release_valid) begin
        disp_unpin_slot_q <= disp_tag_slot_q[3*wr_release_tag+:3];
        disp_unpin_copy_q <= disp_tag_copy_q[wr_release_tag];
      end
    end
  end

  // engines stop the jobs of aborted and reset queues wherever they hold them
  reg [NUM_TAGS-1:0] disp_tag_kill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_tag_kill_q <= {NUM_TAGS{1'b0}};
    end else begin
      disp_tag_kill_q <= disp_tag_busy_q & (disp_tag_abort_q | disp_tag_squash_q);
    end
  end

  assign disp_tag_kill = disp_tag_kill_q;

  assign disp_unpin_valid = disp_unpin_valid_q;
  assign disp_unpin_slot = disp_unpin_slot_q;
  assign disp_unpin_copy = disp_unpin_copy_q;

endmodule
