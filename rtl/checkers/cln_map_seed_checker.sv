module cln_map_seed_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        map_seed_start_valid,
    input logic        seed_start_ready,
    input logic [63:0] map_seed_addr,
    input logic [15:0] map_seed_len,
    input logic        map_seed_enc,
    input logic [ 1:0] map_seed_off,
    input logic [ 4:0] map_seed_k,
    input logic [ 5:0] map_seed_w,
    input logic        map_seed_cancel,
    input logic        seed_rdma_req_valid,
    input logic        rdma_req_ready,
    input logic [63:0] seed_rdma_req_addr,
    input logic [19:0] seed_rdma_req_len,
    input logic        rdma_rsp_valid,
    input logic        seed_rdma_rsp_ready,
    input logic        rdma_rsp_last,
    input logic        seed_min_valid,
    input logic        look_min_ready,
    input logic [55:0] seed_min_hash,
    input logic [15:0] seed_min_pos,
    input logic        seed_min_strand,
    input logic        seed_min_end,
    input logic        seed_min_error,
    input logic [15:0] seed_min_count,
    input logic        seed_busy_q,
    input logic        seed_stop_q,
    input logic        fetch_issue,
    input logic [ 3:0] fetch_reserved_q,
    input logic [ 2:0] fetch_open_q,
    input logic        rsp_take,
    input logic        beat_in_ready,
    input logic [ 3:0] beat_count,
    input logic        out_push,
    input logic        out_in_ready,
    input logic [ 5:0] out_count,
    input logic [ 5:0] out_held_q
);

  localparam int CHUNK_BYTES = 128;

  logic min_take;
  logic min_stall;

  assign min_take  = seed_min_valid && look_min_ready;
  assign min_stall = seed_min_valid && !look_min_ready;

  // minimizers of the current read as they leave
  logic [15:0] taken_q;
  logic        taken_any_q;
  logic [15:0] taken_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q     <= '0;
      taken_any_q <= 1'b0;
      taken_pos_q <= '0;
    end else if (map_seed_start_valid && seed_start_ready) begin
      taken_q     <= '0;
      taken_any_q <= 1'b0;
    end else if (min_take && !seed_min_end) begin
      taken_q     <= taken_q + 16'd1;
      taken_any_q <= 1'b1;
      taken_pos_q <= seed_min_pos;
    end
  end

  // start and end
  start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_seed_start_valid && !seed_start_ready |=>
      map_seed_start_valid && $stable(
      {map_seed_addr, map_seed_len, map_seed_enc, map_seed_off, map_seed_k, map_seed_w}
  ));

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seed_start_ready == !seed_busy_q);

  beats_in_a_read :
  assert property (@(posedge clk) disable iff (!rst_n) seed_min_valid |-> seed_busy_q);

  end_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_min_valid && seed_min_end |-> fetch_open_q == 3'd0 && !seed_rdma_req_valid);

  end_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_min_valid && seed_min_end |-> seed_min_count == taken_q);

  positions_increase :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_min_valid && !seed_min_end && taken_any_q |-> seed_min_pos > taken_pos_q);

  // request handshake
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_rdma_req_valid && !rdma_req_ready |=>
      seed_rdma_req_valid && $stable(
      seed_rdma_req_addr
  ) && $stable(
      seed_rdma_req_len
  ));

  request_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_rdma_req_valid |-> seed_rdma_req_len != 20'd0 && seed_rdma_req_len <= 20'(CHUNK_BYTES));

  no_request_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_issue |-> !seed_stop_q && !map_seed_cancel);

  // every beat is taken at once, into room reserved by its request
  response_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> seed_rdma_rsp_ready);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdma_rsp_valid && seed_rdma_rsp_ready |-> fetch_open_q != 3'd0);

  response_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> beat_in_ready);

  beats_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(beat_count) <= fetch_reserved_q);

  reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_open_q <= 3'd3 && !(rdma_rsp_valid && seed_rdma_rsp_ready && rdma_rsp_last && fetch_open_q == 3'd0));

  // the output queue has room for every item in the pipeline
  output_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);

  output_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= out_held_q && out_held_q <= 6'd32);

  // minimizer handshake
  minimizer_held :
  assert property (@(posedge clk) disable iff (!rst_n) min_stall |=> seed_min_valid && $stable(
      seed_min_end
  ) && $stable(
      seed_min_hash
  ) && $stable(
      seed_min_pos
  ) && $stable(
      seed_min_strand
  ) && $stable(
      seed_min_error
  ) && $stable(
      seed_min_count
  ));

endmodule
