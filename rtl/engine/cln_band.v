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
    input  wire [        111:0] lane_job_header,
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
    output reg                  arr_move_cur,
    output wire [   COPIES-1:0] arr_move_cur_copy,
    output wire [   COPIES-1:0] arr_move_next_copy,
    output wire                 arr_load_local,
    output wire [          7:0] arr_load_gap_open,
    output wire [          7:0] arr_load_gap_extend,
    output wire [          5:0] arr_load_center,
    output reg  [NUM_CELLS-1:0] arr_live,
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
    output wire                 band_tok_valid,
    output wire                 band_tok_empty,
    output wire                 band_tok_first,
    output wire                 band_tok_last,
    output wire                 band_tok_kill,
    output wire                 band_tok_err,
    output wire [         15:0] band_tok_step,
    output wire [         15:0] band_tok_i0,
    output reg  [         18:0] band_tok_diag,
    output wire [          5:0] band_tok_kend,
    output wire                 band_tok_row,
    output reg  [         24:0] band_tok_bound,
    output wire [          7:0] band_tok_gap_extend,
    output reg  [NUM_CELLS-1:0] band_tok_mat,
    input  wire                 term_kmax_valid,
    input  wire [          5:0] term_kmax,
    input  wire                 term_kmax_has,
    input  wire                 term_stop,
    input  wire [          1:0] term_stop_seq,
    input  wire                 term_res_done,
    input  wire                 tb_start_ok,
    input  wire                 tb_row_stall,
    output reg                  tb_row_valid,
    output reg                  tb_row_first,
    output reg                  tb_row_move,
    output reg                  tb_row_last,
    input  wire                 tb_tile_ok,
    input  wire                 tb_bwd_valid,
    input  wire                 tb_bwd_walk,
    input  wire [         16:0] tb_bwd_step,
    input  wire                 tb_bwd_stop,
    output reg                  band_bwd_err,
    output reg                  band_bwd_end,
    output wire                 ckpt_save,
    output wire [          4:0] ckpt_save_idx,
    output wire [   CKPT_W-1:0] ckpt_band,
    output reg                  ckpt_late,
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
  localparam [STEP_W-1:0] ADAPT_FIRST = CLN_STEER_LAG - 2;
  localparam [16:0] TILED_SPAN = CLN_TILE_STEPS + 1;
  localparam [16:0] GROUPED_SPAN = CLN_TILE_STEPS * CLN_CKPT_ENTRIES + 1;
  localparam GROUP_W = $clog2(CLN_CKPT_GROUP);
  localparam TILE_W = STEP_W - CLN_PTR_ROW_IDX_W;
  localparam FILL_W = $clog2(NUM_CELLS);
  localparam [FILL_W-1:0] FILL_LAST = {FILL_W{1'b1}};
  localparam [POS_W-1:0] CELLS_POS = NUM_CELLS - 1;

  localparam [2:0] BWD_IDLE = 3'd0;
  localparam [2:0] BWD_HOLD = 3'd1;
  localparam [2:0] BWD_LOAD = 3'd2;
  localparam [2:0] BWD_READ = 3'd3;
  localparam [2:0] BWD_REWIND = 3'd4;
  localparam [2:0] BWD_FILL = 3'd5;
  localparam [2:0] BWD_RUN = 3'd6;
  localparam [2:0] BWD_END = 3'd7;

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
  reg nj_move_q;
  reg [NUM_CELLS-1:0] nj_live_q;
  reg [NUM_CELLS-1:0] nj_mat_q;

  // current job
  reg cj_active_q;
  reg cj_kill_q;
  reg [1:0] cj_seq_q;
  reg [4:0] cj_tag_q;
  reg [15:0] cj_qlen_q;
  reg [15:0] cj_tlen_q;
  reg [CELL_W-1:0] cj_width_q;
  reg cj_adaptive_q;
  reg cj_cigar_q;
  reg cj_tiled_q;
  reg cj_grouped_q;
  reg tb_pend_q;
  reg [STEP_W-1:0] cj_step_q;
  reg [STEP_W-1:0] cj_last_q;
  reg [POS_W-1:0] cj_i0_q;
  reg [POS_W-1:0] cj_next_i0_q;
  reg [POS_W-1:0] cj_next_j0_q;
  reg [POS_W-1:0] cj_next_hi_q;
  reg [POS_W-1:0] cj_next_lo_q;
  reg [16:0] cj_rows_left_q;
  reg [16:0] cj_syms_left_q;
  reg cj_err_q;
  reg [7:0] cj_smax_q;

  // backward pass
  reg [2:0] bwd_state_q;
  reg [TILE_W-1:0] bwd_tile_q;
  reg [STEP_W-1:0] bwd_res_step_q;
  reg bwd_refill_q;
  reg bwd_stop_q;
  reg [FILL_W-1:0] fill_count_q;
  reg [POS_W-1:0] fill_i_q;
  reg [POS_W-1:0] fill_j_q;
  reg fill_row_in_q;
  reg fill_sym_in_q;
  reg [1:0] replay_q;
  reg [13:0] replay_kmax_q;

  reg arr_move_next;
  reg [7:0] arr_gap_extend;
  reg [5:0] arr_cur_center;

  reg [CREDIT_W-1:0] band_credit_q;
  reg [1:0] band_seq_q;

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
  wire job_lane_ok = lane_job_status == CLN_ST_OK;
  wire job_unbuilt = (lane_job_cigar && (CLN_HAS_TRACEBACK == 0)) ||
      (hdr_adaptive && (CLN_HAS_ADAPTIVE == 0));

  // a cigar job with steps past tile 0 runs a forward and a backward pass
  wire hdr_tiled = (CLN_HAS_TRACEBACK != 0) && lane_job_cigar && (hdr_sum > TILED_SPAN);
  // past 32 tiles only every eighth tile keeps a checkpoint, and the backward pass refills each group
  wire hdr_grouped = hdr_sum > GROUPED_SPAN;

  assign band_job_ready = !nj_valid_q;

  // a park or a kill hands the next job back before its step 0
  wire nj_kept = nj_valid_q && !disp_park && !nj_kill_q;

  assign band_back = (disp_park || nj_kill_q) && nj_valid_q;
  assign band_back_tag = nj_tag_q;

  wire bwd_idle = bwd_state_q == BWD_IDLE;
  wire bwd_run = bwd_state_q == BWD_RUN;
  wire bwd_fill = bwd_state_q == BWD_FILL;

  // stream needs of the current job
  wire cj_more = cj_step_q != cj_last_q;
  wire bwd_steps = bwd_run && !bwd_stop_q;
  wire cj_steps = cj_active_q || bwd_steps;
  wire row_need = cj_steps && cj_more && (arr_move_next == CLN_MOVE_DOWN) && (cj_rows_left_q != 17'd0);
  wire sym_need = cj_steps && cj_more && (arr_move_next == CLN_MOVE_RIGHT) &&
      (cj_syms_left_q != 17'd0);
  wire item_ok = (!row_need || lane_qrow_valid) && (!sym_need || lane_tsym_valid);

  wire term_stop_now = cj_active_q && term_stop && (term_stop_seq == cj_seq_q);

  // kill of the running job, a stop with one last token to the term unit that takes no step
  wire kill_now = cj_active_q && cj_kill_q && !term_stop_now;
  wire stop_now = term_stop_now || kill_now;
  assign band_tok_kill = kill_now;

  wire cj_items_left = (cj_rows_left_q != 17'd0) || (cj_syms_left_q != 17'd0);

  // pointer rows go to the store from a single pass and from every recompute
  wire cj_rows = (bwd_run && !bwd_refill_q) || (cj_active_q && cj_cigar_q && !cj_tiled_q);
  wire row_hold = cj_rows && tb_row_stall;

  wire adv_gate = !stop_now && item_ok && !row_hold;
  assign arr_adv = cj_steps && adv_gate;
  wire cj_done = arr_adv && cj_active_q && !cj_more;

  // a refill runs from its group's checkpoint to the first step of the tile, saving the tiles between
  wire [TILE_W-1:0] load_tile = bwd_refill_q ? {bwd_tile_q[TILE_W-1:GROUP_W], {GROUP_W{1'b0}}} : bwd_tile_q;
  wire [STEP_W-1:0] load_step = {load_tile, {CLN_PTR_ROW_IDX_W{1'b0}}};
  wire bwd_res_tile = bwd_tile_q == bwd_res_step_q[STEP_W-1:CLN_PTR_ROW_IDX_W];
  wire [STEP_W-1:0] bwd_end_step = bwd_refill_q ? {bwd_tile_q, {CLN_PTR_ROW_IDX_W{1'b0}}} :
      (bwd_res_tile ? bwd_res_step_q : {bwd_tile_q, {CLN_PTR_ROW_IDX_W{1'b1}}});
  wire bwd_tile_last = arr_adv && bwd_run && (cj_step_q == bwd_end_step);
  wire tile_refill = cj_grouped_q && (bwd_tile_q[GROUP_W-1:0] == {GROUP_W{1'b0}});
  // a stalled step also freezes the residue and tree stages, so kmax in the term always belongs to step t-2
  assign arr_pipe_adv = bwd_run ? arr_adv : (!cj_active_q || arr_adv || stop_now);

  // job start
  wire credit_ok = band_credit_q != CREDIT_MAX;
  wire loop_free = bwd_idle && !(cj_active_q && cj_tiled_q) && (!cj_active_q || cj_done || stop_now);
  wire nj_ready = nj_geo_q && (nj_rows_got_q == nj_rows_need_q) && (nj_syms_got_q == nj_syms_need_q);
  // a cigar job waits for its end of the store, and for the first row of the cigar job before it
  wire store_ok = !nj_cigar_q || nj_tiled_q || (tb_start_ok && !tb_pend_q);
  wire load_gate = !disp_park && !nj_kill_q && !nj_refuse_q && nj_ready && credit_ok && loop_free && store_ok;
  wire start_run = nj_valid_q && load_gate;
  wire start_empty = nj_kept && nj_refuse_q && credit_ok && !cj_active_q && bwd_idle;
  wire job_start = start_run || start_empty;

  assign arr_load = start_run;
  wire bwd_leave = (bwd_state_q == BWD_END) && !ckpt_busy;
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

  // start band fill of a recompute, one row and one symbol per cycle whether in range or not
  // the range flags of a fill position are registered with it, so the stream handshakes start at a flop
  wire fill_row_in = fill_row_in_q;
  wire fill_sym_in = fill_sym_in_q;
  wire [POS_W-1:0] fill_i_start = ckpt_i0;
  wire [POS_W-1:0] fill_j_start = {1'b0, load_step} - ckpt_i0 - CELLS_POS;
  wire [POS_W-1:0] fill_i_inc = fill_i_q + 1'b1;
  wire [POS_W-1:0] fill_j_inc = fill_j_q + 1'b1;
  wire fill_ok = (!fill_row_in || lane_qrow_valid) && (!fill_sym_in || lane_tsym_valid);
  assign arr_fill = bwd_fill && fill_ok;
  wire fill_last = arr_fill && (fill_count_q == FILL_LAST);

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

  // live and matrix intervals of one step, decoded to {matrix, live} masks. Each cell tests every bound
  // on its own, so the masks take no add and no compare chain.
  function automatic [2*NUM_CELLS-1:0] band_masks;
    input [POS_W-1:0] i0;
    input [POS_W-1:0] j0;
    input [POS_W-1:0] hi_row;
    input [POS_W-1:0] lo_col;
    input [CELL_W-1:0] width;
    reg [POS_W-1:0] cell_pos;
    reg [POS_W-1:0] live_i0;
    reg [POS_W-1:0] mat_i0;
    reg [POS_W-1:0] live_j0;
    reg in_rows;
    reg in_width;
    integer cell_idx;
    begin
      for (cell_idx = 0; cell_idx < NUM_CELLS; cell_idx = cell_idx + 1) begin
        cell_pos = cell_idx[POS_W-1:0];
        live_i0 = ~cell_pos;
        mat_i0 = ~cell_pos + 1'b1;
        live_j0 = cell_pos - 1'b1;
        in_rows = ($signed(hi_row) >= $signed(cell_pos)) && ($signed(lo_col) <= $signed(cell_pos));
        in_width = width > cell_pos[CELL_W-1:0];
        band_masks[cell_idx] = in_rows && in_width && ($signed(i0) >= $signed(live_i0)) &&
            ($signed(j0) >= $signed(live_j0));
        band_masks[NUM_CELLS+cell_idx] = in_rows && in_width && ($signed(i0) >= $signed(mat_i0)) &&
            ($signed(j0) >= $signed(cell_pos));
      end
    end
  endfunction

  // step t+1 of the running job
  wire [POS_W-1:0] cj_qlen_pos = {3'd0, cj_qlen_q};
  wire [POS_W-1:0] cj_tlen_pos = {3'd0, cj_tlen_q};
  wire [POS_W-1:0] cj_width_pos = {{(POS_W - CELL_W) {1'b0}}, cj_width_q};
  wire [2*NUM_CELLS-1:0] cj_masks = band_masks(
      cj_next_i0_q, cj_next_j0_q, cj_next_hi_q, cj_next_lo_q, cj_width_q
  );

  // move rules
  wire rule_right = $signed(cj_next_hi_q) < $signed(cj_width_pos);
  wire rule_down = !cj_next_lo_q[POS_W-1];
  // a restored band replays the band maxima of the two steps before its checkpoint
  wire kmax_valid = replay_q[0] ? replay_kmax_q[6] : (bwd_idle ? term_kmax_valid : term_kmax_has);
  wire [5:0] kmax = replay_q[0] ? replay_kmax_q[5:0] : term_kmax;
  wire adapt_on = (CLN_HAS_ADAPTIVE != 0) && cj_adaptive_q && (cj_step_q >= ADAPT_FIRST) &&
      kmax_valid && (kmax != arr_cur_center);
  wire adapt_move = (kmax > arr_cur_center) ? CLN_MOVE_DOWN : CLN_MOVE_RIGHT;
  reg move_after;
  always @(*) begin
    if (rule_right) begin
      move_after = CLN_MOVE_RIGHT;
    end else if (rule_down) begin
      move_after = CLN_MOVE_DOWN;
    end else if (adapt_on) begin
      move_after = adapt_move;
    end else begin
      move_after = !arr_move_next;
    end
  end

  wire [POS_W-1:0] cj_next_i0_inc = cj_next_i0_q + 1'b1;
  wire [POS_W-1:0] cj_next_j0_inc = cj_next_j0_q + 1'b1;

  // step 0 and the move into step 1 of the next job, ready before it starts
  wire [POS_W-1:0] nj_center_pos = {{(POS_W - 6) {1'b0}}, nj_width_q[6:1]};
  wire [POS_W-1:0] nj_start_i0 = ~nj_center_pos + 1'b1;
  wire [POS_W-1:0] nj_qlen_pos = {3'd0, nj_qlen_q};
  wire [POS_W-1:0] nj_tlen_pos = {3'd0, nj_tlen_q};
  wire [POS_W-1:0] nj_width_pos = {{(POS_W - CELL_W) {1'b0}}, nj_width_q};
  wire nj_rule_right = $signed(nj_start_i0 + nj_width_pos) >= $signed(nj_qlen_pos);

  // last query row and first target column that cells may reach, from i0 and j0 of step 1
  wire [POS_W-1:0] nj_hi_row = nj_qlen_pos - 1'b1 - nj_start_i0;
  wire [POS_W-1:0] nj_lo_col = nj_center_pos - nj_tlen_pos + 1'b1;
  wire nj_first_down = nj_move_q == CLN_MOVE_DOWN;
  wire nj_first_right = nj_move_q == CLN_MOVE_RIGHT;

  always @(posedge clk) begin
    {nj_mat_q, nj_live_q} <= band_masks(
        nj_start_i0, nj_center_pos, nj_hi_row, nj_lo_col, nj_width_q
    );
    nj_move_q <= nj_rule_right ? CLN_MOVE_RIGHT : CLN_MOVE_DOWN;
  end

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
      nj_gap_extend_q <= lane_job_header[CLN_PROF_GE_LSB+:8];
      nj_adaptive_q <= hdr_adaptive;
      nj_smax_q <= hdr_smax_floor;
      nj_zdrop_q <= lane_job_header[CLN_PROF_ZDROP_LSB+:32];
      nj_min_q <= lane_job_header[CLN_PROF_MIN_LSB+:32];
      nj_bound_q <= hdr_bound;
    end
  end

  // current job registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cj_active_q <= 1'b0;
      cj_kill_q <= 1'b0;
      cj_step_q <= {STEP_W{1'b0}};
      cj_last_q <= {STEP_W{1'b0}};
      cj_rows_left_q <= 17'd0;
      cj_syms_left_q <= 17'd0;
      cj_err_q <= 1'b0;
      arr_move_cur <= CLN_MOVE_RIGHT;
      arr_move_next <= CLN_MOVE_RIGHT;
      arr_live <= {NUM_CELLS{1'b0}};
      band_tok_mat <= {NUM_CELLS{1'b0}};
    end else begin
      // the sampled bit belongs to the job before for one cycle after a load
      cj_kill_q <= !arr_load && eng_tag_kill[cj_tag_q];
      if (arr_load) begin
        cj_active_q <= 1'b1;
        cj_step_q <= {STEP_W{1'b0}};
        cj_last_q <= {2'd0, nj_qlen_q} + {2'd0, nj_tlen_q} - 18'd2;
        cj_rows_left_q <= {1'b0, nj_qlen_q} - {10'd0, nj_rows_got_q};
        cj_syms_left_q <= {1'b0, nj_tlen_q} - {10'd0, nj_syms_got_q};
        cj_err_q <= nj_err_q;
        arr_move_cur <= CLN_MOVE_RIGHT;
        arr_move_next <= nj_move_q;
        arr_live <= nj_live_q;
        band_tok_mat <= nj_mat_q;
      end else if (arr_restore) begin
        cj_step_q <= load_step;
        cj_rows_left_q <= ckpt_rows_left;
        cj_syms_left_q <= ckpt_syms_left;
        cj_err_q <= 1'b0;
        arr_move_cur <= ckpt_move_cur;
        arr_move_next <= ckpt_move_next;
        arr_live <= ckpt_live;
        band_tok_mat <= ckpt_mat;
      end else if (stop_now || cj_done || bwd_leave) begin
        cj_active_q <= 1'b0;
        cj_rows_left_q <= 17'd0;
        cj_syms_left_q <= 17'd0;
      end else if (arr_adv) begin
        cj_step_q <= cj_step_q + 18'd1;
        cj_err_q  <= (row_need && lane_qrow_error) || (sym_need && lane_tsym_error);
        if (row_need) begin
          cj_rows_left_q <= cj_rows_left_q - 17'd1;
        end
        if (sym_need) begin
          cj_syms_left_q <= cj_syms_left_q - 17'd1;
        end
        arr_move_cur <= arr_move_next;
        arr_move_next <= move_after;
        arr_live <= cj_masks[NUM_CELLS-1:0];
        band_tok_mat <= cj_masks[2*NUM_CELLS-1:NUM_CELLS];
      end
    end
  end

  // moves seen by the cells, one copy per group of cells
  wire move_hold = stop_now || cj_done || bwd_leave;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_move_copy
      reg move_cur_q;
      reg move_next_q;

      // keep stops synthesis from merging the equal copies back into one register
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          move_cur_q  <= CLN_MOVE_RIGHT;
          move_next_q <= CLN_MOVE_RIGHT;
        end else if (arr_load) begin
          move_cur_q  <= CLN_MOVE_RIGHT;
          move_next_q <= nj_move_q;
        end else if (arr_restore) begin
          move_cur_q  <= ckpt_move_cur;
          move_next_q <= ckpt_move_next;
        end else if (arr_adv && !move_hold) begin
          move_cur_q  <= move_next_q;
          move_next_q <= move_after;
        end
      end

      assign arr_move_cur_copy[copy]  = move_cur_q;
      assign arr_move_next_copy[copy] = move_next_q;
    end
  endgenerate

  // step and load enables seen by the cells, each gated by its own copy of the job valid bits
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_enable_copy
      reg nj_valid_copy_q;
      reg cj_active_copy_q;
      reg bwd_read_copy_q;
      reg bwd_fill_copy_q;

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

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cj_active_copy_q <= 1'b0;
        end else if (arr_load) begin
          cj_active_copy_q <= 1'b1;
        end else if (!arr_restore && move_hold) begin
          cj_active_copy_q <= 1'b0;
        end
      end

      // backward pass states that drive the cells
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bwd_read_copy_q <= 1'b0;
          bwd_fill_copy_q <= 1'b0;
        end else begin
          if (ckpt_load) begin
            bwd_read_copy_q <= 1'b1;
          end else if (ckpt_load_done) begin
            bwd_read_copy_q <= 1'b0;
          end
          if (band_rewind_valid && lane_rewind_ready) begin
            bwd_fill_copy_q <= 1'b1;
          end else if (fill_last) begin
            bwd_fill_copy_q <= 1'b0;
          end
        end
      end

      assign arr_adv_copy[copy] = (cj_active_copy_q || bwd_steps) && adv_gate;
      assign arr_load_copy[copy] = nj_valid_copy_q && load_gate;
      assign arr_restore_copy[copy] = bwd_read_copy_q && ckpt_load_done && !bwd_stop_q;
      assign arr_fill_copy[copy] = bwd_fill_copy_q && fill_ok;
    end
  endgenerate

  always @(posedge clk) begin
    if (arr_load) begin
      cj_seq_q <= nj_seq_q;
      cj_tag_q <= nj_tag_q;
      cj_qlen_q <= nj_qlen_q;
      cj_tlen_q <= nj_tlen_q;
      cj_width_q <= nj_width_q;
      cj_adaptive_q <= nj_adaptive_q;
      cj_cigar_q <= nj_cigar_q;
      cj_tiled_q <= nj_tiled_q;
      cj_grouped_q <= nj_grouped_q;
      cj_smax_q <= nj_smax_q;
      band_tok_bound <= nj_bound_q;
      cj_i0_q <= nj_start_i0;
      band_tok_diag <= nj_start_i0 - nj_center_pos;
      cj_next_i0_q <= nj_start_i0 + {{(POS_W - 1) {1'b0}}, nj_move_q == CLN_MOVE_DOWN};
      cj_next_j0_q <= nj_center_pos + {{(POS_W - 1) {1'b0}}, nj_move_q == CLN_MOVE_RIGHT};
      cj_next_hi_q <= nj_hi_row - {{(POS_W - 1) {1'b0}}, nj_first_down};
      cj_next_lo_q <= nj_lo_col + {{(POS_W - 1) {1'b0}}, nj_first_right};
      arr_gap_extend <= nj_gap_extend_q;
      arr_cur_center <= nj_width_q[6:1];
    end else if (arr_restore) begin
      cj_i0_q <= ckpt_i0;
      cj_next_i0_q <= ckpt_next_i0;
      cj_next_j0_q <= ckpt_next_j0;
      cj_next_hi_q <= cj_qlen_pos - 1'b1 - ckpt_next_i0;
      cj_next_lo_q <= ckpt_next_j0 - cj_tlen_pos + 1'b1;
    end else if (arr_adv && cj_more) begin
      band_tok_bound <= band_tok_bound - ((cj_last_q[0] == cj_step_q[0]) ? {17'd0, cj_smax_q} : 25'd0);
      cj_i0_q <= cj_next_i0_q;
      band_tok_diag <= (arr_move_next == CLN_MOVE_DOWN) ? band_tok_diag + 1'b1 : band_tok_diag - 1'b1;
      cj_next_i0_q <= (move_after == CLN_MOVE_DOWN) ? cj_next_i0_inc : cj_next_i0_q;
      cj_next_j0_q <= (move_after == CLN_MOVE_RIGHT) ? cj_next_j0_inc : cj_next_j0_q;
      cj_next_hi_q <= (move_after == CLN_MOVE_DOWN) ? cj_next_hi_q - 1'b1 : cj_next_hi_q;
      cj_next_lo_q <= (move_after == CLN_MOVE_RIGHT) ? cj_next_lo_q + 1'b1 : cj_next_lo_q;
    end
  end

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

  // pointer rows, aligned with the array's pointer registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_row_valid <= 1'b0;
      tb_row_first <= 1'b0;
      tb_row_last <= 1'b0;
      tb_pend_q <= 1'b0;
    end else begin
      tb_row_valid <= arr_adv && cj_rows;
      tb_row_first <= arr_adv && cj_rows && (cj_step_q[CLN_PTR_ROW_IDX_W-1:0] == {CLN_PTR_ROW_IDX_W{1'b0}});
      tb_row_last <= bwd_tile_last && !bwd_refill_q;
      if (arr_load && nj_cigar_q && !nj_tiled_q) begin
        tb_pend_q <= 1'b1;
      end else if (tb_row_first || (kill_now && (cj_step_q == {STEP_W{1'b0}}))) begin
        tb_pend_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (arr_adv) begin
      tb_row_move <= arr_move_cur;
    end
  end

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

  // step token
  wire [POS_W-1:0] kend_pos = {3'd0, cj_qlen_q} - 1'b1 - cj_i0_q;
  assign band_tok_valid = arr_adv && cj_active_q;
  assign band_tok_empty = start_empty;
  assign band_tok_first = cj_step_q == {STEP_W{1'b0}};
  assign band_tok_last = !cj_more;
  assign band_tok_err = cj_err_q;
  assign band_tok_step = cj_step_q[15:0];
  assign band_tok_i0 = cj_i0_q[15:0];
  assign band_tok_kend = kend_pos[5:0];
  assign band_tok_row = (kend_pos[POS_W-1:6] == {(POS_W - 6) {1'b0}}) && band_tok_mat[kend_pos[5:0]];
  assign band_tok_gap_extend = arr_gap_extend;

  // store entry of a tile, entries 16 to 23 take the refilled tiles of one group
  function automatic [4:0] ckpt_entry;
    input grouped;
    /* verilator lint_off UNUSEDSIGNAL */
    // a job has at most 128 tiles
    input [TILE_W-1:0] tile;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (!grouped) begin
        ckpt_entry = tile[4:0];
      end else if (tile[GROUP_W-1:0] == {GROUP_W{1'b0}}) begin
        ckpt_entry = {1'b0, tile[GROUP_W+:4]};
      end else begin
        ckpt_entry = {2'b10, tile[GROUP_W-1:0]};
      end
    end
  endfunction

  // checkpoint of the state before the first step of a tile, the late field follows one cycle on
  wire [TILE_W-1:0] step_tile = cj_step_q[STEP_W-1:CLN_PTR_ROW_IDX_W];
  wire tile_start = cj_step_q[CLN_PTR_ROW_IDX_W-1:0] == {CLN_PTR_ROW_IDX_W{1'b0}};
  wire group_start = step_tile[GROUP_W-1:0] == {GROUP_W{1'b0}};
  wire save_forward = cj_active_q && cj_tiled_q && tile_start && (!cj_grouped_q || group_start);
  wire save_refill = bwd_run && bwd_refill_q && tile_start && !group_start;
  assign ckpt_save = arr_adv && (save_forward || save_refill);
  assign ckpt_save_idx = ckpt_entry(cj_grouped_q, step_tile);
  assign ckpt_band = {
    7'd0,
    kmax_valid,
    kmax,
    band_tok_mat,
    arr_live,
    arr_move_next,
    arr_move_cur,
    cj_syms_left_q,
    cj_rows_left_q,
    cj_next_j0_q,
    cj_next_i0_q,
    cj_i0_q
  };
  assign ckpt_late_data = {kmax_valid, kmax};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_late <= 1'b0;
    end else begin
      ckpt_late <= ckpt_save;
    end
  end


  // backward pass, tiles from the result down, each restored, refetched, filled and recomputed
  wire fill_err = arr_fill && ((fill_row_in && lane_qrow_error) || (fill_sym_in && lane_tsym_error));
  wire run_err = arr_adv && bwd_run && ((row_need && lane_qrow_error) || (sym_need && lane_tsym_error));
  wire bwd_err = fill_err || run_err;

  assign ckpt_load = (bwd_state_q == BWD_LOAD) && !bwd_stop_q && tb_tile_ok && !ckpt_busy;
  assign ckpt_load_idx = ckpt_entry(cj_grouped_q, load_tile);
  assign arr_restore = (bwd_state_q == BWD_READ) && ckpt_load_done && !bwd_stop_q;
  assign arr_restore_first = load_tile == {TILE_W{1'b0}};
  assign band_rewind_valid = bwd_state_q == BWD_REWIND;
  assign band_rewind_qrow = fill_i_q[POS_W-1] ? 16'd0 : fill_i_q[15:0];
  assign band_rewind_tsym = fill_j_q[POS_W-1] ? 16'd0 : fill_j_q[15:0];

  // entry of the next load, named while a tile that saves nothing is recomputed
  wire [TILE_W-1:0] next_tile = bwd_tile_q - 1'b1;
  wire [TILE_W-1:0] next_load_tile = tile_refill ? {next_tile[TILE_W-1:GROUP_W], {GROUP_W{1'b0}}} : next_tile;
  assign ckpt_next_valid = bwd_run && !bwd_refill_q && !bwd_stop_q && (bwd_tile_q != {TILE_W{1'b0}});
  assign ckpt_next_idx = ckpt_entry(cj_grouped_q, next_load_tile);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_state_q <= BWD_IDLE;
      bwd_stop_q <= 1'b0;
      band_bwd_err <= 1'b0;
      band_bwd_end <= 1'b0;
      replay_q <= 2'b00;
    end else begin
      band_bwd_err <= bwd_err && !bwd_stop_q;
      band_bwd_end <= bwd_leave;
      if (bwd_leave) begin
        bwd_stop_q <= 1'b0;
      end else if (!bwd_idle && (tb_bwd_stop || bwd_err)) begin
        bwd_stop_q <= 1'b1;
      end
      if (arr_load) begin
        replay_q <= 2'b00;
      end else if (arr_restore) begin
        replay_q <= 2'b11;
      end else if (arr_adv) begin
        replay_q <= {1'b0, replay_q[1]};
      end
      case (bwd_state_q)
        BWD_IDLE: begin
          if ((stop_now || cj_done) && cj_tiled_q) begin
            bwd_state_q <= BWD_HOLD;
          end
        end
        BWD_HOLD: begin
          if (tb_bwd_valid) begin
            bwd_state_q <= tb_bwd_walk ? BWD_LOAD : BWD_END;
          end
        end
        BWD_LOAD: begin
          if (bwd_stop_q) begin
            bwd_state_q <= BWD_END;
          end else if (ckpt_load) begin
            bwd_state_q <= BWD_READ;
          end
        end
        BWD_READ: begin
          if (ckpt_load_done) begin
            bwd_state_q <= bwd_stop_q ? BWD_END : BWD_REWIND;
          end
        end
        BWD_REWIND: begin
          if (lane_rewind_ready) begin
            bwd_state_q <= BWD_FILL;
          end
        end
        BWD_FILL: begin
          if (fill_last) begin
            bwd_state_q <= (bwd_stop_q || fill_err) ? BWD_END : BWD_RUN;
          end
        end
        BWD_RUN: begin
          if (bwd_stop_q) begin
            bwd_state_q <= BWD_END;
          end else if (bwd_tile_last) begin
            bwd_state_q <= (!bwd_refill_q && (bwd_tile_q == {TILE_W{1'b0}})) ? BWD_END : BWD_LOAD;
          end
        end
        default: begin
          if (bwd_leave) begin
            bwd_state_q <= BWD_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((bwd_state_q == BWD_HOLD) && tb_bwd_valid) begin
      bwd_tile_q <= {1'b0, tb_bwd_step[16:CLN_PTR_ROW_IDX_W]};
      bwd_res_step_q <= {1'b0, tb_bwd_step};
      bwd_refill_q <= cj_grouped_q && (tb_bwd_step[CLN_PTR_ROW_IDX_W+:GROUP_W] != {GROUP_W{1'b0}});
    end else if (bwd_tile_last && bwd_refill_q) begin
      bwd_refill_q <= 1'b0;
    end else if (bwd_tile_last) begin
      bwd_tile_q   <= bwd_tile_q - 1'b1;
      bwd_refill_q <= tile_refill;
    end
    if (arr_restore) begin
      fill_count_q <= {FILL_W{1'b0}};
      fill_i_q <= fill_i_start;
      fill_j_q <= fill_j_start;
      fill_row_in_q <= !fill_i_start[POS_W-1] && (fill_i_start < {3'd0, cj_qlen_q});
      fill_sym_in_q <= !fill_j_start[POS_W-1] && (fill_j_start < {3'd0, cj_tlen_q});
      replay_kmax_q <= ckpt_kmax;
    end else if (arr_fill) begin
      fill_count_q <= fill_count_q + 1'b1;
      fill_i_q <= fill_i_inc;
      fill_j_q <= fill_j_inc;
      fill_row_in_q <= !fill_i_inc[POS_W-1] && (fill_i_inc < {3'd0, cj_qlen_q});
      fill_sym_in_q <= !fill_j_inc[POS_W-1] && (fill_j_inc < {3'd0, cj_tlen_q});
    end else if (arr_adv) begin
      replay_kmax_q <= {7'd0, replay_kmax_q[13:7]};
    end
  end

endmodule
