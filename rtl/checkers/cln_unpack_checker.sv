module cln_unpack_checker #(
    parameter int ROW_W = 256
) (
    input logic             clk,
    input logic             rst_n,
    input logic             disp_job_valid,
    input logic             eng_job_ready,
    input logic [      1:0] ctx_held_q,
    input logic             eng_tbl_req_valid,
    input logic             prof_tbl_req_ready,
    input logic [      2:0] eng_tbl_req_slot,
    input logic             eng_tbl_req_copy,
    input logic [      5:0] eng_tbl_req_row,
    input logic             prof_tbl_rsp_valid,
    input logic             tbl_rsp_last,
    input logic             lane_job_valid,
    input logic             band_job_ready,
    input logic [      4:0] lane_job_tag,
    input logic [    111:0] lane_job_header,
    input logic [      7:0] lane_job_status,
    input logic             lane_qrow_valid,
    input logic             band_qrow_ready,
    input logic [ROW_W-1:0] lane_qrow_data,
    input logic             lane_qrow_error,
    input logic             lane_tsym_valid,
    input logic             band_tsym_ready,
    input logic [      4:0] lane_tsym_data,
    input logic             lane_tsym_error,
    input logic             band_flush,
    input logic             flush_open,
    input logic             band_rewind_valid,
    input logic             lane_rewind_ready,
    input logic [     15:0] band_rewind_qrow,
    input logic [     15:0] band_rewind_tsym,
    input logic             rewind,
    input logic             run_ctx,
    input logic [     15:0] ctx_qlen_q        [0:1],
    input logic [     15:0] ctx_tlen_q        [0:1],
    input logic [      1:0] ctx_presented_q,
    input logic [      1:0] ctx_flush_q,
    input logic             q_ptr_q,
    input logic             t_ptr_q,
    input logic             q_clear_q,
    input logic             t_clear_q,
    input logic             q_start,
    input logic             t_start,
    input logic             q_run_q,
    input logic             t_run_q,
    input logic [     15:0] q_left_q,
    input logic [     15:0] t_left_q,
    input logic             q_lead_turn,
    input logic             q_main_valid,
    input logic             t_main_valid,
    input logic             t_lead_turn,
    input logic             qs_run_q,
    input logic             ts_run_q,
    input logic [      6:0] qs_left_q,
    input logic [      6:0] ts_left_q,
    input logic [      6:0] qs_lead_q,
    input logic [      6:0] ts_lead_q,
    input logic             lane_qstart_valid,
    input logic             lane_tstart_valid,
    input logic             qs_tbl_valid_q,
    input logic             qs_in_ready,
    input logic             ts_sym_valid,
    input logic             ts_in_ready,
    input logic             q_sym_valid,
    input logic             qs_sym_valid,
    input logic             q_tbl_valid_q,
    input logic             q_in_ready,
    input logic             t_sym_valid,
    input logic             t_in_ready,
    input logic             disp_park,
    input logic             band_back,
    input logic [      4:0] band_back_tag,
    input logic             band_back_held,
    input logic             lane_back,
    input logic             present_kill,
    input logic             present_ptr_q,
    input logic [      4:0] ctx_tag_q         [  2]
);

  logic [6:0] tbl_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_outstanding <= '0;
    end else begin
      tbl_outstanding <= tbl_outstanding + 7'(eng_tbl_req_valid && prof_tbl_req_ready) -
          7'(prof_tbl_rsp_valid);
    end
  end

  // job intake
  room_for_job :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_held_q == 2'b11 |-> !eng_job_ready);

  // handshakes hold
  table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_tbl_req_valid && !prof_tbl_req_ready |=>
      eng_tbl_req_valid && $stable(
      {eng_tbl_req_slot, eng_tbl_req_copy, eng_tbl_req_row}
  ));

  // only a park or a kill withdraws a job offered to the band
  job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_job_valid && !band_job_ready |=> disp_park || present_kill ||
      lane_job_valid && $stable(
      {lane_job_tag, lane_job_header, lane_job_status}
  ));

  // hand-back
  nothing_offered_parked :
  assert property (@(posedge clk) disable iff (!rst_n) disp_park |-> !lane_job_valid);

  lane_back_parked :
  assert property (@(posedge clk) disable iff (!rst_n) lane_back |-> (disp_park || present_kill) && !band_back);

  band_back_own_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_back_held |-> band_back_tag == ctx_tag_q[!present_ptr_q]);

  back_ctx_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_back |=> ctx_presented_q[!present_ptr_q] && ctx_flush_q[!present_ptr_q]);

  band_back_ctx_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_back_held |=> ctx_flush_q[!present_ptr_q]);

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

  rewind_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind |-> band_rewind_qrow <= ctx_qlen_q[run_ctx] && band_rewind_tsym <= ctx_tlen_q[run_ctx]);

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

  clear_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (q_clear_q |-> !q_main_valid && !q_start) and (t_clear_q |-> !t_main_valid && !t_start));

  // every flush finds a job with items outstanding
  flush_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) band_flush |-> flush_open);

  // stream counts, the lead items of the start band count there
  qrow_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_qrow_valid |-> q_lead_turn ? qs_run_q && qs_left_q != 7'd0 : q_run_q && q_left_q != 16'd0);

  tsym_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tsym_valid |-> t_lead_turn ? ts_run_q && ts_left_q != 7'd0 : t_run_q && t_left_q != 16'd0);

  qstart_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_qstart_valid |-> qs_run_q && qs_left_q > qs_lead_q);

  tstart_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tstart_valid |-> ts_run_q && ts_left_q > ts_lead_q);

  // table bookkeeping
  table_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_tbl_rsp_valid |-> tbl_outstanding != 7'd0);

  table_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_outstanding <= 7'd33);

  table_copy_complete :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_last |-> tbl_outstanding == 7'd0);

  // output buffers never overflow
  qrow_room :
  assert property (@(posedge clk) disable iff (!rst_n) q_tbl_valid_q |-> q_in_ready);

  tsym_room :
  assert property (@(posedge clk) disable iff (!rst_n) t_sym_valid |-> t_in_ready);

  qstart_room :
  assert property (@(posedge clk) disable iff (!rst_n) qs_tbl_valid_q |-> qs_in_ready);

  tstart_room :
  assert property (@(posedge clk) disable iff (!rst_n) ts_sym_valid |-> ts_in_ready);

  // the main stream and the start band never read the table in the same cycle
  table_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(q_sym_valid && qs_sym_valid));

endmodule
