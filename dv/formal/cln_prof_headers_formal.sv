module cln_prof_headers_formal #(
    parameter int NUM_CELLS = 64
) (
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

  localparam int SLOTS = 8;
  localparam int COPIES = 16;
  localparam int TAGS = 32;
  localparam int WIDTH_LSB = 16;
  localparam int TWO_PIECE_BIT = 25;
  localparam int SECOND_LSB = 112;
  localparam int HEADER_W = 128;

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
      .NUM_CELLS  (NUM_CELLS)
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

  function automatic logic width_ok(input logic [7:0] width);
    return width >= 8'd1 && 32'(width) <= NUM_CELLS;
  endfunction

  function automatic logic [15:0] slot_gen(input logic [2:0] slot);
    return prof_slot_gen[16*slot+:16];
  endfunction

  function automatic logic second_ok(input logic [HEADER_W-1:0] header);
    return header[TWO_PIECE_BIT] || header[SECOND_LSB+:16] == 16'd0;
  endfunction

  function automatic logic [8:0] gap_sum(input logic [7:0] open, input logic [7:0] extend);
    return {1'b0, open} + {1'b0, extend};
  endfunction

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

  // pins held per copy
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

  // the dispatcher pins only slots that hold a profile, releases only pins it holds, and pins a copy at
  // most once per tag
  always_comb begin
    if (rst_n && disp_unpin_valid) assume (held_q[unpin_copy] != 7'd0);
    if (rst_n && disp_pin_valid) begin
      assume (slot_gen(disp_pin_slot) != 16'd0);
      assume (held_q[pin_copy] - 7'(disp_unpin_valid && unpin_copy == pin_copy) < 7'(TAGS));
    end
  end

  // table reads, three cycles from the grant to the response, and header reads of a pinned copy
  logic       grant;
  logic [3:0] grant_copy;
  logic       grant_header;
  logic [1:0] granted_q     [3];
  logic [2:0] pinned_read_q;
  logic [2:0] header_read_q;
  logic [3:0] read_copy_q   [3];

  always_comb begin
    grant = 1'b0;
    grant_copy = '0;
    grant_header = 1'b0;
    for (int engine = 0; engine < 2; engine++) begin
      if (eng_tbl_req_valid[engine] && prof_tbl_req_ready[engine]) begin
        grant = 1'b1;
        grant_copy = {eng_tbl_req_slot[3*engine+:3], eng_tbl_req_copy[engine]};
        grant_header = eng_tbl_req_row[6*engine+5];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q     <= '{default: '0};
      pinned_read_q <= '0;
      header_read_q <= '0;
      read_copy_q   <= '{default: '0};
    end else begin
      granted_q     <= '{eng_tbl_req_valid & prof_tbl_req_ready, granted_q[0], granted_q[1]};
      pinned_read_q <= {pinned_read_q[1:0], grant && grant_header && held_q[grant_copy] != 7'd0};
      header_read_q <= {header_read_q[1:0], grant && grant_header};
      read_copy_q   <= '{grant_copy, read_copy_q[0], read_copy_q[1]};
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((eng_tbl_req_valid & prof_tbl_req_ready) != 2'b11);
      assert (prof_tbl_rsp_valid == granted_q[2]);
      assert (u_prof.rd_valid_q == (granted_q[0] != 2'd0));
      if (u_prof.rd_valid_q) assert (u_prof.rd_engine_q == granted_q[0]);
      assert (u_prof.out_valid_q == (granted_q[1] != 2'd0));
      if (u_prof.out_valid_q) assert (u_prof.out_engine_q == granted_q[1]);
    end
    if (rst_n && pinned_read_q[2]) begin
      assert (prof_tbl_rsp_valid != 2'd0);
      assert (width_ok(prof_tbl_rsp_data[WIDTH_LSB+:8]));
    end
  end

  // a slot that holds a profile keeps one
  logic [SLOTS-1:0] loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_gen(3'(slot)) != 16'd0) loaded_q[slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (loaded_q[slot]) assert (slot_gen(3'(slot)) != 16'd0);
      end
    end
  end

  // header beat of the running commit
  logic header_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_seen_q <= 1'b0;
    end else if (u_prof.cmd_start) begin
      header_seen_q <= 1'b0;
    end else if (u_prof.beat_header) begin
      header_seen_q <= 1'b1;
    end
  end

  // pins, commit and header invariants
  logic [3:0] shadow_copy;
  logic [2:0] state;

  assign shadow_copy = {u_prof.commit_slot_q, !prof_slot_copy[u_prof.commit_slot_q]};
  assign state = u_prof.commit_state_q;

  always_comb begin
    if (rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        assert (7'(u_prof.pin_count_q[copy]) == held_q[copy]);
        assert (held_q[copy] <= 7'(TAGS));
        if (held_q[copy] != 7'd0) assert (width_ok(u_prof.copy_hdr_q[copy][WIDTH_LSB+:8]));
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_gen(3'(slot)) != 16'd0) begin
          assert (width_ok(u_prof.copy_hdr_q[{3'(slot), prof_slot_copy[slot]}][WIDTH_LSB+:8]));
        end
      end
      assert (state <= 3'd5);
      if (prof_busy) begin
        assert (u_prof.commit_copy_q == shadow_copy);
        assert (u_prof.commit_gen_q != 16'd0);
        assert (held_q[u_prof.commit_copy_q] == 7'd0);
      end
      if (state != 3'd2) assert (u_prof.rx_index_q == 6'd0);
      if (u_prof.beat_valid_q) assert (state == 3'd2 || state == 3'd3);
      if (state == 3'd2 && u_prof.rx_index_q != 6'd0) assert (header_seen_q || u_prof.beat_header);
      if (state == 3'd3) assert (header_seen_q || u_prof.beat_header);
      if (state == 3'd4 || state == 3'd5) assert (header_seen_q);
      if (prof_busy && header_seen_q) begin
        assert (u_prof.hdr_width_ok_q ==
                width_ok(u_prof.copy_hdr_q[u_prof.commit_copy_q][WIDTH_LSB+:8]));
      end
      if (pinned_read_q[0]) begin
        assert (u_prof.rd_valid_q && u_prof.rd_row_q[5]);
        assert (width_ok(u_prof.copy_hdr_q[u_prof.rd_copy_q][WIDTH_LSB+:8]));
      end
      if (pinned_read_q[1]) begin
        assert (u_prof.out_valid_q && u_prof.out_header_q);
        assert (width_ok(u_prof.out_hdr_q[WIDTH_LSB+:8]));
      end
    end
  end

  // last-beat marks from the beat register to the end of the row tree
  logic [5:0] last_marks;

  assign last_marks = {
    u_prof.g_tree[4].last_q,
    u_prof.g_tree[3].last_q,
    u_prof.g_tree[2].last_q,
    u_prof.g_tree[1].last_q,
    u_prof.g_tree[0].last_q,
    u_prof.beat_last_q
  };

  // gap term of the range check
  logic [8:0] gap_first;
  logic [8:0] gap_second;
  logic [8:0] gap_larger;

  assign gap_first = gap_sum(u_prof.hdr_open_q, u_prof.hdr_extend_q);
  assign gap_second = u_prof.hdr_two_piece_q ? gap_sum(
      u_prof.hdr_open2_q, u_prof.hdr_extend2_q
  ) : 9'd0;
  assign gap_larger = (gap_second > gap_first) ? gap_second : gap_first;

  // second gap piece in the copies and the header rows, and the gap term
  always_comb begin
    if (rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        assert (second_ok({u_prof.copy_second_q[copy], u_prof.copy_smax_q[copy],
                           u_prof.copy_hdr_q[copy]}));
      end
      if (prof_busy && header_seen_q) begin
        assert (u_prof.copy_hdr_q[u_prof.commit_copy_q][TWO_PIECE_BIT] == u_prof.hdr_two_piece_q);
        assert (u_prof.copy_second_q[u_prof.commit_copy_q] ==
                (u_prof.hdr_two_piece_q ? {u_prof.hdr_extend2_q, u_prof.hdr_open2_q} : 16'd0));
      end
      if (state == 3'd3) begin
        assert (last_marks != 6'd0 && (last_marks & (last_marks - 6'd1)) == 6'd0);
        if (u_prof.beat_valid_q) assert (u_prof.beat_last_q);
      end else begin
        assert (last_marks == 6'd0);
      end
      if (state == 3'd4 || state == 3'd5) begin
        assert (u_prof.gap_first_q == gap_first);
        assert (u_prof.gap_second_q == gap_second);
      end
      if (state == 3'd5) begin
        assert (u_prof.range_gap_q == {gap_larger, 2'b00});
        if (!u_prof.hdr_two_piece_q) assert (u_prof.range_gap_q == {gap_first, 2'b00});
      end
      if (header_read_q[0]) assert (u_prof.rd_valid_q && u_prof.rd_row_q[5]);
      if (header_read_q[1]) begin
        assert (u_prof.out_valid_q && u_prof.out_header_q);
        assert (second_ok(u_prof.out_hdr_q));
      end
      if (header_read_q[2]) begin
        assert (second_ok(prof_tbl_rsp_data[HEADER_W-1:0]));
        assert (prof_tbl_rsp_data[255:HEADER_W] == '0);
      end
    end
  end

  // reachable cases, a commit refused for its width, a pinned header read while its slot commits again, a
  // commit whose second piece sets the gap term, and a header row that carries a second piece
  always_comb begin
    if (rst_n) begin
      cover (u_prof.commit_end && !u_prof.commit_error_q && !u_prof.hdr_width_ok_q);
      cover (pinned_read_q[2] && prof_busy && u_prof.commit_slot_q == read_copy_q[2][3:1]);
      cover (u_prof.commit_end && u_prof.hdr_two_piece_q && u_prof.gap_second_q > u_prof.gap_first_q);
      cover (header_read_q[2] && prof_tbl_rsp_data[SECOND_LSB+:16] != 16'd0);
    end
  end

endmodule
