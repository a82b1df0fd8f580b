module cln_map_seed_window (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seed_start,
    input  wire        seed_stop_q,
    input  wire        seed_error_q,
    input  wire        hash_valid,
    input  wire        hash_end,
    input  wire        hash_kmer,
    input  wire        hash_full,
    input  wire [ 4:0] hash_span,
    input  wire [55:0] hash_value,
    input  wire        hash_strand,
    output wire        pick_valid,
    output wire        out_push,
    output wire        out_pop,
    output wire        out_end_pop,
    output wire        seed_min_valid,
    input  wire        look_min_ready,
    output wire [55:0] seed_min_hash,
    output wire [15:0] seed_min_pos,
    output wire        seed_min_strand,
    output wire        seed_min_end,
    output wire        seed_min_error,
    output wire [15:0] seed_min_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HASH_W = CLN_MAP_HASH_W;
  localparam POS_W = CLN_LEN_W;
  localparam OUT_DEPTH = 32;
  localparam OUT_W = 1 + 1 + HASH_W + POS_W;
  localparam WIN = CLN_MAP_W_MAX;
  localparam IDX_W = 5;
  localparam NODE_W = 1 + HASH_W + IDX_W + 1;
  localparam TREE_LEVELS = 5;
  // control word of an item: valid, end, valid k-mer, full window, window span
  localparam CTL_W = 1 + 1 + 1 + 1 + IDX_W;
  localparam CTL_VALID = CTL_W - 1;
  localparam CTL_END = CTL_W - 2;
  localparam CTL_KMER = CTL_W - 3;
  localparam CTL_FULL = CTL_W - 4;

  // window of the last 32 items, entry 0 the newest
  wire [CTL_W-1:0] win_ctl_in = {hash_valid, hash_end, hash_kmer, hash_full, hash_span};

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
          if (hash_valid) begin
            win_hash_q[entry]   <= hash_value;
            win_strand_q[entry] <= hash_strand;
          end
        end
      end else begin : g_older
        localparam [IDX_W-1:0] ENTRY_IDX = entry;

        always @(posedge clk) begin
          if (hash_valid) begin
            win_hash_q[entry]   <= win_hash_q[entry-1];
            win_strand_q[entry] <= win_strand_q[entry-1];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            win_live_q[entry] <= 1'b0;
          end else begin
            win_live_q[entry] <= ENTRY_IDX <= hash_span;
          end
        end
      end
    end
  endgenerate

  // hash order of neighbouring entries
  // Only the newest two entries are compared. The result moves along with the entries, so the first tree
  // level needs no comparator of its own.
  wire           win_newer_less = win_hash_q[0] < win_hash_q[1];
  reg  [WIN-1:2] win_less_q;
  wire [WIN-1:1] win_less = {win_less_q, win_newer_less};

  always @(posedge clk) begin
    if (hash_valid) begin
      win_less_q <= {win_less_q[WIN-2:2], win_newer_less};
    end
  end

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
      wire              right_less;

      if (entry >= WIN / 2) begin : g_low
        localparam OLDER = 2 * WIN - 1 - 2 * entry;

        assign left = tree_leaf[2*entry-WIN];
        assign right = tree_leaf[2*entry+1-WIN];
        assign right_less = win_dead[OLDER-1] ? win_dead[OLDER] && win_less[OLDER] :
            win_dead[OLDER] || win_less[OLDER];
      end else begin : g_high
        assign left = tree_node_q[2*entry];
        assign right = tree_node_q[2*entry+1];
        assign right_less = right[NODE_W-1:IDX_W+1] < left[NODE_W-1:IDX_W+1];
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
  reg  [ POS_W-1:0] pick_item_q;
  wire [ POS_W-1:0] pick_pos = pick_item_q - {{(POS_W - IDX_W) {1'b0}}, pick_idx};
  wire              pick_end = pick_ctl[CTL_END];
  wire              pick_kmer = pick_ctl[CTL_KMER];
  wire              pick_full = pick_ctl[CTL_FULL];

  assign pick_valid = pick_ctl[CTL_VALID];

  reg               pick_last_valid_q;
  reg  [ POS_W-1:0] pick_last_pos_q;
  reg               pend_valid_q;
  reg  [HASH_W-1:0] pend_hash_q;
  reg  [ POS_W-1:0] pend_pos_q;
  reg               pend_strand_q;
  reg  [ POS_W-1:0] seed_count_q;

  wire              pick_live = pick_valid && !pick_end && !seed_stop_q;
  wire              pick_new = !(pick_last_valid_q && pick_last_pos_q == pick_pos);
  wire              push_full = pick_live && pick_kmer && pick_full && pick_new;
  wire              push_pend = pick_live && !pick_kmer && pend_valid_q;
  wire              push_end = pick_valid && pick_end;

  assign out_push = push_full || push_pend || push_end;

  reg [OUT_W-1:0] out_in;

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
      pick_item_q <= {POS_W{1'b0}};
      seed_count_q <= {POS_W{1'b0}};
    end else if (seed_start) begin
      pick_last_valid_q <= 1'b0;
      pend_valid_q <= 1'b0;
      pick_item_q <= {POS_W{1'b0}};
      seed_count_q <= {POS_W{1'b0}};
    end else begin
      // an item's position is the number of items before it in the read, except for the end item
      if (pick_valid) begin
        pick_item_q <= pick_item_q + 1'b1;
      end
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

  // output queue, its room reserved by the decoder
  wire             out_valid;
  wire [OUT_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // the decoder's count of held items reserves the room, which the checker compares
  wire             out_in_ready;
  wire [      5:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_pop = out_valid && look_min_ready;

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

  assign out_end_pop = out_pop && out_data[OUT_W-1];
  assign seed_min_valid = out_valid;
  assign seed_min_end = out_data[OUT_W-1];
  assign seed_min_strand = out_data[OUT_W-2];
  assign seed_min_error = out_data[OUT_W-2];
  assign seed_min_hash = out_data[POS_W+:HASH_W];
  assign seed_min_pos = out_data[POS_W-1:0];
  assign seed_min_count = out_data[POS_W-1:0];

endmodule
