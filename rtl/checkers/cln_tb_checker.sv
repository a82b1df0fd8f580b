module cln_tb_checker #(
    parameter int NUM_CELLS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tb_row_valid,
    input logic        tb_row_first,
    input logic        tb_row_two,
    input logic        tb_row_stall,
    input logic        term_res_valid,
    input logic        tb_res_ready,
    input logic [ 4:0] term_res_tag,
    input logic [ 7:0] term_res_status,
    input logic [31:0] term_res_score,
    input logic        term_res_walk,
    input logic        term_res_two,
    input logic        term_res_edge2,
    input logic        eng_cig_valid,
    input logic        wr_cig_ready,
    input logic [ 4:0] eng_cig_tag,
    input logic        eng_cig_first,
    input logic [31:0] eng_cig_word,
    input logic        eng_res_valid,
    input logic        wr_res_ready,
    input logic [ 4:0] eng_res_tag,
    input logic [ 7:0] eng_res_status,
    input logic [ 7:0] eng_res_flags,
    input logic [31:0] eng_res_score,
    input logic [15:0] eng_res_qstart,
    input logic [15:0] eng_res_qend,
    input logic [15:0] eng_res_tstart,
    input logic [15:0] eng_res_tend,
    input logic [31:0] eng_res_words,
    input logic        row_end,
    input logic [ 8:0] row_word_idx,
    input logic        next_end_q,
    input logic        result_end_q,
    input logic [ 1:0] end_busy_q,
    input logic        term_res_rows,
    input logic        res_keep,
    input logic        fetch_tile_ok,
    input logic        walk_reading,
    input logic        walk_end_q,
    input logic [ 8:0] need_word,
    input logic        fetch_cross,
    input logic [ 4:0] walk_tag_q,
    input logic        walk_two_q,
    input logic [ 2:0] walk_st_q,
    input logic        walk_done,
    input logic        fetch_issue,
    input logic [ 7:0] fetch_addr,
    input logic [ 3:0] slot_valid_q,
    input logic        fetch_pend_q,
    input logic [ 3:0] fill_at,
    input logic [31:0] eng_tag_kill,
    input logic [ 1:0] walk_state_q,
    input logic        walk_kill_q,
    input logic        cig_push,
    input logic        walk_move,
    input logic        take_b,
    input logic        tb_bwd_valid,
    input logic        tb_bwd_walk,
    input logic        tb_bwd_stop,
    input logic        band_bwd_end
);

  localparam logic [1:0] WALK_IDLE = 2'd0;
  localparam logic [1:0] WALK_RUN = 2'd1;
  localparam logic [1:0] WALK_FLUSH = 2'd2;
  localparam logic [1:0] WALK_DRAIN = 2'd3;

  logic walk_open_q;

  // a walk opens when its result is taken and closes when the result leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open_q <= 1'b0;
    end else if (term_res_valid && tb_res_ready && term_res_walk) begin
      walk_open_q <= 1'b1;
    end else if (eng_res_valid && wr_res_ready) begin
      walk_open_q <= 1'b0;
    end
  end

  // a backward pass opens when the band learns that its result is walked and closes at its end
  logic bwd_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_open_q <= 1'b0;
    end else if (tb_bwd_valid && tb_bwd_walk) begin
      bwd_open_q <= 1'b1;
    end else if (band_bwd_end) begin
      bwd_open_q <= 1'b0;
    end
  end

  // handshakes hold
  word_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cig_valid && !wr_cig_ready |=> eng_cig_valid && $stable(
      {eng_cig_tag, eng_cig_first, eng_cig_word}
  ));

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_res_valid && !wr_res_ready |=> eng_res_valid && $stable(
      {eng_res_tag, eng_res_status, eng_res_flags, eng_res_score, eng_res_qstart, eng_res_qend,
       eng_res_tstart, eng_res_tend, eng_res_words}
  ));

  term_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_res_valid && !tb_res_ready |=> term_res_valid && $stable(
      {term_res_tag, term_res_status, term_res_score, term_res_walk, term_res_two, term_res_edge2}
  ));

  // rows
  no_row_after_stall :
  assert property (@(posedge clk) disable iff (!rst_n) tb_row_stall |=> !tb_row_valid);

  // rows since the end's first row or since a tile filled the end, counted apart from the store
  logic        store_two_q;
  logic [10:0] rows_q;
  logic [10:0] row_step;
  assign row_step = (tb_row_first || rows_q == (store_two_q ? 11'd512 : 11'd1024)) ? 11'd0 : rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_two_q <= 1'b0;
      rows_q      <= 11'd0;
    end else if (tb_row_valid) begin
      store_two_q <= tb_row_two;
      rows_q      <= row_step + 11'd1;
    end
  end

  row_in_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_row_valid |-> row_step < (tb_row_two ? 11'd512 : 11'd1024));

  // every row of a job carries the model of its first row
  row_model_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_row_valid && !tb_row_first |-> tb_row_two == store_two_q);

  row_first_on_free_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_row_valid && tb_row_first |-> !end_busy_q[next_end_q]);

  // a write never lands on a word that the walk of the other end has still to read, whatever the models
  // of the two jobs
  logic [10:0] row_word_step;
  assign row_word_step = tb_row_two ? row_step : {1'b0, row_step[10:1]};

  row_word_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_row_valid |-> row_word_idx == (row_end ? ~row_word_step[8:0] : row_word_step[8:0]));

  no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_row_valid && walk_reading && (row_end != walk_end_q) |->
      (12'(row_word_step) + 12'(need_word)) < 12'd511);

  // and lands at the end that the walk reads only while the walk waits for the tile being written there,
  // so neither a single pass nor a kept or recomputed tile loses a row that its walk still reads
  no_row_on_walk_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_row_valid && walk_reading && (row_end == walk_end_q) |-> !fetch_tile_ok);

  // a kept tile is walked at the end where the forward pass left it
  kept_end_held :
  assert property (@(posedge clk) disable iff (!rst_n) res_keep |-> term_res_rows && end_busy_q[result_end_q]);

  row_word_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_row_valid |-> row_word_idx == (row_end ? ~row_word_step[8:0] : row_word_step[8:0]));

  // model of every stored word, so that a walk reads only words of its own model below its first group
  logic [511:0] word_two_q;
  logic fetch_later_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_two_q <= '0;
      fetch_later_q <= 1'b0;
    end else begin
      if (tb_row_valid) begin
        word_two_q[row_word_idx] <= tb_row_two;
      end
      if (term_res_valid && tb_res_ready && term_res_walk) begin
        fetch_later_q <= 1'b0;
      end else if (fetch_issue) begin
        fetch_later_q <= 1'b1;
      end
    end
  end

  word_model_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_issue && fetch_later_q |->
      word_two_q[{fetch_addr, 1'b0}] == walk_two_q && word_two_q[{fetch_addr, 1'b1}] == walk_two_q);

  walk_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_state_q != WALK_IDLE |-> walk_st_q <= 3'd4 && (walk_two_q || walk_st_q == 3'd0 ||
      walk_st_q == 3'd1 || walk_st_q == 3'd3));

  // the fixed pointers of step -1 carry the open flags of their gap states, so a walk that reaches the
  // origin does so in state H, as one that stops on the zero floor does
  walk_ends_in_h :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> walk_st_q == 3'd0);

  // words
  words_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) eng_cig_valid |-> walk_open_q && eng_cig_tag == walk_tag_q);

  words_before_result :
  assert property (@(posedge clk) disable iff (!rst_n) eng_res_valid |-> !eng_cig_valid);

  word_has_length :
  assert property (@(posedge clk) disable iff (!rst_n) eng_cig_valid |-> eng_cig_word[31:4] != '0 && eng_cig_word[3:0] <= 4'd2);

  // a killed walk ends within two cycles and pushes no word after the cycle its mark is sampled in
  kill_ends_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state_q == WALK_RUN || walk_state_q == WALK_FLUSH) && eng_tag_kill[walk_tag_q] |->
      ##[1:2] (walk_state_q == WALK_DRAIN || walk_state_q == WALK_IDLE));

  no_word_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) walk_kill_q && $past(
      walk_kill_q
  ) |-> !cig_push);

  // the band may hold the next tiled job while a walk outlives its own backward pass
  stop_in_backward_pass :
  assert property (@(posedge clk) disable iff (!rst_n) tb_bwd_stop |-> bwd_open_q);

  // fetch slots
  slot_on_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pend_q |-> fill_at != '0);

  slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ((slot_valid_q + 1'b1) & slot_valid_q) == '0);

  // test plan covers
  store_end_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tb_row_stall);

  two_piece_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tb_row_stall && store_two_q);

  model_switch_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tb_row_stall && walk_reading && (store_two_q != walk_two_q));

  two_piece_tile_cross :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_cross && walk_two_q);

  two_piece_double_move :
  cover property (@(posedge clk) disable iff (!rst_n) walk_two_q && walk_move && take_b);

endmodule
