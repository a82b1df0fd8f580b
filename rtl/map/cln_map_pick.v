module cln_map_pick (
    input wire clk,
    input wire rst_n,

    // start
    input  wire        map_pick_start_valid,
    output wire        pick_start_ready,
    input  wire [12:0] map_pick_count,
    input  wire [ 2:0] map_pick_chains,
    input  wire [15:0] map_pick_min_score,
    input  wire [ 7:0] map_pick_min_anchors,
    input  wire [15:0] map_pick_qlen,
    input  wire [15:0] map_pick_margin,
    input  wire [31:0] map_pick_reflen,
    input  wire        map_pick_cancel,

    // sorted anchors, bits [63:49] are zero
    output wire        pick_anc_rd_en,
    output wire [11:0] pick_anc_rd_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] map_pick_anc_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // dp words, bits [63:33] are zero
    output wire        pick_dp_rd_en,
    output wire [11:0] pick_dp_rd_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] map_pick_dp_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // kept chains
    output wire        pick_chain_valid,
    input  wire        map_pick_chain_ready,
    output wire        pick_chain_strand,
    output wire [31:0] pick_chain_r0,
    output wire [15:0] pick_chain_q0,
    output wire [31:0] pick_chain_r1,
    output wire [15:0] pick_chain_q1,
    output wire [20:0] pick_chain_score,
    output wire [12:0] pick_chain_anchors,
    output wire [31:0] pick_chain_ws,
    output wire [15:0] pick_chain_tlen,
    output wire [15:0] pick_chain_qoff,
    output wire        pick_chain_clip_start,
    output wire        pick_chain_clip_end,

    // end of the selection
    output wire       pick_done_valid,
    input  wire       map_pick_done_ready,
    output wire [2:0] pick_done_chains
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = CLN_MAP_ANC_IDX_W;
  localparam CNT_W = CLN_MAP_ANC_CNT_W;
  localparam F_W = CLN_MAP_F_W;
  localparam SC_W = CLN_MAP_CHAIN_SCORE_W;
  localparam ENDS = CLN_MAP_ENDS;
  localparam TRY_W = 5;
  localparam CHAIN_W = CLN_MAP_CHAIN_W;
  localparam PREDS = CLN_MAP_PREDS;
  localparam GAP_W = 6;

  // used marks, one bit per anchor in words of 64
  localparam MARK_W = 64;
  localparam BIT_W = 6;
  localparam MARK_ADDR_W = IDX_W - BIT_W;
  localparam MARK_WORDS = CLN_MAP_ANCHORS / MARK_W;
  // the mark bank is declared at twice its words, because the wrapper keeps 4,096 bits or fewer in flops
  localparam MARK_DEPTH = 2 * MARK_WORDS;
  localparam MARK_RAM_ADDR_W = MARK_ADDR_W + 1;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SCAN = 4'd1;
  localparam [3:0] ST_SCAN_END = 4'd2;
  localparam [3:0] ST_TRY = 4'd3;
  localparam [3:0] ST_ISSUE = 4'd4;
  localparam [3:0] ST_DATA = 4'd5;
  localparam [3:0] ST_SCORE = 4'd6;
  localparam [3:0] ST_KEEP = 4'd7;
  localparam [3:0] ST_WINDOW = 4'd8;
  localparam [3:0] ST_OFFER = 4'd9;
  localparam [3:0] ST_DONE = 4'd10;

  // job control
  reg  [        3:0] pick_state_q;
  reg  [CHAIN_W-1:0] pick_chains_q;
  reg  [       15:0] pick_min_score_q;
  reg  [        7:0] pick_min_anchors_q;
  reg  [       15:0] pick_qlen_q;
  reg  [       15:0] pick_margin_q;
  reg  [       31:0] pick_reflen_q;
  reg  [  IDX_W-1:0] pick_addr_q;
  reg  [  TRY_W-1:0] pick_try_q;
  reg  [CHAIN_W-1:0] pick_kept_q;

  wire               pick_start = map_pick_start_valid && pick_state_q == ST_IDLE;
  wire               pick_busy = pick_state_q != ST_IDLE && pick_state_q != ST_DONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_chains_q      <= {CHAIN_W{1'b0}};
      pick_min_score_q   <= 16'd0;
      pick_min_anchors_q <= 8'd0;
      pick_qlen_q        <= 16'd0;
      pick_margin_q      <= 16'd0;
      pick_reflen_q      <= 32'd0;
    end else if (pick_start) begin
      pick_chains_q      <= map_pick_chains;
      pick_min_score_q   <= map_pick_min_score;
      pick_min_anchors_q <= map_pick_min_anchors;
      pick_qlen_q        <= map_pick_qlen;
      pick_margin_q      <= map_pick_margin;
      pick_reflen_q      <= map_pick_reflen;
    end
  end

  // dp word fields
  wire [F_W-1:0] dp_f = map_pick_dp_rd_data[CLN_MAP_DP_F_LSB+:F_W];
  wire [IDX_W-1:0] dp_pred = map_pick_dp_rd_data[CLN_MAP_DP_PRED_LSB+:IDX_W];
  wire dp_pred_valid = map_pick_dp_rd_data[CLN_MAP_DP_PRED_VALID];

  // end scan, from the last anchor down, so every later anchor has marked its predecessor
  reg scan_s1_valid_q;
  reg [IDX_W-1:0] scan_s1_index_q;
  reg scan_s2_valid_q;
  reg [IDX_W-1:0] scan_s2_index_q;
  reg [F_W-1:0] scan_s2_f_q;
  reg [IDX_W-1:0] scan_s2_pred_q;
  reg scan_s2_pred_valid_q;
  reg scan_s3_valid_q;
  reg [IDX_W-1:0] scan_s3_index_q;
  reg [F_W-1:0] scan_s3_f_q;

  // named marks of anchors x down to x - 63 while anchor x is in s2. Only the 64 anchors after an
  // anchor can name it, because every predecessor lies within 64 anchors, so the marks slide with the scan
  reg [PREDS-1:0] scan_mark_q;

  wire scan_read = pick_state_q == ST_SCAN;
  wire walk_read = pick_state_q == ST_ISSUE;
  wire scan_busy = scan_s1_valid_q || scan_s2_valid_q || scan_s3_valid_q;
  wire scan_end = !scan_mark_q[0];
  wire [IDX_W-1:0] scan_s2_gap = scan_s2_index_q - scan_s2_pred_q - 1'b1;
  wire scan_s2_named = scan_s2_pred_valid_q && scan_s2_gap < PREDS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_s1_valid_q <= 1'b0;
      scan_s2_valid_q <= 1'b0;
      scan_s3_valid_q <= 1'b0;
    end else begin
      scan_s1_valid_q <= scan_read && !map_pick_cancel;
      scan_s2_valid_q <= scan_s1_valid_q && !map_pick_cancel;
      scan_s3_valid_q <= scan_s2_valid_q && scan_end && !map_pick_cancel;
    end
  end

  always @(posedge clk) begin
    scan_s1_index_q <= pick_addr_q;
    scan_s2_index_q <= scan_s1_index_q;
    scan_s2_f_q <= dp_f;
    scan_s2_pred_q <= dp_pred;
    scan_s2_pred_valid_q <= dp_pred_valid;
    scan_s3_index_q <= scan_s2_index_q;
    scan_s3_f_q <= scan_s2_f_q;
  end

  wire [PREDS-1:0] scan_named_bit = {{(PREDS - 1) {1'b0}}, scan_s2_named} << scan_s2_gap[GAP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_mark_q <= {PREDS{1'b0}};
    end else if (pick_start) begin
      scan_mark_q <= {PREDS{1'b0}};
    end else if (scan_s2_valid_q) begin
      scan_mark_q <= {1'b0, scan_mark_q[PREDS-1:1]} | scan_named_bit;
    end
  end

  // the 16 best ends, highest f first, the scan meets lower indices later and lets them win ties
  reg [ENDS-1:0] top_valid_q;
  reg [F_W*ENDS-1:0] top_f_q;
  reg [IDX_W*ENDS-1:0] top_index_q;
  reg [ENDS-1:0] top_beaten;

  integer slot;
  always @(*) begin
    for (slot = 0; slot < ENDS; slot = slot + 1) begin
      top_beaten[slot] = !top_valid_q[slot] || scan_s3_f_q >= top_f_q[F_W*slot+:F_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_valid_q <= {ENDS{1'b0}};
    end else if (pick_start) begin
      top_valid_q <= {ENDS{1'b0}};
    end else if (scan_s3_valid_q) begin
      top_valid_q <= {top_valid_q[ENDS-2:0], 1'b1};
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENDS; entry = entry + 1) begin : g_top
      if (entry == 0) begin : g_first
        always @(posedge clk) begin
          if (scan_s3_valid_q && top_beaten[0]) begin
            top_f_q[F_W-1:0] <= scan_s3_f_q;
            top_index_q[IDX_W-1:0] <= scan_s3_index_q;
          end
        end
      end else begin : g_next
        always @(posedge clk) begin
          if (scan_s3_valid_q && top_beaten[entry]) begin
            top_f_q[F_W*entry+:F_W] <= top_beaten[entry-1] ? top_f_q[F_W*(entry-1)+:F_W] : scan_s3_f_q;
            top_index_q[IDX_W*entry+:IDX_W] <= top_beaten[entry-1] ?
                top_index_q[IDX_W*(entry-1)+:IDX_W] : scan_s3_index_q;
          end
        end
      end
    end
  endgenerate

  // walks
  wire [3:0] try_slot = pick_try_q[3:0];
  wire try_none = pick_kept_q == pick_chains_q || pick_try_q[TRY_W-1] || !top_valid_q[try_slot];

  reg [F_W-1:0] walk_end_f_q;
  reg walk_first_q;
  reg walk_stop_used_q;
  reg [F_W-1:0] walk_stop_f_q;
  reg [CNT_W-1:0] walk_count_q;
  reg walk_strand_q;
  reg [31:0] walk_r0_q;
  reg [15:0] walk_q0_q;
  reg [31:0] walk_r1_q;
  reg [15:0] walk_q1_q;
  reg signed [SC_W-1:0] walk_score_q;

  wire [31:0] anc_r = map_pick_anc_rd_data[CLN_MAP_ANC_R_LSB+:32];
  wire [15:0] anc_q = map_pick_anc_rd_data[CLN_MAP_ANC_Q_LSB+:16];
  wire anc_strand = map_pick_anc_rd_data[CLN_MAP_ANC_STRAND];

  // used marks, read with the step's dp word and written back with its own bit in the data cycle. A word
  // counts as clear until its first write of the job, so the bank needs no clearing pass
  reg [MARK_WORDS-1:0] used_live_q;
  wire [MARK_W-1:0] used_rd_data;

  wire [MARK_ADDR_W-1:0] used_word = pick_addr_q[IDX_W-1:BIT_W];
  wire [BIT_W-1:0] used_bit = pick_addr_q[BIT_W-1:0];
  wire [MARK_W-1:0] used_old = used_live_q[used_word] ? used_rd_data : {MARK_W{1'b0}};
  wire walk_used = used_old[used_bit];
  wire used_write = pick_state_q == ST_DATA;
  wire [MARK_W-1:0] used_new = used_old | {{(MARK_W - 1) {1'b0}}, 1'b1} << used_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_live_q <= {MARK_WORDS{1'b0}};
    end else if (pick_start) begin
      used_live_q <= {MARK_WORDS{1'b0}};
    end else if (used_write) begin
      used_live_q[used_word] <= 1'b1;
    end
  end

  cln_ram_1r1w #(
      .DATA_W(MARK_W),
      .DEPTH (MARK_DEPTH),
      .ADDR_W(MARK_RAM_ADDR_W)
  ) u_used (
      .clk    (clk),
      .wr_en  (used_write),
      .wr_addr({1'b0, used_word}),
      .wr_data(used_new),
      .rd_en  (walk_read),
      .rd_addr({1'b0, used_word}),
      .rd_data(used_rd_data)
  );

  wire walk_keep = walk_score_q >= $signed(
      {{(SC_W - 16) {pick_min_score_q[15]}}, pick_min_score_q}
  ) && walk_count_q >= {{(CNT_W - 8) {1'b0}}, pick_min_anchors_q};

  wire win_valid;
  wire [31:0] win_ws;
  wire [15:0] win_tlen;
  wire [15:0] win_qoff;
  wire win_clip_start;
  wire win_clip_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_state_q <= ST_IDLE;
      pick_addr_q  <= {IDX_W{1'b0}};
      pick_try_q   <= {TRY_W{1'b0}};
      pick_kept_q  <= {CHAIN_W{1'b0}};
      walk_first_q <= 1'b0;
    end else begin
      case (pick_state_q)
        ST_IDLE: begin
          if (map_pick_start_valid) begin
            pick_addr_q  <= map_pick_count[IDX_W-1:0] - 1'b1;
            pick_try_q   <= {TRY_W{1'b0}};
            pick_kept_q  <= {CHAIN_W{1'b0}};
            pick_state_q <= map_pick_count == {CNT_W{1'b0}} || map_pick_cancel ? ST_DONE : ST_SCAN;
          end
        end
        ST_SCAN: begin
          pick_addr_q <= pick_addr_q - 1'b1;
          if (pick_addr_q == {IDX_W{1'b0}}) begin
            pick_state_q <= ST_SCAN_END;
          end
        end
        ST_SCAN_END: begin
          if (!scan_busy) begin
            pick_state_q <= ST_TRY;
          end
        end
        ST_TRY: begin
          if (try_none) begin
            pick_state_q <= ST_DONE;
          end else begin
            pick_addr_q  <= top_index_q[IDX_W*try_slot+:IDX_W];
            walk_first_q <= 1'b1;
            pick_state_q <= ST_ISSUE;
          end
        end
        ST_ISSUE: pick_state_q <= ST_DATA;
        ST_DATA: begin
          walk_first_q <= 1'b0;
          if (walk_used || !dp_pred_valid) begin
            pick_state_q <= ST_SCORE;
          end else begin
            pick_addr_q  <= dp_pred;
            pick_state_q <= ST_ISSUE;
          end
        end
        ST_SCORE: pick_state_q <= ST_KEEP;
        ST_KEEP: begin
          if (walk_keep) begin
            pick_state_q <= ST_WINDOW;
          end else begin
            pick_try_q   <= pick_try_q + 1'b1;
            pick_state_q <= ST_TRY;
          end
        end
        ST_WINDOW: begin
          if (win_valid) begin
            pick_state_q <= ST_OFFER;
          end
        end
        ST_OFFER: begin
          if (map_pick_chain_ready) begin
            pick_try_q   <= pick_try_q + 1'b1;
            pick_kept_q  <= pick_kept_q + 1'b1;
            pick_state_q <= ST_TRY;
          end
        end
        default: begin
          if (map_pick_done_ready) begin
            pick_state_q <= ST_IDLE;
          end
        end
      endcase

      // a cancel overrides the step, and a chain taken in its cycle still counts
      if (pick_busy && map_pick_cancel) begin
        pick_state_q <= ST_DONE;
      end
    end
  end

  // one step of a walk, the anchor read beside the dp word gives the chain's ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_stop_used_q <= 1'b0;
      walk_count_q     <= {CNT_W{1'b0}};
      walk_score_q     <= {SC_W{1'b0}};
    end else begin
      if (pick_state_q == ST_TRY) begin
        walk_count_q <= {CNT_W{1'b0}};
      end
      if (pick_state_q == ST_DATA) begin
        walk_stop_used_q <= walk_used;
        if (!walk_used) begin
          walk_count_q <= walk_count_q + 1'b1;
        end
      end
      if (pick_state_q == ST_SCORE) begin
        walk_score_q <= walk_stop_used_q ? $signed({1'b0, walk_end_f_q}) -
            $signed({1'b0, walk_stop_f_q}) : $signed({1'b0, walk_end_f_q});
      end
    end
  end

  always @(posedge clk) begin
    if (pick_state_q == ST_TRY) begin
      walk_end_f_q <= top_f_q[F_W*try_slot+:F_W];
    end
    if (pick_state_q == ST_DATA) begin
      walk_stop_f_q <= dp_f;
      if (!walk_used) begin
        walk_r0_q <= anc_r;
        walk_q0_q <= anc_q;
        if (walk_first_q) begin
          walk_strand_q <= anc_strand;
          walk_r1_q <= anc_r;
          walk_q1_q <= anc_q;
        end
      end
    end
  end

  assign pick_dp_rd_en    = scan_read || walk_read;
  assign pick_dp_rd_addr  = pick_addr_q;
  assign pick_anc_rd_en   = walk_read;
  assign pick_anc_rd_addr = pick_addr_q;

  // window of a kept chain
  cln_map_pick_window u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .pick_win_start  (pick_state_q == ST_KEEP && walk_keep),
      .pick_win_cancel (map_pick_cancel),
      .pick_win_r0     (walk_r0_q),
      .pick_win_q0     (walk_q0_q),
      .pick_win_r1     (walk_r1_q),
      .pick_win_q1     (walk_q1_q),
      .pick_win_qlen   (pick_qlen_q),
      .pick_win_margin (pick_margin_q),
      .pick_win_reflen (pick_reflen_q),
      .win_valid_q     (win_valid),
      .win_ws_q        (win_ws),
      .win_tlen_q      (win_tlen),
      .win_qoff_q      (win_qoff),
      .win_clip_start_q(win_clip_start),
      .win_clip_end_q  (win_clip_end)
  );

  // outputs
  assign pick_start_ready      = pick_state_q == ST_IDLE;
  assign pick_chain_valid      = pick_state_q == ST_OFFER;
  assign pick_chain_strand     = walk_strand_q;
  assign pick_chain_r0         = walk_r0_q;
  assign pick_chain_q0         = walk_q0_q;
  assign pick_chain_r1         = walk_r1_q;
  assign pick_chain_q1         = walk_q1_q;
  assign pick_chain_score      = walk_score_q;
  assign pick_chain_anchors    = walk_count_q;
  assign pick_chain_ws         = win_ws;
  assign pick_chain_tlen       = win_tlen;
  assign pick_chain_qoff       = win_qoff;
  assign pick_chain_clip_start = win_clip_start;
  assign pick_chain_clip_end   = win_clip_end;
  assign pick_done_valid       = pick_state_q == ST_DONE;
  assign pick_done_chains      = pick_kept_q;

endmodule
