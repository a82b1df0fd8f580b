module cln_band_step #(
    parameter NUM_CELLS = 64,
    parameter CKPT_W    = 235,
    parameter COPIES    = (NUM_CELLS + 7) / 8
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 arr_load,
    input  wire [          1:0] nj_seq_q,
    input  wire [          4:0] nj_tag_q,
    input  wire [         15:0] nj_qlen_q,
    input  wire [         15:0] nj_tlen_q,
    input  wire [          6:0] nj_width_q,
    input  wire                 nj_adaptive_q,
    input  wire [          1:0] nj_mode_q,
    input  wire                 nj_cigar_q,
    input  wire                 nj_tiled_q,
    input  wire                 nj_grouped_q,
    input  wire                 nj_two_q,
    input  wire [          7:0] nj_smax_q,
    input  wire [         24:0] nj_bound_q,
    input  wire [          7:0] nj_drop_extend_q,
    input  wire                 nj_err_q,
    input  wire [          6:0] nj_rows_got_q,
    input  wire [          6:0] nj_syms_got_q,
    input  wire                 lane_qrow_valid,
    input  wire                 lane_qrow_error,
    input  wire                 lane_tsym_valid,
    input  wire                 lane_tsym_error,
    input  wire [         31:0] eng_tag_kill,
    input  wire                 term_stop,
    input  wire [          1:0] term_stop_seq,
    input  wire                 term_kmax_valid,
    input  wire [          5:0] term_kmax,
    input  wire                 term_kmax_has,
    input  wire                 tb_row_stall,
    input  wire                 bwd_idle,
    input  wire                 bwd_run,
    input  wire                 bwd_stop_q,
    input  wire                 bwd_refill_q,
    input  wire                 bwd_leave,
    input  wire                 bwd_tile_last,
    input  wire                 bwd_replay,
    input  wire [          6:0] bwd_replay_kmax,
    input  wire                 arr_restore,
    input  wire [         17:0] load_step,
    input  wire [         18:0] ckpt_i0,
    input  wire [         18:0] ckpt_next_i0,
    input  wire [         18:0] ckpt_next_j0,
    input  wire [         16:0] ckpt_rows_left,
    input  wire [         16:0] ckpt_syms_left,
    input  wire                 ckpt_move_cur,
    input  wire                 ckpt_move_next,
    input  wire [NUM_CELLS-1:0] ckpt_live,
    input  wire [NUM_CELLS-1:0] ckpt_mat,
    output reg                  cj_active_q,
    output reg                  cj_tiled_q,
    output reg                  cj_grouped_q,
    output reg                  cj_two_q,
    output reg  [         17:0] cj_step_q,
    output reg  [         15:0] cj_qlen_q,
    output reg  [         15:0] cj_tlen_q,
    output reg                  tb_pend_q,
    output reg                  fwd_rows_q,
    output wire                 cj_done,
    output wire                 cj_items_left,
    output wire                 stop_now,
    output wire                 row_need,
    output wire                 sym_need,
    output wire                 arr_adv,
    output wire [   COPIES-1:0] arr_adv_copy,
    output wire                 arr_pipe_adv,
    output reg                  arr_move_cur,
    output wire [   COPIES-1:0] arr_move_cur_copy,
    output wire [   COPIES-1:0] arr_move_next_copy,
    output reg  [NUM_CELLS-1:0] arr_live,
    output wire                 band_tok_valid,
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
    output reg                  tb_row_valid,
    output reg                  tb_row_first,
    output reg                  tb_row_move,
    output reg                  tb_row_last,
    output reg                  tb_row_two,
    output wire [   CKPT_W-1:0] ckpt_band,
    output wire [          6:0] ckpt_late_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEP_W = 18;
  localparam POS_W = 19;
  localparam CELL_W = 7;
  localparam [STEP_W-1:0] ADAPT_FIRST = CLN_STEER_LAG - 2;

  // current job
  reg cj_kill_q;
  reg [1:0] cj_seq_q;
  reg [4:0] cj_tag_q;
  reg [CELL_W-1:0] cj_width_q;
  reg cj_adaptive_q;
  reg cj_semi_q;
  reg fwd_row_seen_q;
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

  reg arr_move_next;
  reg [7:0] arr_gap_extend;
  reg [5:0] arr_cur_center;

  // step 0 of the next job
  reg nj_move_q;
  reg [NUM_CELLS-1:0] nj_live_q;
  reg [NUM_CELLS-1:0] nj_mat_q;

  // stream needs of the current job
  wire cj_more = cj_step_q != cj_last_q;
  wire bwd_steps = bwd_run && !bwd_stop_q;
  wire cj_steps = cj_active_q || bwd_steps;
  assign row_need = cj_steps && cj_more && (arr_move_next == CLN_MOVE_DOWN) &&
      (cj_rows_left_q != 17'd0);
  assign sym_need = cj_steps && cj_more && (arr_move_next == CLN_MOVE_RIGHT) &&
      (cj_syms_left_q != 17'd0);
  wire item_ok = (!row_need || lane_qrow_valid) && (!sym_need || lane_tsym_valid);

  wire term_stop_now = cj_active_q && term_stop && (term_stop_seq == cj_seq_q);

  // kill of the running job, a stop with one last token to the term unit that takes no step
  wire kill_now = cj_active_q && cj_kill_q && !term_stop_now;
  assign stop_now = term_stop_now || kill_now;
  assign band_tok_kill = kill_now;

  assign cj_items_left = (cj_rows_left_q != 17'd0) || (cj_syms_left_q != 17'd0);

  // pointer rows go to the store from every pass of a cigar job except a group refill
  wire cj_rows = (bwd_run && !bwd_refill_q) || (cj_active_q && fwd_rows_q);
  wire row_hold = cj_rows && tb_row_stall;

  wire adv_gate = !stop_now && item_ok && !row_hold;
  assign arr_adv = cj_steps && adv_gate;
  assign cj_done = arr_adv && cj_active_q && !cj_more;

  // a stalled step also freezes the residue and tree stages, so kmax in the term always belongs to step t-2
  assign arr_pipe_adv = bwd_run ? arr_adv : (!cj_active_q || arr_adv || stop_now);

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
  wire kmax_valid = bwd_replay ? bwd_replay_kmax[6] : (bwd_idle ? term_kmax_valid : term_kmax_has);
  wire [5:0] kmax = bwd_replay ? bwd_replay_kmax[5:0] : term_kmax;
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

  // step enables seen by the cells, each gated by its own copy of the running job's valid bit
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_enable_copy
      reg cj_active_copy_q;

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

      assign arr_adv_copy[copy] = (cj_active_copy_q || bwd_steps) && adv_gate;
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
      cj_semi_q <= nj_mode_q == CLN_MODE_SEMI;
      cj_tiled_q <= nj_tiled_q;
      cj_grouped_q <= nj_grouped_q;
      cj_two_q <= nj_two_q;
      cj_smax_q <= nj_smax_q;
      band_tok_bound <= nj_bound_q;
      cj_i0_q <= nj_start_i0;
      band_tok_diag <= nj_start_i0 - nj_center_pos;
      cj_next_i0_q <= nj_start_i0 + {{(POS_W - 1) {1'b0}}, nj_move_q == CLN_MOVE_DOWN};
      cj_next_j0_q <= nj_center_pos + {{(POS_W - 1) {1'b0}}, nj_move_q == CLN_MOVE_RIGHT};
      cj_next_hi_q <= nj_hi_row - {{(POS_W - 1) {1'b0}}, nj_first_down};
      cj_next_lo_q <= nj_lo_col + {{(POS_W - 1) {1'b0}}, nj_first_right};
      arr_gap_extend <= nj_drop_extend_q;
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

  // pointer rows, aligned with the array's pointer registers
  // the forward pass keeps its end of the store across its tiles, so only its step 0 is a first row
  wire tile_start = (cj_step_q[CLN_PTR_ROW_IDX_W-2:0] == {(CLN_PTR_ROW_IDX_W - 1) {1'b0}}) &&
      (cj_two_q || !cj_step_q[CLN_PTR_ROW_IDX_W-1]);
  wire row_first = cj_active_q ? (cj_step_q == {STEP_W{1'b0}}) : tile_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_row_valid <= 1'b0;
      tb_row_first <= 1'b0;
      tb_row_last <= 1'b0;
      tb_pend_q <= 1'b0;
    end else begin
      tb_row_valid <= arr_adv && cj_rows;
      tb_row_first <= arr_adv && cj_rows && row_first;
      tb_row_last  <= bwd_tile_last && !bwd_refill_q;
      if (arr_load && nj_cigar_q) begin
        tb_pend_q <= 1'b1;
      end else if (tb_row_first || (kill_now && (cj_step_q == {STEP_W{1'b0}}))) begin
        tb_pend_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (arr_adv) begin
      tb_row_move <= arr_move_cur;
      tb_row_two  <= cj_two_q;
    end
  end

  // a semi-global result lies on the last query row, so the forward pass writes no rows after the tile in
  // which that row enters the band, and the store keeps that tile for the walk
  wire tile_end = (cj_step_q[CLN_PTR_ROW_IDX_W-2:0] == {(CLN_PTR_ROW_IDX_W - 1) {1'b1}}) &&
      (cj_two_q || cj_step_q[CLN_PTR_ROW_IDX_W-1]);
  wire row_seen = fwd_row_seen_q || band_tok_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_rows_q <= 1'b0;
      fwd_row_seen_q <= 1'b0;
    end else if (arr_load) begin
      fwd_rows_q <= nj_cigar_q;
      fwd_row_seen_q <= 1'b0;
    end else if (arr_adv && cj_active_q) begin
      fwd_row_seen_q <= row_seen;
      if (cj_semi_q && row_seen && tile_end) begin
        fwd_rows_q <= 1'b0;
      end
    end
  end

  // step token
  wire [POS_W-1:0] kend_pos = {3'd0, cj_qlen_q} - 1'b1 - cj_i0_q;
  assign band_tok_valid = arr_adv && cj_active_q;
  assign band_tok_first = cj_step_q == {STEP_W{1'b0}};
  assign band_tok_last = !cj_more;
  assign band_tok_err = cj_err_q;
  assign band_tok_step = cj_step_q[15:0];
  assign band_tok_i0 = cj_i0_q[15:0];
  assign band_tok_kend = kend_pos[5:0];
  assign band_tok_row = (kend_pos[POS_W-1:6] == {(POS_W - 6) {1'b0}}) && band_tok_mat[kend_pos[5:0]];
  assign band_tok_gap_extend = arr_gap_extend;

  // state before the first step of a tile, the late field follows one cycle on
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

endmodule
