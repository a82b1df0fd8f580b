module cln_engine #(
    parameter NUM_CELLS = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         disp_job_valid,
    output wire         eng_job_ready,
    input  wire [  4:0] disp_job_tag,
    input  wire [  1:0] disp_job_mode,
    input  wire         disp_job_protein,
    input  wire         disp_job_cigar,
    input  wire         disp_job_qrc,
    input  wire         disp_job_qenc,
    input  wire         disp_job_tenc,
    input  wire [  1:0] disp_job_qoff,
    input  wire [  1:0] disp_job_toff,
    input  wire [ 63:0] disp_job_qaddr,
    input  wire [ 63:0] disp_job_taddr,
    input  wire [ 15:0] disp_job_qlen,
    input  wire [ 15:0] disp_job_tlen,
    input  wire [  2:0] disp_job_slot,
    input  wire         disp_job_copy,
    input  wire         disp_park,
    input  wire [ 31:0] disp_tag_kill,
    output wire         eng_handback_valid,
    output wire [  4:0] eng_handback_tag,
    output wire         eng_busy,
    output wire [ 31:0] eng_tag_reads,
    output wire [  6:0] eng_cells,
    output wire         eng_tbl_req_valid,
    input  wire         prof_tbl_req_ready,
    output wire [  2:0] eng_tbl_req_slot,
    output wire         eng_tbl_req_copy,
    output wire [  5:0] eng_tbl_req_row,
    input  wire         prof_tbl_rsp_valid,
    input  wire [255:0] prof_tbl_rsp_data,
    output wire         eng_rdma_req_valid,
    input  wire         rdma_req_ready,
    output wire [ 63:0] eng_rdma_req_addr,
    output wire [ 19:0] eng_rdma_req_len,
    input  wire         rdma_rsp_valid,
    output wire         eng_rdma_rsp_ready,
    input  wire [255:0] rdma_rsp_data,
    input  wire [  5:0] rdma_rsp_bytes,
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,
    output wire         eng_res_valid,
    input  wire         wr_res_ready,
    output wire [  4:0] eng_res_tag,
    output wire [  7:0] eng_res_status,
    output wire [  7:0] eng_res_flags,
    output wire [ 31:0] eng_res_score,
    output wire [ 15:0] eng_res_qstart,
    output wire [ 15:0] eng_res_qend,
    output wire [ 15:0] eng_res_tstart,
    output wire [ 15:0] eng_res_tend,
    output wire [ 31:0] eng_res_words,
    output wire         eng_cig_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // unread in the build without traceback
    input  wire         wr_cig_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  4:0] eng_cig_tag,
    output wire         eng_cig_first,
    output wire [ 31:0] eng_cig_word
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = CLN_ROW_W;
  localparam RES_DEPTH = 4;
  localparam CELLS_CKPT_W = CLN_PE_CKPT_W * NUM_CELLS;
  localparam BAND_CKPT_W = 107 + 2 * NUM_CELLS;
  localparam CKPT_W = CELLS_CKPT_W + BAND_CKPT_W;
  localparam STEP_COPIES = (NUM_CELLS + CLN_STEP_COPY_CELLS - 1) / CLN_STEP_COPY_CELLS;

  // the park is taken a cycle late, which keeps the engine port off the start decision
  reg eng_park_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_park_q <= 1'b0;
    end else begin
      eng_park_q <= disp_park;
    end
  end

  // kill marks, registered again at the engine for the route across the block
  reg [31:0] eng_tag_kill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_tag_kill_q <= 32'd0;
    end else begin
      eng_tag_kill_q <= disp_tag_kill;
    end
  end

  // lane
  wire                    lane_job_valid;
  wire                    band_job_ready;
  wire [             4:0] lane_job_tag;
  wire [             1:0] lane_job_mode;
  wire                    lane_job_cigar;
  wire                    lane_job_protein;
  wire [            15:0] lane_job_qlen;
  wire [            15:0] lane_job_tlen;
  wire [           127:0] lane_job_header;
  wire [             7:0] lane_job_status;
  wire                    lane_qrow_valid;
  wire                    band_qrow_ready;
  wire [       ROW_W-1:0] lane_qrow_data;
  wire                    lane_qrow_error;
  wire                    lane_tsym_valid;
  wire                    band_tsym_ready;
  wire [             4:0] lane_tsym_data;
  wire                    lane_tsym_error;
  wire                    lane_qstart_valid;
  wire                    band_qstart_ready;
  wire [       ROW_W-1:0] lane_qstart_data;
  wire                    lane_qstart_error;
  wire                    lane_tstart_valid;
  wire                    band_tstart_ready;
  wire [             4:0] lane_tstart_data;
  wire                    lane_tstart_error;
  wire                    band_flush;
  wire                    lane_busy;
  wire                    band_back;
  wire [             4:0] band_back_tag;
  wire                    band_rewind_valid;
  wire                    lane_rewind_ready;
  wire [            15:0] band_rewind_qrow;
  wire [            15:0] band_rewind_tsym;

  // band to array
  wire                    arr_adv;
  wire                    arr_load;
  wire [ STEP_COPIES-1:0] arr_adv_copy;
  wire [ STEP_COPIES-1:0] arr_load_copy;
  wire [ STEP_COPIES-1:0] arr_restore_copy;
  wire [ STEP_COPIES-1:0] arr_fill_copy;
  wire                    arr_pipe_adv;
  wire                    arr_restore;
  wire                    arr_restore_first;
  wire                    arr_fill;
  wire [CELLS_CKPT_W-1:0] arr_ckpt_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the tile checker
  wire                    arr_move_cur;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ STEP_COPIES-1:0] arr_move_cur_copy;
  wire [ STEP_COPIES-1:0] arr_move_next_copy;
  wire                    arr_load_local;
  wire [             7:0] arr_load_gap_open;
  wire [             7:0] arr_load_gap_extend;
  wire                    arr_load_gap_two;
  wire [             7:0] arr_load_gap_open2;
  wire [             7:0] arr_load_gap_extend2;
  wire [             5:0] arr_load_center;
  wire [   NUM_CELLS-1:0] arr_live;
  wire [       ROW_W-1:0] arr_row_data;
  wire [             4:0] arr_sym_data;
  wire                    arr_shadow_row_we;
  wire [             5:0] arr_shadow_row_idx;
  wire                    arr_shadow_sym_we;
  wire [             5:0] arr_shadow_sym_idx;

  // array outputs
  /* verilator lint_off UNUSEDSIGNAL */
  // the loop values are for debug, and the build without traceback leaves the pointers unread
  wire                    arr_res_valid;
  wire [ 9*NUM_CELLS-1:0] arr_h;
  wire [   NUM_CELLS-1:0] arr_hv;
  wire [20*NUM_CELLS-1:0] arr_rel;
  wire [ 8*NUM_CELLS-1:0] arr_ptr;
  wire [CELLS_CKPT_W-1:0] arr_ckpt;
  wire [ BAND_CKPT_W-1:0] ckpt_band;
  wire                    ckpt_save;
  wire [             4:0] ckpt_save_idx;
  wire                    ckpt_late;
  wire [             6:0] ckpt_late_data;
  wire                    ckpt_load;
  wire [             4:0] ckpt_load_idx;
  wire                    ckpt_next_valid;
  wire [             4:0] ckpt_next_idx;
  wire                    tb_row_last;
  wire                    tb_row_two;
  wire                    term_res_tiled;
  wire                    term_res_two;
  wire                    term_res_edge2;
  wire                    band_bwd_err;
  wire                    band_bwd_end;
  wire                    band_keep_valid;
  wire [             7:0] band_keep_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    ckpt_load_done;
  wire                    ckpt_busy;
  wire [ BAND_CKPT_W-1:0] ckpt_band_in;
  wire                    tb_tile_ok;
  wire                    tb_bwd_valid;
  wire                    tb_bwd_walk;
  wire                    tb_bwd_keep;
  wire [            16:0] tb_bwd_step;
  wire                    tb_bwd_stop;

  // band and term to traceback
  wire                    tb_start_ok;
  wire                    tb_row_stall;
  /* verilator lint_off UNUSEDSIGNAL */
  // the build without traceback passes results through and leaves these unread
  wire                    tb_row_valid;
  wire                    tb_row_first;
  wire                    tb_row_move;
  wire                    term_res_rows;
  wire                    term_res_walk;
  wire                    term_res_local;
  wire [            16:0] term_res_step;
  wire [             5:0] term_res_k;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    term_res_valid;
  wire                    tb_res_ready;
  wire [             4:0] term_res_tag;
  wire [             7:0] term_res_status;
  wire [             7:0] term_res_flags;
  wire [            31:0] term_res_score;
  wire [            15:0] term_res_qend;
  wire [            15:0] term_res_tend;
  wire                    tb_busy;

  // band to term
  wire                    band_busy;
  wire                    band_info_valid;
  wire [             1:0] band_info_seq;
  wire [             4:0] band_info_tag;
  wire [             1:0] band_info_mode;
  wire                    band_info_cigar;
  wire [             7:0] band_info_status;
  wire [            15:0] band_info_qlen;
  wire [            15:0] band_info_tlen;
  wire [            31:0] band_info_zdrop;
  wire [            31:0] band_info_min;
  wire                    band_info_two;
  wire                    band_info_edge2;
  wire                    band_tok_valid;
  wire                    band_tok_empty;
  wire                    band_tok_first;
  wire                    band_tok_last;
  wire                    band_tok_kill;
  wire                    band_tok_err;
  wire [            15:0] band_tok_step;
  wire [            15:0] band_tok_i0;
  wire [            18:0] band_tok_diag;
  wire [             5:0] band_tok_kend;
  wire                    band_tok_row;
  wire [            24:0] band_tok_bound;
  wire [             7:0] band_tok_gap_extend;
  wire [   NUM_CELLS-1:0] band_tok_mat;
  wire                    term_kmax_valid;
  wire [             5:0] term_kmax;
  wire                    term_kmax_has;
  wire                    term_stop;
  wire [             1:0] term_stop_seq;
  wire                    term_res_done;

  cln_unpack #(
      .NUM_CELLS(NUM_CELLS),
      .ROW_W    (ROW_W),
      .REWIND   (1)
  ) u_unpack (
      .clk               (clk),
      .rst_n             (rst_n),
      .disp_job_valid    (disp_job_valid),
      .eng_job_ready     (eng_job_ready),
      .disp_job_tag      (disp_job_tag),
      .disp_job_mode     (disp_job_mode),
      .disp_job_protein  (disp_job_protein),
      .disp_job_cigar    (disp_job_cigar),
      .disp_job_qrc      (disp_job_qrc),
      .disp_job_qenc     (disp_job_qenc),
      .disp_job_tenc     (disp_job_tenc),
      .disp_job_qoff     (disp_job_qoff),
      .disp_job_toff     (disp_job_toff),
      .disp_job_qaddr    (disp_job_qaddr),
      .disp_job_taddr    (disp_job_taddr),
      .disp_job_qlen     (disp_job_qlen),
      .disp_job_tlen     (disp_job_tlen),
      .disp_job_slot     (disp_job_slot),
      .disp_job_copy     (disp_job_copy),
      .eng_tbl_req_valid (eng_tbl_req_valid),
      .prof_tbl_req_ready(prof_tbl_req_ready),
      .eng_tbl_req_slot  (eng_tbl_req_slot),
      .eng_tbl_req_copy  (eng_tbl_req_copy),
      .eng_tbl_req_row   (eng_tbl_req_row),
      .prof_tbl_rsp_valid(prof_tbl_rsp_valid),
      .prof_tbl_rsp_data (prof_tbl_rsp_data),
      .eng_rdma_req_valid(eng_rdma_req_valid),
      .rdma_req_ready    (rdma_req_ready),
      .eng_rdma_req_addr (eng_rdma_req_addr),
      .eng_rdma_req_len  (eng_rdma_req_len),
      .rdma_rsp_valid    (rdma_rsp_valid),
      .eng_rdma_rsp_ready(eng_rdma_rsp_ready),
      .rdma_rsp_data     (rdma_rsp_data),
      .rdma_rsp_bytes    (rdma_rsp_bytes),
      .rdma_rsp_last     (rdma_rsp_last),
      .rdma_rsp_error    (rdma_rsp_error),
      .lane_job_valid    (lane_job_valid),
      .band_job_ready    (band_job_ready),
      .lane_job_tag      (lane_job_tag),
      .lane_job_mode     (lane_job_mode),
      .lane_job_cigar    (lane_job_cigar),
      .lane_job_protein  (lane_job_protein),
      .lane_job_qlen     (lane_job_qlen),
      .lane_job_tlen     (lane_job_tlen),
      .lane_job_header   (lane_job_header),
      .lane_job_status   (lane_job_status),
      .lane_qrow_valid   (lane_qrow_valid),
      .band_qrow_ready   (band_qrow_ready),
      .lane_qrow_data    (lane_qrow_data),
      .lane_qrow_error   (lane_qrow_error),
      .lane_tsym_valid   (lane_tsym_valid),
      .band_tsym_ready   (band_tsym_ready),
      .lane_tsym_data    (lane_tsym_data),
      .lane_tsym_error   (lane_tsym_error),
      .lane_qstart_valid (lane_qstart_valid),
      .band_qstart_ready (band_qstart_ready),
      .lane_qstart_data  (lane_qstart_data),
      .lane_qstart_error (lane_qstart_error),
      .lane_tstart_valid (lane_tstart_valid),
      .band_tstart_ready (band_tstart_ready),
      .lane_tstart_data  (lane_tstart_data),
      .lane_tstart_error (lane_tstart_error),
      .band_flush        (band_flush),
      .lane_busy         (lane_busy),
      .lane_tag_reads    (eng_tag_reads),
      .disp_park         (eng_park_q),
      .eng_tag_kill      (eng_tag_kill_q),
      .band_back         (band_back),
      .band_back_tag     (band_back_tag),
      .eng_handback_valid(eng_handback_valid),
      .eng_handback_tag  (eng_handback_tag),
      .eng_res_valid     (eng_res_valid),
      .wr_res_ready      (wr_res_ready),
      .eng_res_tag       (eng_res_tag),
      .band_rewind_valid (band_rewind_valid),
      .lane_rewind_ready (lane_rewind_ready),
      .band_rewind_qrow  (band_rewind_qrow),
      .band_rewind_tsym  (band_rewind_tsym)
  );

  cln_band #(
      .NUM_CELLS(NUM_CELLS),
      .ROW_W    (ROW_W),
      .RES_DEPTH(RES_DEPTH),
      .CKPT_W   (BAND_CKPT_W),
      .COPIES   (STEP_COPIES)
  ) u_band (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lane_job_valid      (lane_job_valid),
      .band_job_ready      (band_job_ready),
      .lane_job_tag        (lane_job_tag),
      .lane_job_mode       (lane_job_mode),
      .lane_job_cigar      (lane_job_cigar),
      .lane_job_protein    (lane_job_protein),
      .lane_job_qlen       (lane_job_qlen),
      .lane_job_tlen       (lane_job_tlen),
      .lane_job_header     (lane_job_header),
      .lane_job_status     (lane_job_status),
      .lane_qrow_valid     (lane_qrow_valid),
      .band_qrow_ready     (band_qrow_ready),
      .lane_qrow_data      (lane_qrow_data),
      .lane_qrow_error     (lane_qrow_error),
      .lane_tsym_valid     (lane_tsym_valid),
      .band_tsym_ready     (band_tsym_ready),
      .lane_tsym_data      (lane_tsym_data),
      .lane_tsym_error     (lane_tsym_error),
      .lane_qstart_valid   (lane_qstart_valid),
      .band_qstart_ready   (band_qstart_ready),
      .lane_qstart_data    (lane_qstart_data),
      .lane_qstart_error   (lane_qstart_error),
      .lane_tstart_valid   (lane_tstart_valid),
      .band_tstart_ready   (band_tstart_ready),
      .lane_tstart_data    (lane_tstart_data),
      .lane_tstart_error   (lane_tstart_error),
      .band_flush          (band_flush),
      .band_rewind_valid   (band_rewind_valid),
      .lane_rewind_ready   (lane_rewind_ready),
      .band_rewind_qrow    (band_rewind_qrow),
      .band_rewind_tsym    (band_rewind_tsym),
      .band_busy           (band_busy),
      .disp_park           (eng_park_q),
      .eng_tag_kill        (eng_tag_kill_q),
      .band_back           (band_back),
      .band_back_tag       (band_back_tag),
      .arr_adv             (arr_adv),
      .arr_load            (arr_load),
      .arr_adv_copy        (arr_adv_copy),
      .arr_load_copy       (arr_load_copy),
      .arr_restore_copy    (arr_restore_copy),
      .arr_fill_copy       (arr_fill_copy),
      .arr_pipe_adv        (arr_pipe_adv),
      .arr_restore         (arr_restore),
      .arr_restore_first   (arr_restore_first),
      .arr_fill            (arr_fill),
      .arr_move_cur        (arr_move_cur),
      .arr_move_cur_copy   (arr_move_cur_copy),
      .arr_move_next_copy  (arr_move_next_copy),
      .arr_load_local      (arr_load_local),
      .arr_load_gap_open   (arr_load_gap_open),
      .arr_load_gap_extend (arr_load_gap_extend),
      .arr_load_gap_two    (arr_load_gap_two),
      .arr_load_gap_open2  (arr_load_gap_open2),
      .arr_load_gap_extend2(arr_load_gap_extend2),
      .arr_load_center     (arr_load_center),
      .arr_live            (arr_live),
      .arr_row_data        (arr_row_data),
      .arr_sym_data        (arr_sym_data),
      .arr_shadow_row_we   (arr_shadow_row_we),
      .arr_shadow_row_idx  (arr_shadow_row_idx),
      .arr_shadow_sym_we   (arr_shadow_sym_we),
      .arr_shadow_sym_idx  (arr_shadow_sym_idx),
      .band_info_valid     (band_info_valid),
      .band_info_seq       (band_info_seq),
      .band_info_tag       (band_info_tag),
      .band_info_mode      (band_info_mode),
      .band_info_cigar     (band_info_cigar),
      .band_info_status    (band_info_status),
      .band_info_qlen      (band_info_qlen),
      .band_info_tlen      (band_info_tlen),
      .band_info_zdrop     (band_info_zdrop),
      .band_info_min       (band_info_min),
      .band_info_two       (band_info_two),
      .band_info_edge2     (band_info_edge2),
      .band_tok_valid      (band_tok_valid),
      .band_tok_empty      (band_tok_empty),
      .band_tok_first      (band_tok_first),
      .band_tok_last       (band_tok_last),
      .band_tok_kill       (band_tok_kill),
      .band_tok_err        (band_tok_err),
      .band_tok_step       (band_tok_step),
      .band_tok_i0         (band_tok_i0),
      .band_tok_diag       (band_tok_diag),
      .band_tok_kend       (band_tok_kend),
      .band_tok_row        (band_tok_row),
      .band_tok_bound      (band_tok_bound),
      .band_tok_gap_extend (band_tok_gap_extend),
      .band_tok_mat        (band_tok_mat),
      .term_kmax_valid     (term_kmax_valid),
      .term_kmax           (term_kmax),
      .term_kmax_has       (term_kmax_has),
      .term_stop           (term_stop),
      .term_stop_seq       (term_stop_seq),
      .term_res_done       (term_res_done),
      .tb_start_ok         (tb_start_ok),
      .tb_row_stall        (tb_row_stall),
      .tb_row_valid        (tb_row_valid),
      .tb_row_first        (tb_row_first),
      .tb_row_move         (tb_row_move),
      .tb_row_last         (tb_row_last),
      .tb_row_two          (tb_row_two),
      .tb_tile_ok          (tb_tile_ok),
      .tb_bwd_valid        (tb_bwd_valid),
      .tb_bwd_walk         (tb_bwd_walk),
      .tb_bwd_keep         (tb_bwd_keep),
      .tb_bwd_step         (tb_bwd_step),
      .tb_bwd_stop         (tb_bwd_stop),
      .band_bwd_err        (band_bwd_err),
      .band_bwd_end        (band_bwd_end),
      .band_keep_valid     (band_keep_valid),
      .band_keep_tile      (band_keep_tile),
      .ckpt_save           (ckpt_save),
      .ckpt_save_idx       (ckpt_save_idx),
      .ckpt_band           (ckpt_band),
      .ckpt_late           (ckpt_late),
      .ckpt_late_data      (ckpt_late_data),
      .ckpt_load           (ckpt_load),
      .ckpt_load_idx       (ckpt_load_idx),
      .ckpt_next_valid     (ckpt_next_valid),
      .ckpt_next_idx       (ckpt_next_idx),
      .ckpt_load_done      (ckpt_load_done),
      .ckpt_busy           (ckpt_busy),
      .ckpt_band_in        (ckpt_band_in)
  );

  cln_array #(
      .NUM_CELLS(NUM_CELLS),
      .ROW_W    (ROW_W),
      .CKPT_W   (CELLS_CKPT_W),
      .COPIES   (STEP_COPIES)
  ) u_array (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arr_adv             (arr_adv),
      .arr_load            (arr_load),
      .arr_adv_copy        (arr_adv_copy),
      .arr_load_copy       (arr_load_copy),
      .arr_restore_copy    (arr_restore_copy),
      .arr_fill_copy       (arr_fill_copy),
      .arr_pipe_adv        (arr_pipe_adv),
      .arr_restore         (arr_restore),
      .arr_restore_first   (arr_restore_first),
      .arr_fill            (arr_fill),
      .arr_ckpt_in         (arr_ckpt_in),
      .arr_ckpt            (arr_ckpt),
      .arr_move_cur_copy   (arr_move_cur_copy),
      .arr_move_next_copy  (arr_move_next_copy),
      .arr_load_local      (arr_load_local),
      .arr_load_gap_open   (arr_load_gap_open),
      .arr_load_gap_extend (arr_load_gap_extend),
      .arr_load_gap_two    (arr_load_gap_two),
      .arr_load_gap_open2  (arr_load_gap_open2),
      .arr_load_gap_extend2(arr_load_gap_extend2),
      .arr_load_center     (arr_load_center),
      .arr_live            (arr_live),
      .arr_row_data        (arr_row_data),
      .arr_sym_data        (arr_sym_data),
      .arr_shadow_row_we   (arr_shadow_row_we),
      .arr_shadow_row_idx  (arr_shadow_row_idx),
      .arr_shadow_sym_we   (arr_shadow_sym_we),
      .arr_shadow_sym_idx  (arr_shadow_sym_idx),
      .arr_res_valid       (arr_res_valid),
      .arr_h               (arr_h),
      .arr_hv              (arr_hv),
      .arr_rel             (arr_rel),
      .arr_ptr             (arr_ptr)
  );

  cln_term #(
      .NUM_CELLS(NUM_CELLS),
      .RES_DEPTH(RES_DEPTH)
  ) u_term (
      .clk                (clk),
      .rst_n              (rst_n),
      .arr_pipe_adv       (arr_pipe_adv),
      .arr_rel            (arr_rel),
      .band_info_valid    (band_info_valid),
      .band_info_seq      (band_info_seq),
      .band_info_tag      (band_info_tag),
      .band_info_mode     (band_info_mode),
      .band_info_cigar    (band_info_cigar),
      .band_info_status   (band_info_status),
      .band_info_qlen     (band_info_qlen),
      .band_info_tlen     (band_info_tlen),
      .band_info_zdrop    (band_info_zdrop),
      .band_info_min      (band_info_min),
      .band_info_two      (band_info_two),
      .band_info_edge2    (band_info_edge2),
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
      .term_kmax_valid    (term_kmax_valid),
      .term_kmax          (term_kmax),
      .term_kmax_has      (term_kmax_has),
      .term_stop          (term_stop),
      .term_stop_seq      (term_stop_seq),
      .term_res_done      (term_res_done),
      .term_cells         (eng_cells),
      .term_res_valid     (term_res_valid),
      .tb_res_ready       (tb_res_ready),
      .term_res_tag       (term_res_tag),
      .term_res_status    (term_res_status),
      .term_res_flags     (term_res_flags),
      .term_res_score     (term_res_score),
      .term_res_qend      (term_res_qend),
      .term_res_tend      (term_res_tend),
      .term_res_rows      (term_res_rows),
      .term_res_tiled     (term_res_tiled),
      .term_res_walk      (term_res_walk),
      .term_res_local     (term_res_local),
      .term_res_step      (term_res_step),
      .term_res_k         (term_res_k),
      .term_res_two       (term_res_two),
      .term_res_edge2     (term_res_edge2)
  );

  generate
    if (CLN_HAS_TRACEBACK != 0) begin : g_tb
      wire [CKPT_W-1:0] ckpt_data;

      cln_ckpt #(
          .DATA_W(CKPT_W),
          .LATE_W(7)
      ) u_ckpt (
          .clk            (clk),
          .rst_n          (rst_n),
          .ckpt_save      (ckpt_save),
          .ckpt_save_idx  (ckpt_save_idx),
          .ckpt_save_data ({ckpt_band, arr_ckpt}),
          .ckpt_late      (ckpt_late),
          .ckpt_late_data (ckpt_late_data),
          .ckpt_load      (ckpt_load),
          .ckpt_load_idx  (ckpt_load_idx),
          .ckpt_next_valid(ckpt_next_valid),
          .ckpt_next_idx  (ckpt_next_idx),
          .ckpt_load_done (ckpt_load_done),
          .ckpt_data      (ckpt_data),
          .ckpt_busy      (ckpt_busy)
      );

      assign {ckpt_band_in, arr_ckpt_in} = ckpt_data;

      cln_tb #(
          .NUM_CELLS(NUM_CELLS)
      ) u_tb (
          .clk            (clk),
          .rst_n          (rst_n),
          .tb_row_valid   (tb_row_valid),
          .tb_row_first   (tb_row_first),
          .tb_row_move    (tb_row_move),
          .tb_row_last    (tb_row_last),
          .tb_row_two     (tb_row_two),
          .tb_row_ptr     (arr_ptr),
          .eng_tag_kill   (eng_tag_kill_q),
          .tb_start_ok    (tb_start_ok),
          .tb_row_stall   (tb_row_stall),
          .tb_tile_ok     (tb_tile_ok),
          .tb_bwd_valid   (tb_bwd_valid),
          .tb_bwd_walk    (tb_bwd_walk),
          .tb_bwd_keep    (tb_bwd_keep),
          .tb_bwd_step    (tb_bwd_step),
          .tb_bwd_stop    (tb_bwd_stop),
          .band_bwd_err   (band_bwd_err),
          .band_bwd_end   (band_bwd_end),
          .band_keep_valid(band_keep_valid),
          .band_keep_tile (band_keep_tile),
          .term_res_valid (term_res_valid),
          .tb_res_ready   (tb_res_ready),
          .term_res_tag   (term_res_tag),
          .term_res_status(term_res_status),
          .term_res_flags (term_res_flags),
          .term_res_score (term_res_score),
          .term_res_qend  (term_res_qend),
          .term_res_tend  (term_res_tend),
          .term_res_rows  (term_res_rows),
          .term_res_tiled (term_res_tiled),
          .term_res_walk  (term_res_walk),
          .term_res_local (term_res_local),
          .term_res_step  (term_res_step),
          .term_res_k     (term_res_k),
          .term_res_two   (term_res_two),
          .term_res_edge2 (term_res_edge2),
          .tb_busy        (tb_busy),
          .eng_cig_valid  (eng_cig_valid),
          .wr_cig_ready   (wr_cig_ready),
          .eng_cig_tag    (eng_cig_tag),
          .eng_cig_first  (eng_cig_first),
          .eng_cig_word   (eng_cig_word),
          .eng_res_valid  (eng_res_valid),
          .wr_res_ready   (wr_res_ready),
          .eng_res_tag    (eng_res_tag),
          .eng_res_status (eng_res_status),
          .eng_res_flags  (eng_res_flags),
          .eng_res_score  (eng_res_score),
          .eng_res_qstart (eng_res_qstart),
          .eng_res_qend   (eng_res_qend),
          .eng_res_tstart (eng_res_tstart),
          .eng_res_tend   (eng_res_tend),
          .eng_res_words  (eng_res_words)
      );
    end else begin : g_no_tb
      // results pass through, and the band never starts a cigar job
      assign ckpt_load_done = 1'b0;
      assign ckpt_busy = 1'b0;
      assign ckpt_band_in = {BAND_CKPT_W{1'b0}};
      assign arr_ckpt_in = {CELLS_CKPT_W{1'b0}};
      assign tb_tile_ok = 1'b0;
      assign tb_bwd_valid = 1'b0;
      assign tb_bwd_walk = 1'b0;
      assign tb_bwd_keep = 1'b0;
      assign tb_bwd_step = 17'd0;
      assign tb_bwd_stop = 1'b0;
      assign tb_start_ok = 1'b1;
      assign tb_row_stall = 1'b0;
      assign tb_busy = 1'b0;
      assign tb_res_ready = wr_res_ready;
      assign eng_res_valid = term_res_valid;
      assign eng_res_tag = term_res_tag;
      assign eng_res_status = term_res_status;
      assign eng_res_flags = term_res_flags;
      assign eng_res_score = term_res_score;
      assign eng_res_qstart = 16'd0;
      assign eng_res_qend = term_res_qend;
      assign eng_res_tstart = 16'd0;
      assign eng_res_tend = term_res_tend;
      assign eng_res_words = 32'd0;
      assign eng_cig_valid = 1'b0;
      assign eng_cig_tag = 5'd0;
      assign eng_cig_first = 1'b0;
      assign eng_cig_word = 32'd0;
    end
  endgenerate

  assign eng_busy = lane_busy || band_busy || tb_busy;

endmodule
