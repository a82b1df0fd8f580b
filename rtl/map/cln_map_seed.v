module cln_map_seed (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         map_seed_start_valid,
    output wire         seed_start_ready,
    input  wire [ 63:0] map_seed_addr,
    input  wire [ 15:0] map_seed_len,
    input  wire         map_seed_enc,
    input  wire [  1:0] map_seed_off,
    input  wire [  4:0] map_seed_k,
    input  wire [  5:0] map_seed_w,
    input  wire         map_seed_cancel,
    output reg          seed_rdma_req_valid,
    input  wire         rdma_req_ready,
    output reg  [ 63:0] seed_rdma_req_addr,
    output reg  [ 19:0] seed_rdma_req_len,
    input  wire         rdma_rsp_valid,
    output reg          seed_rdma_rsp_ready,
    input  wire [255:0] rdma_rsp_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // the symbol count ends the read, so the bytes of its last beat are not needed
    input  wire [  5:0] rdma_rsp_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,
    output wire         seed_min_valid,
    input  wire         look_min_ready,
    output wire [ 55:0] seed_min_hash,
    output wire [ 15:0] seed_min_pos,
    output wire         seed_min_strand,
    output wire         seed_min_end,
    output wire         seed_min_error,
    output wire [ 15:0] seed_min_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HASH_W = CLN_MAP_HASH_W;
  localparam FIELDS = HASH_W / 2;
  localparam POS_W = CLN_LEN_W;
  localparam SYM_W = 3;
  localparam [SYM_W-1:0] SYM_N = 3'd4;
  localparam BYTES_W = 17;
  localparam [BYTES_W-1:0] CHUNK_BYTES = 17'd128;
  localparam BEATS = 8;
  localparam BEAT_CNT_W = 4;
  localparam [BEAT_CNT_W-1:0] CHUNK_BEATS = 4'd4;
  localparam [BEAT_CNT_W-1:0] BEATS_FULL = BEATS;
  localparam FIELD_CNT_W = 8;
  localparam OUT_DEPTH = 32;
  localparam OCC_W = 6;
  localparam [OCC_W-1:0] OCC_FULL = OUT_DEPTH;
  localparam OUT_W = 1 + 1 + HASH_W + POS_W;
  localparam HASH_STEPS = 7;
  localparam WIN = CLN_MAP_W_MAX;
  localparam IDX_W = 5;
  localparam NODE_W = 1 + HASH_W + IDX_W + 1;
  localparam TREE_LEVELS = 5;
  // control word of an item: valid, end, valid k-mer, full window, window span, position
  localparam CTL_W = 1 + 1 + 1 + 1 + IDX_W + POS_W;
  localparam CTL_VALID = CTL_W - 1;
  localparam CTL_END = CTL_W - 2;
  localparam CTL_KMER = CTL_W - 3;
  localparam CTL_FULL = CTL_W - 4;
  localparam CTL_SPAN_LSB = POS_W;

  localparam [1:0] TAIL_RUN = 2'd0;
  localparam [1:0] TAIL_BREAK = 2'd1;
  localparam [1:0] TAIL_END = 2'd2;

  // job registers
  reg               seed_busy_q;
  reg               seed_stop_q;
  reg               seed_error_q;
  reg               seed_enc_q;
  reg  [       1:0] seed_off_q;
  reg  [       4:0] seed_k_q;
  reg  [       5:0] seed_w_q;
  reg  [FIELDS-1:0] seed_field_mask_q;
  reg  [FIELDS-1:0] seed_top_q;
  reg  [HASH_W-1:0] seed_hash_mask_q;
  reg  [       1:0] seed_tail_q;
  reg  [ POS_W-1:0] seed_count_q;

  wire              seed_start = map_seed_start_valid && seed_start_ready;
  wire              seed_stop = seed_stop_q || map_seed_cancel;
  wire              rsp_take = rdma_rsp_valid && seed_rdma_rsp_ready;
  wire              out_end_pop;

  assign seed_start_ready = !seed_busy_q;

  wire [1:0] start_off = map_seed_enc ? {1'b0, map_seed_off[0]} : map_seed_off;
  wire [16:0] start_fields = {1'b0, map_seed_len} + {15'd0, start_off};
  wire [BYTES_W-1:0] start_bytes = map_seed_enc ? {1'b0, start_fields[16:1]} + {16'd0, start_fields[0]} :
      {2'd0, start_fields[16:2]} + {16'd0, |start_fields[1:0]};

  // masks of a k-mer of k fields
  wire [FIELDS-1:0] start_field_mask;
  wire [FIELDS-1:0] start_top;
  wire [HASH_W-1:0] start_hash_mask;

  genvar field;
  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_mask
      localparam [4:0] FIELD_NUM = field;
      assign start_field_mask[field] = FIELD_NUM < map_seed_k;
      assign start_top[field] = FIELD_NUM + 5'd1 == map_seed_k;
      assign start_hash_mask[2*field+:2] = {2{FIELD_NUM < map_seed_k}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_busy_q  <= 1'b0;
      seed_stop_q  <= 1'b0;
      seed_error_q <= 1'b0;
    end else if (seed_start) begin
      seed_busy_q  <= 1'b1;
      seed_stop_q  <= map_seed_cancel;
      seed_error_q <= 1'b0;
    end else begin
      if (out_end_pop) begin
        seed_busy_q <= 1'b0;
      end
      if (seed_busy_q && (map_seed_cancel || (rsp_take && rdma_rsp_error))) begin
        seed_stop_q <= 1'b1;
      end
      if (rsp_take && rdma_rsp_error) begin
        seed_error_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_enc_q <= 1'b0;
      seed_off_q <= 2'd0;
      seed_k_q <= 5'd0;
      seed_w_q <= 6'd0;
      seed_field_mask_q <= {FIELDS{1'b0}};
      seed_top_q <= {FIELDS{1'b0}};
      seed_hash_mask_q <= {HASH_W{1'b0}};
    end else if (seed_start) begin
      seed_enc_q <= map_seed_enc;
      seed_off_q <= start_off;
      seed_k_q <= map_seed_k;
      seed_w_q <= map_seed_w;
      seed_field_mask_q <= start_field_mask;
      seed_top_q <= start_top;
      seed_hash_mask_q <= start_hash_mask;
    end
  end

  // chunk requests, each reserving its beats in the beat buffer
  reg [56:0] fetch_line_q;
  reg [6:0] fetch_low_q;
  reg [BYTES_W-1:0] fetch_left_q;
  reg [BEAT_CNT_W-1:0] fetch_reserved_q;
  reg [2:0] fetch_open_q;

  wire beat_pop;
  wire fetch_final = fetch_left_q <= CHUNK_BYTES;
  wire [BEAT_CNT_W-1:0] fetch_beats = fetch_final ? fetch_left_q[8:5] + {3'd0, |fetch_left_q[4:0]} :
      CHUNK_BEATS;
  wire fetch_room = fetch_reserved_q <= BEATS_FULL - fetch_beats;
  wire                  fetch_issue = seed_busy_q && !seed_stop && fetch_left_q != {BYTES_W{1'b0}} &&
      fetch_room && (!seed_rdma_req_valid || rdma_req_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_left_q <= {BYTES_W{1'b0}};
      fetch_reserved_q <= {BEAT_CNT_W{1'b0}};
      fetch_open_q <= 3'd0;
      seed_rdma_req_valid <= 1'b0;
      seed_rdma_rsp_ready <= 1'b0;
    end else begin
      seed_rdma_rsp_ready <= 1'b1;
      if (seed_start) begin
        fetch_left_q <= start_bytes;
      end else if (fetch_issue) begin
        fetch_left_q <= fetch_final ? {BYTES_W{1'b0}} : fetch_left_q - CHUNK_BYTES;
      end
      fetch_reserved_q <= fetch_reserved_q + (fetch_issue ? fetch_beats : {BEAT_CNT_W{1'b0}}) -
          {{(BEAT_CNT_W - 1) {1'b0}}, beat_pop};
      fetch_open_q <= fetch_open_q + {2'd0, fetch_issue} - {2'd0, rsp_take && rdma_rsp_last};
      if (fetch_issue) begin
        seed_rdma_req_valid <= 1'b1;
      end else if (rdma_req_ready) begin
        seed_rdma_req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (seed_start) begin
      fetch_line_q <= map_seed_addr[63:7];
      fetch_low_q  <= map_seed_addr[6:0];
    end else if (fetch_issue) begin
      fetch_line_q <= fetch_line_q + 1'b1;
    end
    if (fetch_issue) begin
      seed_rdma_req_addr <= {fetch_line_q, fetch_low_q};
      seed_rdma_req_len  <= {3'd0, fetch_final ? fetch_left_q : CHUNK_BYTES};
    end
  end

  // beat buffer
  wire         beat_valid;
  wire [255:0] beat_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // the reservation counter bounds the occupancy, which the checker compares
  wire [  3:0] beat_count;
  wire         beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(256),
      .DEPTH (BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_take),
      .in_ready (beat_in_ready),
      .in_data  (rdma_rsp_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    (beat_count)
  );

  // symbol decode, fields reordered so that the next one is always in the low bits
  reg  [          255:0] dec_fields_q;
  reg  [FIELD_CNT_W-1:0] dec_have_q;
  reg  [      POS_W-1:0] dec_left_q;
  reg  [      POS_W-1:0] dec_pos_q;
  reg                    dec_first_q;
  reg  [      OCC_W-1:0] out_held_q;
  reg                    d_valid_q;
  reg                    d_end_q;
  reg  [      SYM_W-1:0] d_sym_q;
  reg  [      POS_W-1:0] d_pos_q;

  wire [          255:0] beat_pairs;
  wire [          255:0] beat_nibbles;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 32; byte_index = byte_index + 1) begin : g_byte
      wire [7:0] raw = beat_data[8*byte_index+:8];
      assign beat_pairs[8*byte_index+:8]   = {raw[1:0], raw[3:2], raw[5:4], raw[7:6]};
      assign beat_nibbles[8*byte_index+:8] = {raw[3:0], raw[7:4]};
    end
  endgenerate

  wire [255:0] beat_ordered = seed_enc_q ? beat_nibbles : beat_pairs;
  wire [2:0] beat_skip = dec_first_q ? (seed_enc_q ? {seed_off_q[0], 2'b00} : {seed_off_q, 1'b0}) : 3'd0;
  wire [FIELD_CNT_W-1:0] beat_fields = (seed_enc_q ? 8'd64 : 8'd128) -
      (dec_first_q ? {6'd0, seed_off_q} : 8'd0);

  wire dec_drain = seed_stop || dec_left_q == {POS_W{1'b0}};
  wire dec_room = out_held_q != OCC_FULL;
  wire dec_emit = seed_busy_q && !dec_drain && dec_have_q != {FIELD_CNT_W{1'b0}} && dec_room;
  wire dec_beat_last = dec_have_q == {{(FIELD_CNT_W - 1) {1'b0}}, 1'b1};
  wire dec_load = seed_busy_q && !dec_drain && beat_valid &&
      (dec_have_q == {FIELD_CNT_W{1'b0}} || (dec_emit && dec_beat_last));

  assign beat_pop = beat_valid && (dec_load || (seed_busy_q && dec_drain));

  wire [3:0] dec_nibble = dec_fields_q[3:0];
  reg [SYM_W-1:0] dec_sym;

  always @(*) begin
    if (!seed_enc_q) begin
      dec_sym = {1'b0, dec_fields_q[1:0]};
    end else begin
      case (dec_nibble)
        4'd1: dec_sym = 3'd0;
        4'd2: dec_sym = 3'd1;
        4'd4: dec_sym = 3'd2;
        4'd8: dec_sym = 3'd3;
        default: dec_sym = SYM_N;
      endcase
    end
  end

  // the read ends with a break item, which closes a short segment, and the end item
  wire tail_ready = seed_busy_q && dec_drain && fetch_open_q == 3'd0 && !seed_rdma_req_valid &&
      !beat_valid && dec_room;
  wire tail_emit = tail_ready && seed_tail_q != TAIL_END;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_have_q <= {FIELD_CNT_W{1'b0}};
      dec_left_q <= {POS_W{1'b0}};
      dec_pos_q <= {POS_W{1'b0}};
      dec_first_q <= 1'b0;
      seed_tail_q <= TAIL_RUN;
      d_valid_q <= 1'b0;
      d_end_q <= 1'b0;
      d_sym_q <= SYM_N;
      d_pos_q <= {POS_W{1'b0}};
    end else begin
      if (seed_start) begin
        dec_have_q  <= {FIELD_CNT_W{1'b0}};
        dec_left_q  <= map_seed_len;
        dec_pos_q   <= {POS_W{1'b0}};
        dec_first_q <= 1'b1;
        seed_tail_q <= TAIL_RUN;
      end else begin
        if (dec_load) begin
          dec_have_q  <= beat_fields;
          dec_first_q <= 1'b0;
        end else if (dec_emit || (seed_stop && seed_busy_q)) begin
          dec_have_q <= seed_stop ? {FIELD_CNT_W{1'b0}} : dec_have_q - 1'b1;
        end
        if (dec_emit) begin
          dec_left_q <= dec_left_q - 1'b1;
          dec_pos_q  <= dec_pos_q + 1'b1;
        end
        if (tail_emit) begin
          seed_tail_q <= seed_tail_q + 1'b1;
        end
      end
      d_valid_q <= dec_emit || tail_emit;
      d_end_q   <= tail_emit && seed_tail_q == TAIL_BREAK;
      d_sym_q   <= dec_emit ? dec_sym : SYM_N;
      d_pos_q   <= dec_pos_q;
    end
  end

  always @(posedge clk) begin
    if (dec_load) begin
      dec_fields_q <= beat_ordered >> beat_skip;
    end else if (dec_emit) begin
      dec_fields_q <= seed_enc_q ? dec_fields_q >> 4 : dec_fields_q >> 2;
    end
  end

  // rolling k-mers, segment runs and window spans
  reg [HASH_W-1:0] kmer_fwd_q;
  reg [HASH_W-1:0] kmer_rev_q;
  reg [4:0] kmer_run_q;
  reg [5:0] kmer_seg_q;
  reg [CTL_W-1:0] kmer_ctl_q;

  wire [1:0] kmer_base = d_sym_q[1:0];
  wire kmer_break = d_end_q || d_sym_q == SYM_N;
  wire [4:0] kmer_run = kmer_break ? 5'd0 : (kmer_run_q == seed_k_q ? seed_k_q : kmer_run_q + 1'b1);
  wire kmer_valid = !kmer_break && kmer_run == seed_k_q;
  wire [5:0] kmer_seg = !kmer_valid ? 6'd0 : (kmer_seg_q == seed_w_q ? seed_w_q : kmer_seg_q + 1'b1);
  wire [IDX_W-1:0] kmer_span = kmer_seg[IDX_W-1:0] - 1'b1;
  wire [HASH_W-1:0] kmer_fwd;
  wire [HASH_W-1:0] kmer_rev;

  // forward fields move up and take the new base at field 0, reverse fields move down and take its
  // complement at field k - 1
  wire [HASH_W-1:0] kmer_fwd_moved = {kmer_fwd_q[HASH_W-3:0], kmer_base};
  wire [HASH_W-1:0] kmer_rev_moved = {2'd0, kmer_rev_q[HASH_W-1:2]};

  generate
    for (byte_index = 0; byte_index < FIELDS; byte_index = byte_index + 1) begin : g_field
      assign kmer_fwd[2*byte_index+:2] = seed_field_mask_q[byte_index] ? kmer_fwd_moved[2*byte_index+:2] :
          2'd0;
      assign kmer_rev[2*byte_index+:2] = seed_top_q[byte_index] ? ~kmer_base : kmer_rev_moved[2*byte_index+:2];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kmer_run_q <= 5'd0;
      kmer_seg_q <= 6'd0;
      kmer_ctl_q <= {CTL_W{1'b0}};
    end else begin
      if (seed_start) begin
        kmer_run_q <= 5'd0;
        kmer_seg_q <= 6'd0;
      end else if (d_valid_q) begin
        kmer_run_q <= kmer_run;
        kmer_seg_q <= kmer_seg;
      end
      kmer_ctl_q <= {d_valid_q, d_end_q, kmer_valid, kmer_seg == seed_w_q, kmer_span, d_pos_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kmer_fwd_q <= {HASH_W{1'b0}};
      kmer_rev_q <= {HASH_W{1'b0}};
    end else if (seed_start) begin
      kmer_fwd_q <= {HASH_W{1'b0}};
      kmer_rev_q <= {HASH_W{1'b0}};
    end else if (d_valid_q) begin
      kmer_fwd_q <= kmer_fwd;
      kmer_rev_q <= kmer_rev;
    end
  end

  // canonical form, compare and select in separate stages
  reg [HASH_W-1:0] canon_fwd_q;
  reg [HASH_W-1:0] canon_rev_q;
  reg              canon_strand_q;
  reg [ CTL_W-1:0] canon_ctl_q;
  reg [HASH_W-1:0] canon_value_q;
  reg              canon_value_strand_q;
  reg [ CTL_W-1:0] canon_value_ctl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canon_ctl_q <= {CTL_W{1'b0}};
      canon_value_ctl_q <= {CTL_W{1'b0}};
    end else begin
      canon_ctl_q <= kmer_ctl_q;
      canon_value_ctl_q <= canon_ctl_q;
    end
  end

  always @(posedge clk) begin
    canon_fwd_q <= kmer_fwd_q;
    canon_rev_q <= kmer_rev_q;
    canon_strand_q <= kmer_rev_q < kmer_fwd_q;
    canon_value_q <= canon_strand_q ? canon_rev_q : canon_fwd_q;
    canon_value_strand_q <= canon_strand_q;
  end

  // hash, one add or xor per stage
  function automatic [HASH_W-1:0] hash_step;
    input integer step;
    input [HASH_W-1:0] value;
    input [HASH_W-1:0] mask;
    begin
      case (step)
        0: hash_step = (~value + (value << 21)) & mask;
        1: hash_step = value ^ (value >> 24);
        2: hash_step = (value + (value << 3) + (value << 8)) & mask;
        3: hash_step = value ^ (value >> 14);
        4: hash_step = (value + (value << 2) + (value << 4)) & mask;
        5: hash_step = value ^ (value >> 28);
        default: hash_step = (value + (value << 31)) & mask;
      endcase
    end
  endfunction

  reg [HASH_W-1:0] hash_value_q[0:HASH_STEPS-1];
  reg [HASH_STEPS-1:0] hash_strand_q;
  reg [CTL_W-1:0] hash_ctl_q[0:HASH_STEPS-1];

  genvar step;
  generate
    for (step = 0; step < HASH_STEPS; step = step + 1) begin : g_hash
      wire [HASH_W-1:0] value_in;
      wire              strand_in;
      wire [ CTL_W-1:0] ctl_in;

      if (step == 0) begin : g_first
        assign value_in  = canon_value_q;
        assign strand_in = canon_value_strand_q;
        assign ctl_in    = canon_value_ctl_q;
      end else begin : g_next
        assign value_in  = hash_value_q[step-1];
        assign strand_in = hash_strand_q[step-1];
        assign ctl_in    = hash_ctl_q[step-1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hash_ctl_q[step] <= {CTL_W{1'b0}};
        end else begin
          hash_ctl_q[step] <= ctl_in;
        end
      end

      always @(posedge clk) begin
        hash_value_q[step]  <= hash_step(step, value_in, seed_hash_mask_q);
        hash_strand_q[step] <= strand_in;
      end
    end
  endgenerate

  // window of the last 32 items, entry 0 the newest
  wire [HASH_W-1:0] win_hash_in = hash_value_q[HASH_STEPS-1];
  wire win_strand_in = hash_strand_q[HASH_STEPS-1];
  wire [CTL_W-1:0] win_ctl_in = hash_ctl_q[HASH_STEPS-1];
  wire [IDX_W-1:0] win_span_in = win_ctl_in[CTL_SPAN_LSB+:IDX_W];

  reg [HASH_W-1:0] win_hash_q[0:WIN-1];
  reg [WIN-1:0] win_strand_q;
  reg [WIN-1:1] win_live_q;
  wire [WIN-1:0] win_dead = {~win_live_q, 1'b0};
  reg [CTL_W-1:0] win_ctl_q;

  genvar entry;
  generate
    for (entry = 0; entry < WIN; entry = entry + 1) begin : g_win
      if (entry == 0) begin : g_newest
        always @(posedge clk) begin
          if (win_ctl_in[CTL_VALID]) begin
            win_hash_q[entry]   <= win_hash_in;
            win_strand_q[entry] <= win_strand_in;
          end
        end
      end else begin : g_older
        localparam [IDX_W-1:0] ENTRY_IDX = entry;

        always @(posedge clk) begin
          if (win_ctl_in[CTL_VALID]) begin
            win_hash_q[entry]   <= win_hash_q[entry-1];
            win_strand_q[entry] <= win_strand_q[entry-1];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            win_live_q[entry] <= 1'b0;
          end else begin
            win_live_q[entry] <= ENTRY_IDX <= win_span_in;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_ctl_q <= {CTL_W{1'b0}};
    end else begin
      win_ctl_q <= win_ctl_in;
    end
  end

  // minimum tree, node n above nodes 2n and 2n + 1, the older entries on the left so that ties keep them
  reg  [NODE_W-1:0] tree_node_q [1:WIN-1];
  reg  [ CTL_W-1:0] tree_ctl_q  [1:TREE_LEVELS];
  wire [NODE_W-1:0] tree_leaf   [0:WIN-1];

  generate
    for (entry = 0; entry < WIN; entry = entry + 1) begin : g_leaf
      localparam [31:0] LEAF_NUM = WIN - 1 - entry;
      localparam [IDX_W-1:0] LEAF_IDX = LEAF_NUM[IDX_W-1:0];
      assign tree_leaf[entry] = {
        win_dead[LEAF_IDX], win_hash_q[LEAF_IDX], LEAF_IDX, win_strand_q[LEAF_IDX]
      };
    end

    for (entry = 1; entry < WIN; entry = entry + 1) begin : g_node
      wire [NODE_W-1:0] left;
      wire [NODE_W-1:0] right;
      wire              right_less = right[NODE_W-1:IDX_W+1] < left[NODE_W-1:IDX_W+1];

      if (entry >= WIN / 2) begin : g_low
        assign left  = tree_leaf[2*entry-WIN];
        assign right = tree_leaf[2*entry+1-WIN];
      end else begin : g_high
        assign left  = tree_node_q[2*entry];
        assign right = tree_node_q[2*entry+1];
      end

      always @(posedge clk) begin
        tree_node_q[entry] <= right_less ? right : left;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : p_tree_ctl
    integer level;
    if (!rst_n) begin
      for (level = 1; level <= TREE_LEVELS; level = level + 1) begin
        tree_ctl_q[level] <= {CTL_W{1'b0}};
      end
    end else begin
      tree_ctl_q[1] <= win_ctl_q;
      for (level = 2; level <= TREE_LEVELS; level = level + 1) begin
        tree_ctl_q[level] <= tree_ctl_q[level-1];
      end
    end
  end

  // minimizer choice
  wire [ CTL_W-1:0] pick_ctl = tree_ctl_q[TREE_LEVELS];
  /* verilator lint_off UNUSEDSIGNAL */
  // entry 0 is live for every k-mer, so the root's dead bit is never read
  wire [NODE_W-1:0] pick_node = tree_node_q[1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HASH_W-1:0] pick_hash = pick_node[IDX_W+1+:HASH_W];
  wire [ IDX_W-1:0] pick_idx = pick_node[1+:IDX_W];
  wire              pick_strand = pick_node[0];
  wire [ POS_W-1:0] pick_pos = pick_ctl[POS_W-1:0] - {{(POS_W - IDX_W) {1'b0}}, pick_idx};
  wire              pick_valid = pick_ctl[CTL_VALID];
  wire              pick_end = pick_ctl[CTL_END];
  wire              pick_kmer = pick_ctl[CTL_KMER];
  wire              pick_full = pick_ctl[CTL_FULL];

  reg               pick_last_valid_q;
  reg  [ POS_W-1:0] pick_last_pos_q;
  reg               pend_valid_q;
  reg  [HASH_W-1:0] pend_hash_q;
  reg  [ POS_W-1:0] pend_pos_q;
  reg               pend_strand_q;

  wire              pick_live = pick_valid && !pick_end && !seed_stop_q;
  wire              pick_new = !(pick_last_valid_q && pick_last_pos_q == pick_pos);
  wire              push_full = pick_live && pick_kmer && pick_full && pick_new;
  wire              push_pend = pick_live && !pick_kmer && pend_valid_q;
  wire              push_end = pick_valid && pick_end;
  wire              out_push = push_full || push_pend || push_end;

  reg  [ OUT_W-1:0] out_in;

  always @(*) begin
    if (push_end) begin
      out_in = {1'b1, seed_error_q, {HASH_W{1'b0}}, seed_count_q};
    end else if (push_pend) begin
      out_in = {1'b0, pend_strand_q, pend_hash_q, pend_pos_q};
    end else begin
      out_in = {1'b0, pick_strand, pick_hash, pick_pos};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_last_valid_q <= 1'b0;
      pend_valid_q <= 1'b0;
      seed_count_q <= {POS_W{1'b0}};
    end else if (seed_start) begin
      pick_last_valid_q <= 1'b0;
      pend_valid_q <= 1'b0;
      seed_count_q <= {POS_W{1'b0}};
    end else begin
      if (push_full) begin
        pick_last_valid_q <= 1'b1;
      end
      if (pick_live) begin
        pend_valid_q <= pick_kmer && !pick_full;
      end
      // a read of n symbols has at most n - 9 minimizers, so the count never saturates
      if (push_full || push_pend) begin
        seed_count_q <= seed_count_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_full) begin
      pick_last_pos_q <= pick_pos;
    end
    if (pick_live && pick_kmer && !pick_full) begin
      pend_hash_q   <= pick_hash;
      pend_pos_q    <= pick_pos;
      pend_strand_q <= pick_strand;
    end
  end

  // output queue, with room kept for every item in the pipeline
  wire             out_valid;
  wire [OUT_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // out_held_q reserves the room, which the checker compares
  wire             out_in_ready;
  wire [      5:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             out_pop = out_valid && look_min_ready;

  cln_fifo #(
      .DATA_W(OUT_W),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(look_min_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_held_q <= {OCC_W{1'b0}};
    end else begin
      out_held_q <= out_held_q + {{(OCC_W - 1) {1'b0}}, dec_emit || tail_emit} +
          {{(OCC_W - 1) {1'b0}}, out_push} - {{(OCC_W - 1) {1'b0}}, pick_valid} -
          {{(OCC_W - 1) {1'b0}}, out_pop};
    end
  end

  assign out_end_pop = out_pop && out_data[OUT_W-1];
  assign seed_min_valid = out_valid;
  assign seed_min_end = out_data[OUT_W-1];
  assign seed_min_strand = out_data[OUT_W-2];
  assign seed_min_error = out_data[OUT_W-2];
  assign seed_min_hash = out_data[POS_W+:HASH_W];
  assign seed_min_pos = out_data[POS_W-1:0];
  assign seed_min_count = out_data[POS_W-1:0];

endmodule
