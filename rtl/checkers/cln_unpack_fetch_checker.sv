module cln_unpack_fetch_checker #(
    parameter int SLOTS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         init_valid,
    input logic                         init_ctx,
    input logic [                 63:0] init_qaddr,
    input logic [                 63:0] init_taddr,
    input logic [                  8:0] init_q_first_chunk,
    input logic [                  8:0] init_t_first_chunk,
    input logic [                 16:0] init_q_last_byte,
    input logic [                 16:0] init_t_last_byte,
    input logic                         init_q_empty,
    input logic                         init_t_empty,
    input logic                         init_q_reverse,
    input logic                         q_win_free,
    input logic                         q_win_alloc,
    input logic                         t_win_free,
    input logic                         t_win_alloc,
    input logic                         qs_req_take,
    input logic                         ts_req_take,
    input logic                         eng_rdma_req_valid,
    input logic                         rdma_req_ready,
    input logic [                 63:0] eng_rdma_req_addr,
    input logic [                 19:0] eng_rdma_req_len,
    input logic                         rdma_rsp_valid,
    input logic                         eng_rdma_rsp_ready,
    input logic                         rdma_rsp_last,
    input logic                         issue,
    input logic [                  1:0] issue_index,
    input logic [                  8:0] issued_q          [0:3],
    input logic                         run_ctx,
    input logic                         q_ok,
    input logic                         t_ok,
    input logic                         q_ctx,
    input logic                         t_ctx,
    input logic                         book_ready,
    input logic                         book_valid,
    input logic [$clog2(2*SLOTS+5)-1:0] book_count
);

  localparam int STREAMS = 4;

  // chunks of every stream, counted from its start address
  logic [       63:0] base_q      [STREAMS];
  logic [        8:0] count_q     [STREAMS];
  logic [        8:0] final_q     [STREAMS];
  logic [        8:0] tail_q      [STREAMS];
  logic [STREAMS-1:0] reverse_q;
  logic [STREAMS-1:0] short_top_q;
  logic [STREAMS-1:0] ended_q;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic [63:0] start;
    logic [ 8:0] first;
    logic [16:0] last;
    logic        empty;
    logic        reverse;

    assign start   = stream[0] ? init_taddr : init_qaddr;
    assign first   = stream[0] ? init_t_first_chunk : init_q_first_chunk;
    assign last    = stream[0] ? init_t_last_byte : init_q_last_byte;
    assign empty   = stream[0] ? init_t_empty : init_q_empty;
    assign reverse = !stream[0] && init_q_reverse;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[stream]     <= '0;
        ended_q[stream]     <= 1'b1;
        base_q[stream]      <= '0;
        final_q[stream]     <= '0;
        tail_q[stream]      <= '0;
        reverse_q[stream]   <= 1'b0;
        short_top_q[stream] <= 1'b0;
      end else if (init_valid && init_ctx == stream[1]) begin
        count_q[stream]     <= '0;
        ended_q[stream]     <= empty;
        base_q[stream]      <= start + {47'd0, first, 8'd0};
        final_q[stream]     <= reverse ? first : last[16:8] - first;
        tail_q[stream]      <= 9'(last[7:0]) + 9'd1;
        reverse_q[stream]   <= reverse;
        short_top_q[stream] <= first == last[16:8];
      end else if (issue && issue_index == 2'(stream)) begin
        count_q[stream] <= count_q[stream] + 9'd1;
        if (count_q[stream] == final_q[stream]) ended_q[stream] <= 1'b1;
      end
    end

    chunks_counted :
    assert property (@(posedge clk) disable iff (!rst_n) issued_q[stream] == count_q[stream]);
  end

  // the chunk that the next issue must ask for
  logic [63:0] want_addr;
  logic [19:0] want_len;
  logic        want_short;

  always_comb begin
    want_addr = reverse_q[issue_index] ? base_q[issue_index] - {47'd0, count_q[issue_index], 8'd0} :
        base_q[issue_index] + {47'd0, count_q[issue_index], 8'd0};
    want_short = reverse_q[issue_index] ? count_q[issue_index] == 9'd0 && short_top_q[issue_index] :
        count_q[issue_index] == final_q[issue_index];
    want_len = want_short ? 20'(tail_q[issue_index]) : 20'd256;
  end

  // start band reads share the request port, so only a request loaded by a chunk issue is compared
  logic [63:0] sent_addr_q;
  logic [19:0] sent_len_q;
  logic        sent_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_addr_q  <= '0;
      sent_len_q   <= '0;
      sent_chunk_q <= 1'b0;
    end else if (issue) begin
      sent_addr_q  <= want_addr;
      sent_len_q   <= want_len;
      sent_chunk_q <= 1'b1;
    end else if (qs_req_take || ts_req_take) begin
      sent_chunk_q <= 1'b0;
    end
  end

  // reads accepted by the read DMA and still without their last beat
  logic [5:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 6'(eng_rdma_req_valid && rdma_req_ready) -
          6'(rdma_rsp_valid && eng_rdma_rsp_ready && rdma_rsp_last);
    end
  end

  // chunk order and placement
  chunk_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !ended_q[issue_index]);

  chunk_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_rdma_req_valid && sent_chunk_q |-> eng_rdma_req_addr == sent_addr_q &&
      eng_rdma_req_len == sent_len_q);

  // request handshake
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_rdma_req_valid && !rdma_req_ready |=>
      eng_rdma_req_valid && $stable(
      eng_rdma_req_addr
  ) && $stable(
      eng_rdma_req_len
  ));

  request_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_rdma_req_valid |-> eng_rdma_req_len != 20'd0 && eng_rdma_req_len <= 20'd256);

  // the running job reads first, and a job behind it reads its start band only
  running_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_index[1] != run_ctx |-> !(q_ok && q_ctx == run_ctx) && !(t_ok && t_ctx == run_ctx));

  start_band_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_index[1] != run_ctx |-> issued_q[issue_index] < 9'd2);

  // every beat is taken at once, so a lane never holds a reorder-buffer slot
  response_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> eng_rdma_rsp_ready);

  // every chunk takes a free slot of its own stream's window
  window_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> q_win_alloc != t_win_alloc && (!q_win_alloc || q_win_free && !issue_index[0]) &&
      (!t_win_alloc || t_win_free && issue_index[0]));

  // bookkeeping
  reads_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q + 6'(eng_rdma_req_valid) == 6'(book_count));

  issue_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> book_ready);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdma_rsp_valid && eng_rdma_rsp_ready |-> book_valid);

  // every chunk slot of both windows and both slots of each start band window
  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) book_count <= ($clog2(
      2 * SLOTS + 5
  ))'(2 * SLOTS + 4));

endmodule
