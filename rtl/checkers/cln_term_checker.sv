module cln_term_checker #(
    parameter int NUM_CELLS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        term_res_valid,
    input logic        tb_res_ready,
    input logic [ 4:0] term_res_tag,
    input logic [ 7:0] term_res_status,
    input logic [ 7:0] term_res_flags,
    input logic [31:0] term_res_score,
    input logic [15:0] term_res_qend,
    input logic [15:0] term_res_tend,
    input logic        term_res_walk,
    input logic        term_res_local,
    input logic        term_res_tiled,
    input logic [16:0] term_res_step,
    input logic        term_res_two,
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
    input logic        step_live,
    input logic        p3_last_q,
    input logic        zdrop,
    input logic        reject,
    input logic        p3_kill_q,
    input logic        p4_kill_q,
    input logic        term_stop
);

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_res_valid && !tb_res_ready |=>
      term_res_valid && $stable(
      {term_res_tag, term_res_status, term_res_flags, term_res_score, term_res_qend, term_res_tend}
  ));

  // a walked result of a single pass lies in the pointer store
  walk_in_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_res_valid && term_res_walk |->
      term_res_status == 8'h00 && (term_res_tiled || term_res_step < (term_res_two ? 17'd512 : 17'd1024)));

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

  // a live kill token ends its job on the next cycle, without a stop to the band
  kill_finishes :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_live && p3_kill_q |=> p4_valid_q && p4_kill_q && !term_stop);

  cells_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(term_cells) <= NUM_CELLS);

  // test plan covers
  localparam logic [7:0] STATUS_OK = 8'h00;
  localparam logic [7:0] STATUS_SEQ_READ_ERR = 8'h21;

  logic result_taken;
  assign result_taken = term_res_valid && tb_res_ready;

  local_zero_score :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_taken && term_res_local && term_res_status == STATUS_OK && term_res_score == '0);

  zdrop_stop :
  cover property (@(posedge clk) disable iff (!rst_n) step_live && zdrop && !p3_last_q);

  early_rejection :
  cover property (@(posedge clk) disable iff (!rst_n) step_live && reject && !p3_last_q);

  sequence_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) result_taken && term_res_status == STATUS_SEQ_READ_ERR);

endmodule
