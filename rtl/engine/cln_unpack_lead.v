module cln_unpack_lead #(
    parameter NUM_CELLS = 64,
    parameter ROW_W     = 256
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [      1:0] ctx_held_q,
    input  wire [      1:0] ctx_presented_q,
    input  wire [      1:0] ctx_hdr_done_q,
    input  wire [      1:0] ctx_tbl_done_q,
    input  wire [      1:0] ctx_flush_q,
    input  wire [      1:0] ctx_q_done_q,
    input  wire [      1:0] ctx_t_done_q,
    input  wire [      1:0] ctx_qs_done_q,
    input  wire [      1:0] ctx_ts_done_q,
    input  wire [      1:0] ctx_qr_done_q,
    input  wire [      1:0] ctx_tr_done_q,
    input  wire [      1:0] ctx_qr_sent_q,
    input  wire [      1:0] ctx_tr_sent_q,
    input  wire [      1:0] ctx_q_reverse,
    input  wire [      1:0] ctx_ok,
    input  wire [      1:0] ctx_stopped,
    input  wire [    127:0] ctx_qaddrs,
    input  wire [    127:0] ctx_taddrs,
    input  wire [     31:0] ctx_qlens,
    input  wire [     31:0] ctx_tlens,
    input  wire [      3:0] ctx_q_widths,
    input  wire [      3:0] ctx_t_widths,
    input  wire [      3:0] ctx_q_offs,
    input  wire [      3:0] ctx_t_offs,
    input  wire [     13:0] ctx_qs_counts,
    input  wire [     13:0] ctx_ts_counts,
    input  wire [     13:0] ctx_qs_totals,
    input  wire [     13:0] ctx_ts_totals,
    input  wire             rewind,
    input  wire             run_ctx,
    input  wire             head_ptr_q,
    input  wire             q_ptr_q,
    input  wire             t_ptr_q,
    input  wire             q_sym_want,
    input  wire             q_credit,
    output reg              qr_ptr_q,
    output reg              tr_ptr_q,
    output reg              qs_ptr_q,
    output reg              ts_ptr_q,
    output wire             qr_pass,
    output wire             tr_pass,
    output wire             qs_pass,
    output wire             ts_pass,
    output wire             qs_req_valid,
    input  wire             qs_req_take,
    output wire [     63:0] qs_req_addr,
    output wire [      6:0] qs_req_len,
    output wire             qs_win_slot,
    output wire             ts_req_valid,
    input  wire             ts_req_take,
    output wire [     63:0] ts_req_addr,
    output wire [      6:0] ts_req_len,
    output wire             ts_win_slot,
    input  wire             fetch_qs_wr_valid,
    input  wire             fetch_ts_wr_valid,
    input  wire             fetch_wr_slot,
    input  wire [      1:0] fetch_wr_beat,
    input  wire [    255:0] fetch_wr_data,
    input  wire             fetch_wr_error,
    input  wire             fetch_wr_last,
    output wire             qs_sym_valid,
    output wire [      4:0] qs_sym_data,
    input  wire [ROW_W-1:0] tbl_rd_data,
    input  wire             band_qrow_ready,
    input  wire             band_tsym_ready,
    output wire             q_lead_turn,
    output wire             t_lead_turn,
    output wire             qs_avail,
    output wire             ts_avail,
    output wire [  ROW_W:0] qs_out_entry,
    output wire [      5:0] ts_out_entry,
    output wire             lane_qstart_valid,
    input  wire             band_qstart_ready,
    output wire [ROW_W-1:0] lane_qstart_data,
    output wire             lane_qstart_error,
    output wire             lane_tstart_valid,
    input  wire             band_tstart_ready,
    output wire [      4:0] lane_tstart_data,
    output wire             lane_tstart_error
);

  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam ROW_DEPTH = 2;
  localparam ROW_COUNT_W = 2;
  localparam [OUT_COUNT_W-1:0] OUT_FULL = OUT_DEPTH;
  localparam [ROW_COUNT_W:0] ROW_FULL = ROW_DEPTH;

  // context fields, one entry per context
  wire [63:0] ctx_qaddr[0:1];
  wire [63:0] ctx_taddr[0:1];
  wire [15:0] ctx_qlen[0:1];
  wire [15:0] ctx_tlen[0:1];
  wire [1:0] ctx_q_width[0:1];
  wire [1:0] ctx_t_width[0:1];
  wire [1:0] ctx_q_off[0:1];
  wire [1:0] ctx_t_off[0:1];
  wire [6:0] ctx_qs_count[0:1];
  wire [6:0] ctx_ts_count[0:1];
  wire [6:0] ctx_qs_total[0:1];
  wire [6:0] ctx_ts_total[0:1];

  assign ctx_qaddr[0]    = ctx_qaddrs[63:0];
  assign ctx_qaddr[1]    = ctx_qaddrs[127:64];
  assign ctx_taddr[0]    = ctx_taddrs[63:0];
  assign ctx_taddr[1]    = ctx_taddrs[127:64];
  assign ctx_qlen[0]     = ctx_qlens[15:0];
  assign ctx_qlen[1]     = ctx_qlens[31:16];
  assign ctx_tlen[0]     = ctx_tlens[15:0];
  assign ctx_tlen[1]     = ctx_tlens[31:16];
  assign ctx_q_width[0]  = ctx_q_widths[1:0];
  assign ctx_q_width[1]  = ctx_q_widths[3:2];
  assign ctx_t_width[0]  = ctx_t_widths[1:0];
  assign ctx_t_width[1]  = ctx_t_widths[3:2];
  assign ctx_q_off[0]    = ctx_q_offs[1:0];
  assign ctx_q_off[1]    = ctx_q_offs[3:2];
  assign ctx_t_off[0]    = ctx_t_offs[1:0];
  assign ctx_t_off[1]    = ctx_t_offs[3:2];
  assign ctx_qs_count[0] = ctx_qs_counts[6:0];
  assign ctx_qs_count[1] = ctx_qs_counts[13:7];
  assign ctx_ts_count[0] = ctx_ts_counts[6:0];
  assign ctx_ts_count[1] = ctx_ts_counts[13:7];
  assign ctx_qs_total[0] = ctx_qs_totals[6:0];
  assign ctx_qs_total[1] = ctx_qs_totals[13:7];
  assign ctx_ts_total[0] = ctx_ts_totals[6:0];
  assign ctx_ts_total[1] = ctx_ts_totals[13:7];

  // start band reads, issued in binding order as soon as a job's header is known
  reg  qr_run_q;
  reg  tr_run_q;
  wire qr_ctx_ready = ctx_held_q[qr_ptr_q] && ctx_hdr_done_q[qr_ptr_q] && !ctx_qr_done_q[qr_ptr_q];
  wire tr_ctx_ready = ctx_held_q[tr_ptr_q] && ctx_hdr_done_q[tr_ptr_q] && !ctx_tr_done_q[tr_ptr_q];
  wire qr_end = ctx_flush_q[qr_ptr_q] || ctx_stopped[qr_ptr_q];
  wire tr_end = ctx_flush_q[tr_ptr_q] || ctx_stopped[tr_ptr_q];
  wire qr_ok = ctx_ok[qr_ptr_q] && !qr_end && ctx_qs_count[qr_ptr_q] != 7'd0;
  wire tr_ok = ctx_ok[tr_ptr_q] && !tr_end && ctx_ts_count[tr_ptr_q] != 7'd0;
  wire qr_load = !qr_run_q && qr_ctx_ready && qr_ok;
  wire tr_load = !tr_run_q && tr_ctx_ready && tr_ok;
  wire qr_skip = !qr_run_q && qr_ctx_ready && !qr_ok;
  wire tr_skip = !tr_run_q && tr_ctx_ready && !tr_ok;
  // a read not yet issued is withdrawn when its job is handed back or stopped
  wire qr_drop = qr_run_q && qr_end;
  wire tr_drop = tr_run_q && tr_end;

  assign qr_pass = qs_req_take || qr_skip || qr_drop;
  assign tr_pass = ts_req_take || tr_skip || tr_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_ptr_q <= 1'b0;
      qr_run_q <= 1'b0;
      tr_ptr_q <= 1'b0;
      tr_run_q <= 1'b0;
    end else begin
      if (qr_load) begin
        qr_run_q <= 1'b1;
      end else if (qs_req_take || qr_drop) begin
        qr_run_q <= 1'b0;
      end
      if (qr_pass) begin
        qr_ptr_q <= !qr_ptr_q;
      end
      if (tr_load) begin
        tr_run_q <= 1'b1;
      end else if (ts_req_take || tr_drop) begin
        tr_run_q <= 1'b0;
      end
      if (tr_pass) begin
        tr_ptr_q <= !tr_ptr_q;
      end
    end
  end

  // start band streams, one job at a time in binding order, draining the read of a dropped job
  reg [6:0] qs_left_q;
  reg [6:0] ts_left_q;
  reg [6:0] qs_lead_q;
  reg [6:0] ts_lead_q;
  reg qs_run_q;
  reg ts_run_q;
  reg qs_cut_q;
  reg ts_cut_q;
  wire qs_unit_done;
  wire ts_unit_done;
  wire ts_sym_valid;
  reg qs_tbl_valid_q;
  reg qs_tbl_error_q;
  wire [ROW_COUNT_W-1:0] qs_out_count;
  wire [OUT_COUNT_W-1:0] ts_out_count;
  wire qs_take;
  wire ts_take;
  wire qs_drop = ctx_flush_q[qs_ptr_q] || qs_cut_q;
  wire ts_drop = ctx_flush_q[ts_ptr_q] || ts_cut_q;
  wire qs_lead = qs_run_q && qs_left_q <= qs_lead_q;
  wire ts_lead = ts_run_q && ts_left_q <= ts_lead_q;
  // a rewind of the job drops the lead items it has not taken
  wire qs_cut = rewind && qs_run_q && qs_ptr_q == run_ctx;
  wire ts_cut = rewind && ts_run_q && ts_ptr_q == run_ctx;
  wire qs_ctx_ready = ctx_held_q[qs_ptr_q] && ctx_qr_done_q[qs_ptr_q] && !ctx_qs_done_q[qs_ptr_q];
  wire ts_ctx_ready = ctx_held_q[ts_ptr_q] && ctx_tr_done_q[ts_ptr_q] && !ctx_ts_done_q[ts_ptr_q];
  wire qs_ok = ctx_qr_sent_q[qs_ptr_q];
  wire ts_ok = ctx_tr_sent_q[ts_ptr_q];
  wire qs_load = !qs_run_q && qs_ctx_ready && qs_ok;
  wire ts_load = !ts_run_q && ts_ctx_ready && ts_ok;
  wire qs_skip = !qs_run_q && qs_ctx_ready && !qs_ok;
  wire ts_skip = !ts_run_q && ts_ctx_ready && !ts_ok;
  wire qs_drained = qs_drop && qs_unit_done && !qs_sym_valid && !qs_tbl_valid_q &&
      qs_out_count == {ROW_COUNT_W{1'b0}};
  wire ts_drained = ts_drop && ts_unit_done && !ts_sym_valid && ts_out_count == {OUT_COUNT_W{1'b0}};
  wire qs_finish = qs_run_q && ((qs_take && qs_left_q == 7'd1) || qs_drained);
  wire ts_finish = ts_run_q && ((ts_take && ts_left_q == 7'd1) || ts_drained);

  assign qs_pass = qs_finish || qs_skip;
  assign ts_pass = ts_finish || ts_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qs_ptr_q  <= 1'b0;
      qs_run_q  <= 1'b0;
      qs_left_q <= 7'd0;
      qs_lead_q <= 7'd0;
      qs_cut_q  <= 1'b0;
    end else begin
      if (qs_load) begin
        qs_run_q  <= 1'b1;
        qs_left_q <= ctx_qs_total[qs_ptr_q];
        qs_lead_q <= ctx_qs_total[qs_ptr_q] - ctx_qs_count[qs_ptr_q];
      end
      if (qs_pass) begin
        qs_cut_q <= 1'b0;
      end else if (qs_cut) begin
        qs_cut_q <= 1'b1;
      end
      if (qs_take) begin
        qs_left_q <= qs_left_q - 1'b1;
      end
      if (qs_finish) begin
        qs_run_q <= 1'b0;
      end
      if (qs_pass) begin
        qs_ptr_q <= !qs_ptr_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_ptr_q  <= 1'b0;
      ts_run_q  <= 1'b0;
      ts_left_q <= 7'd0;
      ts_lead_q <= 7'd0;
      ts_cut_q  <= 1'b0;
    end else begin
      if (ts_load) begin
        ts_run_q  <= 1'b1;
        ts_left_q <= ctx_ts_total[ts_ptr_q];
        ts_lead_q <= ctx_ts_total[ts_ptr_q] - ctx_ts_count[ts_ptr_q];
      end
      if (ts_pass) begin
        ts_cut_q <= 1'b0;
      end else if (ts_cut) begin
        ts_cut_q <= 1'b1;
      end
      if (ts_take) begin
        ts_left_q <= ts_left_q - 1'b1;
      end
      if (ts_finish) begin
        ts_run_q <= 1'b0;
      end
      if (ts_pass) begin
        ts_ptr_q <= !ts_ptr_q;
      end
    end
  end

  // the main streams of an older job keep the main outputs until they have sent or dropped its items, and
  // otherwise the lead items of the start band job go first
  wire q_older = q_ptr_q != qs_ptr_q && q_ptr_q == head_ptr_q && ctx_held_q[q_ptr_q] &&
      !ctx_q_done_q[q_ptr_q] && !ctx_flush_q[q_ptr_q];
  wire t_older = t_ptr_q != ts_ptr_q && t_ptr_q == head_ptr_q && ctx_held_q[t_ptr_q] &&
      !ctx_t_done_q[t_ptr_q] && !ctx_flush_q[t_ptr_q];
  wire qs_out_valid;
  wire ts_out_valid;

  assign q_lead_turn = qs_lead && !q_older;
  assign t_lead_turn = ts_lead && !t_older;
  assign qs_avail = qs_out_valid && !qs_drop && ctx_presented_q[qs_ptr_q];
  assign ts_avail = ts_out_valid && !ts_drop && ctx_presented_q[ts_ptr_q];

  assign qs_take = qs_avail && ((qs_run_q && !qs_lead && band_qstart_ready) || (q_lead_turn && band_qrow_ready));
  assign ts_take = ts_avail && ((ts_run_q && !ts_lead && band_tstart_ready) || (t_lead_turn && band_tsym_ready));

  /* verilator lint_off UNUSEDSIGNAL */
  // the main stream has the table port first, and the target needs no table
  wire qs_sym_want;
  wire ts_sym_want;
  /* verilator lint_on UNUSEDSIGNAL */
  // the start band reads the table once it is copied, in cycles the main stream leaves free, and a row
  // leaving its queue makes room in the same cycle
  wire qs_out_pop;
  wire qs_credit = {1'b0, qs_out_count} + {2'b00, qs_sym_valid} + {2'b00, qs_tbl_valid_q} <
      ROW_FULL + {2'b00, qs_out_pop} && ctx_tbl_done_q[qs_ptr_q] && !(q_sym_want && q_credit);
  wire ts_credit = {1'b0, ts_out_count} + {3'b000, ts_sym_valid} < {1'b0, OUT_FULL};

  // start band units
  wire qs_sym_error;
  wire [4:0] ts_sym_data;
  wire ts_sym_error;

  cln_unpack_start #(
      .NUM_CELLS(NUM_CELLS)
  ) u_qstart (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_load      (qr_load),
      .read_addr      (ctx_qaddr[qr_ptr_q]),
      .read_len       (ctx_qlen[qr_ptr_q]),
      .read_count     (ctx_qs_total[qr_ptr_q]),
      .read_off       (ctx_q_off[qr_ptr_q]),
      .read_width     (ctx_q_width[qr_ptr_q]),
      .read_reverse   (ctx_q_reverse[qr_ptr_q]),
      .read_drop      (qr_drop),
      .start_req_valid(qs_req_valid),
      .start_req_take (qs_req_take),
      .start_req_addr (qs_req_addr),
      .start_req_len  (qs_req_len),
      .start_win_slot (qs_win_slot),
      .job_load       (qs_load),
      .job_len        (ctx_qlen[qs_ptr_q]),
      .job_count      (ctx_qs_total[qs_ptr_q]),
      .job_off        (ctx_q_off[qs_ptr_q]),
      .job_width      (ctx_q_width[qs_ptr_q]),
      .job_reverse    (ctx_q_reverse[qs_ptr_q]),
      .job_drop       (qs_drop && qs_run_q),
      .fetch_wr_valid (fetch_qs_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot),
      .fetch_wr_beat  (fetch_wr_beat),
      .fetch_wr_data  (fetch_wr_data),
      .fetch_wr_error (fetch_wr_error),
      .fetch_wr_last  (fetch_wr_last),
      .sym_credit     (qs_credit),
      .start_sym_want (qs_sym_want),
      .start_sym_valid(qs_sym_valid),
      .start_sym_data (qs_sym_data),
      .start_sym_error(qs_sym_error),
      .start_done     (qs_unit_done)
  );

  cln_unpack_start #(
      .NUM_CELLS(NUM_CELLS)
  ) u_tstart (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_load      (tr_load),
      .read_addr      (ctx_taddr[tr_ptr_q]),
      .read_len       (ctx_tlen[tr_ptr_q]),
      .read_count     (ctx_ts_total[tr_ptr_q]),
      .read_off       (ctx_t_off[tr_ptr_q]),
      .read_width     (ctx_t_width[tr_ptr_q]),
      .read_reverse   (1'b0),
      .read_drop      (tr_drop),
      .start_req_valid(ts_req_valid),
      .start_req_take (ts_req_take),
      .start_req_addr (ts_req_addr),
      .start_req_len  (ts_req_len),
      .start_win_slot (ts_win_slot),
      .job_load       (ts_load),
      .job_len        (ctx_tlen[ts_ptr_q]),
      .job_count      (ctx_ts_total[ts_ptr_q]),
      .job_off        (ctx_t_off[ts_ptr_q]),
      .job_width      (ctx_t_width[ts_ptr_q]),
      .job_reverse    (1'b0),
      .job_drop       (ts_drop && ts_run_q),
      .fetch_wr_valid (fetch_ts_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot),
      .fetch_wr_beat  (fetch_wr_beat),
      .fetch_wr_data  (fetch_wr_data),
      .fetch_wr_error (fetch_wr_error),
      .fetch_wr_last  (fetch_wr_last),
      .sym_credit     (ts_credit),
      .start_sym_want (ts_sym_want),
      .start_sym_valid(ts_sym_valid),
      .start_sym_data (ts_sym_data),
      .start_sym_error(ts_sym_error),
      .start_done     (ts_unit_done)
  );

  // query-profile rows of the start band
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qs_tbl_valid_q <= 1'b0;
    end else begin
      qs_tbl_valid_q <= qs_sym_valid;
    end
  end

  always @(posedge clk) begin
    if (qs_sym_valid) begin
      qs_tbl_error_q <= qs_sym_error;
    end
  end

  // start band buffers
  /* verilator lint_off UNUSEDSIGNAL */
  wire qs_in_ready;
  wire ts_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // a row goes out straight from the table while the queue is empty, and is queued only if not taken
  wire qs_row_valid;
  wire [ROW_W:0] qs_row_entry;
  wire qs_out_ready = qs_take || qs_drop;
  wire qs_row_bypass = qs_tbl_valid_q && !qs_row_valid;

  assign qs_out_valid = qs_row_valid || qs_tbl_valid_q;
  assign qs_out_entry = qs_row_valid ? qs_row_entry : {qs_tbl_error_q, tbl_rd_data};
  assign qs_out_pop   = qs_out_valid && qs_out_ready;

  cln_fifo #(
      .DATA_W(ROW_W + 1),
      .DEPTH (ROW_DEPTH)
  ) u_qsout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (qs_tbl_valid_q && !(qs_row_bypass && qs_out_ready)),
      .in_ready (qs_in_ready),
      .in_data  ({qs_tbl_error_q, tbl_rd_data}),
      .out_valid(qs_row_valid),
      .out_ready(qs_out_ready),
      .out_data (qs_row_entry),
      .count    (qs_out_count)
  );

  cln_fifo #(
      .DATA_W(6),
      .DEPTH (OUT_DEPTH)
  ) u_tsout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ts_sym_valid),
      .in_ready (ts_in_ready),
      .in_data  ({ts_sym_error, ts_sym_data}),
      .out_valid(ts_out_valid),
      .out_ready(ts_take || ts_drop),
      .out_data (ts_out_entry),
      .count    (ts_out_count)
  );

  assign lane_qstart_valid = qs_avail && qs_run_q && !qs_lead;
  assign lane_qstart_data  = qs_out_entry[ROW_W-1:0];
  assign lane_qstart_error = qs_out_entry[ROW_W];
  assign lane_tstart_valid = ts_avail && ts_run_q && !ts_lead;
  assign lane_tstart_data  = ts_out_entry[4:0];
  assign lane_tstart_error = ts_out_entry[5];

endmodule
