module cln_tb #(
    parameter NUM_CELLS = 64
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   tb_row_valid,
    input  wire                   tb_row_first,
    input  wire                   tb_row_move,
    input  wire                   tb_row_last,
    input  wire [8*NUM_CELLS-1:0] tb_row_ptr,
    input  wire                   tb_row_two,
    input  wire [           31:0] eng_tag_kill,
    output wire                   tb_start_ok,
    output wire                   tb_row_stall,
    output wire                   tb_tile_ok,
    output wire                   tb_bwd_valid,
    output wire                   tb_bwd_walk,
    output wire                   tb_bwd_keep,
    output wire [           16:0] tb_bwd_step,
    output wire                   tb_bwd_stop,
    input  wire                   band_bwd_err,
    input  wire                   band_bwd_end,
    input  wire                   band_keep_valid,
    input  wire [            7:0] band_keep_tile,
    input  wire                   term_res_valid,
    output wire                   tb_res_ready,
    input  wire [            4:0] term_res_tag,
    input  wire [            7:0] term_res_status,
    input  wire [            7:0] term_res_flags,
    input  wire [           31:0] term_res_score,
    input  wire [           15:0] term_res_qend,
    input  wire [           15:0] term_res_tend,
    input  wire                   term_res_rows,
    input  wire                   term_res_tiled,
    input  wire                   term_res_walk,
    input  wire                   term_res_local,
    input  wire                   term_res_two,
    input  wire                   term_res_edge2,
    input  wire [           16:0] term_res_step,
    input  wire [            5:0] term_res_k,
    output wire                   tb_busy,
    output wire                   eng_cig_valid,
    input  wire                   wr_cig_ready,
    output wire [            4:0] eng_cig_tag,
    output wire                   eng_cig_first,
    output wire [           31:0] eng_cig_word,
    output wire                   eng_res_valid,
    input  wire                   wr_res_ready,
    output wire [            4:0] eng_res_tag,
    output wire [            7:0] eng_res_status,
    output wire [            7:0] eng_res_flags,
    output wire [           31:0] eng_res_score,
    output wire [           15:0] eng_res_qstart,
    output wire [           15:0] eng_res_qend,
    output wire [           15:0] eng_res_tstart,
    output wire [           15:0] eng_res_tend,
    output wire [           31:0] eng_res_words
);

  wire                    fetch_issue;
  wire [             7:0] fetch_addr;
  wire [             7:0] fetch_pend_addr_q;
  wire [16*NUM_CELLS-1:0] fetch_rows_raw;
  wire [             3:0] fetch_moves_raw;
  wire                    res_take;
  wire                    res_walk;
  wire                    res_keep;
  wire                    walk_run;
  wire                    walk_done;
  wire                    walk_abort;
  wire                    walk_cut;
  wire                    walk_reading;
  wire                    walk_end_q;
  wire [             8:0] need_word;
  wire                    fetch_cross;
  wire                    next_end_q;
  wire                    result_end_q;
  wire                    walk_tiled_q;
  wire                    bwd_open_q;
  wire [             7:0] wr_tile_q;
  wire                    wr_done_q;

  cln_tb_store #(
      .NUM_CELLS(NUM_CELLS)
  ) u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .tb_row_valid     (tb_row_valid),
      .tb_row_first     (tb_row_first),
      .tb_row_move      (tb_row_move),
      .tb_row_last      (tb_row_last),
      .tb_row_ptr       (tb_row_ptr),
      .tb_row_two       (tb_row_two),
      .tb_start_ok      (tb_start_ok),
      .tb_row_stall     (tb_row_stall),
      .tb_tile_ok       (tb_tile_ok),
      .fetch_issue      (fetch_issue),
      .fetch_addr       (fetch_addr),
      .fetch_pend_addr_q(fetch_pend_addr_q),
      .fetch_rows_raw   (fetch_rows_raw),
      .fetch_moves_raw  (fetch_moves_raw),
      .term_res_rows    (term_res_rows),
      .term_res_walk    (term_res_walk),
      .term_res_tiled   (term_res_tiled),
      .term_res_two     (term_res_two),
      .term_res_step    (term_res_step),
      .res_take         (res_take),
      .res_walk         (res_walk),
      .res_keep         (res_keep),
      .walk_run         (walk_run),
      .walk_done        (walk_done),
      .walk_abort       (walk_abort),
      .walk_cut         (walk_cut),
      .walk_reading     (walk_reading),
      .walk_end_q       (walk_end_q),
      .need_word        (need_word),
      .fetch_cross      (fetch_cross),
      .next_end_q       (next_end_q),
      .result_end_q     (result_end_q),
      .walk_tiled_q     (walk_tiled_q),
      .bwd_open_q       (bwd_open_q),
      .band_bwd_end     (band_bwd_end),
      .wr_tile_q        (wr_tile_q),
      .wr_done_q        (wr_done_q)
  );

  cln_tb_walk #(
      .NUM_CELLS(NUM_CELLS)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .eng_tag_kill     (eng_tag_kill),
      .term_res_valid   (term_res_valid),
      .tb_res_ready     (tb_res_ready),
      .term_res_tag     (term_res_tag),
      .term_res_status  (term_res_status),
      .term_res_flags   (term_res_flags),
      .term_res_score   (term_res_score),
      .term_res_qend    (term_res_qend),
      .term_res_tend    (term_res_tend),
      .term_res_tiled   (term_res_tiled),
      .term_res_walk    (term_res_walk),
      .term_res_local   (term_res_local),
      .term_res_two     (term_res_two),
      .term_res_edge2   (term_res_edge2),
      .term_res_step    (term_res_step),
      .term_res_k       (term_res_k),
      .tb_busy          (tb_busy),
      .fetch_issue      (fetch_issue),
      .fetch_addr       (fetch_addr),
      .fetch_pend_addr_q(fetch_pend_addr_q),
      .fetch_rows_raw   (fetch_rows_raw),
      .fetch_moves_raw  (fetch_moves_raw),
      .res_take         (res_take),
      .res_walk         (res_walk),
      .res_keep         (res_keep),
      .walk_run         (walk_run),
      .walk_done        (walk_done),
      .walk_abort       (walk_abort),
      .walk_cut         (walk_cut),
      .walk_reading     (walk_reading),
      .walk_end_q       (walk_end_q),
      .need_word        (need_word),
      .fetch_cross      (fetch_cross),
      .next_end_q       (next_end_q),
      .result_end_q     (result_end_q),
      .walk_tiled_q     (walk_tiled_q),
      .bwd_open_q       (bwd_open_q),
      .wr_tile_q        (wr_tile_q),
      .wr_done_q        (wr_done_q),
      .tb_bwd_valid     (tb_bwd_valid),
      .band_keep_valid  (band_keep_valid),
      .band_keep_tile   (band_keep_tile),
      .tb_bwd_walk      (tb_bwd_walk),
      .tb_bwd_keep      (tb_bwd_keep),
      .tb_bwd_step      (tb_bwd_step),
      .tb_bwd_stop      (tb_bwd_stop),
      .band_bwd_err     (band_bwd_err),
      .band_bwd_end     (band_bwd_end),
      .eng_cig_valid    (eng_cig_valid),
      .wr_cig_ready     (wr_cig_ready),
      .eng_cig_tag      (eng_cig_tag),
      .eng_cig_first    (eng_cig_first),
      .eng_cig_word     (eng_cig_word),
      .eng_res_valid    (eng_res_valid),
      .wr_res_ready     (wr_res_ready),
      .eng_res_tag      (eng_res_tag),
      .eng_res_status   (eng_res_status),
      .eng_res_flags    (eng_res_flags),
      .eng_res_score    (eng_res_score),
      .eng_res_qstart   (eng_res_qstart),
      .eng_res_qend     (eng_res_qend),
      .eng_res_tstart   (eng_res_tstart),
      .eng_res_tend     (eng_res_tend),
      .eng_res_words    (eng_res_words)
  );

endmodule
