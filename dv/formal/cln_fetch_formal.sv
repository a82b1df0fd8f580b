module cln_fetch_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         init_valid,
    input logic         init_ctx,
    input logic [ 63:0] init_qaddr,
    input logic [ 63:0] init_taddr,
    input logic [  8:0] init_q_first_chunk,
    input logic [  8:0] init_t_first_chunk,
    input logic [ 16:0] init_q_last_byte,
    input logic [ 16:0] init_t_last_byte,
    input logic         init_q_empty,
    input logic         init_t_empty,
    input logic         init_q_reverse,
    input logic [  1:0] ctx_go,
    input logic [  1:0] ctx_wait,
    input logic         run_ctx,
    input logic         q_head_ctx,
    input logic         t_head_ctx,
    input logic         q_win_free,
    input logic [  1:0] q_win_slot,
    input logic         t_win_free,
    input logic [  1:0] t_win_slot,
    input logic         rdma_req_ready,
    input logic         rdma_rsp_valid,
    input logic [255:0] rdma_rsp_data,
    input logic [  5:0] rdma_rsp_bytes,
    input logic         rdma_rsp_last,
    input logic         rdma_rsp_error
);

  localparam int STREAMS = 4;

  logic [  8:0] head_q_issued;
  logic [  8:0] head_t_issued;
  logic         q_win_alloc;
  logic         t_win_alloc;
  logic         fetch_q_wr_valid;
  logic         fetch_t_wr_valid;
  logic [  1:0] fetch_wr_slot;
  logic [  2:0] fetch_wr_beat;
  logic [255:0] fetch_wr_data;
  logic         fetch_wr_error;
  logic         fetch_wr_last;
  logic         eng_rdma_req_valid;
  logic [ 63:0] eng_rdma_req_addr;
  logic [ 19:0] eng_rdma_req_len;
  logic         eng_rdma_rsp_ready;

  // the start band reads of the lane's start windows are left out, so their ports stay idle
  logic         qs_req_take;
  logic         ts_req_take;
  logic         fetch_qs_wr_valid;
  logic         fetch_ts_wr_valid;
  logic [  1:0] ctx_reads_q;

  always_comb begin
    if (rst_n) begin
      assert (!qs_req_take && !ts_req_take && !fetch_qs_wr_valid && !fetch_ts_wr_valid);
      for (int entry = 0; entry < 12; entry++) begin
        if (5'((entry >= u_fetch.u_book.fifo_rd_ptr) ? entry - u_fetch.u_book.fifo_rd_ptr :
                entry + 12 - u_fetch.u_book.fifo_rd_ptr) < 5'(u_fetch.book_count)) begin
          assert (!u_fetch.u_book.fifo_array[entry][3]);
        end
      end
    end
  end

  cln_unpack_fetch #(
      .SLOTS     (4),
      .SLOT_W    (2),
      .BEAT_SEL_W(3)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (init_valid),
      .init_ctx          (init_ctx),
      .init_qaddr        (init_qaddr),
      .init_taddr        (init_taddr),
      .init_q_first_chunk(init_q_first_chunk),
      .init_t_first_chunk(init_t_first_chunk),
      .init_q_last_byte  (init_q_last_byte),
      .init_t_last_byte  (init_t_last_byte),
      .init_q_empty      (init_q_empty),
      .init_t_empty      (init_t_empty),
      .init_q_reverse    (init_q_reverse),
      .ctx_go            (ctx_go),
      .ctx_wait          (ctx_wait),
      .run_ctx           (run_ctx),
      .q_head_ctx        (q_head_ctx),
      .t_head_ctx        (t_head_ctx),
      .head_q_issued     (head_q_issued),
      .head_t_issued     (head_t_issued),
      .q_win_free        (q_win_free),
      .q_win_slot        (q_win_slot),
      .q_win_alloc       (q_win_alloc),
      .t_win_free        (t_win_free),
      .t_win_slot        (t_win_slot),
      .t_win_alloc       (t_win_alloc),
      .qs_req_valid      (1'b0),
      .qs_req_addr       (64'd0),
      .qs_req_len        (7'd0),
      .qs_win_slot       (1'b0),
      .qs_req_take       (qs_req_take),
      .ts_req_valid      (1'b0),
      .ts_req_addr       (64'd0),
      .ts_req_len        (7'd0),
      .ts_win_slot       (1'b0),
      .ts_req_take       (ts_req_take),
      .qr_ptr_q          (1'b0),
      .tr_ptr_q          (1'b0),
      .ctx_reads_q       (ctx_reads_q),
      .fetch_q_wr_valid  (fetch_q_wr_valid),
      .fetch_t_wr_valid  (fetch_t_wr_valid),
      .fetch_qs_wr_valid (fetch_qs_wr_valid),
      .fetch_ts_wr_valid (fetch_ts_wr_valid),
      .fetch_wr_slot     (fetch_wr_slot),
      .fetch_wr_beat     (fetch_wr_beat),
      .fetch_wr_data     (fetch_wr_data),
      .fetch_wr_error    (fetch_wr_error),
      .fetch_wr_last     (fetch_wr_last),
      .eng_rdma_req_valid(eng_rdma_req_valid),
      .rdma_req_ready    (rdma_req_ready),
      .eng_rdma_req_addr (eng_rdma_req_addr),
      .eng_rdma_req_len  (eng_rdma_req_len),
      .rdma_rsp_valid    (rdma_rsp_valid),
      .eng_rdma_rsp_ready(eng_rdma_rsp_ready),
      .rdma_rsp_data     (rdma_rsp_data),
      .rdma_rsp_bytes    (rdma_rsp_bytes),
      .rdma_rsp_last     (rdma_rsp_last),
      .rdma_rsp_error    (rdma_rsp_error)
  );

  // one reset at the start
  logic init_q = 1'b1;
  logic run_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // responses only for accepted requests, in order, each ending with a last beat
  logic [4:0] open_q;
  logic       request_take;
  logic       chunk_end;

  assign request_take = eng_rdma_req_valid && rdma_req_ready;
  assign chunk_end = rdma_rsp_valid && eng_rdma_rsp_ready && rdma_rsp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + 5'(request_take) - 5'(chunk_end);
  end

  always_comb begin
    if (rst_n && rdma_rsp_valid) assume (open_q != 5'd0);
  end

  // chunks of every stream, counted from the start address
  logic [       63:0] base_q      [STREAMS];
  logic [        8:0] count_q     [STREAMS];
  logic [        8:0] final_q     [STREAMS];
  logic [        8:0] tail_q      [STREAMS];
  logic [STREAMS-1:0] reverse_q;
  logic [STREAMS-1:0] short_top_q;
  logic [STREAMS-1:0] ended_q;
  logic [        1:0] index;
  logic               issue;

  assign issue = u_fetch.issue;
  assign index = u_fetch.issue_index;

  generate
    for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
      logic [63:0] start;
      logic [ 8:0] first;
      logic [16:0] last;
      logic        empty;
      logic        reverse;

      assign start = stream[0] ? init_taddr : init_qaddr;
      assign first = stream[0] ? init_t_first_chunk : init_q_first_chunk;
      assign last = stream[0] ? init_t_last_byte : init_q_last_byte;
      assign empty = stream[0] ? init_t_empty : init_q_empty;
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
        end else if (issue && index == 2'(stream)) begin
          count_q[stream] <= count_q[stream] + 9'd1;
          if (count_q[stream] == final_q[stream]) ended_q[stream] <= 1'b1;
        end
      end

      always_comb begin
        if (rst_n) begin
          assert (u_fetch.issued_q[stream] == count_q[stream]);
          assert (u_fetch.done_q[stream] == ended_q[stream]);
          assert (u_fetch.reverse_q[stream] == reverse_q[stream]);
          if (!ended_q[stream]) begin
            assert (u_fetch.last_chunk_q[stream] == final_q[stream]);
            assert (count_q[stream] <= final_q[stream]);
            assert (9'(u_fetch.last_len_q[stream]) + 9'd1 == tail_q[stream]);
            assert (u_fetch.short_first_q[stream] == short_top_q[stream]);
            assert ({u_fetch.addr_hi_q[stream], u_fetch.addr_lo_q[stream]} == (reverse_q[stream] ?
                    base_q[stream] - {47'd0, count_q[stream], 8'd0} :
                    base_q[stream] + {47'd0, count_q[stream], 8'd0}));
          end
        end
      end
    end
  endgenerate

  // the request that the next issue must carry
  logic [63:0] want_addr;
  logic [19:0] want_len;
  logic        want_short;

  always_comb begin
    want_addr = reverse_q[index] ? base_q[index] - {47'd0, count_q[index], 8'd0} :
        base_q[index] + {47'd0, count_q[index], 8'd0};
    want_short = reverse_q[index] ? count_q[index] == 9'd0 && short_top_q[index] :
        count_q[index] == final_q[index];
    want_len = want_short ? 20'(tail_q[index]) : 20'd256;
  end

  logic [63:0] sent_addr_q;
  logic [19:0] sent_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_addr_q <= '0;
      sent_len_q  <= '0;
    end else if (issue) begin
      sent_addr_q <= want_addr;
      sent_len_q  <= want_len;
    end
  end

  // every chunk asked for once, in its place, and held until taken
  logic        held_q;
  logic [63:0] held_addr_q;
  logic [19:0] held_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      held_addr_q <= '0;
      held_len_q  <= '0;
    end else begin
      held_q      <= eng_rdma_req_valid && !rdma_req_ready;
      held_addr_q <= eng_rdma_req_addr;
      held_len_q  <= eng_rdma_req_len;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (held_q) begin
        assert (eng_rdma_req_valid && eng_rdma_req_addr == held_addr_q);
        assert (eng_rdma_req_len == held_len_q);
      end
      if (eng_rdma_req_valid) begin
        assert (eng_rdma_req_len != 20'd0 && eng_rdma_req_len <= 20'd256);
        assert (eng_rdma_req_addr == sent_addr_q && eng_rdma_req_len == sent_len_q);
      end
      if (issue) assert (!ended_q[index]);
    end
  end

  // the running job reads first, a job behind it reads its start band only, and every read has a slot
  always_comb begin
    if (rst_n && issue) begin
      if (index[1] != run_ctx) begin
        assert (!(u_fetch.q_ok && u_fetch.q_ctx == run_ctx) && !(u_fetch.t_ok && u_fetch.t_ctx == run_ctx));
        assert (count_q[index] < 9'd2);
      end
      assert (q_win_alloc != t_win_alloc);
      if (q_win_alloc) assert (q_win_free && !index[0]);
      if (t_win_alloc) assert (t_win_free && index[0]);
    end
  end

  // every beat is taken, and belongs to a chunk in flight
  always_comb begin
    if (rst_n) begin
      assert (eng_rdma_rsp_ready == run_q);
      if (rdma_rsp_valid && eng_rdma_rsp_ready) assert (u_fetch.book_valid);
      assert (u_fetch.book_count <= 4'd12);
      assert (6'(open_q) + 6'(eng_rdma_req_valid) == 6'(u_fetch.book_count));
      // the bookkeeping queue holds 12 entries, so its pointers wrap at 12
      assert (u_fetch.book_count == ((u_fetch.u_book.fifo_wr_ptr >= u_fetch.u_book.fifo_rd_ptr) ?
              4'(u_fetch.u_book.fifo_wr_ptr - u_fetch.u_book.fifo_rd_ptr) :
              4'(u_fetch.u_book.fifo_wr_ptr + 4'd12 - u_fetch.u_book.fifo_rd_ptr)) ||
              (u_fetch.book_count == 4'd12 && u_fetch.u_book.fifo_wr_ptr == u_fetch.u_book.fifo_rd_ptr));
      assert (u_fetch.u_book.fifo_wr_ptr < 4'd12 && u_fetch.u_book.fifo_rd_ptr < 4'd12);
    end
  end

  // each context counts the book entries marked with it
  logic [4:0] booked[2];

  always_comb begin
    booked[0] = '0;
    booked[1] = '0;
    for (int entry = 0; entry < 12; entry++) begin
      if (5'((entry >= u_fetch.u_book.fifo_rd_ptr) ? entry - u_fetch.u_book.fifo_rd_ptr :
              entry + 12 - u_fetch.u_book.fifo_rd_ptr) < 5'(u_fetch.book_count)) begin
        booked[u_fetch.u_book.fifo_array[entry][4]] += 5'd1;
      end
    end
    if (rst_n) begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        assert (5'(u_fetch.reads_q[ctx]) == booked[ctx] && ctx_reads_q[ctx] == (booked[ctx] != 5'd0));
      end
    end
  end

  // reads of both kinds and of a job behind the running one
  always_comb begin
    if (rst_n) begin
      cover (fetch_q_wr_valid && fetch_wr_last);
      cover (fetch_t_wr_valid && fetch_wr_last);
      cover (issue && index == 2'd0 && reverse_q[0] && count_q[0] == 9'd1);
      cover (issue && index[1] != run_ctx && count_q[index] == 9'd1);
      cover (ctx_reads_q == 2'b11);
    end
  end

endmodule
