module cln_band #(
    parameter NUM_CELLS = 64,
    parameter ROW_W     = 256,
    parameter RES_DEPTH = 4,
    parameter CKPT_W    = 235,
    parameter COPIES    = (NUM_CELLS + 7) / 8
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 lane_job_valid,
    output wire                 band_job_ready,
    input  wire [          4:0] lane_job_tag,
    input  wire [          1:0] lane_job_mode,
    input  wire                 lane_job_cigar,
    input  wire                 lane_job_protein,
    input  wire [         15:0] lane_job_qlen,
    input  wire [         15:0] lane_job_tlen,
    input  wire [        127:0] lane_job_header,
    input  wire [          7:0] lane_job_status,
    input  wire                 lane_qrow_valid,
    output wire                 band_qrow_ready,
    input  wire [    ROW_W-1:0] lane_qrow_data,
    input  wire                 lane_qrow_error,
    input  wire                 lane_tsym_valid,
    output wire                 band_tsym_ready,
    input  wire [          4:0] lane_tsym_data,
    input  wire                 lane_tsym_error,
    input  wire                 lane_qstart_valid,
    output wire                 band_qstart_ready,
    input  wire [    ROW_W-1:0] lane_qstart_data,
    input  wire                 lane_qstart_error,
    input  wire                 lane_tstart_valid,
    output wire                 band_tstart_ready,
    input  wire [          4:0] lane_tstart_data,
    input  wire                 lane_tstart_error,
    output wire                 band_flush,
    output wire                 band_rewind_valid,
    input  wire                 lane_rewind_ready,
    output wire [         15:0] band_rewind_qrow,
    output wire [         15:0] band_rewind_tsym,
    output wire                 band_busy,
    input  wire                 disp_park,
    input  wire [         31:0] eng_tag_kill,
    output wire                 band_back,
    output wire [          4:0] band_back_tag,
    output wire                 arr_adv,
    output wire                 arr_load,
    output wire [   COPIES-1:0] arr_adv_copy,
    output wire [   COPIES-1:0] arr_load_copy,
    output wire [   COPIES-1:0] arr_restore_copy,
    output wire [   COPIES-1:0] arr_fill_copy,
    output wire                 arr_pipe_adv,
    output wire                 arr_restore,
    output wire                 arr_restore_first,
    output wire                 arr_fill,
    output wire                 arr_move_cur,
    output wire [   COPIES-1:0] arr_move_cur_copy,
    output wire [   COPIES-1:0] arr_move_next_copy,
    output wire                 arr_load_local,
    output wire [          7:0] arr_load_gap_open,
    output wire [          7:0] arr_load_gap_extend,
    output wire                 arr_load_gap_two,
    output wire [          7:0] arr_load_gap_open2,
    output wire [          7:0] arr_load_gap_extend2,
    output wire [          5:0] arr_load_center,
    output wire [NUM_CELLS-1:0] arr_live,
    output wire [    ROW_W-1:0] arr_row_data,
    output wire [          4:0] arr_sym_data,
    output wire                 arr_shadow_row_we,
    output wire [          5:0] arr_shadow_row_idx,
    output wire                 arr_shadow_sym_we,
    output wire [          5:0] arr_shadow_sym_idx,
    output wire                 band_info_valid,
    output wire [          1:0] band_info_seq,
    output wire [          4:0] band_info_tag,
    output wire [          1:0] band_info_mode,
    output wire                 band_info_cigar,
    output wire [          7:0] band_info_status,
    output wire [         15:0] band_info_qlen,
    output wire [         15:0] band_info_tlen,
    output wire [         31:0] band_info_zdrop,
    output wire [         31:0] band_info_min,
    output wire                 band_info_two,
    output wire                 band_info_edge2,
    output wire                 band_tok_valid,
    output wire                 band_tok_empty,
    output wire                 band_tok_first,
    output wire                 band_tok_last,
    output wire                 band_tok_kill,
    output wire                 band_tok_err,
    output wire [         15:0] band_tok_step,
    output wire [         15:0] band_tok_i0,
    output wire [         18:0] band_tok_diag,
    output wire [          5:0] band_tok_kend,
    output wire                 band_tok_row,
    output wire [         24:0] band_tok_bound,
    output wire [          7:0] band_tok_gap_extend,
    output wire [NUM_CELLS-1:0] band_tok_mat,
    input  wire                 term_kmax_valid,
    input  wire [          5:0] term_kmax,
    input  wire                 term_kmax_has,
    input  wire                 term_stop,
    input  wire [          1:0] term_stop_seq,
    input  wire                 term_res_done,
    input  wire                 tb_start_ok,
    input  wire                 tb_row_stall,
    output wire                 tb_row_valid,
    output wire                 tb_row_first,
    output wire                 tb_row_move,
    output wire                 tb_row_last,
    output wire                 tb_row_two,
    input  wire                 tb_tile_ok,
    input  wire                 tb_bwd_valid,
    input  wire                 tb_bwd_walk,
    input  wire                 tb_bwd_keep,
    input  wire [         16:0] tb_bwd_step,
    input  wire                 tb_bwd_stop,
    output wire                 band_bwd_err,
    output wire                 band_bwd_end,
    output wire                 band_keep_valid,
    output wire [          7:0] band_keep_tile,
    output wire                 ckpt_save,
    output wire [          4:0] ckpt_save_idx,
    output wire [   CKPT_W-1:0] ckpt_band,
    output wire                 ckpt_late,
    output wire [          6:0] ckpt_late_data,
    output wire                 ckpt_load,
    output wire [          4:0] ckpt_load_idx,
    output wire                 ckpt_next_valid,
    output wire [          4:0] ckpt_next_idx,
    input  wire                 ckpt_load_done,
    input  wire                 ckpt_busy,
    input  wire [   CKPT_W-1:0] ckpt_band_in
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEP_W = 18;
  localparam POS_W = 19;
  localparam CELL_W = 7;
  localparam CREDIT_W = $clog2(RES_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_MAX = RES_DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CELL_W-1:0] CELLS_CNT = NUM_CELLS;
  localparam [16:0] TILED_SPAN = CLN_TILE_STEPS + 1;
  localparam [16:0] TILED_SPAN_TWO = CLN_TILE_STEPS_TWO + 1;
  localparam [16:0] GROUPED_SPAN = CLN_TILE_STEPS * CLN_CKPT_ENTRIES + 1;
  localparam [16:0] GROUPED_SPAN_TWO = CLN_TILE_STEPS_TWO * CLN_CKPT_ENTRIES + 1;

  // next job
  reg nj_valid_q;
  reg nj_kill_q;
  reg nj_refuse_q;
  reg nj_items_q;
  reg [1:0] nj_seq_q;
  reg [4:0] nj_tag_q;
  reg [1:0] nj_mode_q;
  reg nj_cigar_q;
  reg nj_tiled_q;
  reg nj_grouped_q;
  reg [7:0] nj_status_q;
  reg [15:0] nj_qlen_q;
  reg [15:0] nj_tlen_q;
  reg [7:0] nj_gap_open_q;
  reg [7:0] nj_gap_extend_q;
  reg nj_two_q;
  reg nj_edge2_q;
  reg [7:0] nj_gap_open2_q;
  reg [7:0] nj_gap_extend2_q;
  reg [7:0] nj_drop_extend_q;
  reg [CELL_W-1:0] nj_width_q;
  reg nj_adaptive_q;
  reg [7:0] nj_smax_q;
  reg [31:0] nj_zdrop_q;
  reg [31:0] nj_min_q;
  reg [24:0] nj_bound_q;
  reg [CELL_W-1:0] nj_rows_need_q;
  reg [CELL_W-1:0] nj_syms_need_q;
  reg [CELL_W-1:0] nj_rows_got_q;
  reg [CELL_W-1:0] nj_syms_got_q;
  reg nj_err_q;
  reg nj_geo_q;

  reg [CREDIT_W-1:0] band_credit_q;
  reg [1:0] band_seq_q;

  // running job, from the step control
  wire cj_active_q;
  wire cj_tiled_q;
  wire cj_grouped_q;
  wire cj_two_q;
  wire [STEP_W-1:0] cj_step_q;
  wire [15:0] cj_qlen_q;
  wire [15:0] cj_tlen_q;
  wire tb_pend_q;
  wire fwd_rows_q;
  wire cj_done;
  wire cj_items_left;
  wire stop_now;
  wire row_need;
  wire sym_need;

  // backward pass, from its control
  wire bwd_idle;
  wire bwd_run;
  wire bwd_stop_q;
  wire bwd_refill_q;
  wire bwd_leave;
  wire bwd_tile_last;
  wire bwd_replay;
  wire [6:0] bwd_replay_kmax;
  wire [STEP_W-1:0] load_step;
  wire fill_row_in;
  wire fill_sym_in;

  // checkpoint fields
  wire [13:0] ckpt_kmax;
  wire [NUM_CELLS-1:0] ckpt_mat;
  wire [NUM_CELLS-1:0] ckpt_live;
  wire ckpt_move_next;
  wire ckpt_move_cur;
  wire [16:0] ckpt_syms_left;
  wire [16:0] ckpt_rows_left;
  wire [POS_W-1:0] ckpt_next_j0;
  wire [POS_W-1:0] ckpt_next_i0;
  wire [POS_W-1:0] ckpt_i0;
  assign {ckpt_kmax, ckpt_mat, ckpt_live, ckpt_move_next, ckpt_move_cur, ckpt_syms_left, ckpt_rows_left,
          ckpt_next_j0, ckpt_next_i0, ckpt_i0} = ckpt_band_in;

  // job intake
  wire job_take = lane_job_valid && band_job_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // a width never exceeds the cells, and the bound needs half of the span
  wire [7:0] hdr_width = lane_job_header[CLN_PROF_WIDTH_LSB+:8];
  wire [7:0] hdr_flags = lane_job_header[CLN_PROF_FLAGS_LSB+:8];
  wire [         7:0] hdr_smax = lane_job_protein ? lane_job_header[CLN_PROF_SMAX_ALL_LSB+:8] :
      lane_job_header[CLN_PROF_SMAX_DNA_LSB+:8];
  wire [5:0] hdr_center = hdr_width[6:1];
  wire [7:0] hdr_smax_floor = hdr_smax[7] ? 8'd0 : hdr_smax;
  wire [16:0] hdr_span = {1'b0, lane_job_qlen} + {1'b0, lane_job_tlen} - 17'd2;
  wire [16:0] hdr_sum = {1'b0, lane_job_qlen} + {1'b0, lane_job_tlen};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [24:0] hdr_bound = hdr_smax_floor * hdr_span[16:1];
  wire [CELL_W-1:0] hdr_rows_room = CELLS_CNT - {1'b0, hdr_center};
  wire [CELL_W-1:0] hdr_syms_room = {1'b0, hdr_center} + 7'd1;
  wire hdr_adaptive = hdr_flags[CLN_PROF_FLAG_ADAPTIVE];
  wire hdr_two = hdr_flags[CLN_PROF_FLAG_TWO_PIECE];
  wire [7:0] hdr_gap_extend = lane_job_header[CLN_PROF_GE_LSB+:8];
  wire [7:0] hdr_gap_extend2 = lane_job_header[CLN_PROF_GE2_LSB+:8];
  wire [8:0] hdr_gap_first = {1'b0, lane_job_header[CLN_PROF_GO_LSB+:8]} + {1'b0, hdr_gap_extend};
  wire [8:0] hdr_gap_second = {1'b0, lane_job_header[CLN_PROF_GO2_LSB+:8]} + {1'b0, hdr_gap_extend2};
  // the fixed pointers of step -1 take the second piece when its first symbol costs less
  wire hdr_edge2 = hdr_two && (hdr_gap_second < hdr_gap_first);
  // z-drop of a two-piece job scales the skew by the smaller extend
  wire hdr_extend2_less = hdr_two && (hdr_gap_extend2 < hdr_gap_extend);
  wire [7:0] hdr_drop_extend = hdr_extend2_less ? hdr_gap_extend2 : hdr_gap_extend;
  wire job_lane_ok = lane_job_status == CLN_ST_OK;
  wire job_unbuilt = (lane_job_cigar && (CLN_HAS_TRACEBACK == 0)) ||
      (hdr_adaptive && (CLN_HAS_ADAPTIVE == 0));

  // a cigar job with steps past tile 0 runs a forward and a backward pass
  wire [16:0] hdr_tiled_span = hdr_two ? TILED_SPAN_TWO : TILED_SPAN;
  wire hdr_tiled = (CLN_HAS_TRACEBACK != 0) && lane_job_cigar && (hdr_sum > hdr_tiled_span);
  // past 32 tiles only the first tile of each group keeps a checkpoint, and the backward pass refills
  // each group
  wire hdr_grouped = hdr_sum > (hdr_two ? GROUPED_SPAN_TWO : GROUPED_SPAN);

  assign band_job_ready = !nj_valid_q;

  // a park or a kill hands the next job back before its step 0
  wire nj_kept = nj_valid_q && !disp_park && !nj_kill_q;

  assign band_back = (disp_park || nj_kill_q) && nj_valid_q;
  assign band_back_tag = nj_tag_q;

  // job start
  wire credit_ok = band_credit_q != CREDIT_MAX;
  wire loop_free = bwd_idle && !(cj_active_q && cj_tiled_q) && (!cj_active_q || cj_done || stop_now);
  wire nj_ready = nj_geo_q && (nj_rows_got_q == nj_rows_need_q) && (nj_syms_got_q == nj_syms_need_q);
  // a cigar job waits for its end of the store, and for the first row of the cigar job before it
  wire store_ok = !nj_cigar_q || (tb_start_ok && !tb_pend_q);
  wire load_gate = !disp_park && !nj_kill_q && !nj_refuse_q && nj_ready && credit_ok && loop_free && store_ok;
  wire start_run = nj_valid_q && load_gate;
  wire start_empty = nj_kept && nj_refuse_q && credit_ok && !cj_active_q && bwd_idle;
  wire job_start = start_run || start_empty;

  assign arr_load = start_run;
  // the lane keeps a tiled job until its flush, which comes once at the end of the job, so a stop in its
  // forward pass leaves the streams alone for the rewinds
  assign band_flush = (stop_now && cj_items_left && !cj_tiled_q) || bwd_leave || (start_empty && nj_items_q);

  // shadow intake from the start band streams, in cycles the running job takes nothing from the array
  // input, and paused while a tiled job may still fill the array from the streams
  wire tiled_open = !bwd_idle || (cj_active_q && cj_tiled_q);
  wire rows_free = !tiled_open && !row_need;
  wire syms_free = !tiled_open && !sym_need;
  wire shadow_row_want = nj_kept && !nj_refuse_q && rows_free && (nj_rows_got_q != nj_rows_need_q);
  wire shadow_sym_want = nj_kept && !nj_refuse_q && syms_free && (nj_syms_got_q != nj_syms_need_q);

  assign band_qrow_ready   = !band_flush && ((arr_adv && row_need) || (arr_fill && fill_row_in));
  assign band_tsym_ready   = !band_flush && ((arr_adv && sym_need) || (arr_fill && fill_sym_in));
  assign band_qstart_ready = shadow_row_want;
  assign band_tstart_ready = shadow_sym_want;
  wire shadow_row_take = shadow_row_want && lane_qstart_valid;
  wire shadow_sym_take = shadow_sym_want && lane_tstart_valid;

  assign arr_row_data = shadow_row_want ? lane_qstart_data : lane_qrow_data;
  assign arr_sym_data = shadow_sym_want ? lane_tstart_data : lane_tsym_data;
  assign arr_shadow_row_we = shadow_row_take;
  assign arr_shadow_row_idx = nj_width_q[6:1] + nj_rows_got_q[5:0];
  assign arr_shadow_sym_we = shadow_sym_take;
  assign arr_shadow_sym_idx = nj_width_q[6:1] - nj_syms_got_q[5:0];
  assign arr_load_center = nj_width_q[6:1];
  assign arr_load_local = nj_mode_q == CLN_MODE_LOCAL;
  assign arr_load_gap_open = nj_gap_open_q;
  assign arr_load_gap_extend = nj_gap_extend_q;
  assign arr_load_gap_two = nj_two_q;
  assign arr_load_gap_open2 = nj_gap_open2_q;
  assign arr_load_gap_extend2 = nj_gap_extend2_q;

  // next job registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nj_valid_q <= 1'b0;
      nj_kill_q <= 1'b0;
      nj_refuse_q <= 1'b0;
      nj_items_q <= 1'b0;
      nj_rows_need_q <= {CELL_W{1'b0}};
      nj_syms_need_q <= {CELL_W{1'b0}};
      nj_rows_got_q <= {CELL_W{1'b0}};
      nj_syms_got_q <= {CELL_W{1'b0}};
      nj_err_q <= 1'b0;
      nj_geo_q <= 1'b0;
      nj_width_q <= {CELL_W{1'b0}};
      band_seq_q <= 2'd0;
    end else begin
      // the sampled bit belongs to the job before for one cycle after a take
      nj_kill_q <= nj_valid_q && !job_take && eng_tag_kill[nj_tag_q];
      if (job_take) begin
        nj_valid_q <= 1'b1;
        nj_refuse_q <= !job_lane_ok || job_unbuilt;
        nj_items_q <= job_lane_ok;
        nj_width_q <= hdr_width[CELL_W-1:0];
        nj_rows_need_q <= (lane_job_qlen < {9'd0, hdr_rows_room}) ? lane_job_qlen[CELL_W-1:0] :
            hdr_rows_room;
        nj_syms_need_q <= (lane_job_tlen < {9'd0, hdr_syms_room}) ? lane_job_tlen[CELL_W-1:0] :
            hdr_syms_room;
        nj_rows_got_q <= {CELL_W{1'b0}};
        nj_syms_got_q <= {CELL_W{1'b0}};
        nj_err_q <= 1'b0;
        nj_geo_q <= 1'b0;
        band_seq_q <= band_seq_q + 2'd1;
      end else begin
        nj_geo_q <= nj_valid_q;
        if (job_start) begin
          nj_valid_q <= 1'b0;
        end
        // the sequence number goes to the next job, so the term unit sees no gap
        if (band_back) begin
          nj_valid_q <= 1'b0;
          band_seq_q <= nj_seq_q;
        end
        if (shadow_row_take) begin
          nj_rows_got_q <= nj_rows_got_q + 7'd1;
        end
        if (shadow_sym_take) begin
          nj_syms_got_q <= nj_syms_got_q + 7'd1;
        end
        if ((shadow_row_take && lane_qstart_error) || (shadow_sym_take && lane_tstart_error)) begin
          nj_err_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      nj_seq_q <= band_seq_q;
      nj_tag_q <= lane_job_tag;
      nj_mode_q <= lane_job_mode;
      nj_cigar_q <= lane_job_cigar;
      nj_tiled_q <= hdr_tiled;
      nj_grouped_q <= hdr_grouped;
      nj_status_q <= job_lane_ok ? CLN_ST_UNSUPPORTED : lane_job_status;
      nj_qlen_q <= lane_job_qlen;
      nj_tlen_q <= lane_job_tlen;
      nj_gap_open_q <= lane_job_header[CLN_PROF_GO_LSB+:8];
      nj_gap_extend_q <= hdr_gap_extend;
      nj_two_q <= hdr_two;
      nj_edge2_q <= hdr_edge2;
      nj_gap_open2_q <= lane_job_header[CLN_PROF_GO2_LSB+:8];
      nj_gap_extend2_q <= hdr_gap_extend2;
      nj_drop_extend_q <= hdr_drop_extend;
      nj_adaptive_q <= hdr_adaptive;
      nj_smax_q <= hdr_smax_floor;
      nj_zdrop_q <= lane_job_header[CLN_PROF_ZDROP_LSB+:32];
      nj_min_q <= lane_job_header[CLN_PROF_MIN_LSB+:32];
      nj_bound_q <= hdr_bound;
    end
  end

  // load enables seen by the cells, each gated by its own copy of the next job's valid bit
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_enable_copy
      reg nj_valid_copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nj_valid_copy_q <= 1'b0;
        end else if (job_take) begin
          nj_valid_copy_q <= 1'b1;
        end else if (job_start || band_back) begin
          nj_valid_copy_q <= 1'b0;
        end
      end

      assign arr_load_copy[copy] = nj_valid_copy_q && load_gate;
    end
  endgenerate

  // result credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_credit_q <= {CREDIT_W{1'b0}};
    end else if (job_start && !term_res_done) begin
      band_credit_q <= band_credit_q + CREDIT_ONE;
    end else if (term_res_done && !job_start) begin
      band_credit_q <= band_credit_q - CREDIT_ONE;
    end
  end

  assign band_busy = nj_valid_q || cj_active_q || !bwd_idle || (band_credit_q != {CREDIT_W{1'b0}});

  // job record for the term unit
  assign band_info_valid = job_start;
  assign band_info_seq = nj_seq_q;
  assign band_info_tag = nj_tag_q;
  assign band_info_mode = nj_mode_q;
  assign band_info_cigar = nj_cigar_q;
  assign band_info_status = start_empty ? nj_status_q : CLN_ST_OK;
  assign band_info_qlen = nj_qlen_q;
  assign band_info_tlen = nj_tlen_q;
  assign band_info_zdrop = nj_zdrop_q;
  assign band_info_min = nj_min_q;
  assign band_info_two = nj_two_q;
  assign band_info_edge2 = nj_edge2_q;
  assign band_tok_empty = start_empty;

  cln_band_step #(
      .NUM_CELLS(NUM_CELLS),
      .CKPT_W   (CKPT_W),
      .COPIES   (COPIES)
  ) u_step (
      .clk                (clk),
      .rst_n              (rst_n),
      .arr_load           (arr_load),
      .nj_seq_q           (nj_seq_q),
      .nj_tag_q           (nj_tag_q),
      .nj_qlen_q          (nj_qlen_q),
      .nj_tlen_q          (nj_tlen_q),
      .nj_width_q         (nj_width_q),
      .nj_adaptive_q      (nj_adaptive_q),
      .nj_mode_q          (nj_mode_q),
      .nj_cigar_q         (nj_cigar_q),
      .nj_tiled_q         (nj_tiled_q),
      .nj_grouped_q       (nj_grouped_q),
      .nj_two_q           (nj_two_q),
      .nj_smax_q          (nj_smax_q),
      .nj_bound_q         (nj_bound_q),
      .nj_drop_extend_q   (nj_drop_extend_q),
      .nj_err_q           (nj_err_q),
      .nj_rows_got_q      (nj_rows_got_q),
      .nj_syms_got_q      (nj_syms_got_q),
      .lane_qrow_valid    (lane_qrow_valid),
      .lane_qrow_error    (lane_qrow_error),
      .lane_tsym_valid    (lane_tsym_valid),
      .lane_tsym_error    (lane_tsym_error),
      .eng_tag_kill       (eng_tag_kill),
      .term_stop          (term_stop),
      .term_stop_seq      (term_stop_seq),
      .term_kmax_valid    (term_kmax_valid),
      .term_kmax          (term_kmax),
      .term_kmax_has      (term_kmax_has),
      .tb_row_stall       (tb_row_stall),
      .bwd_idle           (bwd_idle),
      .bwd_run            (bwd_run),
      .bwd_stop_q         (bwd_stop_q),
      .bwd_refill_q       (bwd_refill_q),
      .bwd_leave          (bwd_leave),
      .bwd_tile_last      (bwd_tile_last),
      .bwd_replay         (bwd_replay),
      .bwd_replay_kmax    (bwd_replay_kmax),
      .arr_restore        (arr_restore),
      .load_step          (load_step),
      .ckpt_i0            (ckpt_i0),
      .ckpt_next_i0       (ckpt_next_i0),
      .ckpt_next_j0       (ckpt_next_j0),
      .ckpt_rows_left     (ckpt_rows_left),
      .ckpt_syms_left     (ckpt_syms_left),
      .ckpt_move_cur      (ckpt_move_cur),
      .ckpt_move_next     (ckpt_move_next),
      .ckpt_live          (ckpt_live),
      .ckpt_mat           (ckpt_mat),
      .cj_active_q        (cj_active_q),
      .cj_tiled_q         (cj_tiled_q),
      .cj_grouped_q       (cj_grouped_q),
      .cj_two_q           (cj_two_q),
      .cj_step_q          (cj_step_q),
      .cj_qlen_q          (cj_qlen_q),
      .cj_tlen_q          (cj_tlen_q),
      .tb_pend_q          (tb_pend_q),
      .fwd_rows_q         (fwd_rows_q),
      .cj_done            (cj_done),
      .cj_items_left      (cj_items_left),
      .stop_now           (stop_now),
      .row_need           (row_need),
      .sym_need           (sym_need),
      .arr_adv            (arr_adv),
      .arr_adv_copy       (arr_adv_copy),
      .arr_pipe_adv       (arr_pipe_adv),
      .arr_move_cur       (arr_move_cur),
      .arr_move_cur_copy  (arr_move_cur_copy),
      .arr_move_next_copy (arr_move_next_copy),
      .arr_live           (arr_live),
      .band_tok_valid     (band_tok_valid),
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
      .tb_row_valid       (tb_row_valid),
      .tb_row_first       (tb_row_first),
      .tb_row_move        (tb_row_move),
      .tb_row_last        (tb_row_last),
      .tb_row_two         (tb_row_two),
      .ckpt_band          (ckpt_band),
      .ckpt_late_data     (ckpt_late_data)
  );

  cln_band_backward #(
      .NUM_CELLS(NUM_CELLS),
      .COPIES   (COPIES)
  ) u_backward (
      .clk              (clk),
      .rst_n            (rst_n),
      .arr_load         (arr_load),
      .arr_adv          (arr_adv),
      .stop_now         (stop_now),
      .cj_done          (cj_done),
      .cj_active_q      (cj_active_q),
      .fwd_rows_q       (fwd_rows_q),
      .cj_tiled_q       (cj_tiled_q),
      .cj_grouped_q     (cj_grouped_q),
      .cj_two_q         (cj_two_q),
      .cj_step_q        (cj_step_q),
      .cj_qlen_q        (cj_qlen_q),
      .cj_tlen_q        (cj_tlen_q),
      .row_need         (row_need),
      .sym_need         (sym_need),
      .lane_qrow_valid  (lane_qrow_valid),
      .lane_qrow_error  (lane_qrow_error),
      .lane_tsym_valid  (lane_tsym_valid),
      .lane_tsym_error  (lane_tsym_error),
      .band_rewind_valid(band_rewind_valid),
      .lane_rewind_ready(lane_rewind_ready),
      .band_rewind_qrow (band_rewind_qrow),
      .band_rewind_tsym (band_rewind_tsym),
      .tb_tile_ok       (tb_tile_ok),
      .tb_bwd_valid     (tb_bwd_valid),
      .tb_bwd_walk      (tb_bwd_walk),
      .tb_bwd_keep      (tb_bwd_keep),
      .tb_bwd_step      (tb_bwd_step),
      .tb_bwd_stop      (tb_bwd_stop),
      .band_bwd_err     (band_bwd_err),
      .band_bwd_end     (band_bwd_end),
      .band_keep_valid  (band_keep_valid),
      .band_keep_tile   (band_keep_tile),
      .bwd_idle         (bwd_idle),
      .bwd_run          (bwd_run),
      .bwd_stop_q       (bwd_stop_q),
      .bwd_refill_q     (bwd_refill_q),
      .bwd_leave        (bwd_leave),
      .bwd_tile_last    (bwd_tile_last),
      .bwd_replay       (bwd_replay),
      .bwd_replay_kmax  (bwd_replay_kmax),
      .load_step        (load_step),
      .arr_restore      (arr_restore),
      .arr_restore_copy (arr_restore_copy),
      .arr_restore_first(arr_restore_first),
      .arr_fill         (arr_fill),
      .arr_fill_copy    (arr_fill_copy),
      .fill_row_in      (fill_row_in),
      .fill_sym_in      (fill_sym_in),
      .ckpt_save        (ckpt_save),
      .ckpt_save_idx    (ckpt_save_idx),
      .ckpt_late        (ckpt_late),
      .ckpt_load        (ckpt_load),
      .ckpt_load_idx    (ckpt_load_idx),
      .ckpt_next_valid  (ckpt_next_valid),
      .ckpt_next_idx    (ckpt_next_idx),
      .ckpt_load_done   (ckpt_load_done),
      .ckpt_busy        (ckpt_busy),
      .ckpt_i0          (ckpt_i0),
      .ckpt_kmax        (ckpt_kmax)
  );

endmodule
