module cln_disp_arb (
    input wire clk,
    input wire rst_n,

    // queue configuration
    input wire [  7:0] regs_q_enable,
    input wire [  7:0] regs_q_drain,
    input wire [ 63:0] regs_q_weight,
    input wire [  7:0] regs_q_abort,
    input wire [  7:0] regs_q_reset,
    input wire [511:0] regs_sq_base,
    input wire [ 31:0] regs_sq_size,
    input wire [ 31:0] regs_cq_size,
    input wire [127:0] regs_sq_tail,
    input wire [127:0] regs_cq_head,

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
    output wire        disp_rdma_req_valid,
    input  wire        rdma_req_ready,
    output wire [63:0] disp_rdma_req_addr,
    output wire [19:0] disp_rdma_req_len,
    input  wire        disp_rsp_done,
    input  wire        disp_drop,
    output wire [ 7:0] disp_q_held,
    input  wire        disp_map_full,

    // fetch decisions and their order
    input  wire        disp_tag_free_q,
    input  wire [ 4:0] disp_free_tag_q,
    output wire        disp_decide,
    output wire [ 2:0] disp_sel,
    output wire [ 2:0] disp_meta_queue,
    output wire [15:0] disp_meta_sqidx,
    output wire [ 4:0] disp_meta_tag,

    // releases
    input wire       wr_release_valid,
    input wire [2:0] disp_rel_queue
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_QUEUES = CLN_NUM_QUEUES;
  localparam TAG_W = CLN_TAG_W;
  localparam REQ_DEPTH = 4;
  localparam FETCH_DEPTH = 16;
  localparam META_W = CLN_QUEUE_W + CLN_RING_IDX_W + TAG_W;
  localparam [19:0] DESC_LEN = CLN_DESC_BYTES;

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
  reg [7:0] disp_held_q;
  reg [39:0] disp_fetching_q;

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
  wire [META_W-1:0] disp_meta_out;

  // fifo status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire disp_req_fifo_in_ready;
  wire [2:0] disp_req_fifo_count;
  wire [4:0] disp_meta_count;
  wire disp_meta_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire disp_req_take = disp_rdma_req_valid && rdma_req_ready;
  wire disp_can_decide = !disp_decide_q && disp_req_count_q < REQ_DEPTH && disp_meta_in_ready;
  assign disp_decide = disp_can_decide && disp_tag_free_q && |disp_elig_q;
  wire disp_ptr_elig = disp_elig_q[disp_ptr_q];
  assign disp_sel = disp_ptr_elig ? disp_ptr_q : next_queue(disp_elig_q, disp_ptr_q);
  wire [7:0] disp_sel_weight = regs_q_weight[8*disp_sel+:8];
  wire [8:0] disp_burst_next = disp_ptr_elig ? {1'b0, disp_burst_q} + 9'd1 : 9'd1;
  wire disp_burst_done = disp_burst_next >= {1'b0, disp_sel_weight} || disp_sel_weight == 8'd0;
  wire [127:0] disp_ring_head;
  wire [15:0] disp_sel_head = disp_ring_head[16*disp_sel+:16];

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
      wire disp_arrived = disp_rsp_done && disp_meta_out[META_W-1-:CLN_QUEUE_W] == queue;
      wire disp_copied = disp_arrived && !disp_drop;
      wire disp_dropped = disp_arrived && disp_drop;
      wire [4:0] disp_fetching = disp_fetching_q[5*queue+:5];
      wire disp_rewind = disp_held_q[queue] && !disp_map_full && disp_fetching == 5'd0 && !disp_add;

      // a size written while the queue is idle must not leave an index outside the ring
      assign disp_ring_head[16*queue+:16] = disp_head_q[16*queue+:16] & disp_sq_mask;

      assign disp_q_idle[queue] = disp_inflight == 6'd0 && !disp_elig_q[queue] &&
          !disp_abort_busy_q[queue] && !disp_reset_busy_q[queue] && !disp_held_q[queue];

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
          disp_held_q[queue] <= 1'b0;
          disp_fetching_q[5*queue+:5] <= 5'd0;
        end else begin
          disp_cq_used_q[16*queue+:16] <= (wr_cq_tail[16*queue+:16] - regs_cq_head[16*queue+:16]) &
              disp_cq_mask;
          disp_elig_q[queue] <= !disp_stopped && !disp_abort_reset && disp_sq_size_ok &&
              disp_cq_size_ok && disp_nonempty && disp_credit_ok && !disp_held_q[queue] &&
              !disp_dropped;

          // a dropped descriptor gives back its credit beside a release
          disp_inflight_q[6*queue+:6] <= disp_inflight + {5'd0, disp_add} - {5'd0, disp_sub} -
              {5'd0, disp_dropped};

          if (disp_add && !disp_arrived) begin
            disp_fetching_q[5*queue+:5] <= disp_fetching + 5'd1;
          end else if (disp_arrived && !disp_add) begin
            disp_fetching_q[5*queue+:5] <= disp_fetching - 5'd1;
          end

          // the queue is fetched again from its ring index once its reads are in and a map tag is free
          if (disp_dropped) begin
            disp_held_q[queue] <= 1'b1;
          end else if (disp_rewind || disp_reset_done_q[queue]) begin
            disp_held_q[queue] <= 1'b0;
          end

          // the visible head passes a descriptor only once its copy has arrived
          if (disp_reset_done_q[queue]) begin
            disp_head_q[16*queue+:16]   <= 16'd0;
            disp_copied_q[16*queue+:16] <= 16'd0;
          end else begin
            if (disp_rewind) begin
              disp_head_q[16*queue+:16] <= disp_copied_q[16*queue+:16];
            end else if (disp_add) begin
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
  assign disp_q_held = disp_held_q;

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

  assign {disp_meta_queue, disp_meta_sqidx, disp_meta_tag} = disp_meta_out;

endmodule
