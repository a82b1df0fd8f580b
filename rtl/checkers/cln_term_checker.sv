module cln_term_checker #(
    parameter int NUM_CELLS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        eng_res_valid,
    input logic        wr_res_ready,
    input logic [ 4:0] eng_res_tag,
    input logic [ 7:0] eng_res_status,
    input logic [ 7:0] eng_res_flags,
    input logic [31:0] eng_res_score,
    input logic [15:0] eng_res_qend,
    input logic [15:0] eng_res_tend,
    input logic [ 6:0] term_cells,
    input logic        band_info_valid,
    input logic        info_ready,
    input logic        info_valid,
    input logic        info_pop,
    input logic        p4_valid_q,
    input logic        p4_empty_q,
    input logic        res_ready,
    input logic        p3_valid_q,
    input logic        p3_empty_q,
    input logic        finish,
    input logic        step_live
);

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_res_valid && !wr_res_ready |=>
      eng_res_valid && $stable(
      {eng_res_tag, eng_res_status, eng_res_flags, eng_res_score, eng_res_qend, eng_res_tend}
  ));

  // queues never overflow or underflow
  record_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) band_info_valid |-> info_ready);

  record_present :
  assert property (@(posedge clk) disable iff (!rst_n) info_pop |-> info_valid);

  result_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid_q || p4_empty_q |-> res_ready);

  // one token per stage
  one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(p4_valid_q && p4_empty_q));

  one_token :
  assert property (@(posedge clk) disable iff (!rst_n) !(p3_valid_q && p3_empty_q));

  finish_on_live_step :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> step_live);

  cells_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(term_cells) <= NUM_CELLS);

endmodule
