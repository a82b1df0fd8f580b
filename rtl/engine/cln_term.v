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
    input  wire                    band_info_two,
    input  wire                    band_info_edge2,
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
    output wire                    term_stop,
    output wire [             1:0] term_stop_seq,
    output wire                    term_res_done,
    output wire [             6:0] term_cells,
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
    output wire [             5:0] term_res_k,
    output wire                    term_res_two,
    output wire                    term_res_edge2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = CLN_REL_W;
  localparam SCORE_W = CLN_SCORE_W;
  localparam IDX_W = 6;
  localparam SKEW_W = 28;

  // t1 token and band maximum, from the tree
  wire t1_valid_q;
  wire t1_empty_q;
  wire t1_kill_q;
  wire t1_first_q;
  wire t1_last_q;
  wire t1_err_q;
  wire [15:0] t1_step_q;
  wire [15:0] t1_i0_q;
  wire [5:0] t1_kend_q;
  wire t1_row_q;
  wire [24:0] t1_bound_q;
  wire [7:0] t1_gap_extend_q;
  wire [SKEW_W-1:0] t1_skew_base_q;
  wire [6:0] t1_cells_q;
  wire [REL_W-1:0] t1_rel_row_q;
  wire max_valid;
  wire [IDX_W-1:0] max_index;
  wire [REL_W-1:0] max_rel;

  cln_term_tree #(
      .NUM_CELLS(NUM_CELLS)
  ) u_tree (
      .clk                (clk),
      .rst_n              (rst_n),
      .arr_pipe_adv       (arr_pipe_adv),
      .arr_rel            (arr_rel),
      .band_tok_valid     (band_tok_valid),
      .band_tok_empty     (band_tok_empty),
      .band_tok_first     (band_tok_first),
      .band_tok_last      (band_tok_last),
      .band_tok_kill      (band_tok_kill),
      .band_tok_err       (band_tok_err),
      .band_tok_step      (band_tok_step),
      .band_tok_i0        (band_tok_i0),
      .band_tok_diag      (band_tok_diag),
      .band_tok_kend      (band_tok_kend),
      .band_tok_row       (band_tok_row),
      .band_tok_bound     (band_tok_bound),
      .band_tok_gap_extend(band_tok_gap_extend),
      .band_tok_mat       (band_tok_mat),
      .t1_valid_q         (t1_valid_q),
      .t1_empty_q         (t1_empty_q),
      .t1_kill_q          (t1_kill_q),
      .t1_first_q         (t1_first_q),
      .t1_last_q          (t1_last_q),
      .t1_err_q           (t1_err_q),
      .t1_step_q          (t1_step_q),
      .t1_i0_q            (t1_i0_q),
      .t1_kend_q          (t1_kend_q),
      .t1_row_q           (t1_row_q),
      .t1_bound_q         (t1_bound_q),
      .t1_gap_extend_q    (t1_gap_extend_q),
      .t1_skew_base_q     (t1_skew_base_q),
      .t1_cells_q         (t1_cells_q),
      .t1_rel_row_q       (t1_rel_row_q),
      .max_valid          (max_valid),
      .max_index          (max_index),
      .max_rel            (max_rel)
  );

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

  cln_term_decision #(
      .NUM_CELLS(NUM_CELLS),
      .RES_DEPTH(RES_DEPTH)
  ) u_decision (
      .clk             (clk),
      .rst_n           (rst_n),
      .band_info_valid (band_info_valid),
      .band_info_seq   (band_info_seq),
      .band_info_tag   (band_info_tag),
      .band_info_mode  (band_info_mode),
      .band_info_cigar (band_info_cigar),
      .band_info_status(band_info_status),
      .band_info_qlen  (band_info_qlen),
      .band_info_tlen  (band_info_tlen),
      .band_info_zdrop (band_info_zdrop),
      .band_info_min   (band_info_min),
      .band_info_two   (band_info_two),
      .band_info_edge2 (band_info_edge2),
      .p2_valid_q      (p2_valid_q),
      .p2_empty_q      (p2_empty_q),
      .p2_kill_q       (p2_kill_q),
      .p2_first_q      (p2_first_q),
      .p2_last_q       (p2_last_q),
      .p2_err_q        (p2_err_q),
      .p2_kend_q       (p2_kend_q),
      .p2_kmax_q       (p2_kmax_q),
      .p2_step_q       (p2_step_q),
      .p2_row_q        (p2_row_q),
      .p2_reach_q      (p2_reach_q),
      .p2_has_q        (p2_has_q),
      .p2_abs_max_q    (p2_abs_max_q),
      .p2_row_offset_q (p2_row_offset_q),
      .p2_bound_q      (p2_bound_q),
      .p2_max_i_q      (p2_max_i_q),
      .p2_max_j_q      (p2_max_j_q),
      .p2_skew_q       (p2_skew_q),
      .p2_cells_q      (p2_cells_q),
      .term_stop       (term_stop),
      .term_stop_seq   (term_stop_seq),
      .term_cells      (term_cells),
      .term_res_done   (term_res_done),
      .term_res_valid  (term_res_valid),
      .tb_res_ready    (tb_res_ready),
      .term_res_tag    (term_res_tag),
      .term_res_status (term_res_status),
      .term_res_flags  (term_res_flags),
      .term_res_score  (term_res_score),
      .term_res_qend   (term_res_qend),
      .term_res_tend   (term_res_tend),
      .term_res_rows   (term_res_rows),
      .term_res_tiled  (term_res_tiled),
      .term_res_walk   (term_res_walk),
      .term_res_local  (term_res_local),
      .term_res_step   (term_res_step),
      .term_res_k      (term_res_k),
      .term_res_two    (term_res_two),
      .term_res_edge2  (term_res_edge2)
  );

endmodule
