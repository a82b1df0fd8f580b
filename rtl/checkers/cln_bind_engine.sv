bind cln_engine cln_engine_checker #(.NUM_CELLS(NUM_CELLS)) u_checker (.*);

bind cln_band cln_band_checker #(
    .NUM_CELLS(NUM_CELLS),
    .ROW_W    (ROW_W),
    .RES_DEPTH(RES_DEPTH)
) u_checker (
    .*,
    .bwd_state_q(u_backward.bwd_state_q)
);

bind cln_band_step cln_band_step_checker #(.NUM_CELLS(NUM_CELLS)) u_checker (.*);

bind cln_array cln_array_checker #(
    .NUM_CELLS(NUM_CELLS),
    .COPIES   (COPIES)
) u_checker (.*);

bind cln_term_decision cln_term_checker #(.NUM_CELLS(NUM_CELLS)) u_checker (.*);

bind cln_tb cln_tb_checker #(
    .NUM_CELLS(NUM_CELLS)
) u_checker (
    .*,
    .row_end     (u_store.row_end),
    .row_word_idx(u_store.row_word_idx),
    .end_busy_q  (u_store.end_busy_q),
    .walk_tag_q  (u_walk.walk_tag_q),
    .walk_two_q  (u_walk.walk_two_q),
    .fetch_tile_ok(u_walk.fetch_tile_ok),
    .walk_st_q   (u_walk.walk_st_q),
    .slot_valid_q(u_walk.slot_valid_q),
    .fetch_pend_q(u_walk.fetch_pend_q),
    .fill_at     (u_walk.fill_at),
    .walk_state_q(u_walk.walk_state_q),
    .walk_kill_q (u_walk.walk_kill_q),
    .cig_push    (u_walk.cig_push),
    .walk_move   (u_walk.walk_move),
    .take_b      (u_walk.take_b)
);

bind cln_engine cln_tile_checker #(.NUM_CELLS(NUM_CELLS)) u_tile_checker (.*);
