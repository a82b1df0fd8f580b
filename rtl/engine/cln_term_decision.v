module cln_term_decision #(
    /* verilator lint_off UNUSEDPARAM */
    // only the bound checker reads it, to bound term_cells
    parameter NUM_CELLS = 64,
    /* verilator lint_on UNUSEDPARAM */
    parameter RES_DEPTH = 4
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        band_info_valid,
    input  wire [ 1:0] band_info_seq,
    input  wire [ 4:0] band_info_tag,
    input  wire [ 1:0] band_info_mode,
    input  wire        band_info_cigar,
    input  wire [ 7:0] band_info_status,
    input  wire [15:0] band_info_qlen,
    input  wire [15:0] band_info_tlen,
    input  wire [31:0] band_info_zdrop,
    input  wire [31:0] band_info_min,
    input  wire        band_info_two,
    input  wire        band_info_edge2,
    input  wire        p2_valid_q,
    input  wire        p2_empty_q,
    input  wire        p2_kill_q,
    input  wire        p2_first_q,
    input  wire        p2_last_q,
    input  wire        p2_err_q,
    input  wire [ 5:0] p2_kend_q,
    input  wire [ 5:0] p2_kmax_q,
    input  wire [15:0] p2_step_q,
    input  wire        p2_row_q,
    input  wire        p2_reach_q,
    input  wire        p2_has_q,
    input  wire [31:0] p2_abs_max_q,
    input  wire [19:0] p2_row_offset_q,
    input  wire [24:0] p2_bound_q,
    input  wire [15:0] p2_max_i_q,
    input  wire [15:0] p2_max_j_q,
    input  wire [27:0] p2_skew_q,
    input  wire [ 6:0] p2_cells_q,
    output reg         term_stop,
    output reg  [ 1:0] term_stop_seq,
    output reg  [ 6:0] term_cells,
    output wire        term_res_done,
    output wire        term_res_valid,
    input  wire        tb_res_ready,
    output wire [ 4:0] term_res_tag,
    output wire [ 7:0] term_res_status,
    output wire [ 7:0] term_res_flags,
    output wire [31:0] term_res_score,
    output wire [15:0] term_res_qend,
    output wire [15:0] term_res_tend,
    output wire        term_res_rows,
    output wire        term_res_tiled,
    output wire        term_res_walk,
    output wire        term_res_local,
    output wire [16:0] term_res_step,
    output wire [ 5:0] term_res_k,
    output wire        term_res_two,
    output wire        term_res_edge2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = CLN_REL_W;
  localparam SCORE_W = CLN_SCORE_W;
  localparam IDX_W = 6;
  localparam SKEW_W = 28;
  localparam GAP_W = SCORE_W + 3;
  localparam [16:0] TILED_SPAN = CLN_TILE_STEPS + 1;
  localparam [16:0] TILED_SPAN_TWO = CLN_TILE_STEPS_TWO + 1;
  localparam INFO_W = 2 + 5 + 2 + 1 + 8 + 16 + 16 + 32 + 32 + 2;
  localparam RES_W = 5 + 8 + 8 + 32 + 16 + 16 + 1 + 1 + 1 + 1 + 17 + 6 + 2;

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
    band_info_min,
    band_info_two,
    band_info_edge2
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

  wire [15:0] job_qlen = job_info[82+:16];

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
  wire        p3_two;
  wire        p3_edge2;
  assign {p3_seq, p3_tag, p3_mode, p3_cigar, p3_status, p3_qlen, p3_tlen, p3_zdrop, p3_min, p3_two,
          p3_edge2} = p3_info_q;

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
  reg               p4_rows_q;
  reg [  IDX_W-1:0] p4_best_k_q;
  reg [  IDX_W-1:0] p4_row_k_q;
  reg [  IDX_W-1:0] p4_end_k_q;
  reg [        7:0] p4_status_q;
  reg [       15:0] p4_qlen_q;
  reg [       15:0] p4_tlen_q;
  reg [       31:0] p4_min_q;
  reg               p4_two_q;
  reg               p4_edge2_q;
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
    p4_rows_q <= p3_cigar;
    p4_best_k_q <= p3_best_k_q;
    p4_row_k_q <= p3_row_k_q;
    p4_end_k_q <= p3_end_k_q;
    p4_status_q <= p3_status;
    p4_qlen_q <= p3_qlen;
    p4_tlen_q <= p3_tlen;
    p4_min_q <= p3_min;
    p4_two_q <= p3_two;
    p4_edge2_q <= p3_edge2;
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
    // a job killed before its step 0 sent no pointer row, and a tiled one still ends its backward pass
    if (p3_kill_q && p3_first_q) begin
      p4_rows_q <= 1'b0;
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
  wire res_tiled = p4_cigar_q && !p4_empty_q && (job_span > (p4_two_q ? TILED_SPAN_TWO : TILED_SPAN));
  // the forward pass of a tiled job writes its rows at an end like a single pass
  wire res_rows = p4_rows_q && !p4_empty_q;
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
    res_k,
    p4_two_q,
    p4_edge2_q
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
          term_res_rows, term_res_tiled, term_res_walk, term_res_local, term_res_step, term_res_k,
          term_res_two, term_res_edge2} = res_head;
  assign term_res_done = term_res_valid && tb_res_ready;

endmodule
