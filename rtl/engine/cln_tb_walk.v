module cln_tb_walk #(
    parameter NUM_CELLS = 64
) (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] eng_tag_kill,

    // results from the termination unit
    input  wire        term_res_valid,
    output wire        tb_res_ready,
    input  wire [ 4:0] term_res_tag,
    input  wire [ 7:0] term_res_status,
    input  wire [ 7:0] term_res_flags,
    input  wire [31:0] term_res_score,
    input  wire [15:0] term_res_qend,
    input  wire [15:0] term_res_tend,
    input  wire        term_res_tiled,
    input  wire        term_res_walk,
    input  wire        term_res_local,
    input  wire        term_res_two,
    input  wire        term_res_edge2,
    input  wire [16:0] term_res_step,
    input  wire [ 5:0] term_res_k,
    output wire        tb_busy,

    // group reads from the store
    output wire                    fetch_issue,
    output wire [             7:0] fetch_addr,
    output reg  [             7:0] fetch_pend_addr_q,
    input  wire [16*NUM_CELLS-1:0] fetch_rows_raw,
    input  wire [             3:0] fetch_moves_raw,

    // walk state seen by the store
    output wire       res_take,
    output wire       res_walk,
    output wire       res_keep,
    output wire       walk_run,
    output wire       walk_done,
    output wire       walk_abort,
    output wire       walk_cut,
    output wire       walk_reading,
    output reg        walk_end_q,
    output wire [8:0] need_word,
    output wire       fetch_cross,
    input  wire       next_end_q,
    input  wire       result_end_q,

    // backward pass
    output reg         walk_tiled_q,
    output reg         bwd_open_q,
    input  wire [ 7:0] wr_tile_q,
    input  wire        wr_done_q,
    input  wire        band_keep_valid,
    input  wire [ 7:0] band_keep_tile,
    output reg         tb_bwd_valid,
    output reg         tb_bwd_walk,
    output reg         tb_bwd_keep,
    output reg  [16:0] tb_bwd_step,
    output reg         tb_bwd_stop,
    input  wire        band_bwd_err,
    input  wire        band_bwd_end,

    // cigar words and results
    output wire        eng_cig_valid,
    input  wire        wr_cig_ready,
    output wire [ 4:0] eng_cig_tag,
    output wire        eng_cig_first,
    output wire [31:0] eng_cig_word,
    output reg         eng_res_valid,
    input  wire        wr_res_ready,
    output reg  [ 4:0] eng_res_tag,
    output reg  [ 7:0] eng_res_status,
    output reg  [ 7:0] eng_res_flags,
    output reg  [31:0] eng_res_score,
    output reg  [15:0] eng_res_qstart,
    output reg  [15:0] eng_res_qend,
    output reg  [15:0] eng_res_tstart,
    output reg  [15:0] eng_res_tend,
    output reg  [31:0] eng_res_words
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = CLN_PTR_W * NUM_CELLS;
  localparam ROW2_W = CLN_PTR2_W * NUM_CELLS;
  localparam ROW_IDX_W = CLN_PTR_ROW_IDX_W;
  localparam TWO_IDX_W = $clog2(CLN_TILE_STEPS_TWO);
  localparam GROUP_W = ROW_IDX_W - 2;
  localparam SLOTS = 4;
  localparam T_W = ROW_IDX_W + 2;
  localparam POS_W = 17;
  // a run and the word count can both reach N + M - 1
  localparam LEN_W = 17;
  localparam CIG_W = 1 + 5 + 32;
  localparam CIG_DEPTH = 4;
  localparam [T_W-1:0] T_ORIGIN = -2;
  localparam TILE_W = 8;

  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_RUN = 2'd1;
  localparam [1:0] WALK_FLUSH = 2'd2;
  localparam [1:0] WALK_DRAIN = 2'd3;

  // walk states share the codes of the two-piece sources
  localparam [2:0] STATE_H = CLN_SRC2_DIAG;
  localparam [2:0] STATE_I1 = CLN_SRC2_INS1;
  localparam [2:0] STATE_I2 = CLN_SRC2_INS2;
  localparam [2:0] STATE_D1 = CLN_SRC2_DEL1;
  localparam [2:0] STATE_D2 = CLN_SRC2_DEL2;

  // walk and fetch
  reg [1:0] walk_state_q;
  reg walk_kill_q;
  reg [4:0] walk_tag_q;
  reg [7:0] walk_status_q;
  reg [7:0] walk_flags_q;
  reg [31:0] walk_score_q;
  reg [15:0] walk_qend_q;
  reg [15:0] walk_tend_q;
  reg walk_local_q;
  reg walk_two_q;
  reg walk_edge2_q;
  reg [T_W-1:0] walk_t_q;
  reg [5:0] walk_k_q;
  reg [POS_W-1:0] walk_i_q;
  reg [POS_W-1:0] walk_j_q;
  reg [2:0] walk_st_q;
  reg [1:0] run_op_q;
  reg [LEN_W-1:0] run_len_q;
  reg [LEN_W-1:0] word_count_q;
  reg first_word_q;

  // tiles of a backward pass
  reg walk_err_q;
  reg [TILE_W-1:0] walk_tile_q;
  reg [TILE_W-1:0] fetch_tile_q;
  reg fetch_pend_end_q;

  reg [GROUP_W-1:0] fetch_group_q;
  reg fetch_more_q;
  reg fetch_pend_q;
  reg [SLOTS-1:0] slot_valid_q;
  reg [4*ROW_W-1:0] slot_rows_q[0:SLOTS-1];
  reg [3:0] slot_moves_q[0:SLOTS-1];

  wire cig_ready;
  wire cig_out_valid;
  wire [CIG_W-1:0] cig_out_data;
  wire [$clog2(CIG_DEPTH+1)-1:0] cig_count;

  // fetch, one read of each bank returns the rows of one group
  assign walk_run = walk_state_q == WALK_RUN;
  wire [2:0] slot_fill = {2'd0, slot_valid_q[0]} + {2'd0, slot_valid_q[1]} + {2'd0, slot_valid_q[2]} +
      {2'd0, slot_valid_q[3]} + {2'd0, fetch_pend_q};
  // a tile is read only once its recompute has written it
  wire fetch_tile_ok = !walk_tiled_q || (fetch_tile_q > wr_tile_q) || ((fetch_tile_q == wr_tile_q) && wr_done_q);
  assign fetch_issue = walk_run && fetch_more_q && (slot_fill < SLOTS) && fetch_tile_ok;
  wire fetch_bottom = fetch_group_q == {GROUP_W{1'b0}};
  assign fetch_cross = fetch_issue && fetch_bottom && walk_tiled_q && (fetch_tile_q != {TILE_W{1'b0}});
  assign fetch_addr = walk_end_q ? ~fetch_group_q : fetch_group_q;

  // group arriving from the banks, in step order
  // a two-piece row fills a word and sets the move bits of both its halves
  reg [4*ROW_W-1:0] fetch_rows;
  reg [3:0] fetch_moves;
  integer row_pos;
  always @(*) begin
    for (row_pos = 0; row_pos < 4; row_pos = row_pos + 1) begin
      if (!fetch_pend_end_q) begin
        fetch_rows[ROW_W*row_pos+:ROW_W] = fetch_rows_raw[ROW_W*row_pos+:ROW_W];
      end else if (walk_two_q) begin
        fetch_rows[ROW_W*row_pos+:ROW_W] = fetch_rows_raw[ROW_W*(row_pos^2)+:ROW_W];
      end else begin
        fetch_rows[ROW_W*row_pos+:ROW_W] = fetch_rows_raw[ROW_W*(3-row_pos)+:ROW_W];
      end
      fetch_moves[row_pos] = fetch_pend_end_q ? fetch_moves_raw[3-row_pos] : fetch_moves_raw[row_pos];
    end
  end

  // walker window, slot 0 holds the group of the step and slot 1 the group below, four single-piece
  // rows or two two-piece rows each
  wire [T_W-3:0] walk_h = walk_two_q ? walk_t_q[T_W-2:1] : walk_t_q[T_W-1:2];
  wire [1:0] walk_u = walk_two_q ? {1'b0, walk_t_q[0]} : walk_t_q[1:0];
  // steps -1 and -2 exist below tile 0 only, a higher tile continues in the one below
  wire walk_low = walk_tile_q == {TILE_W{1'b0}};
  wire walk_neg = walk_t_q[T_W-1];
  wire walk_first = walk_h == {(T_W - 2) {1'b0}};
  wire walk_bottom = walk_low && walk_first;
  wire [3:0] edge_moves = walk_two_q ? 4'b1100 : 4'b1000;
  wire [3:0] hi_moves = walk_neg ? edge_moves : slot_moves_q[0];
  wire [3:0] lo_moves = walk_bottom ? edge_moves : slot_moves_q[1];
  wire [9*ROW_W-1:0] win_rows = {{ROW_W{1'b0}}, slot_rows_q[0], slot_rows_q[1]};
  wire [7:0] win_moves = {hi_moves, lo_moves};
  // below the first group of a higher tile lies a tile that may not be recomputed yet, so the walk goes on
  // while it reads only its own group, the first move from above its lowest step and the second from its top
  wire below_ok = slot_valid_q[1] || walk_bottom;
  wire win_ok = walk_neg || (slot_valid_q[0] && (slot_valid_q[1] || walk_first));
  wire hold_a = below_ok || (walk_u != 2'd0);
  wire hold_b = below_ok || (walk_u == 2'd3);

  // window position of step t - n in single-piece rows, a two-piece row spans two
  wire [2:0] idx_t0 = walk_two_q ? {1'b1, walk_u[0], 1'b0} : {1'b1, walk_u};
  wire [2:0] idx_step = walk_two_q ? 3'd2 : 3'd1;
  wire [2:0] idx_t1 = idx_t0 - idx_step;
  wire [2:0] idx_t2 = idx_t1 - idx_step;
  wire [2:0] idx_t3 = idx_t2 - idx_step;
  wire [ROW2_W-1:0] row_t0 = win_rows[ROW_W*idx_t0+:ROW2_W];
  wire [ROW2_W-1:0] row_t1 = win_rows[ROW_W*idx_t1+:ROW2_W];
  wire [ROW2_W-1:0] row_t2 = win_rows[ROW_W*idx_t2+:ROW2_W];
  wire move_t0 = win_moves[idx_t0];
  wire move_t1 = win_moves[idx_t1];
  wire move_t2 = win_moves[idx_t2];
  wire move_t3 = win_moves[idx_t3];

  // fixed pointers of step -1, (-1, 0) deletes and (0, -1) inserts, on the cheaper piece
  function automatic [7:0] edge_ptr;
    input top;
    input local_mode;
    input second;
    reg [2:0] src;
    begin
      edge_ptr = 8'd0;
      if (top) begin
        src = second ? CLN_SRC2_DEL2 : CLN_SRC2_DEL1;
        edge_ptr[CLN_PTR2_DEL1_OPEN] = 1'b1;
        edge_ptr[CLN_PTR2_DEL2_OPEN] = 1'b1;
      end else begin
        src = second ? CLN_SRC2_INS2 : CLN_SRC2_INS1;
        edge_ptr[CLN_PTR2_INS1_OPEN] = 1'b1;
        edge_ptr[CLN_PTR2_INS2_OPEN] = 1'b1;
      end
      edge_ptr[CLN_PTR2_SRC_LSB+:3] = local_mode ? CLN_SRC2_ZERO : src;
    end
  endfunction

  // a single-piece pointer reads as a two-piece one on the first piece
  function automatic [7:0] cell_ptr;
    input [ROW2_W-1:0] row;
    input [5:0] index;
    input two;
    reg [3:0] narrow;
    reg [2:0] src;
    begin
      narrow = row[CLN_PTR_W*index+:CLN_PTR_W];
      case (narrow[CLN_PTR_SRC_LSB+:2])
        CLN_SRC_DIAG: src = CLN_SRC2_DIAG;
        CLN_SRC_INS: src = CLN_SRC2_INS1;
        CLN_SRC_DEL: src = CLN_SRC2_DEL1;
        default: src = CLN_SRC2_ZERO;
      endcase
      if (two) begin
        cell_ptr = row[CLN_PTR2_W*index+:CLN_PTR2_W];
      end else begin
        cell_ptr = 8'd0;
        cell_ptr[CLN_PTR2_SRC_LSB+:3] = src;
        cell_ptr[CLN_PTR2_INS1_OPEN] = narrow[CLN_PTR_INS_OPEN];
        cell_ptr[CLN_PTR2_DEL1_OPEN] = narrow[CLN_PTR_DEL_OPEN];
      end
    end
  endfunction

  // move out of a state, the source picks it in state H
  function automatic [2:0] move_op;
    input [2:0] state;
    input [2:0] src;
    begin
      if (state == STATE_H) begin
        move_op = src;
      end else begin
        move_op = state;
      end
    end
  endfunction

  function automatic [2:0] move_next_state;
    input [2:0] op;
    input [7:0] ptr;
    begin
      case (op)
        STATE_I1: move_next_state = ptr[CLN_PTR2_INS1_OPEN] ? STATE_H : STATE_I1;
        STATE_I2: move_next_state = ptr[CLN_PTR2_INS2_OPEN] ? STATE_H : STATE_I2;
        STATE_D1: move_next_state = ptr[CLN_PTR2_DEL1_OPEN] ? STATE_H : STATE_D1;
        STATE_D2: move_next_state = ptr[CLN_PTR2_DEL2_OPEN] ? STATE_H : STATE_D2;
        default:  move_next_state = STATE_H;
      endcase
    end
  endfunction

  function automatic [1:0] cigar_op;
    input [2:0] op;
    begin
      if ((op == STATE_I1) || (op == STATE_I2)) begin
        cigar_op = CLN_CIGAR_I[1:0];
      end else if ((op == STATE_D1) || (op == STATE_D2)) begin
        cigar_op = CLN_CIGAR_D[1:0];
      end else begin
        cigar_op = CLN_CIGAR_M[1:0];
      end
    end
  endfunction

  // first move
  wire walk_i_top = walk_i_q == {POS_W{1'b1}};
  wire walk_i_zero = walk_i_q == {POS_W{1'b0}};
  wire [7:0] ptr_a = walk_neg ? edge_ptr(
      walk_i_top, walk_local_q, walk_edge2_q
  ) : cell_ptr(
      row_t0, walk_k_q, walk_two_q
  );
  wire [2:0] op_a = move_op(walk_st_q, ptr_a[CLN_PTR2_SRC_LSB+:3]);
  // source codes above the zero floor never occur and end the walk like it
  wire end_a = (walk_low && (walk_t_q == T_ORIGIN)) || ((walk_st_q == STATE_H) &&
      (ptr_a[CLN_PTR2_SRC_LSB+:3] >= CLN_SRC2_ZERO));
  wire [1:0] cig_a = cigar_op(op_a);
  wire diag_a = op_a == STATE_H;
  wire ins_a = cig_a == CLN_CIGAR_I[1:0];
  wire [2:0] st_a = move_next_state(op_a, ptr_a);
  wire [T_W-1:0] t_a = walk_t_q - {{(T_W - 2) {1'b0}}, diag_a, !diag_a};
  wire [1:0] shift_a = diag_a ? {1'b0, move_t0} + {1'b0, move_t1} : (ins_a ? {1'b0, move_t0} :
      {1'b0, move_t0} + 2'd1);
  wire [5:0] k_a = walk_k_q - 6'd1 + {4'd0, shift_a};
  wire push_a = (run_len_q != {LEN_W{1'b0}}) && (cig_a != run_op_q);

  // second move, from every cell that the first can reach
  wire [7:0] cand_1m = cell_ptr(row_t1, walk_k_q - 6'd1, walk_two_q);
  wire [7:0] cand_10 = cell_ptr(row_t1, walk_k_q, walk_two_q);
  wire [7:0] cand_1p = cell_ptr(row_t1, walk_k_q + 6'd1, walk_two_q);
  wire [7:0] cand_2m = cell_ptr(row_t2, walk_k_q - 6'd1, walk_two_q);
  wire [7:0] cand_20 = cell_ptr(row_t2, walk_k_q, walk_two_q);
  wire [7:0] cand_2p = cell_ptr(row_t2, walk_k_q + 6'd1, walk_two_q);
  wire t_a_neg = walk_low && t_a[T_W-1];
  wire i_a_top = (walk_i_top && !(diag_a || ins_a)) || (walk_i_zero && (diag_a || ins_a));
  reg [7:0] ptr_b_row;
  always @(*) begin
    case ({
      diag_a, shift_a
    })
      3'b000:  ptr_b_row = cand_1m;
      3'b001:  ptr_b_row = cand_10;
      3'b010:  ptr_b_row = cand_1p;
      3'b100:  ptr_b_row = cand_2m;
      3'b101:  ptr_b_row = cand_20;
      default: ptr_b_row = cand_2p;
    endcase
  end
  wire [7:0] ptr_b = t_a_neg ? edge_ptr(i_a_top, walk_local_q, walk_edge2_q) : ptr_b_row;
  wire move_b0 = diag_a ? move_t2 : move_t1;
  wire move_b1 = diag_a ? move_t3 : move_t2;
  wire [2:0] op_b = move_op(st_a, ptr_b[CLN_PTR2_SRC_LSB+:3]);
  wire end_b = (walk_low && (t_a == T_ORIGIN)) || ((st_a == STATE_H) &&
      (ptr_b[CLN_PTR2_SRC_LSB+:3] >= CLN_SRC2_ZERO));
  wire [1:0] cig_b = cigar_op(op_b);
  wire diag_b = op_b == STATE_H;
  wire ins_b = cig_b == CLN_CIGAR_I[1:0];
  wire [2:0] st_b = move_next_state(op_b, ptr_b);
  wire [T_W-1:0] t_b = t_a - {{(T_W - 2) {1'b0}}, diag_b, !diag_b};
  wire [1:0] shift_b = diag_b ? {1'b0, move_b0} + {1'b0, move_b1} : (ins_b ? {1'b0, move_b0} :
      {1'b0, move_b0} + 2'd1);
  wire [5:0] k_b = k_a - 6'd1 + {4'd0, shift_b};
  // one word per cycle, so the second move waits when it would close a second run
  // two-piece moves must end in the group below at the lowest, which two diagonals never do
  wire fit_b = !walk_two_q || (!(diag_a && diag_b) && (walk_u[0] || !(diag_a || diag_b)));
  wire take_b = !end_b && fit_b && hold_b && ((cig_b == cig_a) || !push_a);
  wire push_b = take_b && (cig_b != cig_a);

  // a killed walk is cut after at most one more move and its result is reported as aborted
  assign walk_cut = walk_kill_q && ((walk_state_q == WALK_RUN) || (walk_state_q == WALK_FLUSH));

  // walker step
  wire walk_go = walk_run && !walk_err_q && win_ok && cig_ready;
  wire walk_move = walk_go && !end_a && hold_a;
  assign walk_done  = walk_go && end_a;
  assign walk_abort = walk_run && walk_err_q;
  wire [T_W-1:0] t_step = take_b ? t_b : t_a;
  wire walk_wrap = !walk_low && t_step[T_W-1];
  wire [T_W-1:0] t_wrap = walk_two_q ? {3'b000, t_step[TWO_IDX_W-1:0]} : {2'b00, t_step[ROW_IDX_W-1:0]};
  wire [T_W-1:0] t_new = walk_wrap ? t_wrap : t_step;
  // the walk leaves its group when it descends further than its offset in the group
  wire [2:0] descent = {1'b0, diag_a, !diag_a} + (take_b ? {1'b0, diag_b, !diag_b} : 3'd0);
  wire walk_shift = walk_move && (descent > {1'b0, walk_u});

  wire [1:0] query_a = {1'b0, diag_a || ins_a};
  wire [1:0] target_a = {1'b0, diag_a || (cig_a == CLN_CIGAR_D[1:0])};
  wire [1:0] query_b = take_b ? {1'b0, diag_b || ins_b} : 2'd0;
  wire [1:0] target_b = take_b ? {1'b0, diag_b || (cig_b == CLN_CIGAR_D[1:0])} : 2'd0;

  // slots shift up as the walk crosses a group, and an arriving group takes the lowest free slot
  wire [SLOTS-1:0] slot_kept = walk_shift ? {1'b0, slot_valid_q[SLOTS-1:1]} : slot_valid_q;
  wire [SLOTS-1:0] fill_at = fetch_pend_q ? (slot_kept + 1'b1) & ~slot_kept : {SLOTS{1'b0}};
  wire [SLOTS-1:0] slot_valid_new = slot_kept | fill_at;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [4*ROW_W-1:0] above_rows;
      wire [3:0] above_moves;
      if (slot == SLOTS - 1) begin : g_last
        assign above_rows  = {(4 * ROW_W) {1'b0}};
        assign above_moves = 4'd0;
      end else begin : g_inner
        assign above_rows  = slot_rows_q[slot+1];
        assign above_moves = slot_moves_q[slot+1];
      end

      always @(posedge clk) begin
        if (fill_at[slot]) begin
          slot_rows_q[slot]  <= fetch_rows;
          slot_moves_q[slot] <= fetch_moves;
        end else if (walk_shift) begin
          slot_rows_q[slot]  <= above_rows;
          slot_moves_q[slot] <= above_moves;
        end
      end
    end
  endgenerate

  // run merge
  wire [LEN_W-1:0] len_a = push_a ? {{(LEN_W - 1) {1'b0}}, 1'b1} : run_len_q + 1'b1;
  wire flush_push = (walk_state_q == WALK_FLUSH) && (run_len_q != {LEN_W{1'b0}});
  reg cig_push;
  reg [1:0] cig_op;
  reg [LEN_W-1:0] cig_len;
  always @(*) begin
    cig_push = 1'b0;
    cig_op   = run_op_q;
    cig_len  = run_len_q;
    if (walk_move && push_a) begin
      cig_push = 1'b1;
    end else if (walk_move && push_b) begin
      cig_push = 1'b1;
      cig_op   = cig_a;
      cig_len  = len_a;
    end else if (flush_push) begin
      cig_push = 1'b1;
    end
  end
  wire [CIG_W-1:0] cig_in_data = {
    first_word_q, walk_tag_q, {(CLN_CIGAR_LEN_W - LEN_W) {1'b0}}, cig_len, 2'b00, cig_op
  };

  cln_fifo #(
      .DATA_W(CIG_W),
      .DEPTH (CIG_DEPTH)
  ) u_cig_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cig_push),
      .in_ready (cig_ready),
      .in_data  (cig_in_data),
      .out_valid(cig_out_valid),
      .out_ready(wr_cig_ready),
      .out_data (cig_out_data),
      .count    (cig_count)
  );

  assign eng_cig_valid = cig_out_valid;
  assign {eng_cig_first, eng_cig_tag, eng_cig_word} = cig_out_data;

  // result intake
  assign res_take = term_res_valid && tb_res_ready;
  assign res_walk = res_take && term_res_walk;
  wire res_pass = res_take && !term_res_walk;
  wire res_tiled = res_take && term_res_tiled;
  // the store still holds the rows of the forward pass's last tile, so a walk from that tile starts there
  wire [TILE_W-1:0] res_tile = term_res_two ? term_res_step[16:TWO_IDX_W] : {1'b0, term_res_step[16:ROW_IDX_W]};
  assign res_keep = res_walk && term_res_tiled && band_keep_valid && (res_tile == band_keep_tile);
  assign tb_res_ready = (walk_state_q == WALK_IDLE) && !eng_res_valid;
  wire out_load = (walk_state_q == WALK_DRAIN) && (cig_count == 0) && !eng_res_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
      walk_kill_q <= 1'b0;
      walk_end_q <= 1'b0;
      fetch_more_q <= 1'b0;
      fetch_pend_q <= 1'b0;
      slot_valid_q <= {SLOTS{1'b0}};
      run_len_q <= {LEN_W{1'b0}};
      word_count_q <= {LEN_W{1'b0}};
      first_word_q <= 1'b0;
    end else begin
      fetch_pend_q <= fetch_issue;
      case (walk_state_q)
        WALK_IDLE: begin
          if (res_walk) begin
            walk_state_q <= WALK_RUN;
            walk_end_q <= (term_res_tiled && !res_keep) ? next_end_q : result_end_q;
            fetch_more_q <= 1'b1;
            slot_valid_q <= {SLOTS{1'b0}};
            run_len_q <= {LEN_W{1'b0}};
            word_count_q <= {LEN_W{1'b0}};
            first_word_q <= 1'b1;
          end
        end
        WALK_RUN: begin
          if (fetch_cross) begin
            walk_end_q <= !walk_end_q;
          end else if (fetch_issue && fetch_bottom) begin
            fetch_more_q <= 1'b0;
          end
          if (walk_done || walk_abort) begin
            walk_state_q <= WALK_FLUSH;
            fetch_more_q <= 1'b0;
          end
          if (walk_move) begin
            run_len_q <= take_b ? (push_b ? {{(LEN_W - 1) {1'b0}}, 1'b1} : len_a + 1'b1) : len_a;
          end
          slot_valid_q <= slot_valid_new;
        end
        WALK_FLUSH: begin
          if (cig_ready) begin
            walk_state_q <= WALK_DRAIN;
            run_len_q <= {LEN_W{1'b0}};
          end
        end
        default: begin
          if (out_load) begin
            walk_state_q <= WALK_IDLE;
          end
        end
      endcase
      if (cig_push && cig_ready) begin
        word_count_q <= word_count_q + 1'b1;
        first_word_q <= 1'b0;
      end

      // kill
      walk_kill_q <= !res_walk && eng_tag_kill[walk_tag_q];
      if (walk_cut) begin
        walk_state_q <= WALK_DRAIN;
        fetch_more_q <= 1'b0;
        run_len_q <= {LEN_W{1'b0}};
        word_count_q <= {LEN_W{1'b0}};
      end
    end
  end

  // walk position
  always @(posedge clk) begin
    if (fetch_issue) begin
      fetch_group_q <= fetch_group_q - 1'b1;
      fetch_pend_addr_q <= fetch_addr;
      fetch_pend_end_q <= walk_end_q;
    end
    if (fetch_cross) begin
      fetch_tile_q <= fetch_tile_q - 1'b1;
    end
    if (res_walk) begin
      fetch_group_q <= term_res_two ? term_res_step[TWO_IDX_W-1:1] : term_res_step[ROW_IDX_W-1:2];
      fetch_tile_q <= term_res_tiled ? res_tile : {TILE_W{1'b0}};
      walk_tile_q <= term_res_tiled ? res_tile : {TILE_W{1'b0}};
      walk_tag_q <= term_res_tag;
      walk_status_q <= term_res_status;
      walk_flags_q <= term_res_flags;
      walk_score_q <= term_res_score;
      walk_qend_q <= term_res_qend;
      walk_tend_q <= term_res_tend;
      walk_local_q <= term_res_local;
      walk_two_q <= term_res_two;
      walk_edge2_q <= term_res_two && term_res_edge2;
      walk_t_q <= term_res_two ? {3'b000, term_res_step[TWO_IDX_W-1:0]} : {2'b00, term_res_step[ROW_IDX_W-1:0]};
      walk_k_q <= term_res_k;
      walk_i_q <= {1'b0, term_res_qend} - 1'b1;
      walk_j_q <= {1'b0, term_res_tend} - 1'b1;
      walk_st_q <= STATE_H;
    end else if (walk_move) begin
      walk_t_q <= t_new;
      if (walk_wrap) begin
        walk_tile_q <= walk_tile_q - 1'b1;
      end
      walk_k_q  <= take_b ? k_b : k_a;
      walk_i_q  <= walk_i_q - {{(POS_W - 2) {1'b0}}, query_a} - {{(POS_W - 2) {1'b0}}, query_b};
      walk_j_q  <= walk_j_q - {{(POS_W - 2) {1'b0}}, target_a} - {{(POS_W - 2) {1'b0}}, target_b};
      walk_st_q <= take_b ? st_b : st_a;
    end
    if (walk_move) begin
      run_op_q <= take_b ? cig_b : cig_a;
    end
    if (walk_cut) begin
      walk_status_q <= CLN_ST_ABORTED;
      walk_flags_q  <= 8'd0;
      walk_score_q  <= 32'd0;
      walk_qend_q   <= 16'd0;
      walk_tend_q   <= 16'd0;
      walk_local_q  <= 1'b0;
    end
  end

  // result out
  wire [15:0] start_i = walk_i_q[15:0] + 16'd1;
  wire [15:0] start_j = walk_j_q[15:0] + 16'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_res_valid <= 1'b0;
    end else if (res_pass || out_load) begin
      eng_res_valid <= 1'b1;
    end else if (wr_res_ready) begin
      eng_res_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (res_pass) begin
      eng_res_tag <= term_res_tag;
      eng_res_status <= term_res_status;
      eng_res_flags <= term_res_flags;
      eng_res_score <= term_res_score;
      eng_res_qstart <= 16'd0;
      eng_res_qend <= term_res_qend;
      eng_res_tstart <= 16'd0;
      eng_res_tend <= term_res_tend;
      eng_res_words <= 32'd0;
    end else if (out_load && walk_err_q) begin
      // a read error in a recompute voids the whole result
      eng_res_tag <= walk_tag_q;
      eng_res_status <= CLN_ST_SEQ_READ_ERR;
      eng_res_flags <= 8'd0;
      eng_res_score <= 32'd0;
      eng_res_qstart <= 16'd0;
      eng_res_qend <= 16'd0;
      eng_res_tstart <= 16'd0;
      eng_res_tend <= 16'd0;
      eng_res_words <= 32'd0;
    end else if (out_load) begin
      eng_res_tag <= walk_tag_q;
      eng_res_status <= walk_status_q;
      eng_res_flags <= walk_flags_q;
      eng_res_score <= walk_score_q;
      eng_res_qstart <= walk_local_q ? start_i : 16'd0;
      eng_res_qend <= walk_qend_q;
      eng_res_tstart <= walk_local_q ? start_j : 16'd0;
      eng_res_tend <= walk_tend_q;
      eng_res_words <= {{(32 - LEN_W) {1'b0}}, word_count_q};
    end
  end

  // words that the walk still has to read, in the step space of its own end
  assign need_word = {fetch_group_q, 1'b1};

  assign walk_reading = walk_run && fetch_more_q;

  // a walk that outlives its backward pass must not stop the next tiled job, which may already be held
  // for its own backward pass
  wire bwd_stop_new = walk_tiled_q && bwd_open_q && !band_bwd_end &&
      (walk_done || walk_abort || (walk_cut && walk_run));

  // backward pass control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_tiled_q <= 1'b0;
      walk_err_q   <= 1'b0;
      bwd_open_q   <= 1'b0;
      tb_bwd_valid <= 1'b0;
      tb_bwd_walk  <= 1'b0;
      tb_bwd_keep  <= 1'b0;
      tb_bwd_stop  <= 1'b0;
    end else begin
      tb_bwd_valid <= res_tiled;
      tb_bwd_walk  <= res_walk;
      tb_bwd_keep  <= res_keep;
      tb_bwd_stop  <= bwd_stop_new;
      if (res_walk) begin
        walk_tiled_q <= term_res_tiled;
        walk_err_q   <= 1'b0;
      end else if (band_bwd_err && walk_tiled_q && walk_run) begin
        walk_err_q <= 1'b1;
      end
      if (res_walk && term_res_tiled) begin
        bwd_open_q <= 1'b1;
      end else if (band_bwd_end) begin
        bwd_open_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (res_take) begin
      tb_bwd_step <= term_res_step;
    end
  end

  assign tb_busy = (walk_state_q != WALK_IDLE) || eng_res_valid;

endmodule
