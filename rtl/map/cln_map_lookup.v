module cln_map_lookup (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         map_look_start_valid,
    output wire         look_start_ready,
    input  wire [ 63:0] map_look_bucket_addr,
    input  wire [ 63:0] map_look_pos_addr,
    input  wire [  4:0] map_look_bits,
    input  wire [ 15:0] map_look_repeat,
    input  wire [ 31:0] map_look_reflen,
    input  wire [ 15:0] map_look_qlen,
    input  wire [  4:0] map_look_k,
    input  wire         map_look_cancel,
    input  wire         seed_min_valid,
    output wire         look_min_ready,
    input  wire [ 55:0] seed_min_hash,
    input  wire [ 15:0] seed_min_pos,
    input  wire         seed_min_strand,
    input  wire         seed_min_end,
    input  wire         seed_min_error,
    input  wire [ 15:0] seed_min_count,
    output reg          look_bkt_rdma_req_valid,
    input  wire         rdma_bkt_req_ready,
    output wire [ 63:0] look_bkt_rdma_req_addr,
    output wire [ 19:0] look_bkt_rdma_req_len,
    input  wire         rdma_bkt_rsp_valid,
    output reg          look_bkt_rdma_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // a bucket entry is the first 8 bytes of its single beat
    input  wire [255:0] rdma_bkt_rsp_data,
    input  wire [  5:0] rdma_bkt_rsp_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         rdma_bkt_rsp_last,
    input  wire         rdma_bkt_rsp_error,
    output reg          look_pos_rdma_req_valid,
    input  wire         rdma_pos_req_ready,
    output wire [ 63:0] look_pos_rdma_req_addr,
    output wire [ 19:0] look_pos_rdma_req_len,
    input  wire         rdma_pos_rsp_valid,
    output reg          look_pos_rdma_rsp_ready,
    input  wire [255:0] rdma_pos_rsp_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // beats hold whole entries, so the low three bits of the count are zero
    input  wire [  5:0] rdma_pos_rsp_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         rdma_pos_rsp_last,
    input  wire         rdma_pos_rsp_error,
    output reg          look_anc_wr_en,
    output reg  [ 11:0] look_anc_wr_addr,
    output reg  [ 63:0] look_anc_wr_data,
    output reg          look_done_valid,
    input  wire         map_look_done_ready,
    output wire [ 12:0] look_done_anchors,
    output reg          look_done_truncated,
    output reg  [ 15:0] look_done_minimizers,
    output reg          look_done_index_error,
    output reg          look_done_seq_error
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HASH_W = CLN_MAP_HASH_W;
  localparam KEY_W = CLN_MAP_KEY_W;
  localparam POS_W = CLN_LEN_W;
  localparam BUCKET_W = CLN_MAP_BITS_MAX;
  localparam CNT_W = CLN_MAP_ANC_CNT_W;
  localparam IDX_W = CLN_MAP_ANC_IDX_W;
  localparam [CNT_W-1:0] ANCHORS_FULL = CLN_MAP_ANCHORS;
  localparam BURSTS = CLN_MAP_BURSTS;
  localparam FLIGHT_W = 5;
  localparam [FLIGHT_W-1:0] BURSTS_FULL = BURSTS;
  // bucket reads leave 4 bursts to the position reads, which drain the bucket responses, so that bucket
  // responses waiting for queue room never hold every burst
  localparam [FLIGHT_W-1:0] BKT_BURSTS_FULL = BURSTS - 4;
  localparam LINE_W = 7;
  localparam [LINE_W:0] LINE_BYTES = 128;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 64;
  // a hit as it is written: strand, reference position and query position
  localparam HIT_W = 1 + 32 + POS_W;
  // key, query position on both strands, minimizer strand
  localparam INFO_W = KEY_W + POS_W + POS_W + 1;
  localparam POS_LOW_W = 35;
  localparam POS_LEN_W = 19;
  localparam PIECES_W = POS_LEN_W - LINE_W;
  localparam PRQ_DEPTH = 4;
  localparam PRQ_W = 1 + POS_LOW_W + POS_LEN_W + INFO_W;
  localparam [2:0] PRQ_FULL = PRQ_DEPTH;
  localparam HQ_DEPTH = 4;
  localparam HQ_W = ENTRIES + ENTRIES * HIT_W;
  localparam [2:0] HQ_FULL = HQ_DEPTH;

  // job registers
  reg                  look_busy_q;
  reg                  look_stop_q;
  reg                  look_end_q;
  reg  [         31:0] look_bkt_lo_q;
  reg  [         31:0] look_bkt_hi_q;
  reg  [         31:0] look_bkt_hi_next_q;
  reg  [POS_LOW_W-1:0] look_pos_lo_q;
  reg  [         28:0] look_pos_hi_q;
  reg  [         28:0] look_pos_hi_next_q;
  reg  [          4:0] look_bits_q;
  reg  [ BUCKET_W-1:0] look_bucket_mask_q;
  reg  [         15:0] look_repeat_q;
  reg  [         31:0] look_reflen_q;
  reg  [    POS_W-1:0] look_flip_q;
  reg  [    CNT_W-1:0] look_hits_q;

  wire                 look_start = map_look_start_valid && look_start_ready;
  wire                 look_stop = look_stop_q || map_look_cancel;
  wire                 bkt_error;
  wire                 pos_error;
  wire                 hit_dropped;
  wire                 look_idle;

  assign look_start_ready  = !look_busy_q;
  assign look_done_anchors = look_hits_q;

  wire [BUCKET_W-1:0] start_bucket_mask;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BUCKET_W; bit_index = bit_index + 1) begin : g_mask
      localparam [4:0] BIT_NUM = bit_index;
      assign start_bucket_mask[bit_index] = BIT_NUM < map_look_bits;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_busy_q <= 1'b0;
      look_stop_q <= 1'b0;
      look_end_q <= 1'b0;
      look_done_valid <= 1'b0;
      look_done_truncated <= 1'b0;
      look_done_minimizers <= {POS_W{1'b0}};
      look_done_index_error <= 1'b0;
      look_done_seq_error <= 1'b0;
    end else if (look_start) begin
      look_busy_q <= 1'b1;
      look_stop_q <= map_look_cancel;
      look_end_q <= 1'b0;
      look_done_truncated <= 1'b0;
      look_done_minimizers <= {POS_W{1'b0}};
      look_done_index_error <= 1'b0;
      look_done_seq_error <= 1'b0;
    end else begin
      if (look_busy_q && (map_look_cancel || bkt_error || pos_error || hit_dropped)) begin
        look_stop_q <= 1'b1;
      end
      if (bkt_error || pos_error) begin
        look_done_index_error <= 1'b1;
      end
      if (hit_dropped) begin
        look_done_truncated <= 1'b1;
      end
      if (seed_min_valid && look_min_ready && seed_min_end) begin
        look_end_q <= 1'b1;
        look_done_minimizers <= seed_min_count;
        look_done_seq_error <= seed_min_error;
      end
      if (look_done_valid && map_look_done_ready) begin
        look_done_valid <= 1'b0;
        look_busy_q <= 1'b0;
      end else if (look_busy_q && look_end_q && look_idle) begin
        look_done_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_bkt_lo_q <= 32'd0;
      look_bkt_hi_q <= 32'd0;
      look_bkt_hi_next_q <= 32'd0;
      look_pos_lo_q <= {POS_LOW_W{1'b0}};
      look_pos_hi_q <= 29'd0;
      look_pos_hi_next_q <= 29'd0;
      look_bits_q <= 5'd0;
      look_bucket_mask_q <= {BUCKET_W{1'b0}};
      look_repeat_q <= 16'd0;
      look_reflen_q <= 32'd0;
      look_flip_q <= {POS_W{1'b0}};
    end else if (look_start) begin
      look_bkt_lo_q <= map_look_bucket_addr[31:0];
      look_bkt_hi_q <= map_look_bucket_addr[63:32];
      look_bkt_hi_next_q <= map_look_bucket_addr[63:32] + 1'b1;
      look_pos_lo_q <= map_look_pos_addr[POS_LOW_W-1:0];
      look_pos_hi_q <= map_look_pos_addr[63:POS_LOW_W];
      look_pos_hi_next_q <= map_look_pos_addr[63:POS_LOW_W] + 1'b1;
      look_bits_q <= map_look_bits;
      look_bucket_mask_q <= start_bucket_mask;
      look_repeat_q <= map_look_repeat;
      look_reflen_q <= map_look_reflen;
      // n + k - 2 can pass 65,535, but every flipped position is below n, so 16 bits suffice
      look_flip_q <= map_look_qlen + {11'd0, map_look_k} - 16'd2;
    end
  end

  // minimizer intake: bucket, key and the query position of a minus-strand hit
  reg mz_valid_q;
  reg [BUCKET_W-1:0] mz_bucket_q;
  reg [INFO_W-1:0] mz_info_q;

  wire bkt_req_free = !look_bkt_rdma_req_valid || rdma_bkt_req_ready;
  wire bkt_fits;
  wire bkt_load = mz_valid_q && bkt_req_free && bkt_fits && !look_stop;
  wire [4:0] bkt_open;
  wire                mz_room = {1'b0, bkt_open} + {5'd0, mz_valid_q} + {5'd0, look_bkt_rdma_req_valid} <
      {1'b0, BURSTS_FULL};
  wire mz_free = !mz_valid_q || bkt_load;

  assign look_min_ready = look_busy_q && !look_end_q && (look_stop || (mz_free && mz_room));

  wire              mz_take = seed_min_valid && look_min_ready && !seed_min_end && !look_stop;
  /* verilator lint_off UNUSEDSIGNAL */
  // the key keeps 31 bits of the shifted hash
  wire [HASH_W-1:0] mz_shifted = seed_min_hash >> look_bits_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ POS_W-1:0] mz_flipped = look_flip_q - seed_min_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_valid_q <= 1'b0;
    end else if (mz_take) begin
      mz_valid_q <= 1'b1;
    end else if (bkt_load || look_stop) begin
      mz_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mz_take) begin
      mz_bucket_q <= seed_min_hash[BUCKET_W-1:0] & look_bucket_mask_q;
      mz_info_q   <= {mz_shifted[KEY_W-1:0], seed_min_pos, mz_flipped, seed_min_strand};
    end
  end

  // bucket requests, with the minimizer kept beside each read in flight
  reg  [      31:0] bkt_req_lo_q;
  reg               bkt_req_carry_q;
  reg  [INFO_W-1:0] bkt_req_info_q;
  reg               bkt_req_two_q;

  wire [      32:0] bkt_lo_sum = {1'b0, look_bkt_lo_q} + {2'd0, mz_bucket_q, 3'd0};
  // an entry at an address with [6:0] above 120 crosses a line and takes two bursts
  wire              bkt_two = bkt_lo_sum[LINE_W-1:0] > 7'd120;
  wire              bkt_push = look_bkt_rdma_req_valid && rdma_bkt_req_ready;
  wire              bkt_take = rdma_bkt_rsp_valid && look_bkt_rdma_rsp_ready;
  wire              bkt_head_valid;
  wire [INFO_W-1:0] bkt_head_info;
  wire              bkt_head_two;
  /* verilator lint_off UNUSEDSIGNAL */
  // bursts in flight are bounded at intake, which the checker compares
  wire              bkt_book_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign look_bkt_rdma_req_addr = {
    bkt_req_carry_q ? look_bkt_hi_next_q : look_bkt_hi_q, bkt_req_lo_q
  };
  assign look_bkt_rdma_req_len = 20'd8;
  assign bkt_error = bkt_take && rdma_bkt_rsp_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_bkt_rdma_req_valid <= 1'b0;
    end else if (bkt_load) begin
      look_bkt_rdma_req_valid <= 1'b1;
    end else if (rdma_bkt_req_ready) begin
      look_bkt_rdma_req_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (bkt_load) begin
      bkt_req_lo_q    <= bkt_lo_sum[31:0];
      bkt_req_carry_q <= bkt_lo_sum[32];
      bkt_req_info_q  <= mz_info_q;
      bkt_req_two_q   <= bkt_two;
    end
  end

  cln_fifo #(
      .DATA_W(INFO_W + 1),
      .DEPTH (BURSTS)
  ) u_bkt_book (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bkt_push),
      .in_ready (bkt_book_ready),
      .in_data  ({bkt_req_two_q, bkt_req_info_q}),
      .out_valid(bkt_head_valid),
      .out_ready(bkt_take && rdma_bkt_rsp_last),
      .out_data ({bkt_head_two, bkt_head_info}),
      .count    (bkt_open)
  );

  // bucket entries, repeat filter and the position read address
  reg be_valid_q;
  reg [31:0] be_offset_q;
  reg [31:0] be_count_q;
  reg [INFO_W-1:0] be_info_q;

  wire                 be_hit = be_count_q != 32'd0 && be_count_q[31:16] == 16'd0 &&
      be_count_q[15:0] <= look_repeat_q;
  wire [POS_LOW_W:0] be_lo_sum = {1'b0, look_pos_lo_q} + {1'b0, be_offset_q, 3'd0};
  wire prq_push = be_valid_q && be_hit && !look_stop;
  wire prq_valid;
  wire prq_pop;
  wire [PRQ_W-1:0] prq_head;
  wire [2:0] prq_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // bucket responses are taken only into reserved room, which the checker compares
  wire prq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [2:0] bkt_held_next = prq_count + {2'd0, prq_push} - {2'd0, prq_pop} + {2'd0, bkt_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_valid_q <= 1'b0;
      look_bkt_rdma_rsp_ready <= 1'b0;
    end else begin
      be_valid_q <= bkt_take && !rdma_bkt_rsp_error && !look_stop;
      look_bkt_rdma_rsp_ready <= look_stop || bkt_held_next < PRQ_FULL;
    end
  end

  always @(posedge clk) begin
    if (bkt_take) begin
      be_offset_q <= rdma_bkt_rsp_data[31:0];
      be_count_q  <= rdma_bkt_rsp_data[63:32];
      be_info_q   <= bkt_head_info;
    end
  end

  cln_fifo #(
      .DATA_W(PRQ_W),
      .DEPTH (PRQ_DEPTH)
  ) u_prq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prq_push),
      .in_ready (prq_in_ready),
      .in_data  ({be_lo_sum, be_count_q[15:0], 3'd0, be_info_q}),
      .out_valid(prq_valid),
      .out_ready(prq_pop),
      .out_data (prq_head),
      .count    (prq_count)
  );

  // position reads in minimizer order, in pieces of 128 bytes, each of one burst or of two when the table is not
  // line aligned
  reg [63:0] pos_cur_addr_q;
  reg pos_cur_valid_q;
  reg [PIECES_W-1:0] pos_cur_left_q;
  reg [LINE_W:0] pos_cur_end_q;
  reg pos_cur_two_q;
  reg pos_cur_end_two_q;
  reg [INFO_W-1:0] pos_cur_info_q;
  reg [63:0] pos_req_addr_q;
  reg [LINE_W:0] pos_req_len_q;
  reg [INFO_W-1:0] pos_req_info_q;
  reg pos_req_two_q;

  wire [POS_LOW_W:0] prq_lo = prq_head[PRQ_W-1-:POS_LOW_W+1];
  wire [POS_LEN_W-1:0] prq_len = prq_head[INFO_W+:POS_LEN_W];
  wire [POS_LEN_W-1:0] prq_span = prq_len - 1'b1;
  wire [LINE_W:0] prq_end = {1'b0, prq_lo[LINE_W-1:0]} + {1'b0, prq_span[LINE_W-1:0]};

  /* verilator lint_off UNUSEDSIGNAL */
  // position reads in flight are bounded by the burst count, which the checker compares with the book
  wire [4:0] pos_open;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FLIGHT_W-1:0] look_flight_q;
  reg [FLIGHT_W-1:0] look_bkt_flight_q;
  wire pos_req_free = !look_pos_rdma_req_valid || rdma_pos_req_ready;
  wire pos_cur_last = pos_cur_left_q == {PIECES_W{1'b0}};
  wire [LINE_W:0] pos_piece_len = pos_cur_last ? pos_cur_end_q : LINE_BYTES;
  wire pos_two = pos_cur_last ? pos_cur_end_two_q : pos_cur_two_q;
  wire [FLIGHT_W:0] pos_need = {1'b0, look_flight_q} + (pos_two ? 6'd2 : 6'd1);
  wire pos_load = pos_cur_valid_q && pos_req_free && pos_need <= {1'b0, BURSTS_FULL} && !look_stop;
  wire pos_cur_load = prq_valid && (!pos_cur_valid_q || (pos_load && pos_cur_last)) && !look_stop;
  wire pos_push = look_pos_rdma_req_valid && rdma_pos_req_ready;
  wire pos_take = rdma_pos_rsp_valid && look_pos_rdma_rsp_ready;
  wire pos_head_valid;
  wire [INFO_W-1:0] pos_head_info;
  wire pos_head_two;
  /* verilator lint_off UNUSEDSIGNAL */
  // reads in flight are bounded at issue, which the checker compares
  wire pos_book_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prq_pop = prq_valid && (pos_cur_load || look_stop);
  assign look_pos_rdma_req_addr = pos_req_addr_q;
  assign look_pos_rdma_req_len = {{(20 - LINE_W - 1) {1'b0}}, pos_req_len_q};
  assign pos_error = pos_take && rdma_pos_rsp_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_pos_rdma_req_valid <= 1'b0;
    end else if (pos_load) begin
      look_pos_rdma_req_valid <= 1'b1;
    end else if (rdma_pos_req_ready) begin
      look_pos_rdma_req_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_cur_valid_q <= 1'b0;
    end else if (pos_cur_load) begin
      pos_cur_valid_q <= 1'b1;
    end else if (look_stop || (pos_load && pos_cur_last)) begin
      pos_cur_valid_q <= 1'b0;
    end
  end

  // the end of a read is kept as its piece count and the bytes of its last piece, and every piece but the last
  // crosses a line unless the read starts on one
  always @(posedge clk) begin
    if (pos_cur_load) begin
      pos_cur_addr_q <= {
        prq_lo[POS_LOW_W] ? look_pos_hi_next_q : look_pos_hi_q, prq_lo[POS_LOW_W-1:0]
      };
      pos_cur_left_q <= prq_span[POS_LEN_W-1:LINE_W];
      pos_cur_end_q <= {1'b0, prq_span[LINE_W-1:0]} + 1'b1;
      pos_cur_two_q <= prq_lo[LINE_W-1:0] != {LINE_W{1'b0}};
      pos_cur_end_two_q <= prq_end[LINE_W];
      pos_cur_info_q <= prq_head[INFO_W-1:0];
    end else if (pos_load) begin
      pos_cur_addr_q <= {pos_cur_addr_q[63:LINE_W] + 1'b1, pos_cur_addr_q[LINE_W-1:0]};
      pos_cur_left_q <= pos_cur_left_q - 1'b1;
    end
    if (pos_load) begin
      pos_req_addr_q <= pos_cur_addr_q;
      pos_req_len_q  <= pos_piece_len;
      pos_req_info_q <= pos_cur_info_q;
      pos_req_two_q  <= pos_two;
    end
  end

  // bursts reserved from the load of a request until its last beat, over both clients, the position reads
  // first
  wire [FLIGHT_W-1:0] bkt_bursts = bkt_two ? 5'd2 : 5'd1;
  wire [FLIGHT_W-1:0] bkt_freed = bkt_take && rdma_bkt_rsp_last ? (bkt_head_two ? 5'd2 : 5'd1) : 5'd0;
  wire [FLIGHT_W-1:0] pos_bursts = pos_two ? 5'd2 : 5'd1;
  wire [FLIGHT_W-1:0] pos_freed = pos_take && rdma_pos_rsp_last ? (pos_head_two ? 5'd2 : 5'd1) : 5'd0;
  wire [FLIGHT_W:0] bkt_total_need = {1'b0, look_flight_q} + {1'b0, bkt_bursts} +
      (pos_load ? {1'b0, pos_bursts} : 6'd0);
  wire [FLIGHT_W:0] bkt_own_need = {1'b0, look_bkt_flight_q} + {1'b0, bkt_bursts};

  assign bkt_fits = bkt_total_need <= {1'b0, BURSTS_FULL} && bkt_own_need <= {1'b0, BKT_BURSTS_FULL};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_flight_q     <= {FLIGHT_W{1'b0}};
      look_bkt_flight_q <= {FLIGHT_W{1'b0}};
    end else begin
      look_flight_q <= look_flight_q + (bkt_load ? bkt_bursts : 5'd0) + (pos_load ? pos_bursts : 5'd0) - bkt_freed -
          pos_freed;
      look_bkt_flight_q <= look_bkt_flight_q + (bkt_load ? bkt_bursts : 5'd0) - bkt_freed;
    end
  end

  cln_fifo #(
      .DATA_W(INFO_W + 1),
      .DEPTH (BURSTS)
  ) u_pos_book (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pos_push),
      .in_ready (pos_book_ready),
      .in_data  ({pos_req_two_q, pos_req_info_q}),
      .out_valid(pos_head_valid),
      .out_ready(pos_take && rdma_pos_rsp_last),
      .out_data ({pos_head_two, pos_head_info}),
      .count    (pos_open)
  );

  // position beats, four entries each, compared in the stage after the beat is taken
  reg                      pb_valid_q;
  reg  [            255:0] pb_data_q;
  reg  [              2:0] pb_entries_q;
  reg  [       INFO_W-1:0] pb_info_q;
  reg                      pc_valid_q;
  reg  [      ENTRIES-1:0] pc_hits_q;
  reg  [ENTRIES*HIT_W-1:0] pc_words_q;
  reg  [              2:0] pos_held_q;

  wire [        KEY_W-1:0] pb_key = pb_info_q[INFO_W-1-:KEY_W];
  wire [        POS_W-1:0] pb_q = pb_info_q[1+POS_W+:POS_W];
  wire [        POS_W-1:0] pb_q_flip = pb_info_q[1+:POS_W];
  wire                     pb_strand = pb_info_q[0];
  wire [      ENTRIES-1:0] pb_hits;
  wire [ENTRIES*HIT_W-1:0] pb_words;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [2:0] ENTRY_NUM = entry;
      wire [ENTRY_W-1:0] raw = pb_data_q[ENTRY_W*entry+:ENTRY_W];
      wire               minus = pb_strand ^ raw[63];
      assign pb_hits[entry] = ENTRY_NUM < pb_entries_q && raw[62:32] == pb_key && raw[31:0] < look_reflen_q;
      assign pb_words[HIT_W*entry+:HIT_W] = {minus, raw[31:0], minus ? pb_q_flip : pb_q};
    end
  endgenerate

  wire hq_push = pc_valid_q && pc_hits_q != {ENTRIES{1'b0}} && !look_stop;
  wire hq_valid;
  wire hq_pop;
  wire [HQ_W-1:0] hq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // position beats are taken only into reserved room, which the checker compares
  wire hq_in_ready;
  wire [2:0] hq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire pos_enter = pos_take && !rdma_pos_rsp_error && !look_stop;
  wire pos_pass = pc_valid_q && !hq_push;
  wire [2:0] pos_held_next = pos_held_q + {2'd0, pos_enter} - {2'd0, pos_pass} - {2'd0, hq_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_valid_q <= 1'b0;
      pc_valid_q <= 1'b0;
      pos_held_q <= 3'd0;
      look_pos_rdma_rsp_ready <= 1'b0;
    end else begin
      pb_valid_q <= pos_enter;
      pc_valid_q <= pb_valid_q;
      pos_held_q <= pos_held_next;
      look_pos_rdma_rsp_ready <= look_stop || pos_held_next < HQ_FULL;
    end
  end

  always @(posedge clk) begin
    if (pos_take) begin
      pb_data_q    <= rdma_pos_rsp_data;
      pb_entries_q <= rdma_pos_rsp_bytes[5:3];
      pb_info_q    <= pos_head_info;
    end
    if (pb_valid_q) begin
      pc_hits_q  <= pb_hits;
      pc_words_q <= pb_words;
    end
  end

  cln_fifo #(
      .DATA_W(HQ_W),
      .DEPTH (HQ_DEPTH)
  ) u_hq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hq_push),
      .in_ready (hq_in_ready),
      .in_data  ({pc_hits_q, pc_words_q}),
      .out_valid(hq_valid),
      .out_ready(hq_pop),
      .out_data (hq_head),
      .count    (hq_count)
  );

  // hits of a beat written one per cycle at their hit numbers
  reg     [ENTRIES-1:0] hq_done_q;

  wire    [ENTRIES-1:0] hq_left = hq_head[HQ_W-1-:ENTRIES] & ~hq_done_q;
  wire    [ENTRIES-1:0] hq_pick = hq_left & ~(hq_left - 1'b1);
  wire                  hq_last = (hq_left & ~hq_pick) == {ENTRIES{1'b0}};
  wire                  hit_take = hq_valid && !look_stop;
  reg     [  HIT_W-1:0] hq_word;
  integer               select;

  always @(*) begin
    hq_word = {HIT_W{1'b0}};
    for (select = 0; select < ENTRIES; select = select + 1) begin
      if (hq_pick[select]) begin
        hq_word = hq_head[HIT_W*select+:HIT_W];
      end
    end
  end

  assign hq_pop = hq_valid && (look_stop || hq_last);
  assign hit_dropped = hit_take && look_hits_q == ANCHORS_FULL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hq_done_q <= {ENTRIES{1'b0}};
      look_hits_q <= {CNT_W{1'b0}};
      look_anc_wr_en <= 1'b0;
    end else begin
      if (look_start) begin
        look_hits_q <= {CNT_W{1'b0}};
      end else if (hit_take && !hit_dropped) begin
        look_hits_q <= look_hits_q + 1'b1;
      end
      if (hq_pop) begin
        hq_done_q <= {ENTRIES{1'b0}};
      end else if (hit_take) begin
        hq_done_q <= hq_done_q | hq_pick;
      end
      look_anc_wr_en <= hit_take && !hit_dropped;
    end
  end

  always @(posedge clk) begin
    if (hit_take) begin
      look_anc_wr_addr <= look_hits_q[IDX_W-1:0];
      look_anc_wr_data <= {{(CLN_MAP_WORD_W - HIT_W) {1'b0}}, hq_word};
    end
  end

  assign look_idle = !mz_valid_q && !look_bkt_rdma_req_valid && !bkt_head_valid && !be_valid_q && !prq_valid &&
      !pos_cur_valid_q && !look_pos_rdma_req_valid && !pos_head_valid && pos_held_q == 3'd0 && !look_anc_wr_en;

endmodule
