module cln_unpack_ctx #(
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
    input  wire             band_flush,
    output wire             lane_busy,
    input  wire             disp_park,
    input  wire [     31:0] eng_tag_kill,
    input  wire             band_back,
    input  wire [      4:0] band_back_tag,
    output wire             eng_handback_valid,
    output wire [      4:0] eng_handback_tag,
    output wire             lane_back,
    output wire             band_back_held,
    input  wire             eng_res_valid,
    input  wire             wr_res_ready,
    input  wire [      4:0] eng_res_tag,
    input  wire             band_rewind_valid,
    output wire             lane_rewind_ready,
    input  wire [     15:0] band_rewind_qrow,
    input  wire [     15:0] band_rewind_tsym,
    output wire             rewind,
    output wire             run_ctx,
    output reg              head_ptr_q,
    output wire             tbl_rsp_row,
    output reg              copy_ptr_q,
    output reg  [      5:0] tbl_rsp_index_q,
    output wire [ROW_W-1:0] tbl_rsp_row_data,
    output wire             init_valid,
    output wire             init_ctx,
    output wire [     63:0] init_qaddr,
    output wire [     63:0] init_taddr,
    output wire [      8:0] init_q_first_chunk,
    output wire [      8:0] init_t_first_chunk,
    output wire [     16:0] init_q_last_byte,
    output wire [     16:0] init_t_last_byte,
    output wire             init_q_empty,
    output wire             init_t_empty,
    output wire             init_q_reverse,
    output reg  [      1:0] ctx_held_q,
    output reg  [      1:0] ctx_presented_q,
    output reg  [      1:0] ctx_hdr_done_q,
    output reg  [      1:0] ctx_tbl_done_q,
    output reg  [      1:0] ctx_flush_q,
    output reg  [      1:0] ctx_q_done_q,
    output reg  [      1:0] ctx_t_done_q,
    output reg  [      1:0] ctx_qs_done_q,
    output reg  [      1:0] ctx_ts_done_q,
    output reg  [      1:0] ctx_qr_done_q,
    output reg  [      1:0] ctx_tr_done_q,
    output reg  [      1:0] ctx_qr_sent_q,
    output reg  [      1:0] ctx_tr_sent_q,
    output wire [      1:0] ctx_q_reverse,
    output wire [      1:0] ctx_ok,
    output wire [      1:0] ctx_go,
    output wire [      1:0] ctx_wait,
    output wire [      1:0] ctx_settled,
    output wire [      1:0] ctx_stopped,
    output wire [    127:0] ctx_qaddrs,
    output wire [    127:0] ctx_taddrs,
    output wire [     31:0] ctx_qlens,
    output wire [     31:0] ctx_tlens,
    output wire [      3:0] ctx_q_widths,
    output wire [      3:0] ctx_t_widths,
    output wire [      3:0] ctx_q_offs,
    output wire [      3:0] ctx_t_offs,
    output wire [     31:0] ctx_q_counts,
    output wire [     31:0] ctx_t_counts,
    output wire [     33:0] ctx_q_bytes,
    output wire [     33:0] ctx_t_bytes,
    output wire [     33:0] ctx_q_first_bytes,
    output wire [     33:0] ctx_t_first_bytes,
    output wire [     13:0] ctx_q_first_fields,
    output wire [     13:0] ctx_t_first_fields,
    output wire [     13:0] ctx_qs_counts,
    output wire [     13:0] ctx_ts_counts,
    output wire [     13:0] ctx_qs_totals,
    output wire [     13:0] ctx_ts_totals,
    output wire [      9:0] ctx_tags,
    input  wire             q_ptr_q,
    input  wire             t_ptr_q,
    input  wire             q_run_q,
    input  wire             t_run_q,
    input  wire [     15:0] q_left_q,
    input  wire [     15:0] t_left_q,
    input  wire             q_take,
    input  wire             t_take,
    input  wire             q_pass,
    input  wire             t_pass,
    input  wire             q_clear_q,
    input  wire             t_clear_q,
    input  wire             qs_ptr_q,
    input  wire             ts_ptr_q,
    input  wire             qr_ptr_q,
    input  wire             tr_ptr_q,
    input  wire             qs_pass,
    input  wire             ts_pass,
    input  wire             qr_pass,
    input  wire             tr_pass,
    input  wire             qs_req_take,
    input  wire             ts_req_take
);

  // the shared definitions are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HDR_W = CLN_PROF_HDR_W;
  localparam RSP_W = (ROW_W > HDR_W) ? ROW_W : HDR_W;
  localparam IDX_W = 6;
  localparam FIELD_W = 17;
  localparam HAS_PROTEIN = CLN_HAS_PROTEIN != 0;
  localparam HAS_TRACEBACK = CLN_HAS_TRACEBACK != 0;
  localparam HAS_ADAPTIVE = CLN_HAS_ADAPTIVE != 0;
  localparam HAS_REWIND = REWIND != 0;
  localparam [IDX_W-1:0] HDR_ROW = CLN_PROF_HDR_ROW;
  localparam [IDX_W-1:0] TBL_READS_PROT = CLN_PROT_SYMS + 1;
  localparam [IDX_W-1:0] TBL_READS_DNA = CLN_DNA_SYMS + 1;
  localparam [1:0] WIDTH_TWO = 2'd0;
  localparam [1:0] WIDTH_FOUR = 2'd1;
  localparam [1:0] WIDTH_BYTE = 2'd2;
  localparam [16:0] TILE_SPAN = CLN_TILE_STEPS + 1;
  localparam [16:0] TILE_SPAN_TWO = CLN_TILE_STEPS_TWO + 1;
  localparam [2:0] SETUP_START = 3'b000;
  localparam [2:0] SETUP_INIT = 3'b011;
  localparam [6:0] CELLS_CNT = NUM_CELLS;
  localparam [6:0] LEAD = 7'd8;

  // job contexts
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

  reg [RSP_W-1:0] tbl_rsp_data_q;

  reg accept_ptr_q;
  reg present_ptr_q;
  reg band_ptr_q;
  reg band_held_q;

  wire [1:0] ctx_q_width[0:1];
  wire [1:0] ctx_t_width[0:1];
  wire [1:0] ctx_q_off[0:1];
  wire [1:0] ctx_t_off[0:1];
  wire [1:0] ctx_known;
  wire [1:0] ctx_init;
  wire [6:0] ctx_qs_count[0:1];
  wire [6:0] ctx_ts_count[0:1];
  wire [6:0] ctx_qs_total[0:1];
  wire [6:0] ctx_ts_total[0:1];

  wire job_accept = disp_job_valid && eng_job_ready;
  wire job_present = lane_job_valid && band_job_ready;
  wire head_retire;
  wire flush_ctx;
  wire flush_open;
  wire tbl_rsp_last;

  // the start band goes to the band on its own streams, and the next few items follow it on the main
  // streams, so a job can start while the streams still drop the items of a stopped job
  wire [5:0] hdr_center = tbl_rsp_data_q[CLN_PROF_WIDTH_LSB+1+:6];
  wire [6:0] hdr_rows_lead = CELLS_CNT - {1'b0, hdr_center} + LEAD;
  wire [6:0] hdr_syms_lead = {1'b0, hdr_center} + 7'd1 + LEAD;

  // a park hands back the band's next job first, then the jobs the band has not taken, oldest first
  wire present_kill = ctx_kill_q[present_ptr_q];
  assign lane_back = (disp_park || present_kill) && !band_back && ctx_held_q[present_ptr_q] &&
      !ctx_presented_q[present_ptr_q];
  assign band_back_held = band_back && band_held_q;

  assign eng_handback_valid = band_back || lane_back;
  assign eng_handback_tag = band_back ? band_back_tag : ctx_tag_q[present_ptr_q];

  // table copy
  reg [IDX_W-1:0] tbl_req_index_q;
  reg tbl_rsp_valid_q;

  wire [IDX_W-1:0] tbl_reads = (ctx_protein_q[copy_ptr_q] && HAS_PROTEIN) ? TBL_READS_PROT : TBL_READS_DNA;
  wire tbl_active = ctx_held_q[copy_ptr_q] && !ctx_tbl_done_q[copy_ptr_q];
  wire tbl_req_take = eng_tbl_req_valid && prof_tbl_req_ready;
  wire tbl_rsp_header = tbl_rsp_valid_q && tbl_rsp_index_q == {IDX_W{1'b0}};
  assign tbl_rsp_row   = tbl_rsp_valid_q && tbl_rsp_index_q != {IDX_W{1'b0}};

  // a flushed or handed-back job only drains its reads, so it no longer counts as held
  assign eng_job_ready = !ctx_held_q[accept_ptr_q];
  assign lane_busy     = |(ctx_held_q & ~ctx_flush_q);

  genvar ctx;
  generate
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin : g_ctx
      localparam THIS_CTX = ctx != 0;

      wire accept_this = job_accept && accept_ptr_q == THIS_CTX;
      wire adaptive = ctx_header_q[ctx][CLN_PROF_FLAGS_LSB+CLN_PROF_FLAG_ADAPTIVE];
      wire two_piece = ctx_header_q[ctx][CLN_PROF_FLAGS_LSB+CLN_PROF_FLAG_TWO_PIECE];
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
        // a two-piece job tiles at half the span, and the band flushes and rewinds it as tiled
        ctx_tiled_q[ctx] <= ctx_cigar_q[ctx] && HAS_TRACEBACK && HAS_REWIND &&
            {1'b0, ctx_qlen_q[ctx]} + {1'b0, ctx_tlen_q[ctx]} > (two_piece ? TILE_SPAN_TWO : TILE_SPAN);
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
          if ((lane_back && present_ptr_q == THIS_CTX) || (band_back_held && band_ptr_q == THIS_CTX)) begin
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

  // the band's job keeps the context it was taken from, because a lane hand-back between the take and the
  // band's hand-back moves present_ptr_q back onto that context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_ptr_q  <= 1'b0;
      band_held_q <= 1'b0;
    end else if (job_present) begin
      band_ptr_q  <= present_ptr_q;
      band_held_q <= 1'b1;
    end else if (head_retire && head_ptr_q == band_ptr_q) begin
      band_held_q <= 1'b0;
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

  assign tbl_rsp_row_data = tbl_rsp_data_q[ROW_W-1:0];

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

  // rewind handshake
  assign rewind = band_rewind_valid && lane_rewind_ready;
  assign run_ctx = head_ptr_q;

  // fetch setup, one context per cycle
  assign init_valid = |ctx_init;
  assign init_ctx = ctx_init[1];
  assign init_qaddr = ctx_qaddr_q[init_ctx];
  assign init_taddr = ctx_taddr_q[init_ctx];
  assign init_q_first_chunk = ctx_q_first_byte_q[init_ctx][FIELD_W-1:8];
  assign init_t_first_chunk = ctx_t_first_byte_q[init_ctx][FIELD_W-1:8];
  assign init_q_last_byte = ctx_q_byte_q[init_ctx];
  assign init_t_last_byte = ctx_t_byte_q[init_ctx];
  assign init_q_empty = ctx_q_count_q[init_ctx] == 16'd0 || ctx_q_done_q[init_ctx];
  assign init_t_empty = ctx_t_count_q[init_ctx] == 16'd0 || ctx_t_done_q[init_ctx];
  assign init_q_reverse = ctx_q_reverse[init_ctx];

  // both contexts side by side, context 1 in the upper half
  assign ctx_qaddrs = {ctx_qaddr_q[1], ctx_qaddr_q[0]};
  assign ctx_taddrs = {ctx_taddr_q[1], ctx_taddr_q[0]};
  assign ctx_qlens = {ctx_qlen_q[1], ctx_qlen_q[0]};
  assign ctx_tlens = {ctx_tlen_q[1], ctx_tlen_q[0]};
  assign ctx_q_widths = {ctx_q_width[1], ctx_q_width[0]};
  assign ctx_t_widths = {ctx_t_width[1], ctx_t_width[0]};
  assign ctx_q_offs = {ctx_q_off[1], ctx_q_off[0]};
  assign ctx_t_offs = {ctx_t_off[1], ctx_t_off[0]};
  assign ctx_q_counts = {ctx_q_count_q[1], ctx_q_count_q[0]};
  assign ctx_t_counts = {ctx_t_count_q[1], ctx_t_count_q[0]};
  assign ctx_q_bytes = {ctx_q_byte_q[1], ctx_q_byte_q[0]};
  assign ctx_t_bytes = {ctx_t_byte_q[1], ctx_t_byte_q[0]};
  assign ctx_q_first_bytes = {ctx_q_first_byte_q[1], ctx_q_first_byte_q[0]};
  assign ctx_t_first_bytes = {ctx_t_first_byte_q[1], ctx_t_first_byte_q[0]};
  assign ctx_q_first_fields = {ctx_q_first_field_q[1][6:0], ctx_q_first_field_q[0][6:0]};
  assign ctx_t_first_fields = {ctx_t_first_field_q[1][6:0], ctx_t_first_field_q[0][6:0]};
  assign ctx_qs_counts = {ctx_qs_count[1], ctx_qs_count[0]};
  assign ctx_ts_counts = {ctx_ts_count[1], ctx_ts_count[0]};
  assign ctx_qs_totals = {ctx_qs_total[1], ctx_qs_total[0]};
  assign ctx_ts_totals = {ctx_ts_total[1], ctx_ts_total[0]};
  assign ctx_tags = {ctx_tag_q[1], ctx_tag_q[0]};

endmodule
