module cln_unpack_start #(
    parameter NUM_CELLS = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         read_load,
    input  wire [ 63:0] read_addr,
    input  wire [ 15:0] read_len,
    input  wire [  6:0] read_count,
    input  wire [  1:0] read_off,
    input  wire [  1:0] read_width,
    input  wire         read_reverse,
    input  wire         read_drop,
    output wire         start_req_valid,
    input  wire         start_req_take,
    output wire [ 63:0] start_req_addr,
    output wire [  6:0] start_req_len,
    output wire         start_win_slot,
    input  wire         job_load,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the low bits place the span of a reversed query within its bytes
    input  wire [ 15:0] job_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  6:0] job_count,
    input  wire [  1:0] job_off,
    input  wire [  1:0] job_width,
    input  wire         job_reverse,
    input  wire         job_drop,
    input  wire         fetch_wr_valid,
    input  wire         fetch_wr_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // a window of fewer than 4 beats takes the low bit of the beat number only
    input  wire [  1:0] fetch_wr_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [255:0] fetch_wr_data,
    input  wire         fetch_wr_error,
    input  wire         fetch_wr_last,
    input  wire         sym_credit,
    output wire         start_sym_want,
    output wire         start_sym_valid,
    output wire [  4:0] start_sym_data,
    output wire         start_sym_error,
    output wire         start_done
);

  localparam [1:0] WIDTH_BYTE = 2'd2;

  // window size
  // A read holds the start band and the lead items, at most NUM_CELLS + 8 items as cln_unpack_ctx counts
  // them, and an item takes at most one byte. The read starts at byte 0 of its first beat, so it needs
  // ceil((NUM_CELLS + 8) / 32) beats of 32 bytes: 3 at 64 cells, in a slot of 4 beats, and 1 up to 24 cells.
  // A read of one beat fills only its first NUM_CELLS + 8 bytes, and the window keeps no more.
  localparam START_ITEMS = NUM_CELLS + 8;
  localparam START_BEATS = (START_ITEMS + 31) / 32;
  localparam WIN_BEATS = (START_BEATS <= 1) ? 1 : (START_BEATS <= 2) ? 2 : 4;
  localparam WIN_SEL_W = (WIN_BEATS <= 2) ? 1 : 2;
  localparam WIN_BYTES = (START_BEATS <= 1) ? START_ITEMS : 32;

  // A job's read is issued ahead of its extraction, so each side works out the span on its own. The
  // fields are read from the context while each side holds its job, because the context keeps them
  // until both sides have passed the job.

  // read side, four stages
  reg  [ 4:0] rd_setup_q;
  reg  [16:0] rd_low_field_q;
  reg  [ 6:0] rd_span_field_q;
  reg  [15:0] rd_byte_lo_q;
  reg  [32:0] rd_addr_low_q;
  reg  [63:0] rd_req_addr_q;
  reg  [ 6:0] rd_req_len_q;

  wire [ 1:0] rd_shift = WIDTH_BYTE - read_width;
  wire [ 1:0] rd_mask = (rd_shift == 2'd2) ? 2'b11 : (rd_shift == 2'd1) ? 2'b01 : 2'b00;
  /* verilator lint_off UNUSEDSIGNAL */
  // a protein query is never reversed
  wire [16:0] rd_low_byte = rd_low_field_q >> rd_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 6:0] rd_span_byte = rd_span_field_q >> rd_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_setup_q <= 5'd0;
    end else if (read_load) begin
      rd_setup_q <= 5'b00001;
    end else if (start_req_take || read_drop) begin
      rd_setup_q <= 5'd0;
    end else if (!rd_setup_q[4]) begin
      rd_setup_q <= {rd_setup_q[3:0], 1'b0};
    end
  end

  // a reversed query starts at its last symbol, so the read ends there
  always @(posedge clk) begin
    if (rd_setup_q[0]) begin
      rd_low_field_q <= {15'd0, read_off} + {1'b0, read_len} - {10'd0, read_count};
    end
    if (rd_setup_q[1]) begin
      rd_span_field_q <= read_reverse ? read_count - 1'b1 + {5'd0, rd_low_field_q[1:0] & rd_mask} :
          {5'd0, read_off} + read_count - 1'b1;
      rd_byte_lo_q <= read_reverse ? rd_low_byte[15:0] : 16'd0;
    end
    if (rd_setup_q[2]) begin
      rd_addr_low_q <= {1'b0, read_addr[31:0]} + {17'd0, rd_byte_lo_q};
      rd_req_len_q  <= rd_span_byte + 1'b1;
    end
    if (rd_setup_q[3]) begin
      rd_req_addr_q <= {read_addr[63:32] + {31'd0, rd_addr_low_q[32]}, rd_addr_low_q[31:0]};
    end
  end

  wire win_free;

  assign start_req_valid = rd_setup_q[4] && win_free && !read_drop;
  assign start_req_addr  = rd_req_addr_q;
  assign start_req_len   = rd_req_len_q;

  // extraction side, two stages
  reg  [1:0] ex_setup_q;
  reg  [6:0] ex_span_field_q;

  wire [1:0] ex_shift = WIDTH_BYTE - job_width;
  wire [1:0] ex_mask = (ex_shift == 2'd2) ? 2'b11 : (ex_shift == 2'd1) ? 2'b01 : 2'b00;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the beat of the span's last byte is needed
  wire [6:0] ex_span_byte = ex_span_field_q >> ex_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  // the read is already out, so a dropped job still starts and its window releases the slot
  wire       win_start = ex_setup_q[1];
  wire [1:0] ex_low_field = job_off + job_len[1:0] - job_count[1:0];
  wire       win_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_setup_q <= 2'd0;
    end else if (job_load) begin
      ex_setup_q <= 2'b01;
    end else begin
      ex_setup_q <= {ex_setup_q[0], 1'b0};
    end
  end

  always @(posedge clk) begin
    if (ex_setup_q[0]) begin
      ex_span_field_q <= job_reverse ? job_count - 1'b1 + {5'd0, ex_low_field & ex_mask} :
          {5'd0, job_off} + job_count - 1'b1;
    end
  end

  wire [6:0] ex_first_field = job_reverse ? ex_span_field_q : {5'd0, job_off};
  /* verilator lint_off UNUSEDSIGNAL */
  // a window of fewer than 4 beats takes the low bit of the beat number only
  wire [1:0] ex_first_beat = job_reverse ? ex_span_byte[6:5] : 2'd0;
  wire [1:0] ex_last_beat = job_reverse ? 2'd0 : ex_span_byte[6:5];
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_done = !(|ex_setup_q) && win_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // the start window is never cleared
  wire win_clear_done;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_unpack_window #(
      .SLOTS      (2),
      .SLOT_W     (1),
      .CHUNK_BEATS(WIN_BEATS),
      .BEAT_SEL_W (WIN_SEL_W),
      .BEAT_BYTES (WIN_BYTES)
  ) u_win (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_free       (win_free),
      .win_alloc_slot (start_win_slot),
      .fetch_alloc    (start_req_take),
      .fetch_wr_valid (fetch_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot),
      .fetch_wr_beat  (fetch_wr_beat[WIN_SEL_W-1:0]),
      .fetch_wr_data  (fetch_wr_data),
      .fetch_wr_error (fetch_wr_error),
      .fetch_wr_last  (fetch_wr_last),
      .win_clear      (1'b0),
      .job_start      (win_start),
      .job_first_beat ({{(12 - WIN_SEL_W) {1'b0}}, ex_first_beat[WIN_SEL_W-1:0]}),
      .job_last_beat  ({{(12 - WIN_SEL_W) {1'b0}}, ex_last_beat[WIN_SEL_W-1:0]}),
      .job_first_field(ex_first_field),
      .job_count      ({9'd0, job_count}),
      .job_width      (job_width),
      .job_reverse    (job_reverse),
      .job_complement (job_reverse),
      .job_drop       (job_drop),
      .job_issued     (9'd1),
      .sym_credit     (sym_credit),
      .win_sym_want   (start_sym_want),
      .win_sym_valid  (start_sym_valid),
      .win_sym_data   (start_sym_data),
      .win_sym_error  (start_sym_error),
      .win_done       (win_done),
      .win_clear_done (win_clear_done)
  );

endmodule
