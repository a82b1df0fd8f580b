module cln_term #(
    parameter NUM_CELLS = 64,
    parameter RES_DEPTH = 4
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    arr_pipe_adv,
    input  wire [20*NUM_CELLS-1:0] arr_rel,
    input  wire                    band_info_valid,
    input  wire [             1:0] band_info_seq,
    input  wire [             4:0] band_info_tag,
    input  wire [             1:0] band_info_mode,
    input  wire                    band_info_cigar,
    input  wire [             7:0] band_info_status,
    input  wire [            15:0] band_info_qlen,
    input  wire [            15:0] band_info_tlen,
    input  wire [            31:0] band_info_zdrop,
    input  wire [            31:0] band_info_min,
    input  wire                    band_tok_valid,
    input  wire                    band_tok_empty,
    input  wire                    band_tok_first,
    input  wire                    band_tok_last,
    input  wire                    band_tok_kill,
    input  wire                    band_tok_err,
    input  wire [            15:0] band_tok_step,
    input  wire [            15:0] band_tok_i0,
    input  wire [            18:0] band_tok_diag,
    input  wire [             5:0] band_tok_kend,
    input  wire                    band_tok_row,
    input  wire [            24:0] band_tok_bound,
    input  wire [             7:0] band_tok_gap_extend,
    input  wire [   NUM_CELLS-1:0] band_tok_mat,
    output wire                    term_kmax_valid,
    output wire [             5:0] term_kmax,
    output wire                    term_kmax_has,
    output reg                     term_stop,
    output reg  [             1:0] term_stop_seq,
    output wire                    term_res_done,
    output reg  [             6:0] term_cells,
    output wire                    term_res_valid,
    input  wire                    tb_res_ready,
    output wire [             4:0] term_res_tag,
    output wire [             7:0] term_res_status,
    output wire [             7:0] term_res_flags,
    output wire [            31:0] term_res_score,
    output wire [            15:0] term_res_qend,
    output wire [            15:0] term_res_tend,
    output wire                    term_res_rows,
    output wire                    term_res_tiled,
    output wire                    term_res_walk,
    output wire                    term_res_local,
    output wire [            16:0] term_res_step,
    output wire [             5:0] term_res_k
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = CLN_REL_W;
  localparam CMP_W = 16;
  localparam SCORE_W = CLN_SCORE_W;
  localparam IDX_W = 6;
  localparam POS_W = 19;
  localparam SKEW_W = 28;
  localparam GAP_W = SCORE_W + 3;
  localparam NODE_W = 1 + IDX_W + REL_W;
  localparam LOW_NODES = NUM_CELLS / 4;
  localparam TREE_NODES = 16;
  localparam [16:0] TILED_SPAN = CLN_TILE_STEPS + 1;
  localparam INFO_W = 2 + 5 + 2 + 1 + 8 + 16 + 16 + 32 + 32;
  localparam RES_W = 5 + 8 + 8 + 32 + 16 + 16 + 1 + 1 + 1 + 1 + 17 + 6;

  // cells of one step differ by less than 2^15, so 16 residue bits order them
  function automatic beats;
    input [NODE_W-1:0] low;
    input [NODE_W-1:0] high;
    reg [CMP_W-1:0] diff;
    begin
      diff  = low[CMP_W-1:0] - high[CMP_W-1:0];
      beats = high[NODE_W-1] && (!low[NODE_W-1] || diff[CMP_W-1]);
    end
  endfunction

  // four nodes in index order, all six compares in parallel, the lower index wins ties
  function automatic [NODE_W-1:0] node_max4;
    input [4*NODE_W-1:0] nodes;
    reg [NODE_W-1:0] node_0;
    reg [NODE_W-1:0] node_1;
    reg [NODE_W-1:0] node_2;
    reg [NODE_W-1:0] node_3;
    reg beats_01;
    reg beats_02;
    reg beats_03;
    reg beats_12;
    reg beats_13;
    reg beats_23;
    begin
      {node_3, node_2, node_1, node_0} = nodes;
      beats_01 = beats(node_0, node_1);
      beats_02 = beats(node_0, node_2);
      beats_03 = beats(node_0, node_3);
      beats_12 = beats(node_1, node_2);
      beats_13 = beats(node_1, node_3);
      beats_23 = beats(node_2, node_3);
      node_max4 = ({NODE_W{!beats_01 && !beats_02 && !beats_03}} & node_0) |
          ({NODE_W{beats_01 && !beats_12 && !beats_13}} & node_1) |
          ({NODE_W{beats_02 && beats_12 && !beats_23}} & node_2) |
          ({NODE_W{beats_03 && beats_13 && beats_23}} & node_3);
    end
  endfunction

  // s1 token, aligned with the array's loop registers
  reg                 s1_valid_q;
  reg                 s1_empty_q;
  reg                 s1_kill_q;
  reg                 s1_first_q;
  reg                 s1_last_q;
  reg                 s1_err_q;
  reg [         15:0] s1_step_q;
  reg [         15:0] s1_i0_q;
  reg [    POS_W-1:0] s1_diag_q;
  reg [          5:0] s1_kend_q;
  reg                 s1_row_q;
  reg [         24:0] s1_bound_q;
  reg [          7:0] s1_gap_extend_q;
  reg [NUM_CELLS-1:0] s1_mat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_empty_q <= 1'b0;
      s1_kill_q  <= 1'b0;
    end else if (arr_pipe_adv) begin
      s1_valid_q <= band_tok_valid || band_tok_kill;
      s1_empty_q <= band_tok_empty;
      s1_kill_q  <= band_tok_kill;
    end
  end

  always @(posedge clk) begin
    if (arr_pipe_adv) begin
      s1_first_q <= band_tok_first;
      s1_last_q <= band_tok_last;
      s1_err_q <= band_tok_err;
      s1_step_q <= band_tok_step;
      s1_i0_q <= band_tok_i0;
      s1_diag_q <= band_tok_diag;
      s1_kend_q <= band_tok_kend;
      s1_row_q <= band_tok_row;
      s1_bound_q <= band_tok_bound;
      s1_gap_extend_q <= band_tok_gap_extend;
      s1_mat_q <= band_tok_mat;
    end
  end

  // band maximum, first level
  wire [NODE_W*NUM_CELLS-1:0] leaf;
  wire [NODE_W*LOW_NODES-1:0] low_node;

  genvar leaf_idx;
  genvar group;
  generate
    for (leaf_idx = 0; leaf_idx < NUM_CELLS; leaf_idx = leaf_idx + 1) begin : g_leaf
      localparam [IDX_W-1:0] LEAF_INDEX = leaf_idx;
      assign leaf[NODE_W*leaf_idx+:NODE_W] = {
        s1_mat_q[leaf_idx], LEAF_INDEX, arr_rel[REL_W*leaf_idx+:REL_W]
      };
    end
    for (group = 0; group < LOW_NODES; group = group + 1) begin : g_low
      assign low_node[NODE_W*group+:NODE_W] = node_max4(leaf[4*NODE_W*group+:4*NODE_W]);
    end
  endgenerate

  // matrix cells of the step
  reg [6:0] cell_count;
  integer cell_idx;
  always @(*) begin
    cell_count = 7'd0;
    for (cell_idx = 0; cell_idx < NUM_CELLS; cell_idx = cell_idx + 1) begin
      cell_count = cell_count + {6'd0, s1_mat_q[cell_idx]};
    end
  end

  // e * (i - j) of the band maximum is e * (i0 - j0) + 2 * e * kmax
  wire [SKEW_W-1:0] skew_base_scaled = $signed(s1_diag_q) * $signed({1'b0, s1_gap_extend_q});

  // t1 stage
  reg t1_valid_q;
  reg t1_empty_q;
  reg t1_kill_q;
  reg t1_first_q;
  reg t1_last_q;
  reg t1_err_q;
  reg [15:0] t1_step_q;
  reg [15:0] t1_i0_q;
  reg [5:0] t1_kend_q;
  reg t1_row_q;
  reg [24:0] t1_bound_q;
  reg [7:0] t1_gap_extend_q;
  reg [SKEW_W-1:0] t1_skew_base_q;
  reg [NODE_W*LOW_NODES-1:0] t1_node_q;
  reg [6:0] t1_cells_q;
  reg [REL_W-1:0] t1_rel_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t1_empty_q <= 1'b0;
      t1_kill_q  <= 1'b0;
    end else if (arr_pipe_adv) begin
      t1_valid_q <= s1_valid_q;
      t1_empty_q <= s1_empty_q;
      t1_kill_q  <= s1_kill_q;
    end
  end

  always @(posedge clk) begin
    if (arr_pipe_adv) begin
      t1_first_q <= s1_first_q;
      t1_last_q <= s1_last_q;
      t1_err_q <= s1_err_q;
      t1_step_q <= s1_step_q;
      t1_i0_q <= s1_i0_q;
      t1_kend_q <= s1_kend_q;
      t1_row_q <= s1_row_q;
      t1_bound_q <= s1_bound_q;
      t1_gap_extend_q <= s1_gap_extend_q;
      t1_skew_base_q <= skew_base_scaled;
      t1_node_q <= low_node;
      t1_cells_q <= cell_count;
      t1_rel_row_q <= arr_rel[REL_W*s1_kend_q+:REL_W];
    end
  end

  // band maximum, second and third levels
  // a smaller array leaves the upper tree inputs as invalid nodes, which never win
  wire [NODE_W*TREE_NODES-1:0] tree_node;
  wire [4*NODE_W-1:0] mid_node;

  generate
    if (LOW_NODES < TREE_NODES) begin : g_pad
      assign tree_node = {{(NODE_W * (TREE_NODES - LOW_NODES)) {1'b0}}, t1_node_q};
    end else begin : g_full
      assign tree_node = t1_node_q;
    end

    for (group = 0; group < 4; group = group + 1) begin : g_mid
      assign mid_node[NODE_W*group+:NODE_W] = node_max4(tree_node[4*NODE_W*group+:4*NODE_W]);
    end
  endgenerate

  wire [NODE_W-1:0] top_node = node_max4(mid_node);

  wire max_valid = top_node[NODE_W-1];
  wire [IDX_W-1:0] max_index = top_node[REL_W+:IDX_W];
  wire [REL_W-1:0] max_rel = top_node[REL_W-1:0];

  assign term_kmax_valid = t1_valid_q && max_valid;
  assign term_kmax = max_index;
  assign term_kmax_has = max_valid;

  // p1 stage
  reg              p1_valid_q;
  reg              p1_empty_q;
  reg              p1_kill_q;
  reg              p1_first_q;
  reg              p1_last_q;
  reg              p1_err_q;
  reg [ IDX_W-1:0] p1_kend_q;
  reg [      15:0] p1_step_q;
  reg [      15:0] p1_i0_q;
  reg              p1_row_q;
  reg              p1_reach_q;
  reg [      24:0] p1_bound_q;
  reg [       7:0] p1_gap_extend_q;
  reg [SKEW_W-1:0] p1_skew_base_q;
  reg              p1_has_q;
  reg [ IDX_W-1:0] p1_kmax_q;
  reg [ REL_W-1:0] p1_rel_max_q;
  reg [       6:0] p1_cells_q;
  reg [ REL_W-1:0] p1_rel_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_empty_q <= 1'b0;
      p1_kill_q  <= 1'b0;
    end else begin
      p1_valid_q <= arr_pipe_adv && t1_valid_q;
      p1_empty_q <= arr_pipe_adv && t1_empty_q;
      p1_kill_q  <= arr_pipe_adv && t1_kill_q;
    end
  end

  always @(posedge clk) begin
    p1_first_q <= t1_first_q;
    p1_last_q <= t1_last_q;
    p1_err_q <= t1_err_q;
    p1_kend_q <= t1_kend_q;
    p1_step_q <= t1_step_q;
    p1_i0_q <= t1_i0_q;
    p1_row_q <= t1_row_q;
    p1_reach_q <= max_valid && t1_row_q && (max_index == t1_kend_q);
    p1_bound_q <= t1_bound_q;
    p1_gap_extend_q <= t1_gap_extend_q;
    p1_skew_base_q <= t1_skew_base_q;
    p1_has_q <= max_valid;
    p1_kmax_q <= max_index;
    p1_rel_max_q <= max_rel;
    p1_cells_q <= t1_cells_q;
    p1_rel_row_q <= t1_rel_row_q;
  end

  // absolute band maximum from the previous one
  reg  [SCORE_W-1:0] ref_abs_q;
  reg  [  REL_W-1:0] ref_rel_q;
  wire [SCORE_W-1:0] base_abs = p1_first_q ? {SCORE_W{1'b0}} : ref_abs_q;
  wire [  REL_W-1:0] base_rel = p1_first_q ? {REL_W{1'b0}} : ref_rel_q;
  wire [  REL_W-1:0] max_step = p1_rel_max_q - base_rel;
  wire [SCORE_W-1:0] abs_max = base_abs + {{(SCORE_W - REL_W) {max_step[REL_W-1]}}, max_step};
  wire [  REL_W-1:0] row_offset = p1_rel_row_q - p1_rel_max_q;

  always @(posedge clk) begin
    if (p1_valid_q) begin
      ref_abs_q <= p1_has_q ? abs_max : base_abs;
      ref_rel_q <= p1_has_q ? p1_rel_max_q : base_rel;
    end
  end

  // position and skew of the band maximum
  wire [       15:0] max_i = p1_i0_q + {10'd0, p1_kmax_q};
  wire [       15:0] max_j = p1_step_q - max_i;
  wire [       14:0] kmax_scaled = {1'b0, p1_gap_extend_q} * {1'b0, p1_kmax_q};
  wire [ SKEW_W-1:0] max_skew = p1_skew_base_q + {{(SKEW_W - 16) {1'b0}}, kmax_scaled, 1'b0};

  // p2 stage
  reg                p2_valid_q;
  reg                p2_empty_q;
  reg                p2_kill_q;
  reg                p2_first_q;
  reg                p2_last_q;
  reg                p2_err_q;
  reg  [  IDX_W-1:0] p2_kend_q;
  reg  [  IDX_W-1:0] p2_kmax_q;
  reg  [       15:0] p2_step_q;
  reg                p2_row_q;
  reg                p2_reach_q;
  reg                p2_has_q;
  reg  [SCORE_W-1:0] p2_abs_max_q;
  reg  [  REL_W-1:0] p2_row_offset_q;
  reg  [       24:0] p2_bound_q;
  reg  [       15:0] p2_max_i_q;
  reg  [       15:0] p2_max_j_q;
  reg  [ SKEW_W-1:0] p2_skew_q;
  reg  [        6:0] p2_cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p2_empty_q <= 1'b0;
      p2_kill_q  <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
      p2_empty_q <= p1_empty_q;
      p2_kill_q  <= p1_kill_q;
    end
  end

  always @(posedge clk) begin
    p2_first_q <= p1_first_q;
    p2_last_q <= p1_last_q;
    p2_err_q <= p1_err_q;
    p2_kend_q <= p1_kend_q;
    p2_kmax_q <= p1_kmax_q;
    p2_step_q <= p1_step_q;
    p2_row_q <= p1_row_q;
    p2_reach_q <= p1_reach_q;
    p2_has_q <= p1_has_q;
    p2_abs_max_q <= abs_max;
    p2_row_offset_q <= row_offset;
    p2_bound_q <= p1_bound_q;
    p2_max_i_q <= max_i;
    p2_max_j_q <= max_j;
    p2_skew_q <= max_skew;
    p2_cells_q <= p1_cells_q;
  end

  // job records, taken by the first token of each job
  wire [INFO_W-1:0] info_push = {
    band_info_seq,
    band_info_tag,
    band_info_mode,
    band_info_cigar,
    band_info_status,
    band_info_qlen,
    band_info_tlen,
    band_info_zdrop,
    band_info_min
  };
  wire [INFO_W-1:0] info_head;
  wire info_pop = p2_empty_q || (p2_valid_q && p2_first_q);

  /* verilator lint_off UNUSEDSIGNAL */
  // the band never starts more jobs than the queues hold
  wire info_valid;
  wire info_ready;
  wire [$clog2(RES_DEPTH+1)-1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(INFO_W),
      .DEPTH (RES_DEPTH)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (band_info_valid),
      .in_ready (info_ready),
      .in_data  (info_push),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data (info_head),
      .count    (info_count)
  );

  reg  [INFO_W-1:0] job_info_q;
  wire [INFO_W-1:0] job_info = info_pop ? info_head : job_info_q;

  always @(posedge clk) begin
    if (info_pop) begin
      job_info_q <= info_head;
    end
  end

  wire [15:0] job_qlen = job_info[80+:16];

  // running best cells, updated by every token of the job
  reg best_v_q;
  reg [SCORE_W-1:0] best_h_q;
  reg [15:0] best_i_q;
  reg [15:0] best_j_q;
  reg [IDX_W-1:0] best_k_q;
  reg [IDX_W-1:0] row_k_q;
  reg [SKEW_W-1:0] best_skew_q;
  reg row_v_q;
  reg [SCORE_W-1:0] row_h_q;
  reg [15:0] row_j_q;
  reg reached_q;

  wire best_v = !p2_first_q && best_v_q;
  wire row_v = !p2_first_q && row_v_q;
  wire [SCORE_W-1:0] abs_row = p2_abs_max_q + {{(SCORE_W - REL_W) {p2_row_offset_q[REL_W-1]}}, p2_row_offset_q};
  wire [SCORE_W-1:0] reach_score = p2_abs_max_q + {7'd0, p2_bound_q};

  // margin of the band maximum below the best cell, less e times the skew, for z-drop
  wire [GAP_W-1:0] best_ext = {{(GAP_W - SCORE_W) {best_h_q[SCORE_W-1]}}, best_h_q};
  wire [GAP_W-1:0] max_ext = {{(GAP_W - SCORE_W) {p2_abs_max_q[SCORE_W-1]}}, p2_abs_max_q};
  wire [GAP_W-1:0] skew_ext = {{(GAP_W - SKEW_W) {p2_skew_q[SKEW_W-1]}}, p2_skew_q};
  wire [GAP_W-1:0] best_skew_ext = {{(GAP_W - SKEW_W) {best_skew_q[SKEW_W-1]}}, best_skew_q};
  wire [GAP_W-1:0] margin_below = best_ext - max_ext - skew_ext + best_skew_ext;
  wire [GAP_W-1:0] margin_above = best_ext - max_ext + skew_ext - best_skew_ext;
  wire skew_above = $signed(p2_skew_q) >= $signed(best_skew_q);

  // earliest step wins ties
  wire improve = p2_has_q && (!best_v || ($signed(p2_abs_max_q) > $signed(best_h_q)));
  wire best_v_new = best_v || p2_has_q;
  wire [SCORE_W-1:0] best_h_new = improve ? p2_abs_max_q : best_h_q;
  wire [15:0] best_i_new = improve ? p2_max_i_q : best_i_q;
  wire [15:0] best_j_new = improve ? p2_max_j_q : best_j_q;
  wire [IDX_W-1:0] best_k_new = improve ? p2_kmax_q : best_k_q;
  wire [SKEW_W-1:0] best_skew_new = improve ? p2_skew_q : best_skew_q;

  // last query row
  wire row_improve = p2_row_q && (!row_v || ($signed(abs_row) > $signed(row_h_q)));
  wire row_v_new = row_v || p2_row_q;
  wire [SCORE_W-1:0] row_h_new = row_improve ? abs_row : row_h_q;
  wire [15:0] row_j_new = row_improve ? (p2_step_q - job_qlen + 16'd1) : row_j_q;
  wire [IDX_W-1:0] row_k_new = row_improve ? p2_kend_q : row_k_q;
  wire reached_new = (!p2_first_q && reached_q) || p2_reach_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_v_q  <= 1'b0;
      row_v_q   <= 1'b0;
      reached_q <= 1'b0;
    end else if (p2_valid_q) begin
      best_v_q  <= best_v_new;
      row_v_q   <= row_v_new;
      reached_q <= reached_new;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_q) begin
      best_h_q <= best_h_new;
      best_i_q <= best_i_new;
      best_j_q <= best_j_new;
      best_k_q <= best_k_new;
      row_k_q <= row_k_new;
      best_skew_q <= best_skew_new;
      row_h_q <= row_h_new;
      row_j_q <= row_j_new;
    end
  end

  // p3 stage
  reg               p3_valid_q;
  reg               p3_empty_q;
  reg               p3_kill_q;
  reg               p3_first_q;
  reg               p3_last_q;
  reg               p3_err_q;
  reg [  IDX_W-1:0] p3_best_k_q;
  reg [  IDX_W-1:0] p3_row_k_q;
  reg [  IDX_W-1:0] p3_end_k_q;
  reg               p3_has_q;
  reg               p3_improve_q;
  reg               p3_best_v_old_q;
  reg [  GAP_W-1:0] p3_margin_q;
  reg [  GAP_W-1:0] p3_margin_alt_q;
  reg               p3_skew_above_q;
  reg [SCORE_W-1:0] p3_reach_score_q;
  reg               p3_best_v_q;
  reg [SCORE_W-1:0] p3_best_h_q;
  reg [       15:0] p3_best_i_q;
  reg [       15:0] p3_best_j_q;
  reg               p3_row_v_q;
  reg [SCORE_W-1:0] p3_row_h_q;
  reg [       15:0] p3_row_j_q;
  reg               p3_reached_q;
  reg               p3_end_v_q;
  reg [SCORE_W-1:0] p3_end_h_q;
  reg [        6:0] p3_cells_q;
  reg [ INFO_W-1:0] p3_info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
      p3_empty_q <= 1'b0;
      p3_kill_q  <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
      p3_empty_q <= p2_empty_q;
      p3_kill_q  <= p2_kill_q;
    end
  end

  always @(posedge clk) begin
    p3_first_q <= p2_first_q;
    p3_last_q <= p2_last_q;
    p3_err_q <= p2_err_q;
    p3_best_k_q <= best_k_new;
    p3_row_k_q <= row_k_new;
    p3_end_k_q <= p2_kend_q;
    p3_has_q <= p2_has_q;
    p3_improve_q <= improve;
    p3_best_v_old_q <= best_v;
    p3_margin_q <= margin_below;
    p3_margin_alt_q <= margin_above;
    p3_skew_above_q <= skew_above;
    p3_reach_score_q <= reach_score;
    p3_best_v_q <= best_v_new;
    p3_best_h_q <= best_h_new;
    p3_best_i_q <= best_i_new;
    p3_best_j_q <= best_j_new;
    p3_row_v_q <= row_v_new;
    p3_row_h_q <= row_h_new;
    p3_row_j_q <= row_j_new;
    p3_reached_q <= reached_new;
    p3_end_v_q <= p2_row_q && p2_last_q;
    p3_end_h_q <= abs_row;
    p3_cells_q <= p2_cells_q;
    p3_info_q <= job_info;
  end

  wire [ 1:0] p3_seq;
  wire [ 4:0] p3_tag;
  wire [ 1:0] p3_mode;
  wire        p3_cigar;
  wire [ 7:0] p3_status;
  wire [15:0] p3_qlen;
  wire [15:0] p3_tlen;
  wire [31:0] p3_zdrop;
  wire [31:0] p3_min;
  assign {p3_seq, p3_tag, p3_mode, p3_cigar, p3_status, p3_qlen, p3_tlen, p3_zdrop, p3_min} = p3_info_q;

  wire p3_global = p3_mode == CLN_MODE_GLOBAL;

  // stop conditions, the first step that holds one ends the job
  reg job_drop_q;
  reg job_err_q;
  reg job_below_q;

  wire step_live = p3_valid_q && (p3_first_q || !job_drop_q);

  // z-drop can only hold on a step that leaves the best cell as it was
  wire [GAP_W-1:0] drop_margin = p3_skew_above_q ? p3_margin_q : p3_margin_alt_q;
  wire zdrop = !p3_global && (p3_zdrop != 32'd0) && p3_has_q && !p3_improve_q && p3_best_v_old_q &&
      ($signed(
      drop_margin
  ) > $signed(
      {{(GAP_W - 32) {1'b0}}, p3_zdrop}
  ));

  wire below_now = !p3_has_q || ($signed(p3_reach_score_q) < $signed(p3_min));
  wire best_below = !p3_best_v_q || ($signed(p3_best_h_q) < $signed(p3_min));
  wire reject = p3_has_q && !p3_first_q && !p3_last_q && below_now && job_below_q &&
      (p3_global || best_below);

  wire job_err = (!p3_first_q && job_err_q) || p3_err_q;
  wire stop = reject || zdrop;
  // a kill token computed nothing, so it ends the job without a stop to the band
  wire finish = step_live && (p3_last_q || stop || p3_kill_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_drop_q <= 1'b0;
      job_err_q <= 1'b0;
      job_below_q <= 1'b0;
      term_stop <= 1'b0;
      term_stop_seq <= 2'd0;
      term_cells <= 7'd0;
    end else begin
      term_stop <= step_live && stop && !p3_last_q && !p3_kill_q;
      term_stop_seq <= p3_seq;
      term_cells <= (step_live && !p3_kill_q) ? p3_cells_q : 7'd0;
      if (step_live) begin
        job_drop_q  <= finish;
        job_err_q   <= job_err;
        job_below_q <= below_now;
      end
    end
  end

  // p4 stage, the result
  reg               p4_valid_q;
  reg               p4_empty_q;
  reg               p4_kill_q;
  reg [        4:0] p4_tag_q;
  reg [        1:0] p4_mode_q;
  reg               p4_cigar_q;
  reg [  IDX_W-1:0] p4_best_k_q;
  reg [  IDX_W-1:0] p4_row_k_q;
  reg [  IDX_W-1:0] p4_end_k_q;
  reg [        7:0] p4_status_q;
  reg [       15:0] p4_qlen_q;
  reg [       15:0] p4_tlen_q;
  reg [       31:0] p4_min_q;
  reg               p4_err_q;
  reg               p4_reject_q;
  reg               p4_zdrop_q;
  reg               p4_reached_q;
  reg               p4_end_v_q;
  reg [SCORE_W-1:0] p4_end_h_q;
  reg               p4_best_v_q;
  reg [SCORE_W-1:0] p4_best_h_q;
  reg [       15:0] p4_best_i_q;
  reg [       15:0] p4_best_j_q;
  reg               p4_row_v_q;
  reg [SCORE_W-1:0] p4_row_h_q;
  reg [       15:0] p4_row_j_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
      p4_empty_q <= 1'b0;
      p4_kill_q  <= 1'b0;
    end else begin
      p4_valid_q <= finish;
      p4_empty_q <= p3_empty_q;
      p4_kill_q  <= p3_kill_q;
    end
  end

  always @(posedge clk) begin
    p4_tag_q <= p3_tag;
    p4_mode_q <= p3_mode;
    p4_cigar_q <= p3_cigar;
    p4_best_k_q <= p3_best_k_q;
    p4_row_k_q <= p3_row_k_q;
    p4_end_k_q <= p3_end_k_q;
    p4_status_q <= p3_status;
    p4_qlen_q <= p3_qlen;
    p4_tlen_q <= p3_tlen;
    p4_min_q <= p3_min;
    p4_err_q <= job_err;
    p4_reject_q <= reject;
    p4_zdrop_q <= zdrop;
    p4_reached_q <= p3_reached_q;
    p4_end_v_q <= p3_end_v_q;
    p4_end_h_q <= p3_end_h_q;
    p4_best_v_q <= p3_best_v_q;
    p4_best_h_q <= p3_best_h_q;
    p4_best_i_q <= p3_best_i_q;
    p4_best_j_q <= p3_best_j_q;
    p4_row_v_q <= p3_row_v_q;
    p4_row_h_q <= p3_row_h_q;
    p4_row_j_q <= p3_row_j_q;
    // a job killed before its step 0 sent no pointer row
    if (p3_kill_q && p3_first_q) begin
      p4_cigar_q <= 1'b0;
    end
  end

  // result cell of the mode
  reg               res_found;
  reg               res_clipped;
  reg [SCORE_W-1:0] res_score;
  reg [       15:0] res_qend;
  reg [       15:0] res_tend;
  reg [  IDX_W-1:0] res_k;
  always @(*) begin
    res_found = 1'b1;
    res_clipped = 1'b0;
    res_score = p4_row_h_q;
    res_qend = p4_qlen_q;
    res_tend = p4_row_j_q + 16'd1;
    res_k = p4_row_k_q;
    if (p4_mode_q == CLN_MODE_GLOBAL) begin
      res_found = p4_end_v_q;
      res_score = p4_end_h_q;
      res_tend  = p4_tlen_q;
      res_k     = p4_end_k_q;
    end else if (p4_mode_q == CLN_MODE_LOCAL) begin
      res_score = p4_best_h_q;
      res_qend  = p4_best_i_q + 16'd1;
      res_tend  = p4_best_j_q + 16'd1;
      res_k     = p4_best_k_q;
      if (!p4_best_v_q || ($signed(p4_best_h_q) <= 0)) begin
        res_score = {SCORE_W{1'b0}};
        res_qend  = 16'd0;
        res_tend  = 16'd0;
      end
    end else if (p4_zdrop_q && !p4_reached_q) begin
      res_score = p4_best_h_q;
      res_qend = p4_best_i_q + 16'd1;
      res_tend = p4_best_j_q + 16'd1;
      res_k = p4_best_k_q;
      res_clipped = 1'b1;
    end else begin
      res_found = p4_row_v_q;
    end
  end

  reg [7:0] res_status;
  reg [7:0] res_flags;
  reg       res_spans;
  always @(*) begin
    res_flags = 8'd0;
    res_spans = 1'b0;
    if (p4_empty_q) begin
      res_status = p4_status_q;
    end else if (p4_kill_q) begin
      res_status = CLN_ST_ABORTED;
    end else if (p4_err_q) begin
      res_status = CLN_ST_SEQ_READ_ERR;
    end else if (p4_reject_q) begin
      res_status = CLN_ST_BELOW_MIN;
      res_flags[CLN_FLAG_REJECTED] = 1'b1;
    end else if (!res_found) begin
      res_status = CLN_ST_END_UNREACHABLE;
    end else begin
      res_status = ($signed(res_score) < $signed(p4_min_q)) ? CLN_ST_BELOW_MIN : CLN_ST_OK;
      res_flags[CLN_FLAG_CLIPPED] = res_clipped;
      res_flags[CLN_FLAG_ZDROP] = p4_zdrop_q;
      res_spans = 1'b1;
    end
  end

  // the walk starts from the result cell of an alignment that has one
  wire [16:0] job_span = {1'b0, p4_qlen_q} + {1'b0, p4_tlen_q};
  wire res_tiled = p4_cigar_q && !p4_empty_q && (job_span > TILED_SPAN);
  wire res_rows = p4_cigar_q && !p4_empty_q && !res_tiled;
  wire res_walk = p4_cigar_q && !p4_empty_q && (res_status == CLN_ST_OK) && ((p4_mode_q != CLN_MODE_LOCAL) ||
      (res_score != {SCORE_W{1'b0}}));
  wire [16:0] res_step = {1'b0, res_qend} + {1'b0, res_tend} - 17'd2;

  wire [RES_W-1:0] res_push_data = {
    p4_tag_q,
    res_status,
    res_flags,
    res_spans ? res_score : {SCORE_W{1'b0}},
    res_spans ? res_qend : 16'd0,
    res_spans ? res_tend : 16'd0,
    res_rows,
    res_tiled,
    res_walk,
    p4_mode_q == CLN_MODE_LOCAL,
    res_step,
    res_k
  };
  wire [RES_W-1:0] res_head;

  /* verilator lint_off UNUSEDSIGNAL */
  // the band never starts more jobs than the queues hold
  wire res_ready;
  wire [$clog2(RES_DEPTH+1)-1:0] res_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(RES_W),
      .DEPTH (RES_DEPTH)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p4_valid_q || p4_empty_q),
      .in_ready (res_ready),
      .in_data  (res_push_data),
      .out_valid(term_res_valid),
      .out_ready(tb_res_ready),
      .out_data (res_head),
      .count    (res_count)
  );

  assign {term_res_tag, term_res_status, term_res_flags, term_res_score, term_res_qend, term_res_tend,
          term_res_rows, term_res_tiled, term_res_walk, term_res_local, term_res_step, term_res_k} = res_head;
  assign term_res_done = term_res_valid && tb_res_ready;

endmodule
