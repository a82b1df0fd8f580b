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
    input logic [NUM_CELLS-1:0] arr_hv,
    input logic [8*NUM_CELLS-1:0] arr_ptr,
    input logic [   COPIES-1:0] copy_two,
    input logic [NUM_CELLS-1:0] view_i2v,
    input logic [NUM_CELLS-1:0] view_d2v
);

  // the job constants are unknown until the first load, and the pointer row until the first step
  logic loaded_q;
  logic stepped_q;
  logic ptr_two_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q  <= 1'b0;
      stepped_q <= 1'b0;
      ptr_two_q <= 1'b0;
    end else begin
      if (arr_load) loaded_q <= 1'b1;
      if (arr_adv) begin
        stepped_q <= 1'b1;
        ptr_two_q <= copy_two[0];
      end
    end
  end

  // bit 7 reads 0, a single-piece row keeps the 1.0 pointer in the low half, a two-piece source is 0 to 5
  function automatic logic ptr_row_ok(input logic [8*NUM_CELLS-1:0] ptr, input logic two);
    for (int k = 0; k < NUM_CELLS; k++) begin
      if (ptr[8*k+7]) return 1'b0;
      if (!two && ptr[8*k+4+:3] != 3'd0) return 1'b0;
      if (two && ptr[8*k+:3] > 3'd5) return 1'b0;
    end
    return 1'b1;
  endfunction

  // a cell that is not live writes a zero pointer
  function automatic logic ptr_dead_zero(input logic [8*NUM_CELLS-1:0] ptr, input logic [NUM_CELLS-1:0] live);
    for (int k = 0; k < NUM_CELLS; k++) begin
      if (!live[k] && ptr[8*k+:8] != 8'd0) return 1'b0;
    end
    return 1'b1;
  endfunction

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

  // every group of cells runs the same gap model
  two_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> copy_two == '0 || copy_two == '1);

  // a single-piece job keeps the second piece's states invalid in every cell
  single_piece_second_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q && copy_two == '0 |-> view_i2v == '0 &&
      view_d2v == '0);

  pointer_fields :
  assert property (@(posedge clk) disable iff (!rst_n) stepped_q |-> ptr_row_ok(arr_ptr, ptr_two_q));

  dead_cells_point_nowhere :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv |=> ptr_dead_zero(arr_ptr, $past(arr_live)));

  // only live cells hold values
  valid_cells_live :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv |=> (arr_hv & ~$past(
      arr_live
  )) == '0);

endmodule
