bind cln_engine cln_engine_checker #(.NUM_CELLS(NUM_CELLS)) u_checker (.*);

bind cln_band cln_band_checker #(
    .NUM_CELLS(NUM_CELLS),
    .ROW_W    (ROW_W),
    .RES_DEPTH(RES_DEPTH)
) u_checker (.*);

bind cln_band_step cln_band_step_checker #(.NUM_CELLS(NUM_CELLS)) u_checker (.*);

bind cln_array cln_array_checker #(
    .NUM_CELLS(NUM_CELLS),
    .COPIES   (COPIES)
) u_checker (.*);

bind cln_term_decision cln_term_checker #(.NUM_CELLS(NUM_CELLS)) u_checker (.*);

bind cln_tb cln_tb_checker #(.NUM_CELLS(NUM_CELLS)) u_checker (.*);

bind cln_engine cln_tile_checker #(.NUM_CELLS(NUM_CELLS)) u_tile_checker (.*);
