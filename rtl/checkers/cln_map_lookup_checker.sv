module cln_map_lookup_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        map_look_start_valid,
    input logic        look_start_ready,
    input logic [63:0] map_look_bucket_addr,
    input logic [63:0] map_look_pos_addr,
    input logic [ 4:0] map_look_bits,
    input logic [15:0] map_look_repeat,
    input logic [31:0] map_look_reflen,
    input logic [15:0] map_look_qlen,
    input logic [ 4:0] map_look_k,
    input logic        map_look_cancel,
    input logic        seed_min_valid,
    input logic        look_min_ready,
    input logic        look_bkt_rdma_req_valid,
    input logic        rdma_bkt_req_ready,
    input logic [63:0] look_bkt_rdma_req_addr,
    input logic [19:0] look_bkt_rdma_req_len,
    input logic        look_pos_rdma_req_valid,
    input logic        rdma_pos_req_ready,
    input logic [63:0] look_pos_rdma_req_addr,
    input logic [19:0] look_pos_rdma_req_len,
    input logic        rdma_bkt_rsp_last,
    input logic        rdma_pos_rsp_last,
    input logic [ 4:0] look_flight_q,
    input logic [ 4:0] look_bkt_flight_q,
    input logic        look_anc_wr_en,
    input logic [11:0] look_anc_wr_addr,
    input logic [63:0] look_anc_wr_data,
    input logic        look_done_valid,
    input logic        map_look_done_ready,
    input logic [12:0] look_done_anchors,
    input logic        look_done_truncated,
    input logic [15:0] look_done_minimizers,
    input logic        look_done_index_error,
    input logic        look_done_seq_error,
    input logic        look_busy_q,
    input logic        look_stop_q,
    input logic        look_end_q,
    input logic        look_idle,
    input logic        bkt_load,
    input logic        bkt_take,
    input logic        bkt_push,
    input logic        bkt_book_ready,
    input logic        bkt_head_valid,
    input logic [ 4:0] bkt_open,
    input logic        be_valid_q,
    input logic        prq_push,
    input logic        prq_in_ready,
    input logic [ 2:0] prq_count,
    input logic        pos_load,
    input logic        pos_take,
    input logic        pos_push,
    input logic        pos_book_ready,
    input logic        pos_head_valid,
    input logic [ 4:0] pos_open,
    input logic        pb_valid_q,
    input logic        pc_valid_q,
    input logic [ 2:0] pos_held_q,
    input logic        hq_push,
    input logic        hq_in_ready,
    input logic [ 2:0] hq_count
);

  localparam int BURSTS = 16;
  localparam int BKT_BURSTS = 12;
  localparam int ANCHORS = 4096;
  localparam int HIT_W = 49;

  // anchors written in the current lookup
  logic [12:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (map_look_start_valid && look_start_ready) begin
      written_q <= '0;
    end else if (look_anc_wr_en) begin
      written_q <= written_q + 13'd1;
    end
  end

  // start, intake and end
  start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_look_start_valid && !look_start_ready |=>
      map_look_start_valid && $stable(
      {map_look_bucket_addr, map_look_pos_addr, map_look_bits, map_look_repeat, map_look_reflen, map_look_qlen,
       map_look_k}
  ));

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) look_start_ready == !look_busy_q);

  intake_in_a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) seed_min_valid && look_min_ready |-> look_busy_q);

  done_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) look_done_valid |-> look_end_q && look_idle);

  done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_done_valid && !map_look_done_ready |=>
      look_done_valid && $stable(
      look_done_anchors
  ) && $stable(
      look_done_truncated
  ) && $stable(
      look_done_minimizers
  ) && $stable(
      look_done_index_error
  ) && $stable(
      look_done_seq_error
  ));

  done_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_done_valid |-> look_done_anchors == written_q && (!look_done_truncated || written_q == 13'(ANCHORS)));

  // anchor writes in hit order, never after a cancel or above the limit
  anchor_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_anc_wr_en |-> look_busy_q && written_q < 13'(ANCHORS) && look_anc_wr_addr == written_q[11:0]);

  anchor_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_anc_wr_en |-> look_anc_wr_data[63:HIT_W] == '0);

  no_write_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_busy_q && (map_look_cancel || look_stop_q) |=> !look_anc_wr_en);

  // request handshakes
  bucket_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_bkt_rdma_req_valid && !rdma_bkt_req_ready |=>
      look_bkt_rdma_req_valid && $stable(
      look_bkt_rdma_req_addr
  ) && $stable(
      look_bkt_rdma_req_len
  ));

  bucket_request_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_bkt_rdma_req_valid |-> look_bkt_rdma_req_len == 20'd8);

  position_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_pos_rdma_req_valid && !rdma_pos_req_ready |=>
      look_pos_rdma_req_valid && $stable(
      look_pos_rdma_req_addr
  ) && $stable(
      look_pos_rdma_req_len
  ));

  position_request_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_pos_rdma_req_valid |-> look_pos_rdma_req_len != 20'd0 && look_pos_rdma_req_len[2:0] == 3'd0);

  no_request_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_load || pos_load |-> !look_stop_q && !map_look_cancel);

  // reads in flight and the room for their responses
  bucket_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bkt_open) <= BURSTS && (!bkt_push || bkt_book_ready));

  position_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pos_open) <= BURSTS && (!pos_push || pos_book_ready));

  // bursts of both clients from the request handshake to the last beat, as the read DMA splits them at lines
  function automatic int lines(input logic [63:0] addr, input logic [19:0] len);
    return int'((21'(addr[6:0]) + 21'(len) - 21'd1) >> 7) + 1;
  endfunction

  wire bkt_req = look_bkt_rdma_req_valid && rdma_bkt_req_ready;
  wire pos_req = look_pos_rdma_req_valid && rdma_pos_req_ready;
  logic [1:0] bkt_cost_q[BURSTS];
  logic [3:0] bkt_wr_q;
  logic [3:0] bkt_rd_q;
  logic [1:0] pos_cost_q[BURSTS];
  logic [3:0] pos_wr_q;
  logic [3:0] pos_rd_q;
  int bkt_bursts_q;
  int pos_bursts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bkt_wr_q     <= '0;
      bkt_rd_q     <= '0;
      pos_wr_q     <= '0;
      pos_rd_q     <= '0;
      bkt_bursts_q <= 0;
      pos_bursts_q <= 0;
    end else begin
      if (bkt_req) begin
        bkt_cost_q[bkt_wr_q] <= 2'(lines(look_bkt_rdma_req_addr, look_bkt_rdma_req_len));
        bkt_wr_q <= bkt_wr_q + 4'd1;
      end
      if (bkt_take && rdma_bkt_rsp_last) bkt_rd_q <= bkt_rd_q + 4'd1;
      if (pos_req) begin
        pos_cost_q[pos_wr_q] <= 2'(lines(look_pos_rdma_req_addr, look_pos_rdma_req_len));
        pos_wr_q <= pos_wr_q + 4'd1;
      end
      if (pos_take && rdma_pos_rsp_last) pos_rd_q <= pos_rd_q + 4'd1;
      bkt_bursts_q <= bkt_bursts_q + (bkt_req ? lines(
          look_bkt_rdma_req_addr, look_bkt_rdma_req_len
      ) : 0) - (bkt_take && rdma_bkt_rsp_last ? int'(bkt_cost_q[bkt_rd_q]) : 0);
      pos_bursts_q <= pos_bursts_q + (pos_req ? lines(
          look_pos_rdma_req_addr, look_pos_rdma_req_len
      ) : 0) - (pos_take && rdma_pos_rsp_last ? int'(pos_cost_q[pos_rd_q]) : 0);
    end
  end

  // a piece of a position read holds at most 16 entries
  position_piece :
  assert property (@(posedge clk) disable iff (!rst_n) pos_req |->
      look_pos_rdma_req_len <= 20'd128 && lines(
      look_pos_rdma_req_addr, look_pos_rdma_req_len
  ) <= 2);

  bursts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_bursts_q + pos_bursts_q <= BURSTS && bkt_bursts_q <= BKT_BURSTS);

  bursts_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(look_flight_q) >= bkt_bursts_q + pos_bursts_q && int'(look_bkt_flight_q) >= bkt_bursts_q &&
      int'(look_flight_q) <= BURSTS && int'(look_bkt_flight_q) <= BKT_BURSTS);

  bursts_idle :
  assert property (@(posedge clk) disable iff (!rst_n) look_done_valid |-> look_flight_q == 5'd0);

  bursts_full :
  cover property (@(posedge clk) disable iff (!rst_n) bkt_bursts_q + pos_bursts_q == BURSTS && pos_bursts_q > 0);

  bucket_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bkt_take |-> bkt_head_valid);

  position_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pos_take |-> pos_head_valid);

  bucket_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(prq_count) + int'(be_valid_q) <= 4 && (!prq_push || prq_in_ready));

  position_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pos_held_q) == int'(pb_valid_q) + int'(pc_valid_q) + int'(hq_count) && pos_held_q <= 3'd4 &&
      (!hq_push || hq_in_ready));

endmodule
