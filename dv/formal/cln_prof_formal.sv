module cln_prof_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [ 63:0] regs_prof_addr,
    input logic         regs_prof_cmd_valid,
    input logic [  2:0] regs_prof_cmd_slot,
    input logic         disp_pin_valid,
    input logic [  2:0] disp_pin_slot,
    input logic         disp_unpin_valid,
    input logic [  2:0] disp_unpin_slot,
    input logic         disp_unpin_copy,
    input logic [  1:0] eng_tbl_req_valid,
    input logic [  5:0] eng_tbl_req_slot,
    input logic [  1:0] eng_tbl_req_copy,
    input logic [ 11:0] eng_tbl_req_row,
    input logic         rdma_req_ready,
    input logic         rdma_rsp_valid,
    input logic [255:0] rdma_rsp_data,
    input logic [  5:0] rdma_rsp_bytes,
    input logic         rdma_rsp_last,
    input logic         rdma_rsp_error
);

  localparam int COPIES = 16;
  localparam int TAGS = 32;

  logic         prof_busy;
  logic         prof_result_valid;
  logic [  3:0] prof_result_code;
  logic [  2:0] prof_result_slot;
  logic [ 15:0] prof_result_gen;
  logic [  7:0] prof_slot_committing;
  logic [ 95:0] prof_pins;
  logic [127:0] prof_slot_gen;
  logic [  7:0] prof_slot_copy;
  logic [  1:0] prof_tbl_req_ready;
  logic [  1:0] prof_tbl_rsp_valid;
  logic [255:0] prof_tbl_rsp_data;
  logic         prof_rdma_req_valid;
  logic [ 63:0] prof_rdma_req_addr;
  logic [ 19:0] prof_rdma_req_len;
  logic         prof_rdma_rsp_ready;

  cln_prof #(
      .NUM_ENGINES(2),
      .NUM_CELLS  (4)
  ) u_prof (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_prof_addr        (regs_prof_addr),
      .regs_prof_cmd_valid   (regs_prof_cmd_valid),
      .regs_prof_cmd_slot    (regs_prof_cmd_slot),
      .prof_busy             (prof_busy),
      .prof_result_valid     (prof_result_valid),
      .prof_result_code      (prof_result_code),
      .prof_result_slot      (prof_result_slot),
      .prof_result_gen       (prof_result_gen),
      .prof_slot_committing  (prof_slot_committing),
      .prof_pins             (prof_pins),
      .prof_slot_gen         (prof_slot_gen),
      .prof_slot_copy        (prof_slot_copy),
      .disp_pin_valid        (disp_pin_valid),
      .disp_pin_slot         (disp_pin_slot),
      .disp_unpin_valid      (disp_unpin_valid),
      .disp_unpin_slot       (disp_unpin_slot),
      .disp_unpin_copy       (disp_unpin_copy),
      .eng_tbl_req_valid     (eng_tbl_req_valid),
      .prof_tbl_req_ready    (prof_tbl_req_ready),
      .eng_tbl_req_slot      (eng_tbl_req_slot),
      .eng_tbl_req_copy      (eng_tbl_req_copy),
      .eng_tbl_req_row       (eng_tbl_req_row),
      .prof_tbl_rsp_valid    (prof_tbl_rsp_valid),
      .prof_tbl_rsp_data     (prof_tbl_rsp_data),
      .map_tbl_req_valid     (1'b0),
      .prof_map_tbl_req_ready(),
      .map_tbl_req_slot      (3'd0),
      .map_tbl_req_copy      (1'b0),
      .prof_map_tbl_rsp_valid(),
      .prof_rdma_req_valid   (prof_rdma_req_valid),
      .rdma_req_ready        (rdma_req_ready),
      .prof_rdma_req_addr    (prof_rdma_req_addr),
      .prof_rdma_req_len     (prof_rdma_req_len),
      .rdma_rsp_valid        (rdma_rsp_valid),
      .prof_rdma_rsp_ready   (prof_rdma_rsp_ready),
      .rdma_rsp_data         (rdma_rsp_data),
      .rdma_rsp_bytes        (rdma_rsp_bytes),
      .rdma_rsp_last         (rdma_rsp_last),
      .rdma_rsp_error        (rdma_rsp_error)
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

  // pins taken minus pins released, per copy
  logic [3:0] pin_copy;
  logic [3:0] unpin_copy;
  logic [6:0] held_q[COPIES];

  assign pin_copy   = {disp_pin_slot, prof_slot_copy[disp_pin_slot]};
  assign unpin_copy = {disp_unpin_slot, disp_unpin_copy};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) held_q[copy] <= '0;
    end else begin
      for (int copy = 0; copy < COPIES; copy++) begin
        held_q[copy] <= held_q[copy] + 7'(disp_pin_valid && pin_copy == copy) -
            7'(disp_unpin_valid && unpin_copy == copy);
      end
    end
  end

  // a job releases only a pin it holds, and a copy holds at most one pin per tag
  always_comb begin
    if (rst_n && disp_unpin_valid) assume (held_q[unpin_copy] != 7'd0);
    if (rst_n && disp_pin_valid) begin
      assume (held_q[pin_copy] - 7'(disp_unpin_valid && unpin_copy == pin_copy) < 7'(TAGS));
    end
  end

  // conservation and range
  generate
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      always_comb begin
        if (rst_n) begin
          assert (7'(u_prof.pin_count_q[copy]) == held_q[copy]);
          assert (held_q[copy] <= 7'(TAGS));
        end
      end
    end
  endgenerate

  always_comb begin
    if (rst_n && disp_unpin_valid) assert (u_prof.pin_count_q[unpin_copy] != 6'd0);
    if (rst_n && disp_pin_valid) assert (u_prof.pin_count_q[pin_copy] != 6'h3f);
  end

  // a commit swaps, and a pin arrives while another commit runs
  always_comb begin
    if (rst_n) begin
      cover (u_prof.commit_swap);
      cover (prof_busy && disp_pin_valid && u_prof.commit_swap);
    end
  end

  // the copy under commit is the shadow and holds no pin until the swap
  logic [3:0] shadow_copy;

  assign shadow_copy = {u_prof.commit_slot_q, !prof_slot_copy[u_prof.commit_slot_q]};

  always_comb begin
    if (rst_n && prof_busy) begin
      assert (u_prof.commit_copy_q == shadow_copy);
      assert (u_prof.pin_count_q[u_prof.commit_copy_q] == 6'd0);
    end
    if (rst_n && u_prof.commit_swap) assert (u_prof.pin_count_q[u_prof.commit_copy_q] == 6'd0);
    if (rst_n && prof_busy && disp_pin_valid) assert (pin_copy != u_prof.commit_copy_q);
  end

endmodule
