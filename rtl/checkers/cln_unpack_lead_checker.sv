module cln_unpack_lead_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       qs_avail,
    input logic       ts_avail,
    input logic       q_lead_turn,
    input logic       t_lead_turn,
    input logic       qs_run_q,
    input logic       ts_run_q,
    input logic [6:0] qs_left_q,
    input logic [6:0] ts_left_q,
    input logic [6:0] qs_lead_q,
    input logic [6:0] ts_lead_q,
    input logic       lane_qstart_valid,
    input logic       lane_tstart_valid,
    input logic       qs_tbl_valid_q,
    input logic       qs_in_ready,
    input logic       ts_sym_valid,
    input logic       ts_in_ready
);

  // lead items on the main outputs count with the start band
  qrow_lead_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      qs_avail && q_lead_turn |-> qs_run_q && qs_left_q != 7'd0);

  tsym_lead_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_avail && t_lead_turn |-> ts_run_q && ts_left_q != 7'd0);

  qstart_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_qstart_valid |-> qs_run_q && qs_left_q > qs_lead_q);

  tstart_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tstart_valid |-> ts_run_q && ts_left_q > ts_lead_q);

  // output buffers never overflow
  qstart_room :
  assert property (@(posedge clk) disable iff (!rst_n) qs_tbl_valid_q |-> qs_in_ready);

  tstart_room :
  assert property (@(posedge clk) disable iff (!rst_n) ts_sym_valid |-> ts_in_ready);

endmodule
