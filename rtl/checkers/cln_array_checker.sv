module cln_array_checker #(
    parameter int NUM_CELLS = 64,
    parameter int COPIES    = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 arr_adv,
    input logic                 arr_pipe_adv,
    input logic [NUM_CELLS-1:0] arr_live,
    input logic                 arr_fill,
    input logic [   COPIES-1:0] arr_adv_copy,
    input logic [   COPIES-1:0] arr_load_copy,
    input logic [   COPIES-1:0] arr_restore_copy,
    input logic [   COPIES-1:0] arr_fill_copy,
    input logic                 arr_restore,
    input logic [   COPIES-1:0] arr_move_cur_copy,
    input logic [   COPIES-1:0] arr_move_next_copy,
    input logic [          5:0] arr_load_center,
    input logic                 arr_load,
    input logic                 arr_shadow_row_we,
    input logic [          5:0] arr_shadow_row_idx,
    input logic                 arr_shadow_sym_we,
    input logic [          5:0] arr_shadow_sym_idx,
    input logic [NUM_CELLS-1:0] arr_hv
);

  step_advances_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv |-> arr_pipe_adv);

  // start band
  row_index_in_band :
  assert property (@(posedge clk) disable iff (!rst_n) arr_shadow_row_we |-> 32'(arr_shadow_row_idx) < NUM_CELLS);

  sym_index_in_band :
  assert property (@(posedge clk) disable iff (!rst_n) arr_shadow_sym_we |-> 32'(arr_shadow_sym_idx) < NUM_CELLS);

  load_center_in_band :
  assert property (@(posedge clk) disable iff (!rst_n) arr_load |-> 2 * arr_load_center <= NUM_CELLS);

  // the cells pick the next substitution without the fill
  fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n) arr_fill |-> !arr_adv && !arr_load);

  // every group of cells sees the same moves
  move_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) (arr_move_cur_copy == '0 || arr_move_cur_copy == '1) &&
      (arr_move_next_copy == '0 || arr_move_next_copy == '1));

  // every group of cells steps and loads with the band
  enable_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv_copy == {COPIES{arr_adv}} &&
      arr_load_copy == {COPIES{arr_load}} && arr_restore_copy == {COPIES{arr_restore}} &&
      arr_fill_copy == {COPIES{arr_fill}});

  // only live cells hold values
  valid_cells_live :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv |=> (arr_hv & ~$past(
      arr_live
  )) == '0);

endmodule
