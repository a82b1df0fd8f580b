module cln_unpack_fetch #(
    parameter SLOTS      = 4,
    parameter SLOT_W     = 2,
    parameter BEAT_SEL_W = 3
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  init_valid,
    input  wire                  init_ctx,
    input  wire [          63:0] init_qaddr,
    input  wire [          63:0] init_taddr,
    input  wire [           8:0] init_q_first_chunk,
    input  wire [           8:0] init_t_first_chunk,
    input  wire [          16:0] init_q_last_byte,
    input  wire [          16:0] init_t_last_byte,
    input  wire                  init_q_empty,
    input  wire                  init_t_empty,
    input  wire                  init_q_reverse,
    input  wire [           1:0] ctx_go,
    input  wire [           1:0] ctx_wait,
    input  wire                  run_ctx,
    input  wire                  q_head_ctx,
    input  wire                  t_head_ctx,
    output wire [           8:0] head_q_issued,
    output wire [           8:0] head_t_issued,
    input  wire                  q_win_free,
    input  wire [    SLOT_W-1:0] q_win_slot,
    output wire                  q_win_alloc,
    input  wire                  t_win_free,
    input  wire [    SLOT_W-1:0] t_win_slot,
    output wire                  t_win_alloc,
    input  wire                  qs_req_valid,
    input  wire [          63:0] qs_req_addr,
    input  wire [           6:0] qs_req_len,
    input  wire                  qs_win_slot,
    output wire                  qs_req_take,
    input  wire                  ts_req_valid,
    input  wire [          63:0] ts_req_addr,
    input  wire [           6:0] ts_req_len,
    input  wire                  ts_win_slot,
    output wire                  ts_req_take,
    input  wire                  qr_ptr_q,
    input  wire                  tr_ptr_q,
    output wire [           1:0] ctx_reads_q,
    output wire                  fetch_q_wr_valid,
    output wire                  fetch_t_wr_valid,
    output wire                  fetch_qs_wr_valid,
    output wire                  fetch_ts_wr_valid,
    output wire [    SLOT_W-1:0] fetch_wr_slot,
    output reg  [BEAT_SEL_W-1:0] fetch_wr_beat,
    output wire [         255:0] fetch_wr_data,
    output wire                  fetch_wr_error,
    output wire                  fetch_wr_last,
    output reg                   eng_rdma_req_valid,
    input  wire                  rdma_req_ready,
    output reg  [          63:0] eng_rdma_req_addr,
    output reg  [          19:0] eng_rdma_req_len,
    input  wire                  rdma_rsp_valid,
    output reg                   eng_rdma_rsp_ready,
    input  wire [         255:0] rdma_rsp_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // every beat but the last of a chunk is full, and the window needs no more
    input  wire [           5:0] rdma_rsp_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  rdma_rsp_last,
    input  wire                  rdma_rsp_error
);

  localparam STREAMS = 4;
  localparam HI_W = 56;
  localparam CHUNK_W = 9;
  localparam BOOK_W = SLOT_W + 3;
  localparam BOOK_DEPTH = 2 * SLOTS + 4;
  localparam [19:0] CHUNK_BYTES = 20'd256;
  localparam [CHUNK_W-1:0] START_CHUNKS = 2;

  // chunk state per context and stream, index {ctx, target}
  reg [   HI_W-1:0] addr_hi_q     [0:STREAMS-1];
  reg [        7:0] addr_lo_q     [0:STREAMS-1];
  reg [CHUNK_W-1:0] issued_q      [0:STREAMS-1];
  reg [CHUNK_W-1:0] last_chunk_q  [0:STREAMS-1];
  reg [        7:0] last_len_q    [0:STREAMS-1];
  reg [STREAMS-1:0] reverse_q;
  reg [STREAMS-1:0] short_first_q;
  reg [STREAMS-1:0] done_q;

  assign head_q_issued = issued_q[{q_head_ctx, 1'b0}];
  assign head_t_issued = issued_q[{t_head_ctx, 1'b1}];

  // the job at the head of each stream keeps it until its chunks are all asked for
  wire q_old_block = ctx_wait[q_head_ctx] || (ctx_go[q_head_ctx] && !done_q[{q_head_ctx, 1'b0}]);
  wire t_old_block = ctx_wait[t_head_ctx] || (ctx_go[t_head_ctx] && !done_q[{t_head_ctx, 1'b1}]);
  wire q_ctx = q_old_block ? q_head_ctx : !q_head_ctx;
  wire t_ctx = t_old_block ? t_head_ctx : !t_head_ctx;
  // a job bound behind the running one fetches its start band only
  wire q_start_band = q_ctx == run_ctx || issued_q[{q_ctx, 1'b0}] < START_CHUNKS;
  wire t_start_band = t_ctx == run_ctx || issued_q[{t_ctx, 1'b1}] < START_CHUNKS;
  wire q_ok = ctx_go[q_ctx] && !done_q[{q_ctx, 1'b0}] && q_start_band && q_win_free;
  wire t_ok = ctx_go[t_ctx] && !done_q[{t_ctx, 1'b1}] && t_start_band && t_win_free;

  // start band reads go first, then reads of the running job, then the two streams take turns
  reg prefer_t_q;
  wire book_ready;
  wire q_run = q_ctx == run_ctx;
  wire t_run = t_ctx == run_ctx;
  wire t_first = (q_run == t_run) ? prefer_t_q : t_run;
  wire pick_start = qs_req_valid || ts_req_valid;
  wire pick_ts = ts_req_valid && !qs_req_valid;
  wire pick_t = !pick_start && t_ok && (!q_ok || t_first);
  wire pick_q = !pick_start && q_ok && !pick_t;
  wire req_free = !eng_rdma_req_valid || rdma_req_ready;
  wire issue = (pick_q || pick_t) && req_free && book_ready;
  wire start_issue = pick_start && req_free && book_ready;
  wire [1:0] issue_index = pick_t ? {t_ctx, 1'b1} : {q_ctx, 1'b0};

  wire issue_final = issued_q[issue_index] == last_chunk_q[issue_index];
  wire       issue_short = reverse_q[issue_index] ?
      issued_q[issue_index] == {CHUNK_W{1'b0}} && short_first_q[issue_index] : issue_final;
  wire [19:0] issue_len = issue_short ? {12'd0, last_len_q[issue_index]} + 1'b1 : CHUNK_BYTES;
  // one step for whichever stream issues
  wire [HI_W-1:0] issue_hi = addr_hi_q[issue_index];
  wire [HI_W-1:0] issue_hi_next = reverse_q[issue_index] ? issue_hi - 1'b1 : issue_hi + 1'b1;

  assign q_win_alloc = issue && pick_q;
  assign t_win_alloc = issue && pick_t;
  assign qs_req_take = start_issue && !pick_ts;
  assign ts_req_take = start_issue && pick_ts;

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_stream
      localparam [1:0] THIS_STREAM = stream;
      localparam IS_TARGET = THIS_STREAM[0];

      wire [       63:0] init_addr = IS_TARGET ? init_taddr : init_qaddr;
      wire [       16:0] init_last = IS_TARGET ? init_t_last_byte : init_q_last_byte;
      wire               init_empty = IS_TARGET ? init_t_empty : init_q_empty;
      wire               init_reverse = !IS_TARGET && init_q_reverse;
      wire [CHUNK_W-1:0] first_chunk = IS_TARGET ? init_t_first_chunk : init_q_first_chunk;
      wire               init_this = init_valid && init_ctx == THIS_STREAM[1];
      wire               issue_this = issue && issue_index == THIS_STREAM;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          issued_q[stream]      <= {CHUNK_W{1'b0}};
          done_q[stream]        <= 1'b1;
          reverse_q[stream]     <= 1'b0;
          last_chunk_q[stream]  <= {CHUNK_W{1'b0}};
          last_len_q[stream]    <= 8'd0;
          short_first_q[stream] <= 1'b0;
        end else if (init_this) begin
          issued_q[stream]      <= {CHUNK_W{1'b0}};
          done_q[stream]        <= init_empty;
          reverse_q[stream]     <= init_reverse;
          last_chunk_q[stream]  <= init_reverse ? first_chunk : init_last[16:8] - first_chunk;
          last_len_q[stream]    <= init_last[7:0];
          short_first_q[stream] <= first_chunk == init_last[16:8];
        end else if (issue_this) begin
          issued_q[stream] <= issued_q[stream] + 1'b1;
          done_q[stream]   <= issue_final;
        end
      end

      always @(posedge clk) begin
        if (init_this) begin
          addr_hi_q[stream] <= init_addr[63:8] + {47'd0, first_chunk};
          addr_lo_q[stream] <= init_addr[7:0];
        end else if (issue_this) begin
          addr_hi_q[stream] <= issue_hi_next;
        end
      end
    end
  endgenerate

  // request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_rdma_req_valid <= 1'b0;
      eng_rdma_req_addr  <= 64'd0;
      eng_rdma_req_len   <= 20'd0;
      prefer_t_q         <= 1'b0;
    end else begin
      if (start_issue) begin
        eng_rdma_req_valid <= 1'b1;
        eng_rdma_req_addr  <= pick_ts ? ts_req_addr : qs_req_addr;
        eng_rdma_req_len   <= {13'd0, pick_ts ? ts_req_len : qs_req_len};
      end else if (issue) begin
        eng_rdma_req_valid <= 1'b1;
        eng_rdma_req_addr  <= {issue_hi, addr_lo_q[issue_index]};
        eng_rdma_req_len   <= issue_len;
        prefer_t_q         <= pick_q;
      end else if (rdma_req_ready) begin
        eng_rdma_req_valid <= 1'b0;
      end
    end
  end

  // request bookkeeping, one entry per read in flight, marked with its context, start band and target
  wire [SLOT_W-1:0] start_slot = {{(SLOT_W - 1) {1'b0}}, pick_ts ? ts_win_slot : qs_win_slot};
  wire issue_ctx = pick_start ? (pick_ts ? tr_ptr_q : qr_ptr_q) : issue_index[1];
  wire [BOOK_W-1:0] book_in = pick_start ? {issue_ctx, 1'b1, pick_ts, start_slot} :
      {issue_ctx, 1'b0, pick_t, pick_t ? t_win_slot : q_win_slot};
  wire book_valid;
  wire [BOOK_W-1:0] book_head;
  wire rsp_take = rdma_rsp_valid && eng_rdma_rsp_ready;
  wire rsp_end = rsp_take && rdma_rsp_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is read by the checker only
  wire [$clog2(BOOK_DEPTH+1)-1:0] book_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(BOOK_W),
      .DEPTH (BOOK_DEPTH)
  ) u_book (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue || start_issue),
      .in_ready (book_ready),
      .in_data  (book_in),
      .out_valid(book_valid),
      .out_ready(rsp_end),
      .out_data (book_head),
      .count    (book_count)
  );

  // reads in flight per context, from the issue to the last response beat
  reg [3:0] reads_q[0:1];
  reg [1:0] reads_any_q;

  genvar ctx;
  generate
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin : g_ctx
      localparam [0:0] THIS_CTX = ctx;
      wire up = (issue || start_issue) && issue_ctx == THIS_CTX;
      wire down = rsp_end && book_head[BOOK_W-1] == THIS_CTX;
      wire [3:0] reads_next = up && !down ? reads_q[ctx] + 1'b1 :
          down && !up ? reads_q[ctx] - 1'b1 : reads_q[ctx];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reads_q[ctx]     <= 4'd0;
          reads_any_q[ctx] <= 1'b0;
        end else begin
          reads_q[ctx]     <= reads_next;
          reads_any_q[ctx] <= reads_next != 4'd0;
        end
      end
    end
  endgenerate

  assign ctx_reads_q = reads_any_q;

  // responses into the windows, written in the cycle they arrive because each window's ram registers them
  wire rsp_write = rsp_take && book_valid;

  assign fetch_q_wr_valid  = rsp_write && book_head[SLOT_W+:2] == 2'b00;
  assign fetch_t_wr_valid  = rsp_write && book_head[SLOT_W+:2] == 2'b01;
  assign fetch_qs_wr_valid = rsp_write && book_head[SLOT_W+:2] == 2'b10;
  assign fetch_ts_wr_valid = rsp_write && book_head[SLOT_W+:2] == 2'b11;
  assign fetch_wr_slot     = book_head[SLOT_W-1:0];
  assign fetch_wr_data     = rdma_rsp_data;
  assign fetch_wr_error    = rdma_rsp_error;
  assign fetch_wr_last     = rdma_rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_rdma_rsp_ready <= 1'b0;
      fetch_wr_beat      <= {BEAT_SEL_W{1'b0}};
    end else begin
      eng_rdma_rsp_ready <= 1'b1;
      if (rsp_take) begin
        fetch_wr_beat <= rdma_rsp_last ? {BEAT_SEL_W{1'b0}} : fetch_wr_beat + 1'b1;
      end
    end
  end

endmodule
