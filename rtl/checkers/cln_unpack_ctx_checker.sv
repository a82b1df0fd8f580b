module cln_unpack_ctx_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         eng_tbl_req_valid,
    input logic         prof_tbl_req_ready,
    input logic [  2:0] eng_tbl_req_slot,
    input logic         eng_tbl_req_copy,
    input logic [  5:0] eng_tbl_req_row,
    input logic         prof_tbl_rsp_valid,
    input logic         tbl_rsp_last,
    input logic         lane_job_valid,
    input logic         band_job_ready,
    input logic [  4:0] lane_job_tag,
    input logic [127:0] lane_job_header,
    input logic [  7:0] lane_job_status,
    input logic         band_flush,
    input logic         flush_open,
    input logic         rewind,
    input logic         run_ctx,
    input logic [ 15:0] band_rewind_qrow,
    input logic [ 15:0] band_rewind_tsym,
    input logic [ 15:0] ctx_qlen_q        [0:1],
    input logic [ 15:0] ctx_tlen_q        [0:1],
    input logic [  1:0] ctx_held_q,
    input logic [  1:0] ctx_presented_q,
    input logic [  1:0] ctx_flush_q,
    input logic         disp_park,
    input logic         band_back,
    input logic [  4:0] band_back_tag,
    input logic         band_back_held,
    input logic         lane_back,
    input logic         present_kill,
    input logic         present_ptr_q,
    input logic [  4:0] ctx_tag_q         [  2]
);

  logic [6:0] tbl_outstanding;
  logic       taken_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_outstanding <= '0;
    end else begin
      tbl_outstanding <= tbl_outstanding + 7'(eng_tbl_req_valid && prof_tbl_req_ready) -
          7'(prof_tbl_rsp_valid);
    end
  end

  // context of the job the band took last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_ctx <= 1'b0;
    end else if (lane_job_valid && band_job_ready) begin
      taken_ctx <= present_ptr_q;
    end
  end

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
  lane_back_parked :
  assert property (@(posedge clk) disable iff (!rst_n) lane_back |-> (disp_park || present_kill) && !band_back);

  // the lane may hand back its own job between the band's take and the band's hand-back
  band_back_own_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_back_held |-> band_back_tag == ctx_tag_q[taken_ctx]);

  back_ctx_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_back |=> ctx_presented_q[!present_ptr_q] && ctx_flush_q[!present_ptr_q]);

  band_back_ctx_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) band_back_held |=> ctx_flush_q[taken_ctx]);

  // the band takes no job while it hands one back, so taken_ctx still holds in the cycle after
  band_back_without_take :
  assert property (@(posedge clk) disable iff (!rst_n) band_back |-> !band_job_ready);

  band_back_flushes_held_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_back && ctx_held_q[taken_ctx] && ctx_presented_q[taken_ctx] && band_back_tag == ctx_tag_q[taken_ctx]
      |-> band_back_held);

  // rewind and flush
  rewind_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind |-> band_rewind_qrow <= ctx_qlen_q[run_ctx] && band_rewind_tsym <= ctx_tlen_q[run_ctx]);

  // every flush finds a job with items outstanding
  flush_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) band_flush |-> flush_open);

  // table bookkeeping
  table_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_tbl_rsp_valid |-> tbl_outstanding != 7'd0);

  table_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_outstanding <= 7'd33);

  table_copy_complete :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_last |-> tbl_outstanding == 7'd0);

endmodule
