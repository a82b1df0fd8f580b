module cln_unpack_stream_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        q_clear_q,
    input logic        t_clear_q,
    input logic        q_start,
    input logic        t_start,
    input logic        q_main_valid,
    input logic        t_main_valid,
    input logic        q_lead_turn,
    input logic        t_lead_turn,
    input logic        q_run_q,
    input logic        t_run_q,
    input logic [15:0] q_left_q,
    input logic [15:0] t_left_q,
    input logic        q_tbl_valid_q,
    input logic        q_in_ready,
    input logic        t_sym_valid,
    input logic        t_in_ready
);

  clear_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (q_clear_q |-> !q_main_valid && !q_start) and (t_clear_q |-> !t_main_valid && !t_start));

  // stream counts, the lead items of the start band count there
  qrow_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_main_valid && !q_lead_turn |-> q_run_q && q_left_q != 16'd0);

  tsym_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_main_valid && !t_lead_turn |-> t_run_q && t_left_q != 16'd0);

  // output buffers never overflow
  qrow_room :
  assert property (@(posedge clk) disable iff (!rst_n) q_tbl_valid_q |-> q_in_ready);

  tsym_room :
  assert property (@(posedge clk) disable iff (!rst_n) t_sym_valid |-> t_in_ready);

endmodule
