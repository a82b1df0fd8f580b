module cln_unpack_checker #(
    parameter int ROW_W = 256
) (
    input logic             clk,
    input logic             rst_n,
    input logic             disp_job_valid,
    input logic             eng_job_ready,
    input logic [      1:0] ctx_held_q,
    input logic             lane_job_valid,
    input logic             lane_qrow_valid,
    input logic             band_qrow_ready,
    input logic [ROW_W-1:0] lane_qrow_data,
    input logic             lane_qrow_error,
    input logic             lane_tsym_valid,
    input logic             band_tsym_ready,
    input logic [      4:0] lane_tsym_data,
    input logic             lane_tsym_error,
    input logic             band_flush,
    input logic             band_rewind_valid,
    input logic             lane_rewind_ready,
    input logic [     15:0] band_rewind_qrow,
    input logic [     15:0] band_rewind_tsym,
    input logic             rewind,
    input logic             run_ctx,
    input logic [      1:0] ctx_presented_q,
    input logic [      1:0] ctx_flush_q,
    input logic             q_ptr_q,
    input logic             t_ptr_q,
    input logic             q_clear_q,
    input logic             t_clear_q,
    input logic             q_sym_valid,
    input logic             qs_sym_valid,
    input logic             disp_park,
    input logic             lane_back,
    input logic             band_back_held
);

  // job intake
  room_for_job :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_held_q == 2'b11 |-> !eng_job_ready);

  // hand-back
  nothing_offered_parked :
  assert property (@(posedge clk) disable iff (!rst_n) disp_park |-> !lane_job_valid);

  // a hand-back flushes like a stop
  qrow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_qrow_valid && !band_qrow_ready && !band_flush && !lane_back && !band_back_held && !rewind |=>
      lane_qrow_valid && $stable(
      {lane_qrow_error, lane_qrow_data}
  ));

  tsym_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tsym_valid && !band_tsym_ready && !band_flush && !lane_back && !band_back_held && !rewind |=>
      lane_tsym_valid && $stable(
      {lane_tsym_error, lane_tsym_data}
  ));

  // rewind handshake
  rewind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_rewind_valid && !lane_rewind_ready && !band_flush |=>
      band_rewind_valid && $stable(
      {band_rewind_qrow, band_rewind_tsym}
  ));

  rewind_running_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_rewind_ready |-> ctx_held_q[run_ctx] && ctx_presented_q[run_ctx] && !ctx_flush_q[run_ctx]);

  rewind_no_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rewind |-> !band_flush);

  // after a rewind both streams clear and restart on the running job
  rewind_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind |=> q_clear_q && t_clear_q && q_ptr_q == $past(
      run_ctx
  ) && t_ptr_q == $past(
      run_ctx
  ));

  // the main stream and the start band never read the table in the same cycle
  table_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(q_sym_valid && qs_sym_valid));

endmodule
