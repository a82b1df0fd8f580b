module cln_unpack #(
    parameter NUM_CELLS = 64,
    parameter ROW_W     = 256,
    parameter REWIND    = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             disp_job_valid,
    output wire             eng_job_ready,
    input  wire [      4:0] disp_job_tag,
    input  wire [      1:0] disp_job_mode,
    input  wire             disp_job_protein,
    input  wire             disp_job_cigar,
    input  wire             disp_job_qrc,
    input  wire             disp_job_qenc,
    input  wire             disp_job_tenc,
    input  wire [      1:0] disp_job_qoff,
    input  wire [      1:0] disp_job_toff,
    input  wire [     63:0] disp_job_qaddr,
    input  wire [     63:0] disp_job_taddr,
    input  wire [     15:0] disp_job_qlen,
    input  wire [     15:0] disp_job_tlen,
    input  wire [      2:0] disp_job_slot,
    input  wire             disp_job_copy,
    output wire             eng_tbl_req_valid,
    input  wire             prof_tbl_req_ready,
    output wire [      2:0] eng_tbl_req_slot,
    output wire             eng_tbl_req_copy,
    output wire [      5:0] eng_tbl_req_row,
    input  wire             prof_tbl_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // a DNA-only build keeps entries 0 to 4 of each row
    input  wire [    255:0] prof_tbl_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire             eng_rdma_req_valid,
    input  wire             rdma_req_ready,
    output wire [     63:0] eng_rdma_req_addr,
    output wire [     19:0] eng_rdma_req_len,
    input  wire             rdma_rsp_valid,
    output wire             eng_rdma_rsp_ready,
    input  wire [    255:0] rdma_rsp_data,
    input  wire [      5:0] rdma_rsp_bytes,
    input  wire             rdma_rsp_last,
    input  wire             rdma_rsp_error,
    output wire             lane_job_valid,
    input  wire             band_job_ready,
    output wire [      4:0] lane_job_tag,
    output wire [      1:0] lane_job_mode,
    output wire             lane_job_cigar,
    output wire             lane_job_protein,
    output wire [     15:0] lane_job_qlen,
    output wire [     15:0] lane_job_tlen,
    output wire [    127:0] lane_job_header,
    output wire [      7:0] lane_job_status,
    output wire             lane_qrow_valid,
    input  wire             band_qrow_ready,
    output wire [ROW_W-1:0] lane_qrow_data,
    output wire             lane_qrow_error,
    output wire             lane_tsym_valid,
    input  wire             band_tsym_ready,
    output wire [      4:0] lane_tsym_data,
    output wire             lane_tsym_error,
    output wire             lane_qstart_valid,
    input  wire             band_qstart_ready,
    output wire [ROW_W-1:0] lane_qstart_data,
    output wire             lane_qstart_error,
    output wire             lane_tstart_valid,
    input  wire             band_tstart_ready,
    output wire [      4:0] lane_tstart_data,
    output wire             lane_tstart_error,
    input  wire             band_flush,
    output wire             lane_busy,
    output wire [     31:0] lane_tag_reads,
    input  wire             disp_park,
    input  wire [     31:0] eng_tag_kill,
    input  wire             band_back,
    input  wire [      4:0] band_back_tag,
    output wire             eng_handback_valid,
    output wire [      4:0] eng_handback_tag,
    input  wire             eng_res_valid,
    input  wire             wr_res_ready,
    input  wire [      4:0] eng_res_tag,
    input  wire             band_rewind_valid,
    output wire             lane_rewind_ready,
    input  wire [     15:0] band_rewind_qrow,
    input  wire [     15:0] band_rewind_tsym
);

  // the shared definitions are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam CHUNK_BEATS = 8;
  localparam BEAT_SEL_W = 3;
  localparam TBL_ROW_AW = CLN_HAS_PROTEIN ? 5 : 3;
  localparam TBL_AW = TBL_ROW_AW + 1;

  // nets between the parts
  wire rewind;
  wire run_ctx;
  wire head_ptr_q;
  wire tbl_rsp_row;
  wire copy_ptr_q;
  wire [ROW_W-1:0] tbl_rsp_row_data;
  wire init_valid;
  wire init_ctx;
  wire [63:0] init_qaddr;
  wire [63:0] init_taddr;
  wire [8:0] init_q_first_chunk;
  wire [8:0] init_t_first_chunk;
  wire [16:0] init_q_last_byte;
  wire [16:0] init_t_last_byte;
  wire init_q_empty;
  wire init_t_empty;
  wire init_q_reverse;
  wire [1:0] ctx_held_q;
  wire [1:0] ctx_presented_q;
  wire [1:0] ctx_hdr_done_q;
  wire [1:0] ctx_tbl_done_q;
  wire [1:0] ctx_flush_q;
  wire [1:0] ctx_q_done_q;
  wire [1:0] ctx_t_done_q;
  wire [1:0] ctx_qs_done_q;
  wire [1:0] ctx_ts_done_q;
  wire [1:0] ctx_qr_done_q;
  wire [1:0] ctx_tr_done_q;
  wire [1:0] ctx_qr_sent_q;
  wire [1:0] ctx_tr_sent_q;
  wire [1:0] ctx_q_reverse;
  wire [1:0] ctx_ok;
  wire [1:0] ctx_go;
  wire [1:0] ctx_wait;
  wire [1:0] ctx_settled;
  wire [1:0] ctx_stopped;
  wire [127:0] ctx_qaddrs;
  wire [127:0] ctx_taddrs;
  wire [31:0] ctx_qlens;
  wire [31:0] ctx_tlens;
  wire [3:0] ctx_q_widths;
  wire [3:0] ctx_t_widths;
  wire [3:0] ctx_q_offs;
  wire [3:0] ctx_t_offs;
  wire [31:0] ctx_q_counts;
  wire [31:0] ctx_t_counts;
  wire [33:0] ctx_q_bytes;
  wire [33:0] ctx_t_bytes;
  wire [33:0] ctx_q_first_bytes;
  wire [33:0] ctx_t_first_bytes;
  wire [13:0] ctx_q_first_fields;
  wire [13:0] ctx_t_first_fields;
  wire [13:0] ctx_qs_counts;
  wire [13:0] ctx_ts_counts;
  wire [13:0] ctx_qs_totals;
  wire [13:0] ctx_ts_totals;
  wire [9:0] ctx_tags;
  wire [1:0] ctx_reads_q;
  wire q_ptr_q;
  wire t_ptr_q;
  wire q_run_q;
  wire t_run_q;
  wire [15:0] q_left_q;
  wire [15:0] t_left_q;
  wire q_take;
  wire t_take;
  wire q_pass;
  wire t_pass;
  wire q_clear_q;
  wire t_clear_q;
  wire qs_ptr_q;
  wire ts_ptr_q;
  wire qr_ptr_q;
  wire tr_ptr_q;
  wire qs_pass;
  wire ts_pass;
  wire qr_pass;
  wire tr_pass;
  wire qs_req_take;
  wire ts_req_take;
  wire q_lead_turn;
  wire t_lead_turn;
  wire q_win_free;
  wire [SLOT_W-1:0] q_win_slot;
  wire q_win_alloc;
  wire t_win_free;
  wire [SLOT_W-1:0] t_win_slot;
  wire t_win_alloc;
  wire [8:0] head_q_issued;
  wire [8:0] head_t_issued;
  wire fetch_q_wr_valid;
  wire fetch_t_wr_valid;
  wire [SLOT_W-1:0] fetch_wr_slot;
  wire [BEAT_SEL_W-1:0] fetch_wr_beat;
  wire [255:0] fetch_wr_data;
  wire fetch_wr_error;
  wire fetch_wr_last;
  wire q_sym_valid;
  wire q_sym_want;
  wire q_credit;
  wire [ROW_W-1:0] tbl_rd_data;
  wire q_main_valid;
  wire q_out_valid;
  wire [ROW_W:0] q_out_entry;
  wire t_main_valid;
  wire t_out_valid;
  wire [5:0] t_out_entry;
  wire qs_req_valid;
  wire [63:0] qs_req_addr;
  wire [6:0] qs_req_len;
  wire qs_win_slot;
  wire ts_req_valid;
  wire [63:0] ts_req_addr;
  wire [6:0] ts_req_len;
  wire ts_win_slot;
  wire fetch_qs_wr_valid;
  wire fetch_ts_wr_valid;
  wire qs_sym_valid;
  wire qs_avail;
  wire ts_avail;
  wire [ROW_W:0] qs_out_entry;
  wire [5:0] ts_out_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // a DNA-only build addresses rows by the low symbol bits
  wire [4:0] q_sym_data;
  wire [4:0] qs_sym_data;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // the hand-back events are read by the checkers only, and the row index by its low bits
  wire lane_back;
  wire band_back_held;
  wire [5:0] tbl_rsp_index_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // job contexts and table copy
  cln_unpack_ctx #(
      .NUM_CELLS(NUM_CELLS),
      .ROW_W    (ROW_W),
      .REWIND   (REWIND)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .disp_job_valid    (disp_job_valid),
      .eng_job_ready     (eng_job_ready),
      .disp_job_tag      (disp_job_tag),
      .disp_job_mode     (disp_job_mode),
      .disp_job_protein  (disp_job_protein),
      .disp_job_cigar    (disp_job_cigar),
      .disp_job_qrc      (disp_job_qrc),
      .disp_job_qenc     (disp_job_qenc),
      .disp_job_tenc     (disp_job_tenc),
      .disp_job_qoff     (disp_job_qoff),
      .disp_job_toff     (disp_job_toff),
      .disp_job_qaddr    (disp_job_qaddr),
      .disp_job_taddr    (disp_job_taddr),
      .disp_job_qlen     (disp_job_qlen),
      .disp_job_tlen     (disp_job_tlen),
      .disp_job_slot     (disp_job_slot),
      .disp_job_copy     (disp_job_copy),
      .eng_tbl_req_valid (eng_tbl_req_valid),
      .prof_tbl_req_ready(prof_tbl_req_ready),
      .eng_tbl_req_slot  (eng_tbl_req_slot),
      .eng_tbl_req_copy  (eng_tbl_req_copy),
      .eng_tbl_req_row   (eng_tbl_req_row),
      .prof_tbl_rsp_valid(prof_tbl_rsp_valid),
      .prof_tbl_rsp_data (prof_tbl_rsp_data),
      .lane_job_valid    (lane_job_valid),
      .band_job_ready    (band_job_ready),
      .lane_job_tag      (lane_job_tag),
      .lane_job_mode     (lane_job_mode),
      .lane_job_cigar    (lane_job_cigar),
      .lane_job_protein  (lane_job_protein),
      .lane_job_qlen     (lane_job_qlen),
      .lane_job_tlen     (lane_job_tlen),
      .lane_job_header   (lane_job_header),
      .lane_job_status   (lane_job_status),
      .band_flush        (band_flush),
      .lane_busy         (lane_busy),
      .disp_park         (disp_park),
      .eng_tag_kill      (eng_tag_kill),
      .band_back         (band_back),
      .band_back_tag     (band_back_tag),
      .eng_handback_valid(eng_handback_valid),
      .eng_handback_tag  (eng_handback_tag),
      .lane_back         (lane_back),
      .band_back_held    (band_back_held),
      .eng_res_valid     (eng_res_valid),
      .wr_res_ready      (wr_res_ready),
      .eng_res_tag       (eng_res_tag),
      .band_rewind_valid (band_rewind_valid),
      .lane_rewind_ready (lane_rewind_ready),
      .band_rewind_qrow  (band_rewind_qrow),
      .band_rewind_tsym  (band_rewind_tsym),
      .rewind            (rewind),
      .run_ctx           (run_ctx),
      .head_ptr_q        (head_ptr_q),
      .tbl_rsp_row       (tbl_rsp_row),
      .copy_ptr_q        (copy_ptr_q),
      .tbl_rsp_index_q   (tbl_rsp_index_q),
      .tbl_rsp_row_data  (tbl_rsp_row_data),
      .init_valid        (init_valid),
      .init_ctx          (init_ctx),
      .init_qaddr        (init_qaddr),
      .init_taddr        (init_taddr),
      .init_q_first_chunk(init_q_first_chunk),
      .init_t_first_chunk(init_t_first_chunk),
      .init_q_last_byte  (init_q_last_byte),
      .init_t_last_byte  (init_t_last_byte),
      .init_q_empty      (init_q_empty),
      .init_t_empty      (init_t_empty),
      .init_q_reverse    (init_q_reverse),
      .ctx_held_q        (ctx_held_q),
      .ctx_presented_q   (ctx_presented_q),
      .ctx_hdr_done_q    (ctx_hdr_done_q),
      .ctx_tbl_done_q    (ctx_tbl_done_q),
      .ctx_flush_q       (ctx_flush_q),
      .ctx_q_done_q      (ctx_q_done_q),
      .ctx_t_done_q      (ctx_t_done_q),
      .ctx_qs_done_q     (ctx_qs_done_q),
      .ctx_ts_done_q     (ctx_ts_done_q),
      .ctx_qr_done_q     (ctx_qr_done_q),
      .ctx_tr_done_q     (ctx_tr_done_q),
      .ctx_qr_sent_q     (ctx_qr_sent_q),
      .ctx_tr_sent_q     (ctx_tr_sent_q),
      .ctx_q_reverse     (ctx_q_reverse),
      .ctx_ok            (ctx_ok),
      .ctx_go            (ctx_go),
      .ctx_wait          (ctx_wait),
      .ctx_settled       (ctx_settled),
      .ctx_stopped       (ctx_stopped),
      .ctx_qaddrs        (ctx_qaddrs),
      .ctx_taddrs        (ctx_taddrs),
      .ctx_qlens         (ctx_qlens),
      .ctx_tlens         (ctx_tlens),
      .ctx_q_widths      (ctx_q_widths),
      .ctx_t_widths      (ctx_t_widths),
      .ctx_q_offs        (ctx_q_offs),
      .ctx_t_offs        (ctx_t_offs),
      .ctx_q_counts      (ctx_q_counts),
      .ctx_t_counts      (ctx_t_counts),
      .ctx_q_bytes       (ctx_q_bytes),
      .ctx_t_bytes       (ctx_t_bytes),
      .ctx_q_first_bytes (ctx_q_first_bytes),
      .ctx_t_first_bytes (ctx_t_first_bytes),
      .ctx_q_first_fields(ctx_q_first_fields),
      .ctx_t_first_fields(ctx_t_first_fields),
      .ctx_qs_counts     (ctx_qs_counts),
      .ctx_ts_counts     (ctx_ts_counts),
      .ctx_qs_totals     (ctx_qs_totals),
      .ctx_ts_totals     (ctx_ts_totals),
      .ctx_tags          (ctx_tags),
      .q_ptr_q           (q_ptr_q),
      .t_ptr_q           (t_ptr_q),
      .q_run_q           (q_run_q),
      .t_run_q           (t_run_q),
      .q_left_q          (q_left_q),
      .t_left_q          (t_left_q),
      .q_take            (q_take),
      .t_take            (t_take),
      .q_pass            (q_pass),
      .t_pass            (t_pass),
      .q_clear_q         (q_clear_q),
      .t_clear_q         (t_clear_q),
      .qs_ptr_q          (qs_ptr_q),
      .ts_ptr_q          (ts_ptr_q),
      .qr_ptr_q          (qr_ptr_q),
      .tr_ptr_q          (tr_ptr_q),
      .qs_pass           (qs_pass),
      .ts_pass           (ts_pass),
      .qr_pass           (qr_pass),
      .tr_pass           (tr_pass),
      .qs_req_take       (qs_req_take),
      .ts_req_take       (ts_req_take)
  );

  // main streams
  cln_unpack_stream #(
      .ROW_W      (ROW_W),
      .SLOTS      (SLOTS),
      .SLOT_W     (SLOT_W),
      .CHUNK_BEATS(CHUNK_BEATS),
      .BEAT_SEL_W (BEAT_SEL_W)
  ) u_stream (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_held_q        (ctx_held_q),
      .ctx_presented_q   (ctx_presented_q),
      .ctx_tbl_done_q    (ctx_tbl_done_q),
      .ctx_flush_q       (ctx_flush_q),
      .ctx_q_done_q      (ctx_q_done_q),
      .ctx_t_done_q      (ctx_t_done_q),
      .ctx_qs_done_q     (ctx_qs_done_q),
      .ctx_ts_done_q     (ctx_ts_done_q),
      .ctx_q_reverse     (ctx_q_reverse),
      .ctx_ok            (ctx_ok),
      .ctx_settled       (ctx_settled),
      .ctx_stopped       (ctx_stopped),
      .ctx_q_widths      (ctx_q_widths),
      .ctx_t_widths      (ctx_t_widths),
      .ctx_q_counts      (ctx_q_counts),
      .ctx_t_counts      (ctx_t_counts),
      .ctx_q_bytes       (ctx_q_bytes),
      .ctx_t_bytes       (ctx_t_bytes),
      .ctx_q_first_bytes (ctx_q_first_bytes),
      .ctx_t_first_bytes (ctx_t_first_bytes),
      .ctx_q_first_fields(ctx_q_first_fields),
      .ctx_t_first_fields(ctx_t_first_fields),
      .rewind            (rewind),
      .run_ctx           (run_ctx),
      .q_ptr_q           (q_ptr_q),
      .t_ptr_q           (t_ptr_q),
      .q_run_q           (q_run_q),
      .t_run_q           (t_run_q),
      .q_left_q          (q_left_q),
      .t_left_q          (t_left_q),
      .q_clear_q         (q_clear_q),
      .t_clear_q         (t_clear_q),
      .q_pass            (q_pass),
      .t_pass            (t_pass),
      .q_take            (q_take),
      .t_take            (t_take),
      .q_lead_turn       (q_lead_turn),
      .t_lead_turn       (t_lead_turn),
      .band_qrow_ready   (band_qrow_ready),
      .band_tsym_ready   (band_tsym_ready),
      .q_win_free        (q_win_free),
      .q_win_slot        (q_win_slot),
      .q_win_alloc       (q_win_alloc),
      .t_win_free        (t_win_free),
      .t_win_slot        (t_win_slot),
      .t_win_alloc       (t_win_alloc),
      .head_q_issued     (head_q_issued),
      .head_t_issued     (head_t_issued),
      .fetch_q_wr_valid  (fetch_q_wr_valid),
      .fetch_t_wr_valid  (fetch_t_wr_valid),
      .fetch_wr_slot     (fetch_wr_slot),
      .fetch_wr_beat     (fetch_wr_beat),
      .fetch_wr_data     (fetch_wr_data),
      .fetch_wr_error    (fetch_wr_error),
      .fetch_wr_last     (fetch_wr_last),
      .q_sym_valid       (q_sym_valid),
      .q_sym_data        (q_sym_data),
      .q_sym_want        (q_sym_want),
      .q_credit          (q_credit),
      .tbl_rd_data       (tbl_rd_data),
      .q_main_valid      (q_main_valid),
      .q_out_valid       (q_out_valid),
      .q_out_entry       (q_out_entry),
      .t_main_valid      (t_main_valid),
      .t_out_valid       (t_out_valid),
      .t_out_entry       (t_out_entry)
  );

  // start band and lead items
  cln_unpack_lead #(
      .NUM_CELLS(NUM_CELLS),
      .ROW_W    (ROW_W)
  ) u_lead (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_held_q       (ctx_held_q),
      .ctx_presented_q  (ctx_presented_q),
      .ctx_hdr_done_q   (ctx_hdr_done_q),
      .ctx_tbl_done_q   (ctx_tbl_done_q),
      .ctx_flush_q      (ctx_flush_q),
      .ctx_q_done_q     (ctx_q_done_q),
      .ctx_t_done_q     (ctx_t_done_q),
      .ctx_qs_done_q    (ctx_qs_done_q),
      .ctx_ts_done_q    (ctx_ts_done_q),
      .ctx_qr_done_q    (ctx_qr_done_q),
      .ctx_tr_done_q    (ctx_tr_done_q),
      .ctx_qr_sent_q    (ctx_qr_sent_q),
      .ctx_tr_sent_q    (ctx_tr_sent_q),
      .ctx_q_reverse    (ctx_q_reverse),
      .ctx_ok           (ctx_ok),
      .ctx_stopped      (ctx_stopped),
      .ctx_qaddrs       (ctx_qaddrs),
      .ctx_taddrs       (ctx_taddrs),
      .ctx_qlens        (ctx_qlens),
      .ctx_tlens        (ctx_tlens),
      .ctx_q_widths     (ctx_q_widths),
      .ctx_t_widths     (ctx_t_widths),
      .ctx_q_offs       (ctx_q_offs),
      .ctx_t_offs       (ctx_t_offs),
      .ctx_qs_counts    (ctx_qs_counts),
      .ctx_ts_counts    (ctx_ts_counts),
      .ctx_qs_totals    (ctx_qs_totals),
      .ctx_ts_totals    (ctx_ts_totals),
      .rewind           (rewind),
      .run_ctx          (run_ctx),
      .head_ptr_q       (head_ptr_q),
      .q_ptr_q          (q_ptr_q),
      .t_ptr_q          (t_ptr_q),
      .q_sym_want       (q_sym_want),
      .q_credit         (q_credit),
      .qr_ptr_q         (qr_ptr_q),
      .tr_ptr_q         (tr_ptr_q),
      .qs_ptr_q         (qs_ptr_q),
      .ts_ptr_q         (ts_ptr_q),
      .qr_pass          (qr_pass),
      .tr_pass          (tr_pass),
      .qs_pass          (qs_pass),
      .ts_pass          (ts_pass),
      .qs_req_valid     (qs_req_valid),
      .qs_req_take      (qs_req_take),
      .qs_req_addr      (qs_req_addr),
      .qs_req_len       (qs_req_len),
      .qs_win_slot      (qs_win_slot),
      .ts_req_valid     (ts_req_valid),
      .ts_req_take      (ts_req_take),
      .ts_req_addr      (ts_req_addr),
      .ts_req_len       (ts_req_len),
      .ts_win_slot      (ts_win_slot),
      .fetch_qs_wr_valid(fetch_qs_wr_valid),
      .fetch_ts_wr_valid(fetch_ts_wr_valid),
      .fetch_wr_slot    (fetch_wr_slot[0]),
      .fetch_wr_beat    (fetch_wr_beat[1:0]),
      .fetch_wr_data    (fetch_wr_data),
      .fetch_wr_error   (fetch_wr_error),
      .fetch_wr_last    (fetch_wr_last),
      .qs_sym_valid     (qs_sym_valid),
      .qs_sym_data      (qs_sym_data),
      .tbl_rd_data      (tbl_rd_data),
      .band_qrow_ready  (band_qrow_ready),
      .band_tsym_ready  (band_tsym_ready),
      .q_lead_turn      (q_lead_turn),
      .t_lead_turn      (t_lead_turn),
      .qs_avail         (qs_avail),
      .ts_avail         (ts_avail),
      .qs_out_entry     (qs_out_entry),
      .ts_out_entry     (ts_out_entry),
      .lane_qstart_valid(lane_qstart_valid),
      .band_qstart_ready(band_qstart_ready),
      .lane_qstart_data (lane_qstart_data),
      .lane_qstart_error(lane_qstart_error),
      .lane_tstart_valid(lane_tstart_valid),
      .band_tstart_ready(band_tstart_ready),
      .lane_tstart_data (lane_tstart_data),
      .lane_tstart_error(lane_tstart_error)
  );

  // bursts in flight, from the request to its last response beat
  // the read DMA holds 8 bursts of a client and queues the rest, so a read is asked for only when all its
  // bursts can go out at once, because a queued read would reach memory long after a kill stopped its job
  localparam [3:0] BURST_SLOTS = 4'd8;
  localparam [3:0] CHUNK_BURSTS = 4'd3;
  localparam [3:0] START_BURSTS = 4'd2;

  reg [3:0] burst_count_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the line of the last byte counts
  wire [8:0] req_end = {2'b00, eng_rdma_req_addr[6:0]} + eng_rdma_req_len[8:0] - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] req_bursts = req_end[8:7] + 1'b1;
  wire req_take = eng_rdma_req_valid && rdma_req_ready;
  wire rsp_end = rdma_rsp_valid && eng_rdma_rsp_ready && rdma_rsp_last;
  wire [1:0] end_bursts;
  wire [3:0] bursts_held = burst_count_q + (eng_rdma_req_valid ? {2'b00, req_bursts} : 4'd0);
  wire chunk_room = bursts_held + CHUNK_BURSTS <= BURST_SLOTS;
  wire start_room = bursts_held + START_BURSTS <= BURST_SLOTS;
  /* verilator lint_off UNUSEDSIGNAL */
  // the book in the fetch bounds the reads in flight, so the queue never fills
  wire burst_in_ready;
  wire burst_out_valid;
  wire [3:0] burst_reads;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_count_q <= 4'd0;
    end else begin
      burst_count_q <= burst_count_q + (req_take ? {2'b00, req_bursts} : 4'd0) -
          (rsp_end ? {2'b00, end_bursts} : 4'd0);
    end
  end

  cln_fifo #(
      .DATA_W(2),
      .DEPTH (12)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_take),
      .in_ready (burst_in_ready),
      .in_data  (req_bursts),
      .out_valid(burst_out_valid),
      .out_ready(rsp_end),
      .out_data (end_bursts),
      .count    (burst_reads)
  );

  // sequence fetch
  cln_unpack_fetch #(
      .SLOTS     (SLOTS),
      .SLOT_W    (SLOT_W),
      .BEAT_SEL_W(BEAT_SEL_W)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (init_valid),
      .init_ctx          (init_ctx),
      .init_qaddr        (init_qaddr),
      .init_taddr        (init_taddr),
      .init_q_first_chunk(init_q_first_chunk),
      .init_t_first_chunk(init_t_first_chunk),
      .init_q_last_byte  (init_q_last_byte),
      .init_t_last_byte  (init_t_last_byte),
      .init_q_empty      (init_q_empty),
      .init_t_empty      (init_t_empty),
      .init_q_reverse    (init_q_reverse),
      .ctx_go            (ctx_go),
      .ctx_wait          (ctx_wait),
      .run_ctx           (run_ctx),
      .q_head_ctx        (q_ptr_q),
      .t_head_ctx        (t_ptr_q),
      .head_q_issued     (head_q_issued),
      .head_t_issued     (head_t_issued),
      .q_win_free        (q_win_free && chunk_room),
      .q_win_slot        (q_win_slot),
      .q_win_alloc       (q_win_alloc),
      .t_win_free        (t_win_free && chunk_room),
      .t_win_slot        (t_win_slot),
      .t_win_alloc       (t_win_alloc),
      .qs_req_valid      (qs_req_valid && start_room),
      .qs_req_addr       (qs_req_addr),
      .qs_req_len        (qs_req_len),
      .qs_win_slot       (qs_win_slot),
      .qs_req_take       (qs_req_take),
      .ts_req_valid      (ts_req_valid && start_room),
      .ts_req_addr       (ts_req_addr),
      .ts_req_len        (ts_req_len),
      .ts_win_slot       (ts_win_slot),
      .ts_req_take       (ts_req_take),
      .qr_ptr_q          (qr_ptr_q),
      .tr_ptr_q          (tr_ptr_q),
      .ctx_reads_q       (ctx_reads_q),
      .fetch_q_wr_valid  (fetch_q_wr_valid),
      .fetch_t_wr_valid  (fetch_t_wr_valid),
      .fetch_qs_wr_valid (fetch_qs_wr_valid),
      .fetch_ts_wr_valid (fetch_ts_wr_valid),
      .fetch_wr_slot     (fetch_wr_slot),
      .fetch_wr_beat     (fetch_wr_beat),
      .fetch_wr_data     (fetch_wr_data),
      .fetch_wr_error    (fetch_wr_error),
      .fetch_wr_last     (fetch_wr_last),
      .eng_rdma_req_valid(eng_rdma_req_valid),
      .rdma_req_ready    (rdma_req_ready),
      .eng_rdma_req_addr (eng_rdma_req_addr),
      .eng_rdma_req_len  (eng_rdma_req_len),
      .rdma_rsp_valid    (rdma_rsp_valid),
      .eng_rdma_rsp_ready(eng_rdma_rsp_ready),
      .rdma_rsp_data     (rdma_rsp_data),
      .rdma_rsp_bytes    (rdma_rsp_bytes),
      .rdma_rsp_last     (rdma_rsp_last),
      .rdma_rsp_error    (rdma_rsp_error)
  );

  // tags with a read in flight, so the writer holds their release
  reg [31:0] lane_tag_reads_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_tag_reads_q <= 32'd0;
    end else begin
      lane_tag_reads_q <= (ctx_reads_q[0] ? 32'd1 << ctx_tags[4:0] : 32'd0) |
          (ctx_reads_q[1] ? 32'd1 << ctx_tags[9:5] : 32'd0);
    end
  end

  assign lane_tag_reads = lane_tag_reads_q;

  // local table, both contexts
  wire [TBL_ROW_AW-1:0] tbl_rsp_row_index = tbl_rsp_index_q[TBL_ROW_AW-1:0] - 1'b1;

  cln_ram_1r1w #(
      .DATA_W(ROW_W),
      .DEPTH (1 << TBL_AW),
      .ADDR_W(TBL_AW)
  ) u_table (
      .clk(clk),
      .wr_en(tbl_rsp_row),
      .wr_addr({copy_ptr_q, tbl_rsp_row_index}),
      .wr_data(tbl_rsp_row_data),
      .rd_en(q_sym_valid || qs_sym_valid),
      .rd_addr(q_sym_valid ? {q_ptr_q, q_sym_data[TBL_ROW_AW-1:0]} : {qs_ptr_q, qs_sym_data[TBL_ROW_AW-1:0]}),
      .rd_data(tbl_rd_data)
  );

  // main outputs, shared by the main streams and the lead items of the start band
  assign lane_qrow_valid = q_lead_turn ? qs_avail : q_main_valid;
  assign lane_qrow_data  = q_lead_turn ? qs_out_entry[ROW_W-1:0] : q_out_entry[ROW_W-1:0];
  assign lane_qrow_error = q_lead_turn ? qs_out_entry[ROW_W] : q_out_entry[ROW_W] && q_out_valid;
  assign lane_tsym_valid = t_lead_turn ? ts_avail : t_main_valid;
  assign lane_tsym_data  = t_lead_turn ? ts_out_entry[4:0] : t_out_entry[4:0];
  assign lane_tsym_error = t_lead_turn ? ts_out_entry[5] : t_out_entry[5] && t_out_valid;

endmodule
