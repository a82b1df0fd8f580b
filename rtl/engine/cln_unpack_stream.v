module cln_unpack_stream #(
    parameter ROW_W       = 256,
    parameter SLOTS       = 4,
    parameter SLOT_W      = 2,
    parameter CHUNK_BEATS = 8,
    parameter BEAT_SEL_W  = 3
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           1:0] ctx_held_q,
    input  wire [           1:0] ctx_presented_q,
    input  wire [           1:0] ctx_tbl_done_q,
    input  wire [           1:0] ctx_flush_q,
    input  wire [           1:0] ctx_q_done_q,
    input  wire [           1:0] ctx_t_done_q,
    input  wire [           1:0] ctx_qs_done_q,
    input  wire [           1:0] ctx_ts_done_q,
    input  wire [           1:0] ctx_q_reverse,
    input  wire [           1:0] ctx_ok,
    input  wire [           1:0] ctx_settled,
    input  wire [           1:0] ctx_stopped,
    input  wire [           3:0] ctx_q_widths,
    input  wire [           3:0] ctx_t_widths,
    input  wire [          31:0] ctx_q_counts,
    input  wire [          31:0] ctx_t_counts,
    /* verilator lint_off UNUSEDSIGNAL */
    // the windows take beat numbers, so the low five bits of each byte index go unread
    input  wire [          33:0] ctx_q_bytes,
    input  wire [          33:0] ctx_t_bytes,
    input  wire [          33:0] ctx_q_first_bytes,
    input  wire [          33:0] ctx_t_first_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          13:0] ctx_q_first_fields,
    input  wire [          13:0] ctx_t_first_fields,
    input  wire                  rewind,
    input  wire                  run_ctx,
    output reg                   q_ptr_q,
    output reg                   t_ptr_q,
    output reg                   q_run_q,
    output reg                   t_run_q,
    output reg  [          15:0] q_left_q,
    output reg  [          15:0] t_left_q,
    output reg                   q_clear_q,
    output reg                   t_clear_q,
    output wire                  q_pass,
    output wire                  t_pass,
    output wire                  q_take,
    output wire                  t_take,
    input  wire                  q_lead_turn,
    input  wire                  t_lead_turn,
    input  wire                  band_qrow_ready,
    input  wire                  band_tsym_ready,
    output wire                  q_win_free,
    output wire [    SLOT_W-1:0] q_win_slot,
    input  wire                  q_win_alloc,
    output wire                  t_win_free,
    output wire [    SLOT_W-1:0] t_win_slot,
    input  wire                  t_win_alloc,
    input  wire [           8:0] head_q_issued,
    input  wire [           8:0] head_t_issued,
    input  wire                  fetch_q_wr_valid,
    input  wire                  fetch_t_wr_valid,
    input  wire [    SLOT_W-1:0] fetch_wr_slot,
    input  wire [BEAT_SEL_W-1:0] fetch_wr_beat,
    input  wire [         255:0] fetch_wr_data,
    input  wire                  fetch_wr_error,
    input  wire                  fetch_wr_last,
    output wire                  q_sym_valid,
    output wire [           4:0] q_sym_data,
    output wire                  q_sym_want,
    output wire                  q_credit,
    input  wire [     ROW_W-1:0] tbl_rd_data,
    output wire                  q_main_valid,
    output wire                  q_out_valid,
    output wire [       ROW_W:0] q_out_entry,
    output wire                  t_main_valid,
    output wire                  t_out_valid,
    output wire [           5:0] t_out_entry
);

  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam ROW_DEPTH = 2;
  localparam ROW_COUNT_W = 2;
  localparam FIELD_W = 17;
  localparam [OUT_COUNT_W-1:0] OUT_FULL = OUT_DEPTH;
  localparam [ROW_COUNT_W:0] ROW_FULL = ROW_DEPTH;
  localparam [15:0] LEFT_ONE = 16'd1;

  // context fields, one entry per context
  wire [1:0] ctx_q_width[0:1];
  wire [1:0] ctx_t_width[0:1];
  wire [15:0] ctx_q_count[0:1];
  wire [15:0] ctx_t_count[0:1];
  wire [FIELD_W-1:0] ctx_q_byte[0:1];
  wire [FIELD_W-1:0] ctx_t_byte[0:1];
  wire [FIELD_W-1:0] ctx_q_first_byte[0:1];
  wire [FIELD_W-1:0] ctx_t_first_byte[0:1];
  wire [6:0] ctx_q_first_field[0:1];
  wire [6:0] ctx_t_first_field[0:1];

  assign ctx_q_width[0]       = ctx_q_widths[1:0];
  assign ctx_q_width[1]       = ctx_q_widths[3:2];
  assign ctx_t_width[0]       = ctx_t_widths[1:0];
  assign ctx_t_width[1]       = ctx_t_widths[3:2];
  assign ctx_q_count[0]       = ctx_q_counts[15:0];
  assign ctx_q_count[1]       = ctx_q_counts[31:16];
  assign ctx_t_count[0]       = ctx_t_counts[15:0];
  assign ctx_t_count[1]       = ctx_t_counts[31:16];
  assign ctx_q_byte[0]        = ctx_q_bytes[16:0];
  assign ctx_q_byte[1]        = ctx_q_bytes[33:17];
  assign ctx_t_byte[0]        = ctx_t_bytes[16:0];
  assign ctx_t_byte[1]        = ctx_t_bytes[33:17];
  assign ctx_q_first_byte[0]  = ctx_q_first_bytes[16:0];
  assign ctx_q_first_byte[1]  = ctx_q_first_bytes[33:17];
  assign ctx_t_first_byte[0]  = ctx_t_first_bytes[16:0];
  assign ctx_t_first_byte[1]  = ctx_t_first_bytes[33:17];
  assign ctx_q_first_field[0] = ctx_q_first_fields[6:0];
  assign ctx_q_first_field[1] = ctx_q_first_fields[13:7];
  assign ctx_t_first_field[0] = ctx_t_first_fields[6:0];
  assign ctx_t_first_field[1] = ctx_t_first_fields[13:7];

  // stream jobs, each stream moves to the next job as soon as it has sent its own items
  wire q_drop = ctx_flush_q[q_ptr_q];
  wire t_drop = ctx_flush_q[t_ptr_q];
  reg q_back_q;
  reg t_back_q;
  reg q_resume_q;
  reg t_resume_q;
  wire q_ctx_ready = ctx_held_q[q_ptr_q] && !ctx_q_done_q[q_ptr_q] && ctx_tbl_done_q[q_ptr_q] &&
      ctx_settled[q_ptr_q] && !q_clear_q;
  wire t_ctx_ready = ctx_held_q[t_ptr_q] && !ctx_t_done_q[t_ptr_q] && ctx_tbl_done_q[t_ptr_q] &&
      ctx_settled[t_ptr_q] && !t_clear_q;
  wire q_has_items = ctx_q_count[q_ptr_q] != 16'd0;
  wire t_has_items = ctx_t_count[t_ptr_q] != 16'd0;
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
  wire [ROW_COUNT_W-1:0] q_out_count;
  wire [OUT_COUNT_W-1:0] t_out_count;
  reg q_tbl_valid_q;
  reg q_tbl_error_q;
  wire q_sym_error;
  wire t_sym_valid;
  wire [4:0] t_sym_data;
  wire t_sym_error;

  wire        q_drained = q_drop && q_win_done && !q_sym_valid && !q_tbl_valid_q &&
                          q_out_count == {ROW_COUNT_W{1'b0}};
  wire t_drained = t_drop && t_win_done && !t_sym_valid && t_out_count == {OUT_COUNT_W{1'b0}};
  // a stopped stream ends only at the flush, once its window has dropped every chunk asked for
  wire q_finish = q_run_q && ((q_take && q_left_q == LEFT_ONE && !q_stop) || q_drained);
  wire t_finish = t_run_q && ((t_take && t_left_q == LEFT_ONE && !t_stop) || t_drained);

  assign q_pass = (q_finish || q_skip) && !rewind;
  assign t_pass = (t_finish || t_skip) && !rewind;

  // after a rewind the stream returns to where it was, or to the job behind if it was still on this one
  wire q_rewind_resume = (q_ptr_q == run_ctx && !ctx_q_done_q[run_ctx]) ? !run_ctx : q_ptr_q;
  wire t_rewind_resume = (t_ptr_q == run_ctx && !ctx_t_done_q[run_ctx]) ? !run_ctx : t_ptr_q;

  reg  q_ptr_next;
  reg  t_ptr_next;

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
      q_left_q <= ctx_q_count[q_ptr_q];
    end else begin
      if (q_clear_q && q_win_clear_done && !q_sym_valid && !q_tbl_valid_q &&
          q_out_count == {ROW_COUNT_W{1'b0}}) begin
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
      t_left_q <= ctx_t_count[t_ptr_q];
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

  assign q_take = q_main_valid && band_qrow_ready && !q_lead_turn;
  assign t_take = t_main_valid && band_tsym_ready && !t_lead_turn;

  // query window
  wire [11:0] head_q_first_beat = ctx_q_first_byte[q_ptr_q][FIELD_W-1:5];
  wire [11:0] head_t_first_beat = ctx_t_first_byte[t_ptr_q][FIELD_W-1:5];
  wire [11:0] head_q_beat = ctx_q_byte[q_ptr_q][FIELD_W-1:5];
  wire [11:0] head_t_beat = ctx_t_byte[t_ptr_q][FIELD_W-1:5];
  // a row leaving the queue makes room in the same cycle, so two rows keep up with the band
  wire q_out_pop;
  assign q_credit = {1'b0, q_out_count} + {2'b00, q_sym_valid} + {2'b00, q_tbl_valid_q} <
                    ROW_FULL + {2'b00, q_out_pop};
  wire t_credit = {1'b0, t_out_count} + {3'b000, t_sym_valid} < {1'b0, OUT_FULL};
  /* verilator lint_off UNUSEDSIGNAL */
  // the target needs no table port
  wire t_sym_want;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .job_first_field(ctx_q_first_field[q_ptr_q]),
      .job_count      (ctx_q_count[q_ptr_q]),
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
      .job_first_field(ctx_t_first_field[t_ptr_q]),
      .job_count      (ctx_t_count[t_ptr_q]),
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

  // query-profile rows of the main stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_tbl_valid_q <= 1'b0;
    end else begin
      q_tbl_valid_q <= q_sym_valid;
    end
  end

  always @(posedge clk) begin
    if (q_sym_valid) begin
      q_tbl_error_q <= q_sym_error;
    end
  end

  // output buffers
  wire q_out_ready = q_take || q_drop || q_clear_q;
  wire t_out_ready = t_take || t_drop || t_clear_q;
  // read by the checker only, the credit keeps both buffers from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire q_in_ready;
  wire t_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // a row goes out straight from the table while the queue is empty, and is queued only if not taken
  wire q_row_valid;
  wire [ROW_W:0] q_row_entry;
  wire q_row_bypass = q_tbl_valid_q && !q_row_valid;

  assign q_out_valid = q_row_valid || q_tbl_valid_q;
  assign q_out_entry = q_row_valid ? q_row_entry : {q_tbl_error_q, tbl_rd_data};
  assign q_out_pop   = q_out_valid && q_out_ready;

  cln_fifo #(
      .DATA_W(ROW_W + 1),
      .DEPTH (ROW_DEPTH)
  ) u_qout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (q_tbl_valid_q && !(q_row_bypass && q_out_ready)),
      .in_ready (q_in_ready),
      .in_data  ({q_tbl_error_q, tbl_rd_data}),
      .out_valid(q_row_valid),
      .out_ready(q_out_ready),
      .out_data (q_row_entry),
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
      q_out_count == {ROW_COUNT_W{1'b0}};
  wire t_filler = t_stop && t_run_q && t_left_q != 16'd0 && !t_sym_valid &&
      t_out_count == {OUT_COUNT_W{1'b0}};

  // items of a job not yet offered to the band stay hidden, so a hand-back never withdraws one
  wire q_main_hold = !ctx_qs_done_q[q_ptr_q];
  wire t_main_hold = !ctx_ts_done_q[t_ptr_q];

  assign q_main_valid = (q_out_valid || q_filler) && !q_drop && !q_clear_q && ctx_presented_q[q_ptr_q] &&
      !q_main_hold;
  assign t_main_valid = (t_out_valid || t_filler) && !t_drop && !t_clear_q && ctx_presented_q[t_ptr_q] &&
      !t_main_hold;

endmodule
