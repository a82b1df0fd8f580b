module cln_unpack_start (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         job_load,
    input  wire [ 63:0] job_addr,
    input  wire [ 15:0] job_len,
    input  wire [  6:0] job_count,
    input  wire [  1:0] job_off,
    input  wire [  1:0] job_width,
    input  wire         job_reverse,
    input  wire         job_drop,
    output wire         start_req_valid,
    input  wire         start_req_take,
    output wire [ 63:0] start_req_addr,
    output wire [  6:0] start_req_len,
    output wire         start_win_slot,
    input  wire         fetch_wr_valid,
    input  wire         fetch_wr_slot,
    input  wire [  1:0] fetch_wr_beat,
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
  localparam [3:0] SETUP_FIRST = 4'b0001;

  // job fields, taken at the load
  reg [63:0] addr_q;
  reg [15:0] len_q;
  reg [ 6:0] count_q;
  reg [ 1:0] off_q;
  reg [ 1:0] width_q;
  reg        reverse_q;

  always @(posedge clk) begin
    if (job_load) begin
      addr_q    <= job_addr;
      len_q     <= job_len;
      count_q   <= job_count;
      off_q     <= job_off;
      width_q   <= job_width;
      reverse_q <= job_reverse;
    end
  end

  // read geometry, four stages
  reg  [ 3:0] setup_q;
  reg  [16:0] low_field_q;
  reg  [ 6:0] span_field_q;
  reg  [15:0] byte_lo_q;
  reg  [32:0] addr_low_q;
  reg  [63:0] req_addr_q;
  reg  [ 6:0] req_len_q;
  reg  [ 6:0] first_field_q;
  reg  [ 1:0] first_beat_q;
  reg  [ 1:0] last_beat_q;

  wire [ 1:0] shift = WIDTH_BYTE - width_q;
  wire [ 1:0] field_mask = (shift == 2'd2) ? 2'b11 : (shift == 2'd1) ? 2'b01 : 2'b00;
  /* verilator lint_off UNUSEDSIGNAL */
  // a protein query is never reversed
  wire [16:0] low_byte = low_field_q >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 6:0] span_byte = span_field_q >> shift;
  wire        setup_busy = |setup_q;
  wire        job_start = setup_q[3] && !job_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 4'd0;
    end else if (job_load) begin
      setup_q <= SETUP_FIRST;
    end else if (job_drop) begin
      setup_q <= 4'd0;
    end else begin
      setup_q <= {setup_q[2:0], 1'b0};
    end
  end

  // a reversed query starts at its last symbol, so the read ends there
  always @(posedge clk) begin
    if (setup_q[0]) begin
      low_field_q <= {15'd0, off_q} + {1'b0, len_q} - {10'd0, count_q};
    end
    if (setup_q[1]) begin
      span_field_q <= reverse_q ? count_q - 1'b1 + {5'd0, low_field_q[1:0] & field_mask} :
          {5'd0, off_q} + count_q - 1'b1;
      byte_lo_q <= reverse_q ? low_byte[15:0] : 16'd0;
    end
    if (setup_q[2]) begin
      addr_low_q    <= {1'b0, addr_q[31:0]} + {17'd0, byte_lo_q};
      req_len_q     <= span_byte + 1'b1;
      first_field_q <= reverse_q ? span_field_q : {5'd0, off_q};
      first_beat_q  <= reverse_q ? span_byte[6:5] : 2'd0;
      last_beat_q   <= reverse_q ? 2'd0 : span_byte[6:5];
    end
    if (setup_q[3]) begin
      req_addr_q <= {addr_q[63:32] + {31'd0, addr_low_q[32]}, addr_low_q[31:0]};
    end
  end

  // one read per job
  reg  issued_q;
  reg  run_q;
  wire win_free;
  wire win_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // the start window is never cleared
  wire win_clear_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_req_valid = run_q && !issued_q && !job_drop && win_free;
  assign start_req_addr  = req_addr_q;
  assign start_req_len   = req_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      run_q    <= 1'b0;
    end else if (job_start) begin
      issued_q <= 1'b0;
      run_q    <= 1'b1;
    end else begin
      if (start_req_take) begin
        issued_q <= 1'b1;
      end
      if (job_drop || win_done) begin
        run_q <= 1'b0;
      end
    end
  end

  assign start_done = !setup_busy && win_done;

  cln_unpack_window #(
      .SLOTS      (2),
      .SLOT_W     (1),
      .CHUNK_BEATS(4),
      .BEAT_SEL_W (2)
  ) u_win (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_free       (win_free),
      .win_alloc_slot (start_win_slot),
      .fetch_alloc    (start_req_take),
      .fetch_wr_valid (fetch_wr_valid),
      .fetch_wr_slot  (fetch_wr_slot),
      .fetch_wr_beat  (fetch_wr_beat),
      .fetch_wr_data  (fetch_wr_data),
      .fetch_wr_error (fetch_wr_error),
      .fetch_wr_last  (fetch_wr_last),
      .win_clear      (1'b0),
      .job_start      (job_start),
      .job_first_beat ({10'd0, first_beat_q}),
      .job_last_beat  ({10'd0, last_beat_q}),
      .job_first_field(first_field_q),
      .job_count      ({9'd0, count_q}),
      .job_width      (width_q),
      .job_reverse    (reverse_q),
      .job_complement (reverse_q),
      .job_drop       (job_drop),
      .job_issued     ({8'd0, issued_q}),
      .sym_credit     (sym_credit),
      .win_sym_want   (start_sym_want),
      .win_sym_valid  (start_sym_valid),
      .win_sym_data   (start_sym_data),
      .win_sym_error  (start_sym_error),
      .win_done       (win_done),
      .win_clear_done (win_clear_done)
  );

endmodule
