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
    output wire [    111:0] lane_job_header,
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
  localparam HDR_W = CLN_PROF_SMAX_ALL_LSB + CLN_SUB_W;
  localparam RSP_W = (ROW_W > HDR_W) ? ROW_W : HDR_W;
  localparam TBL_ROW_AW = CLN_HAS_PROTEIN ? 5 : 3;
  localparam TBL_AW = TBL_ROW_AW + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam IDX_W = 6;
  localparam FIELD_W = 17;
  localparam HAS_PROTEIN = CLN_HAS_PROTEIN != 0;
  localparam HAS_TRACEBACK = CLN_HAS_TRACEBACK != 0;
  localparam HAS_ADAPTIVE = CLN_HAS_ADAPTIVE != 0;
  localparam HAS_REWIND = REWIND != 0;
  localparam [IDX_W-1:0] HDR_ROW = CLN_PROF_HDR_ROW;
  localparam [IDX_W-1:0] TBL_READS_PROT = CLN_PROT_SYMS + 1;
  localparam [IDX_W-1:0] TBL_READS_DNA = CLN_DNA_SYMS + 1;
  localparam [OUT_COUNT_W-1:0] OUT_FULL = OUT_DEPTH;
  localparam [1:0] WIDTH_TWO = 2'd0;
  localparam [1:0] WIDTH_FOUR = 2'd1;
  localparam [1:0] WIDTH_BYTE = 2'd2;
  localparam [15:0] LEFT_ONE = 16'd1;
  localparam [16:0] TILE_SPAN = CLN_TILE_STEPS + 1;
  localparam [2:0] SETUP_START = 3'b000;
  localparam [2:0] SETUP_INIT = 3'b011;
  localparam [6:0] CELLS_CNT = NUM_CELLS;
  localparam [6:0] LEAD = 7'd8;

  // job contexts
  reg [1:0] ctx_held_q;
  reg [1:0] ctx_presented_q;
  reg [1:0] ctx_hdr_done_q;
  reg [1:0] ctx_tbl_done_q;
  reg [1:0] ctx_flush_q;
  reg [1:0] ctx_q_done_q;
  reg [1:0] ctx_t_done_q;
  reg [2:0] ctx_setup_q[0:1];
  reg [4:0] ctx_tag_q[0:1];
  reg [1:0] ctx_mode_q[0:1];
  reg [1:0] ctx_protein_q;
  reg [1:0] ctx_cigar_q;
  reg [1:0] ctx_qrc_q;
  reg [1:0] ctx_qenc_q;
  reg [1:0] ctx_tenc_q;
  reg [1:0] ctx_qoff_q[0:1];
  reg [1:0] ctx_toff_q[0:1];
  reg [63:0] ctx_qaddr_q[0:1];
  reg [63:0] ctx_taddr_q[0:1];
  reg [15:0] ctx_qlen_q[0:1];
  reg [15:0] ctx_tlen_q[0:1];
  reg [2:0] ctx_slot_q[0:1];
  reg [1:0] ctx_copy_q;
  reg [HDR_W-1:0] ctx_header_q[0:1];
  reg [FIELD_W-1:0] ctx_q_field_q[0:1];
  reg [FIELD_W-1:0] ctx_t_field_q[0:1];
  reg [FIELD_W-1:0] ctx_q_byte_q[0:1];
  reg [FIELD_W-1:0] ctx_t_byte_q[0:1];
  reg [15:0] ctx_q_first_q[0:1];
  reg [15:0] ctx_t_first_q[0:1];
  reg [15:0] ctx_q_count_q[0:1];
  reg [15:0] ctx_t_count_q[0:1];
  reg [FIELD_W-1:0] ctx_q_first_field_q[0:1];
  reg [FIELD_W-1:0] ctx_t_first_field_q[0:1];
  reg [FIELD_W-1:0] ctx_q_first_byte_q[0:1];
  reg [FIELD_W-1:0] ctx_t_first_byte_q[0:1];
  reg [1:0] ctx_tiled_q;
  reg [1:0] ctx_kill_q;
  reg [1:0] ctx_stop_q;
  reg [1:0] ctx_qs_done_q;
  reg [1:0] ctx_ts_done_q;
  reg [1:0] ctx_qr_done_q;
  reg [1:0] ctx_tr_done_q;
  reg [1:0] ctx_qr_sent_q;
  reg [1:0] ctx_tr_sent_q;

  reg [RSP_W-1:0] tbl_rsp_data_q;

  reg accept_ptr_q;
  reg head_ptr_q;
  reg present_ptr_q;
  reg copy_ptr_q;
  reg q_ptr_q;
  reg t_ptr_q;

  wire [1:0] ctx_q_width[0:1];
  wire [1:0] ctx_t_width[0:1];
  wire [1:0] ctx_q_off[0:1];
  wire [1:0] ctx_t_off[0:1];
  wire [1:0] ctx_q_reverse;
  wire [1:0] ctx_ok;
  wire [1:0] ctx_known;
  wire [1:0] ctx_go;
  wire [1:0] ctx_wait;
  wire [1:0] ctx_init;
  wire [1:0] ctx_settled;
  wire [1:0] ctx_stopped;
  wire [6:0] ctx_qs_count[0:1];
  wire [6:0] ctx_ts_count[0:1];
  wire [6:0] ctx_qs_total[0:1];
  wire [6:0] ctx_ts_total[0:1];

  wire job_accept = disp_job_valid && eng_job_ready;
  wire rewind = band_rewind_valid && lane_rewind_ready;
  wire run_ctx = head_ptr_q;
  wire job_present = lane_job_valid && band_job_ready;
  wire head_retire;
  wire q_pass;
  wire t_pass;
  wire flush_ctx;
  wire flush_open;
  wire tbl_rsp_last;
  reg q_ptr_next;
  reg t_ptr_next;
  reg q_run_q;
  reg t_run_q;
  reg [15:0] q_left_q;
  reg [15:0] t_left_q;
  wire q_take;
  wire t_take;
  reg qs_ptr_q;
  reg ts_ptr_q;
  reg qr_ptr_q;
  reg tr_ptr_q;
  wire qs_pass;
  wire ts_pass;
  wire qr_pass;
  wire tr_pass;
  wire qs_req_take;
  wire ts_req_take;

  // the start band goes to the band on its own streams, and the next few items follow it on the main
  // streams, so a job can start while the streams still drop the items of a stopped job
  wire [5:0] hdr_center = tbl_rsp_data_q[CLN_PROF_WIDTH_LSB+1+:6];
  wire [6:0] hdr_rows_lead = CELLS_CNT - {1'b0, hdr_center} + LEAD;
  wire [6:0] hdr_syms_lead = {1'b0, hdr_center} + 7'd1 + LEAD;

  // a park hands back the band's next job first, then the jobs the band has not taken, oldest first
  wire present_kill = ctx_kill_q[present_ptr_q];
  wire lane_back = (disp_park || present_kill) && !band_back && ctx_held_q[present_ptr_q] &&
      !ctx_presented_q[present_ptr_q];
  wire band_back_held = band_back && ctx_held_q[!present_ptr_q] && ctx_presented_q[!present_ptr_q];

  assign eng_handback_valid = band_back || lane_back;
  assign eng_handback_tag   = band_back ? band_back_tag : ctx_tag_q[present_ptr_q];

  // table copy
  reg [IDX_W-1:0] tbl_req_index_q;
  reg [IDX_W-1:0] tbl_rsp_index_q;
  reg tbl_rsp_valid_q;

  wire [IDX_W-1:0] tbl_reads = (ctx_protein_q[copy_ptr_q] && HAS_PROTEIN) ? TBL_READS_PROT : TBL_READS_DNA;
  wire tbl_active = ctx_held_q[copy_ptr_q] && !ctx_tbl_done_q[copy_ptr_q];
  wire tbl_req_take = eng_tbl_req_valid && prof_tbl_req_ready;
  wire tbl_rsp_header = tbl_rsp_valid_q && tbl_rsp_index_q == {IDX_W{1'b0}};
  wire tbl_rsp_row = tbl_rsp_valid_q && tbl_rsp_index_q != {IDX_W{1'b0}};
  wire [TBL_ROW_AW-1:0] tbl_rsp_row_index = tbl_rsp_index_q[TBL_ROW_AW-1:0] - 1'b1;


  // a flushed or handed-back job only drains its reads, so it no longer counts as held
  assign eng_job_ready = !ctx_held_q[accept_ptr_q];
  assign lane_busy     = |(ctx_held_q & ~ctx_flush_q);

  genvar ctx;
  generate
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin : g_ctx
      localparam THIS_CTX = ctx != 0;

      wire accept_this = job_accept && accept_ptr_q == THIS_CTX;
      wire adaptive = ctx_header_q[ctx][CLN_PROF_FLAGS_LSB+CLN_PROF_FLAG_ADAPTIVE];
      wire unsupported = (ctx_protein_q[ctx] && !HAS_PROTEIN) || (ctx_cigar_q[ctx] && !HAS_TRACEBACK) ||
                         (adaptive && !HAS_ADAPTIVE);
      wire [1:0] q_shift = WIDTH_BYTE - ctx_q_width[ctx];
      wire [1:0] t_shift = WIDTH_BYTE - ctx_t_width[ctx];

      assign ctx_q_width[ctx] = ctx_protein_q[ctx] ? WIDTH_BYTE : ctx_qenc_q[ctx] ? WIDTH_FOUR : WIDTH_TWO;
      assign ctx_t_width[ctx] = ctx_protein_q[ctx] ? WIDTH_BYTE : ctx_tenc_q[ctx] ? WIDTH_FOUR : WIDTH_TWO;
      assign ctx_q_off[ctx] = ctx_protein_q[ctx] ? 2'd0 :
                              ctx_qenc_q[ctx] ? {1'b0, ctx_qoff_q[ctx][0]} : ctx_qoff_q[ctx];
      assign ctx_t_off[ctx] = ctx_protein_q[ctx] ? 2'd0 :
                              ctx_tenc_q[ctx] ? {1'b0, ctx_toff_q[ctx][0]} : ctx_toff_q[ctx];
      assign ctx_q_reverse[ctx] = ctx_qrc_q[ctx] && !ctx_protein_q[ctx];
      assign ctx_ok[ctx] = ctx_hdr_done_q[ctx] && !unsupported;
      assign ctx_known[ctx] = ctx_held_q[ctx] && ctx_hdr_done_q[ctx] && ctx_setup_q[ctx][2];
      assign ctx_go[ctx] = ctx_known[ctx] && ctx_ok[ctx] && !ctx_flush_q[ctx] && !ctx_stopped[ctx];
      assign ctx_wait[ctx] = ctx_held_q[ctx] && !ctx_known[ctx];
      assign ctx_settled[ctx] = ctx_setup_q[ctx][2];

      // start band counts, as the band takes them
      wire [5:0] center = ctx_header_q[ctx][CLN_PROF_WIDTH_LSB+1+:6];
      wire [6:0] rows_room = CELLS_CNT - {1'b0, center};
      wire [6:0] syms_room = {1'b0, center} + 7'd1;
      wire header_this = tbl_rsp_header && copy_ptr_q == THIS_CTX;

      assign ctx_qs_count[ctx] = (ctx_qlen_q[ctx] < {9'd0, rows_room}) ? ctx_qlen_q[ctx][6:0] : rows_room;
      assign ctx_ts_count[ctx] = (ctx_tlen_q[ctx] < {9'd0, syms_room}) ? ctx_tlen_q[ctx][6:0] : syms_room;
      assign ctx_qs_total[ctx] = (ctx_qlen_q[ctx] < {9'd0, rows_room + LEAD}) ? ctx_qlen_q[ctx][6:0] :
          rows_room + LEAD;
      assign ctx_ts_total[ctx] = (ctx_tlen_q[ctx] < {9'd0, syms_room + LEAD}) ? ctx_tlen_q[ctx][6:0] :
          syms_room + LEAD;

      // the fetch takes one context per cycle, so context 0 waits while context 1 starts
      wire init_due = ctx_setup_q[ctx] == SETUP_INIT;
      wire init_wait = !THIS_CTX && ctx_setup_q[1] == SETUP_INIT;
      assign ctx_init[ctx] = init_due && !init_wait;

      // a rewind restarts the running job and puts the job behind it back to the first item not taken
      wire rewind_run = rewind && run_ctx == THIS_CTX;
      wire rewind_other = rewind && run_ctx != THIS_CTX && ctx_held_q[ctx];
      wire q_taken_save = rewind_other && q_ptr_q == THIS_CTX && q_run_q;
      wire t_taken_save = rewind_other && t_ptr_q == THIS_CTX && t_run_q;

      // descriptor
      always @(posedge clk) begin
        if (accept_this) begin
          ctx_tag_q[ctx]     <= disp_job_tag;
          ctx_mode_q[ctx]    <= disp_job_mode;
          ctx_protein_q[ctx] <= disp_job_protein;
          ctx_cigar_q[ctx]   <= disp_job_cigar;
          ctx_qrc_q[ctx]     <= disp_job_qrc;
          ctx_qenc_q[ctx]    <= disp_job_qenc;
          ctx_tenc_q[ctx]    <= disp_job_tenc;
          ctx_qoff_q[ctx]    <= disp_job_qoff;
          ctx_toff_q[ctx]    <= disp_job_toff;
          ctx_qaddr_q[ctx]   <= disp_job_qaddr;
          ctx_taddr_q[ctx]   <= disp_job_taddr;
          ctx_qlen_q[ctx]    <= disp_job_qlen;
          ctx_tlen_q[ctx]    <= disp_job_tlen;
          ctx_slot_q[ctx]    <= disp_job_slot;
          ctx_copy_q[ctx]    <= disp_job_copy;
        end
        if (tbl_rsp_header && copy_ptr_q == THIS_CTX) begin
          ctx_header_q[ctx] <= tbl_rsp_data_q[HDR_W-1:0];
        end
      end

      // first items of the streams, which follow the start band
      always @(posedge clk) begin
        if (accept_this) begin
          ctx_q_first_q[ctx] <= 16'd0;
          ctx_t_first_q[ctx] <= 16'd0;
        end else begin
          if (header_this) begin
            ctx_q_first_q[ctx] <= (ctx_qlen_q[ctx] < {9'd0, hdr_rows_lead}) ? ctx_qlen_q[ctx] :
                {9'd0, hdr_rows_lead};
            ctx_t_first_q[ctx] <= (ctx_tlen_q[ctx] < {9'd0, hdr_syms_lead}) ? ctx_tlen_q[ctx] :
                {9'd0, hdr_syms_lead};
          end
          if (rewind_run) begin
            ctx_q_first_q[ctx] <= band_rewind_qrow;
            ctx_t_first_q[ctx] <= band_rewind_tsym;
          end
          if (q_taken_save) begin
            ctx_q_first_q[ctx] <= ctx_qlen_q[ctx] - q_left_q + {15'd0, q_take};
          end
          if (t_taken_save) begin
            ctx_t_first_q[ctx] <= ctx_tlen_q[ctx] - t_left_q + {15'd0, t_take};
          end
        end
      end

      // first and last field and byte of each stream, two stages
      always @(posedge clk) begin
        ctx_q_field_q[ctx] <= {15'd0, ctx_q_off[ctx]} + {1'b0, ctx_qlen_q[ctx]} - 1'b1;
        ctx_t_field_q[ctx] <= {15'd0, ctx_t_off[ctx]} + {1'b0, ctx_tlen_q[ctx]} - 1'b1;
        ctx_q_first_field_q[ctx] <= ctx_q_reverse[ctx] ?
            {15'd0, ctx_q_off[ctx]} + {1'b0, ctx_qlen_q[ctx]} - {1'b0, ctx_q_first_q[ctx]} - 1'b1 :
            {15'd0, ctx_q_off[ctx]} + {1'b0, ctx_q_first_q[ctx]};
        ctx_t_first_field_q[ctx] <= {15'd0, ctx_t_off[ctx]} + {1'b0, ctx_t_first_q[ctx]};
        ctx_q_count_q[ctx] <= ctx_qlen_q[ctx] - ctx_q_first_q[ctx];
        ctx_t_count_q[ctx] <= ctx_tlen_q[ctx] - ctx_t_first_q[ctx];
        ctx_tiled_q[ctx] <= ctx_cigar_q[ctx] && HAS_TRACEBACK && HAS_REWIND &&
            {1'b0, ctx_qlen_q[ctx]} + {1'b0, ctx_tlen_q[ctx]} > TILE_SPAN;
        ctx_q_byte_q[ctx] <= ctx_q_field_q[ctx] >> q_shift;
        ctx_t_byte_q[ctx] <= ctx_t_field_q[ctx] >> t_shift;
        ctx_q_first_byte_q[ctx] <= ctx_q_first_field_q[ctx] >> q_shift;
        ctx_t_first_byte_q[ctx] <= ctx_t_first_field_q[ctx] >> t_shift;
      end

      // kill mark of the job's tag, ignored in the cycle after a binding because it still holds the old tag
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_kill_q[ctx] <= 1'b0;
        end else begin
          ctx_kill_q[ctx] <= ctx_held_q[ctx] && !accept_this && eng_tag_kill[ctx_tag_q[ctx]];
        end
      end

      // a killed job, or one whose result has left the engine, issues no further read
      wire result_this = eng_res_valid && wr_res_ready && eng_res_tag == ctx_tag_q[ctx];

      assign ctx_stopped[ctx] = ctx_kill_q[ctx] || ctx_stop_q[ctx];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_stop_q[ctx] <= 1'b0;
        end else if (accept_this) begin
          ctx_stop_q[ctx] <= 1'b0;
        end else if (ctx_held_q[ctx] && (ctx_kill_q[ctx] || result_this)) begin
          ctx_stop_q[ctx] <= 1'b1;
        end
      end

      // life cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_held_q[ctx]      <= 1'b0;
          ctx_presented_q[ctx] <= 1'b0;
          ctx_hdr_done_q[ctx]  <= 1'b0;
          ctx_tbl_done_q[ctx]  <= 1'b0;
          ctx_flush_q[ctx]     <= 1'b0;
          ctx_q_done_q[ctx]    <= 1'b0;
          ctx_t_done_q[ctx]    <= 1'b0;
          ctx_setup_q[ctx]     <= 3'b111;
          ctx_qs_done_q[ctx]   <= 1'b0;
          ctx_ts_done_q[ctx]   <= 1'b0;
          ctx_qr_done_q[ctx]   <= 1'b0;
          ctx_tr_done_q[ctx]   <= 1'b0;
          ctx_qr_sent_q[ctx]   <= 1'b0;
          ctx_tr_sent_q[ctx]   <= 1'b0;
        end else if (accept_this) begin
          ctx_held_q[ctx]      <= 1'b1;
          ctx_presented_q[ctx] <= 1'b0;
          ctx_hdr_done_q[ctx]  <= 1'b0;
          ctx_tbl_done_q[ctx]  <= 1'b0;
          ctx_flush_q[ctx]     <= 1'b0;
          ctx_q_done_q[ctx]    <= 1'b0;
          ctx_t_done_q[ctx]    <= 1'b0;
          ctx_setup_q[ctx]     <= SETUP_START;
          ctx_qs_done_q[ctx]   <= 1'b0;
          ctx_ts_done_q[ctx]   <= 1'b0;
          ctx_qr_done_q[ctx]   <= 1'b0;
          ctx_tr_done_q[ctx]   <= 1'b0;
          ctx_qr_sent_q[ctx]   <= 1'b0;
          ctx_tr_sent_q[ctx]   <= 1'b0;
        end else begin
          if (rewind_run || rewind_other || header_this) begin
            ctx_setup_q[ctx] <= SETUP_START;
          end else if (!(init_due && init_wait)) begin
            ctx_setup_q[ctx] <= {ctx_setup_q[ctx][1:0], 1'b1};
          end
          if (head_retire && head_ptr_q == THIS_CTX) begin
            ctx_held_q[ctx] <= 1'b0;
          end
          if (job_present && present_ptr_q == THIS_CTX) begin
            ctx_presented_q[ctx] <= 1'b1;
          end
          if (tbl_rsp_header && copy_ptr_q == THIS_CTX) begin
            ctx_hdr_done_q[ctx] <= 1'b1;
          end
          if (tbl_rsp_last && copy_ptr_q == THIS_CTX) begin
            ctx_tbl_done_q[ctx] <= 1'b1;
          end
          if (band_flush && flush_open && flush_ctx == THIS_CTX) begin
            ctx_flush_q[ctx] <= 1'b1;
          end
          if (q_pass && q_ptr_q == THIS_CTX) begin
            ctx_q_done_q[ctx] <= 1'b1;
          end
          if (t_pass && t_ptr_q == THIS_CTX) begin
            ctx_t_done_q[ctx] <= 1'b1;
          end
          if (qs_pass && qs_ptr_q == THIS_CTX) begin
            ctx_qs_done_q[ctx] <= 1'b1;
          end
          if (ts_pass && ts_ptr_q == THIS_CTX) begin
            ctx_ts_done_q[ctx] <= 1'b1;
          end
          if (qr_pass && qr_ptr_q == THIS_CTX) begin
            ctx_qr_done_q[ctx] <= 1'b1;
          end
          if (tr_pass && tr_ptr_q == THIS_CTX) begin
            ctx_tr_done_q[ctx] <= 1'b1;
          end
          if (qs_req_take && qr_ptr_q == THIS_CTX) begin
            ctx_qr_sent_q[ctx] <= 1'b1;
          end
          if (ts_req_take && tr_ptr_q == THIS_CTX) begin
            ctx_tr_sent_q[ctx] <= 1'b1;
          end

          // hand-back, the streams drop what was fetched for the job
          if ((lane_back && present_ptr_q == THIS_CTX) || (band_back_held && present_ptr_q != THIS_CTX)) begin
            ctx_presented_q[ctx] <= 1'b1;
            ctx_flush_q[ctx]     <= 1'b1;
          end
          if (rewind_run) begin
            ctx_q_done_q[ctx] <= 1'b0;
            ctx_t_done_q[ctx] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // job order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q  <= 1'b0;
      head_ptr_q    <= 1'b0;
      present_ptr_q <= 1'b0;
    end else begin
      if (job_accept) begin
        accept_ptr_q <= !accept_ptr_q;
      end
      if (head_retire) begin
        head_ptr_q <= !head_ptr_q;
      end
      if (job_present || lane_back) begin
        present_ptr_q <= !present_ptr_q;
      end
    end
  end

  // job to the band
  assign lane_job_valid   = !disp_park && !present_kill && ctx_held_q[present_ptr_q] &&
      !ctx_presented_q[present_ptr_q] && ctx_hdr_done_q[present_ptr_q];
  assign lane_job_tag = ctx_tag_q[present_ptr_q];
  assign lane_job_mode = ctx_mode_q[present_ptr_q];
  assign lane_job_cigar = ctx_cigar_q[present_ptr_q];
  assign lane_job_protein = ctx_protein_q[present_ptr_q];
  assign lane_job_qlen = ctx_qlen_q[present_ptr_q];
  assign lane_job_tlen = ctx_tlen_q[present_ptr_q];
  assign lane_job_header = ctx_header_q[present_ptr_q];
  assign lane_job_status = ctx_ok[present_ptr_q] ? CLN_ST_OK : CLN_ST_UNSUPPORTED;

  assign tbl_rsp_last = tbl_rsp_valid_q && tbl_rsp_index_q == tbl_reads - 1'b1;
  assign eng_tbl_req_valid = tbl_active && tbl_req_index_q != tbl_reads;
  assign eng_tbl_req_slot = ctx_slot_q[copy_ptr_q];
  assign eng_tbl_req_copy = ctx_copy_q[copy_ptr_q];
  assign eng_tbl_req_row = (tbl_req_index_q == {IDX_W{1'b0}}) ? HDR_ROW : tbl_req_index_q - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_ptr_q      <= 1'b0;
      tbl_req_index_q <= {IDX_W{1'b0}};
      tbl_rsp_index_q <= {IDX_W{1'b0}};
      tbl_rsp_valid_q <= 1'b0;
    end else begin
      tbl_rsp_valid_q <= prof_tbl_rsp_valid;
      if (tbl_rsp_last) begin
        copy_ptr_q      <= !copy_ptr_q;
        tbl_req_index_q <= {IDX_W{1'b0}};
        tbl_rsp_index_q <= {IDX_W{1'b0}};
      end else begin
        if (tbl_req_take) begin
          tbl_req_index_q <= tbl_req_index_q + 1'b1;
        end
        if (tbl_rsp_valid_q) begin
          tbl_rsp_index_q <= tbl_rsp_index_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (prof_tbl_rsp_valid) begin
      tbl_rsp_data_q <= prof_tbl_rsp_data[RSP_W-1:0];
    end
  end

  // local table, both contexts
  /* verilator lint_off UNUSEDSIGNAL */
  // a DNA-only build addresses rows by the low symbol bits
  wire             q_sym_valid;
  wire [      4:0] q_sym_data;
  wire             qs_sym_valid;
  wire [      4:0] qs_sym_data;
  wire             qs_sym_error;
  wire             q_sym_error;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W-1:0] tbl_rd_data;

  cln_ram_1r1w #(
      .DATA_W(ROW_W),
      .DEPTH (1 << TBL_AW),
      .ADDR_W(TBL_AW)
  ) u_table (
      .clk(clk),
      .wr_en(tbl_rsp_row),
      .wr_addr({copy_ptr_q, tbl_rsp_row_index}),
      .wr_data(tbl_rsp_data_q[ROW_W-1:0]),
      .rd_en(q_sym_valid || qs_sym_valid),
      .rd_addr(q_sym_valid ? {q_ptr_q, q_sym_data[TBL_ROW_AW-1:0]} : {qs_ptr_q, qs_sym_data[TBL_ROW_AW-1:0]}),
      .rd_data(tbl_rd_data)
  );

  // stream jobs, each stream moves to the next job as soon as it has sent its own items
  wire q_drop = ctx_flush_q[q_ptr_q];
  wire t_drop = ctx_flush_q[t_ptr_q];
  reg q_clear_q;
  reg t_clear_q;
  reg q_back_q;
  reg t_back_q;
  reg q_resume_q;
  reg t_resume_q;
  wire q_ctx_ready = ctx_held_q[q_ptr_q] && !ctx_q_done_q[q_ptr_q] && ctx_tbl_done_q[q_ptr_q] &&
      ctx_settled[q_ptr_q] && !q_clear_q;
  wire t_ctx_ready = ctx_held_q[t_ptr_q] && !ctx_t_done_q[t_ptr_q] && ctx_tbl_done_q[t_ptr_q] &&
      ctx_settled[t_ptr_q] && !t_clear_q;
  wire q_has_items = ctx_q_count_q[q_ptr_q] != 16'd0;
  wire t_has_items = ctx_t_count_q[t_ptr_q] != 16'd0;
  wire q_start = !q_run_q && q_ctx_ready && ctx_ok[q_ptr_q] && q_has_items && !rewind;
  wire t_start = !t_run_q && t_ctx_ready && ctx_ok[t_ptr_q] && t_has_items && !rewind;
  wire q_skip = !q_run_q && q_ctx_ready && !(ctx_ok[q_ptr_q] && q_has_items);
  wire t_skip = !t_run_q && t_ctx_ready && !(ctx_ok[t_ptr_q] && t_has_items);
  wire q_stop = ctx_stopped[q_ptr_q];
  wire t_stop = ctx_stopped[t_ptr_q];
  // a flushed job waiting for the stream must not release the slots of the job before it
  wire q_stream_drop = (q_drop || q_stop) && q_run_q;
  wire t_stream_drop = (t_drop || t_stop) && t_run_q;
  wire q_win_done;
  wire t_win_done;
  wire q_win_clear_done;
  wire t_win_clear_done;
  wire [OUT_COUNT_W-1:0] q_out_count;
  wire [OUT_COUNT_W-1:0] t_out_count;
  reg q_tbl_valid_q;
  reg q_tbl_error_q;
  wire t_sym_valid;
  wire [4:0] t_sym_data;
  wire t_sym_error;
  wire q_out_valid;
  wire t_out_valid;

  wire        q_drained = q_drop && q_win_done && !q_sym_valid && !q_tbl_valid_q &&
                          q_out_count == {OUT_COUNT_W{1'b0}};
  wire t_drained = t_drop && t_win_done && !t_sym_valid && t_out_count == {OUT_COUNT_W{1'b0}};
  // a stopped stream ends only at the flush, once its window has dropped every chunk asked for
  wire q_finish = q_run_q && ((q_take && q_left_q == LEFT_ONE && !q_stop) || q_drained);
  wire t_finish = t_run_q && ((t_take && t_left_q == LEFT_ONE && !t_stop) || t_drained);

  assign q_pass = (q_finish || q_skip) && !rewind;
  assign t_pass = (t_finish || t_skip) && !rewind;

  // the band flushes the oldest job it holds that still has items to take or may still rewind
  wire head_open = ctx_held_q[head_ptr_q] && ctx_presented_q[head_ptr_q] && ctx_ok[head_ptr_q] &&
      !ctx_flush_q[head_ptr_q] && (!(ctx_q_done_q[head_ptr_q] && ctx_t_done_q[head_ptr_q] &&
      ctx_qs_done_q[head_ptr_q] && ctx_ts_done_q[head_ptr_q]) || ctx_tiled_q[head_ptr_q]);
  wire young_open = ctx_held_q[!head_ptr_q] && ctx_presented_q[!head_ptr_q] &&
      ctx_ok[!head_ptr_q] && !ctx_flush_q[!head_ptr_q];

  assign flush_ctx = head_open ? head_ptr_q : !head_ptr_q;
  assign flush_open = head_open || young_open;

  // a job that may rewind is kept until the band flushes it
  assign head_retire = ctx_held_q[head_ptr_q] && ctx_presented_q[head_ptr_q] && ctx_tbl_done_q[head_ptr_q] &&
                       ctx_q_done_q[head_ptr_q] && ctx_t_done_q[head_ptr_q] &&
                       ctx_qs_done_q[head_ptr_q] && ctx_ts_done_q[head_ptr_q] &&
                       (ctx_flush_q[head_ptr_q] || !ctx_tiled_q[head_ptr_q] || !ctx_ok[head_ptr_q]);

  // rewind of the running job, taken while no earlier rewind is still clearing
  wire other_settled = !ctx_held_q[!run_ctx] || ctx_settled[!run_ctx];

  assign lane_rewind_ready = ctx_held_q[run_ctx] && ctx_presented_q[run_ctx] && ctx_ok[run_ctx] &&
      ctx_tiled_q[run_ctx] &&
      ctx_tbl_done_q[run_ctx] && !ctx_flush_q[run_ctx] && ctx_settled[run_ctx] && other_settled &&
      !q_clear_q && !t_clear_q;

  // after a rewind the stream returns to where it was, or to the job behind if it was still on this one
  wire q_rewind_resume = (q_ptr_q == run_ctx && !ctx_q_done_q[run_ctx]) ? !run_ctx : q_ptr_q;
  wire t_rewind_resume = (t_ptr_q == run_ctx && !ctx_t_done_q[run_ctx]) ? !run_ctx : t_ptr_q;

  always @(*) begin
    q_ptr_next = q_back_q ? q_resume_q : !q_ptr_q;
    t_ptr_next = t_back_q ? t_resume_q : !t_ptr_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_ptr_q    <= 1'b0;
      q_run_q    <= 1'b0;
      q_left_q   <= 16'd0;
      q_clear_q  <= 1'b0;
      q_back_q   <= 1'b0;
      q_resume_q <= 1'b0;
    end else if (rewind) begin
      q_ptr_q    <= run_ctx;
      q_run_q    <= 1'b0;
      q_clear_q  <= 1'b1;
      q_back_q   <= 1'b1;
      q_resume_q <= q_back_q ? q_resume_q : q_rewind_resume;
    end else if (q_start) begin
      q_run_q  <= 1'b1;
      q_left_q <= ctx_q_count_q[q_ptr_q];
    end else begin
      if (q_clear_q && q_win_clear_done && !q_sym_valid && !q_tbl_valid_q &&
          q_out_count == {OUT_COUNT_W{1'b0}}) begin
        q_clear_q <= 1'b0;
      end
      if (q_take) begin
        q_left_q <= q_left_q - 1'b1;
      end
      if (q_finish) begin
        q_run_q <= 1'b0;
      end
      if (q_pass) begin
        q_ptr_q  <= q_ptr_next;
        q_back_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_ptr_q    <= 1'b0;
      t_run_q    <= 1'b0;
      t_left_q   <= 16'd0;
      t_clear_q  <= 1'b0;
      t_back_q   <= 1'b0;
      t_resume_q <= 1'b0;
    end else if (rewind) begin
      t_ptr_q    <= run_ctx;
      t_run_q    <= 1'b0;
      t_clear_q  <= 1'b1;
      t_back_q   <= 1'b1;
      t_resume_q <= t_back_q ? t_resume_q : t_rewind_resume;
    end else if (t_start) begin
      t_run_q  <= 1'b1;
      t_left_q <= ctx_t_count_q[t_ptr_q];
    end else begin
      if (t_clear_q && t_win_clear_done && !t_sym_valid && t_out_count == {OUT_COUNT_W{1'b0}}) begin
        t_clear_q <= 1'b0;
      end
      if (t_take) begin
        t_left_q <= t_left_q - 1'b1;
      end
      if (t_finish) begin
        t_run_q <= 1'b0;
      end
      if (t_pass) begin
        t_ptr_q  <= t_ptr_next;
        t_back_q <= 1'b0;
      end
    end
  end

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
  wire [OUT_COUNT_W-1:0] qs_out_count;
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
      qs_out_count == {OUT_COUNT_W{1'b0}};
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
  wire q_lead_turn = qs_lead && !q_older;
  wire t_lead_turn = ts_lead && !t_older;
  wire q_main_hold = !ctx_qs_done_q[q_ptr_q];
  wire t_main_hold = !ctx_ts_done_q[t_ptr_q];
  wire q_main_valid;
  wire t_main_valid;
  wire qs_out_valid;
  wire ts_out_valid;
  wire qs_avail = qs_out_valid && !qs_drop && ctx_presented_q[qs_ptr_q];
  wire ts_avail = ts_out_valid && !ts_drop && ctx_presented_q[ts_ptr_q];

  assign q_take = q_main_valid && band_qrow_ready && !q_lead_turn;
  assign t_take = t_main_valid && band_tsym_ready && !t_lead_turn;
  assign qs_take = qs_avail && ((qs_run_q && !qs_lead && band_qstart_ready) || (q_lead_turn && band_qrow_ready));
  assign ts_take = ts_avail && ((ts_run_q && !ts_lead && band_tstart_ready) || (t_lead_turn && band_tsym_ready));

  // sequence fetch
  wire                  qs_req_valid;
  wire [          63:0] qs_req_addr;
  wire [           6:0] qs_req_len;
  wire                  qs_win_slot;
  wire                  ts_req_valid;
  wire [          63:0] ts_req_addr;
  wire [           6:0] ts_req_len;
  wire                  ts_win_slot;
  wire                  fetch_qs_wr_valid;
  wire                  fetch_ts_wr_valid;
  wire                  init_ctx = ctx_init[1];
  wire                  q_win_free;
  wire                  t_win_free;
  wire [    SLOT_W-1:0] q_win_slot;
  wire [    SLOT_W-1:0] t_win_slot;
  wire                  q_win_alloc;
  wire                  t_win_alloc;
  wire [           8:0] head_q_issued;
  wire [           8:0] head_t_issued;
  wire                  fetch_q_wr_valid;
  wire                  fetch_t_wr_valid;
  wire [    SLOT_W-1:0] fetch_wr_slot;
  wire [BEAT_SEL_W-1:0] fetch_wr_beat;
  wire [         255:0] fetch_wr_data;
  wire                  fetch_wr_error;
  wire                  fetch_wr_last;

  // bursts in flight, from the request to its last response beat
  // the read DMA holds 8 bursts of a client and queues the rest, so a read is asked for only when all its
  // bursts can go out at once, because a queued read would reach memory long after a kill stopped its job.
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

  cln_unpack_fetch #(
      .SLOTS     (SLOTS),
      .SLOT_W    (SLOT_W),
      .BEAT_SEL_W(BEAT_SEL_W)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (|ctx_init),
      .init_ctx          (init_ctx),
      .init_qaddr        (ctx_qaddr_q[init_ctx]),
      .init_taddr        (ctx_taddr_q[init_ctx]),
      .init_q_first_chunk(ctx_q_first_byte_q[init_ctx][FIELD_W-1:8]),
      .init_t_first_chunk(ctx_t_first_byte_q[init_ctx][FIELD_W-1:8]),
      .init_q_last_byte  (ctx_q_byte_q[init_ctx]),
      .init_t_last_byte  (ctx_t_byte_q[init_ctx]),
      .init_q_empty      (ctx_q_count_q[init_ctx] == 16'd0 || ctx_q_done_q[init_ctx]),
      .init_t_empty      (ctx_t_count_q[init_ctx] == 16'd0 || ctx_t_done_q[init_ctx]),
      .init_q_reverse    (ctx_q_reverse[init_ctx]),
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

  // query window
  wire [11:0] head_q_first_beat = ctx_q_first_byte_q[q_ptr_q][FIELD_W-1:5];
  wire [11:0] head_t_first_beat = ctx_t_first_byte_q[t_ptr_q][FIELD_W-1:5];
  wire [11:0] head_q_beat = ctx_q_byte_q[q_ptr_q][FIELD_W-1:5];
  wire [11:0] head_t_beat = ctx_t_byte_q[t_ptr_q][FIELD_W-1:5];
  wire               q_credit = {1'b0, q_out_count} + {3'b000, q_sym_valid} + {3'b000, q_tbl_valid_q} <
                                {1'b0, OUT_FULL};
  wire t_credit = {1'b0, t_out_count} + {3'b000, t_sym_valid} < {1'b0, OUT_FULL};
  wire q_sym_want;
  /* verilator lint_off UNUSEDSIGNAL */
  // the target needs no table, so its start band does not wait for the main stream
  wire t_sym_want;
  wire qs_sym_want;
  wire ts_sym_want;
  /* verilator lint_on UNUSEDSIGNAL */
  // the start band reads the table once it is copied, in cycles the main stream leaves free
  wire qs_credit = {1'b0, qs_out_count} + {3'b000, qs_sym_valid} + {3'b000, qs_tbl_valid_q} <
      {1'b0, OUT_FULL} && ctx_tbl_done_q[qs_ptr_q] && !(q_sym_want && q_credit);
  wire ts_credit = {1'b0, ts_out_count} + {3'b000, ts_sym_valid} < {1'b0, OUT_FULL};

  cln_unpack_window #(
      .SLOTS      (SLOTS),
      .SLOT_W     (SLOT_W),
      .CHUNK_BEATS(CHUNK_BEATS),
      .BEAT_SEL_W (BEAT_SEL_W)
  ) u_qwin (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_free       (q_win_free),
      .win_alloc_slot (q_win_slot),
      .fetch_alloc    (q_win_alloc),
      .fetch_wr_valid (fetch_q_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot),
      .fetch_wr_beat  (fetch_wr_beat),
      .fetch_wr_data  (fetch_wr_data),
      .fetch_wr_error (fetch_wr_error),
      .fetch_wr_last  (fetch_wr_last),
      .win_clear      (rewind),
      .job_start      (q_start),
      .job_first_beat (head_q_first_beat),
      .job_last_beat  (head_q_beat),
      .job_first_field(ctx_q_first_field_q[q_ptr_q][6:0]),
      .job_count      (ctx_q_count_q[q_ptr_q]),
      .job_width      (ctx_q_width[q_ptr_q]),
      .job_reverse    (ctx_q_reverse[q_ptr_q]),
      .job_complement (ctx_q_reverse[q_ptr_q]),
      .job_drop       (q_stream_drop),
      .job_issued     (head_q_issued),
      .sym_credit     (q_credit),
      .win_sym_want   (q_sym_want),
      .win_sym_valid  (q_sym_valid),
      .win_sym_data   (q_sym_data),
      .win_sym_error  (q_sym_error),
      .win_done       (q_win_done),
      .win_clear_done (q_win_clear_done)
  );

  // target window
  cln_unpack_window #(
      .SLOTS      (SLOTS),
      .SLOT_W     (SLOT_W),
      .CHUNK_BEATS(CHUNK_BEATS),
      .BEAT_SEL_W (BEAT_SEL_W)
  ) u_twin (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_free       (t_win_free),
      .win_alloc_slot (t_win_slot),
      .fetch_alloc    (t_win_alloc),
      .fetch_wr_valid (fetch_t_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot),
      .fetch_wr_beat  (fetch_wr_beat),
      .fetch_wr_data  (fetch_wr_data),
      .fetch_wr_error (fetch_wr_error),
      .fetch_wr_last  (fetch_wr_last),
      .win_clear      (rewind),
      .job_start      (t_start),
      .job_first_beat (head_t_first_beat),
      .job_last_beat  (head_t_beat),
      .job_first_field(ctx_t_first_field_q[t_ptr_q][6:0]),
      .job_count      (ctx_t_count_q[t_ptr_q]),
      .job_width      (ctx_t_width[t_ptr_q]),
      .job_reverse    (1'b0),
      .job_complement (1'b0),
      .job_drop       (t_stream_drop),
      .job_issued     (head_t_issued),
      .sym_credit     (t_credit),
      .win_sym_want   (t_sym_want),
      .win_sym_valid  (t_sym_valid),
      .win_sym_data   (t_sym_data),
      .win_sym_error  (t_sym_error),
      .win_done       (t_win_done),
      .win_clear_done (t_win_clear_done)
  );

  // start band units
  wire [4:0] ts_sym_data;
  wire       ts_sym_error;

  cln_unpack_start u_qstart (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_load      (qr_load),
      .read_addr      (ctx_qaddr_q[qr_ptr_q]),
      .read_len       (ctx_qlen_q[qr_ptr_q]),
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
      .job_len        (ctx_qlen_q[qs_ptr_q]),
      .job_count      (ctx_qs_total[qs_ptr_q]),
      .job_off        (ctx_q_off[qs_ptr_q]),
      .job_width      (ctx_q_width[qs_ptr_q]),
      .job_reverse    (ctx_q_reverse[qs_ptr_q]),
      .job_drop       (qs_drop && qs_run_q),
      .fetch_wr_valid (fetch_qs_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot[0]),
      .fetch_wr_beat  (fetch_wr_beat[1:0]),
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

  cln_unpack_start u_tstart (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_load      (tr_load),
      .read_addr      (ctx_taddr_q[tr_ptr_q]),
      .read_len       (ctx_tlen_q[tr_ptr_q]),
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
      .job_len        (ctx_tlen_q[ts_ptr_q]),
      .job_count      (ctx_ts_total[ts_ptr_q]),
      .job_off        (ctx_t_off[ts_ptr_q]),
      .job_width      (ctx_t_width[ts_ptr_q]),
      .job_reverse    (1'b0),
      .job_drop       (ts_drop && ts_run_q),
      .fetch_wr_valid (fetch_ts_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot[0]),
      .fetch_wr_beat  (fetch_wr_beat[1:0]),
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

  // query-profile rows, the main stream and the start band share the table port
  reg qs_tbl_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_tbl_valid_q  <= 1'b0;
      qs_tbl_valid_q <= 1'b0;
    end else begin
      q_tbl_valid_q  <= q_sym_valid;
      qs_tbl_valid_q <= qs_sym_valid;
    end
  end

  always @(posedge clk) begin
    if (q_sym_valid) begin
      q_tbl_error_q <= q_sym_error;
    end
    if (qs_sym_valid) begin
      qs_tbl_error_q <= qs_sym_error;
    end
  end

  // output buffers
  wire           q_out_ready = q_take || q_drop || q_clear_q;
  wire           t_out_ready = t_take || t_drop || t_clear_q;
  // read by the checker only, the credit keeps both buffers from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire           q_in_ready;
  wire           t_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W:0] q_out_entry;
  wire [    5:0] t_out_entry;

  cln_fifo #(
      .DATA_W(ROW_W + 1),
      .DEPTH (OUT_DEPTH)
  ) u_qout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (q_tbl_valid_q),
      .in_ready (q_in_ready),
      .in_data  ({q_tbl_error_q, tbl_rd_data}),
      .out_valid(q_out_valid),
      .out_ready(q_out_ready),
      .out_data (q_out_entry),
      .count    (q_out_count)
  );

  cln_fifo #(
      .DATA_W(6),
      .DEPTH (OUT_DEPTH)
  ) u_tout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t_sym_valid),
      .in_ready (t_in_ready),
      .in_data  ({t_sym_error, t_sym_data}),
      .out_valid(t_out_valid),
      .out_ready(t_out_ready),
      .out_data (t_out_entry),
      .count    (t_out_count)
  );

  // a stopped job reads nothing more, so once its window is silent its streams offer filler items, which
  // lets the band finish the fill of a start band refetch that the stop met
  wire q_filler = q_stop && q_run_q && q_left_q != 16'd0 && !q_sym_valid && !q_tbl_valid_q &&
      q_out_count == {OUT_COUNT_W{1'b0}};
  wire t_filler = t_stop && t_run_q && t_left_q != 16'd0 && !t_sym_valid &&
      t_out_count == {OUT_COUNT_W{1'b0}};

  // items of a job not yet offered to the band stay hidden, so a hand-back never withdraws one
  assign q_main_valid = (q_out_valid || q_filler) && !q_drop && !q_clear_q && ctx_presented_q[q_ptr_q] &&
      !q_main_hold;
  assign t_main_valid = (t_out_valid || t_filler) && !t_drop && !t_clear_q && ctx_presented_q[t_ptr_q] &&
      !t_main_hold;

  // start band buffers
  wire [ROW_W:0] qs_out_entry;
  wire [    5:0] ts_out_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire           qs_in_ready;
  wire           ts_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(ROW_W + 1),
      .DEPTH (OUT_DEPTH)
  ) u_qsout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (qs_tbl_valid_q),
      .in_ready (qs_in_ready),
      .in_data  ({qs_tbl_error_q, tbl_rd_data}),
      .out_valid(qs_out_valid),
      .out_ready(qs_take || qs_drop),
      .out_data (qs_out_entry),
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

  assign lane_qrow_valid   = q_lead_turn ? qs_avail : q_main_valid;
  assign lane_qrow_data    = q_lead_turn ? qs_out_entry[ROW_W-1:0] : q_out_entry[ROW_W-1:0];
  assign lane_qrow_error   = q_lead_turn ? qs_out_entry[ROW_W] : q_out_entry[ROW_W] && q_out_valid;
  assign lane_tsym_valid   = t_lead_turn ? ts_avail : t_main_valid;
  assign lane_tsym_data    = t_lead_turn ? ts_out_entry[4:0] : t_out_entry[4:0];
  assign lane_tsym_error   = t_lead_turn ? ts_out_entry[5] : t_out_entry[5] && t_out_valid;

endmodule
