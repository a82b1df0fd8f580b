module cln_lane_formal #(
    parameter int NUM_CELLS = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             disp_job_valid,
    input logic       [4:0] disp_job_tag,
    input logic       [1:0] disp_job_mode,
    input logic             disp_job_protein,
    input logic             disp_job_cigar,
    input logic             disp_job_qrc,
    input logic             disp_job_qenc,
    input logic             disp_job_tenc,
    input logic       [1:0] disp_job_qoff,
    input logic       [1:0] disp_job_toff,
    input logic      [63:0] disp_job_qaddr,
    input logic      [63:0] disp_job_taddr,
    input logic      [15:0] disp_job_qlen,
    input logic      [15:0] disp_job_tlen,
    input logic       [2:0] disp_job_slot,
    input logic             disp_job_copy,
    input logic             prof_tbl_req_ready,
    input logic             prof_tbl_rsp_valid,
    input logic     [255:0] prof_tbl_rsp_data,
    input logic             band_job_ready,
    input logic             band_flush,
    input logic             band_job_start,
    input logic             disp_park,
    input logic      [31:0] eng_tag_kill,
    input logic             band_back,
    input logic       [4:0] band_back_tag,
    input logic             eng_res_valid,
    input logic             wr_res_ready,
    input logic       [4:0] eng_res_tag,
    input logic             band_rewind_valid,
    input logic      [15:0] band_rewind_qrow,
    input logic      [15:0] band_rewind_tsym,
    input logic             q_ptr_q,
    input logic             t_ptr_q,
    input logic             q_run_q,
    input logic             t_run_q,
    input logic      [15:0] q_left_q,
    input logic      [15:0] t_left_q,
    input logic             q_take,
    input logic             t_take,
    input logic             q_pass,
    input logic             t_pass,
    input logic             q_clear_q,
    input logic             t_clear_q,
    input logic             qs_ptr_q,
    input logic             ts_ptr_q,
    input logic             qr_ptr_q,
    input logic             tr_ptr_q,
    input logic             qs_pass,
    input logic             ts_pass,
    input logic             qr_pass,
    input logic             tr_pass,
    input logic             qs_req_take,
    input logic             ts_req_take
);

  localparam int ROW_W = 256;

  logic             eng_job_ready;
  logic             eng_tbl_req_valid;
  logic       [2:0] eng_tbl_req_slot;
  logic             eng_tbl_req_copy;
  logic       [5:0] eng_tbl_req_row;
  logic             lane_job_valid;
  logic       [4:0] lane_job_tag;
  logic       [1:0] lane_job_mode;
  logic             lane_job_cigar;
  logic             lane_job_protein;
  logic      [15:0] lane_job_qlen;
  logic      [15:0] lane_job_tlen;
  logic     [127:0] lane_job_header;
  logic       [7:0] lane_job_status;
  logic             lane_busy;
  logic             eng_handback_valid;
  logic       [4:0] eng_handback_tag;
  logic             lane_back;
  logic             band_back_held;
  logic             lane_rewind_ready;
  logic             rewind;
  logic             run_ctx;
  logic             head_ptr_q;
  logic             tbl_rsp_row;
  logic             copy_ptr_q;
  logic       [5:0] tbl_rsp_index_q;
  logic [ROW_W-1:0] tbl_rsp_row_data;
  logic             init_valid;
  logic             init_ctx;
  logic      [63:0] init_qaddr;
  logic      [63:0] init_taddr;
  logic       [8:0] init_q_first_chunk;
  logic       [8:0] init_t_first_chunk;
  logic      [16:0] init_q_last_byte;
  logic      [16:0] init_t_last_byte;
  logic             init_q_empty;
  logic             init_t_empty;
  logic             init_q_reverse;
  logic       [1:0] ctx_held_q;
  logic       [1:0] ctx_presented_q;
  logic       [1:0] ctx_hdr_done_q;
  logic       [1:0] ctx_tbl_done_q;
  logic       [1:0] ctx_flush_q;
  logic       [1:0] ctx_q_done_q;
  logic       [1:0] ctx_t_done_q;
  logic       [1:0] ctx_qs_done_q;
  logic       [1:0] ctx_ts_done_q;
  logic       [1:0] ctx_qr_done_q;
  logic       [1:0] ctx_tr_done_q;
  logic       [1:0] ctx_qr_sent_q;
  logic       [1:0] ctx_tr_sent_q;
  logic       [1:0] ctx_q_reverse;
  logic       [1:0] ctx_ok;
  logic       [1:0] ctx_go;
  logic       [1:0] ctx_wait;
  logic       [1:0] ctx_settled;
  logic       [1:0] ctx_stopped;
  logic     [127:0] ctx_qaddrs;
  logic     [127:0] ctx_taddrs;
  logic      [31:0] ctx_qlens;
  logic      [31:0] ctx_tlens;
  logic       [3:0] ctx_q_widths;
  logic       [3:0] ctx_t_widths;
  logic       [3:0] ctx_q_offs;
  logic       [3:0] ctx_t_offs;
  logic      [31:0] ctx_q_counts;
  logic      [31:0] ctx_t_counts;
  logic      [33:0] ctx_q_bytes;
  logic      [33:0] ctx_t_bytes;
  logic      [33:0] ctx_q_first_bytes;
  logic      [33:0] ctx_t_first_bytes;
  logic      [13:0] ctx_q_first_fields;
  logic      [13:0] ctx_t_first_fields;
  logic      [13:0] ctx_qs_counts;
  logic      [13:0] ctx_ts_counts;
  logic      [13:0] ctx_qs_totals;
  logic      [13:0] ctx_ts_totals;
  logic       [9:0] ctx_tags;

  cln_unpack_ctx #(
      .NUM_CELLS(NUM_CELLS),
      .ROW_W    (ROW_W),
      .REWIND   (1)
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

  localparam int WIDTH_LSB = 16;
  localparam [5:0] HEADER_ROW = 6'd32;

  function automatic logic width_ok(input logic [7:0] width);
    return width >= 8'd1 && 32'(width) <= NUM_CELLS;
  endfunction

  // one reset at the start
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // the dispatcher binds only jobs whose descriptors passed its length checks
  always_comb begin
    if (rst_n && disp_job_valid) assume (disp_job_qlen != 16'd0 && disp_job_tlen != 16'd0);
  end

  // jobs the engine holds, from acceptance to the taken result or the hand-back, and jobs the band has
  // taken since their acceptance
  logic [31:0] live_q;
  logic [31:0] taken_q;
  logic        job_accept;
  logic        job_present;
  logic        result_take;

  assign job_accept  = disp_job_valid && eng_job_ready;
  assign job_present = lane_job_valid && band_job_ready;
  assign result_take = eng_res_valid && wr_res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= '0;
      taken_q <= '0;
    end else begin
      for (int tag = 0; tag < 32; tag++) begin
        if (job_accept && disp_job_tag == 5'(tag)) begin
          live_q[tag]  <= 1'b1;
          taken_q[tag] <= 1'b0;
        end else begin
          if ((result_take && eng_res_tag == 5'(tag)) ||
              (eng_handback_valid && eng_handback_tag == 5'(tag))) begin
            live_q[tag] <= 1'b0;
          end
          if (job_present && lane_job_tag == 5'(tag)) taken_q[tag] <= 1'b1;
        end
      end
    end
  end

  // the band keeps one next job, which it starts or hands back unstarted
  logic       next_valid_q;
  logic [4:0] next_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_tag_q   <= '0;
    end else if (job_present) begin
      next_valid_q <= 1'b1;
      next_tag_q   <= lane_job_tag;
    end else if (band_back || band_job_start) begin
      next_valid_q <= 1'b0;
    end
  end

  // a tag is bound only while the engine does not hold it, and the units behind the lane end a job only
  // after the band has taken it. The band takes a job only into an empty next-job slot and hands back only
  // the job in that slot.
  always_comb begin
    if (rst_n) begin
      if (job_accept) assume (!live_q[disp_job_tag]);
      if (result_take) assume (taken_q[eng_res_tag]);
      if (band_back) assume (taken_q[band_back_tag] && next_valid_q && band_back_tag == next_tag_q);
      if (band_job_ready) assume (!next_valid_q);
    end
  end

  // table rows are answered one for one and in order, and a header row read while the engine holds the
  // job comes from the copy that the job pins, which holds a width that the profile store accepted
  logic        tbl_take;
  logic [ 6:0] open_q;
  logic [ 6:0] open_left;
  logic [63:0] header_q;
  logic [63:0] header_left;
  logic        header_live_q;

  assign tbl_take = eng_tbl_req_valid && prof_tbl_req_ready;
  assign open_left = open_q - 7'(prof_tbl_rsp_valid);
  assign header_left = prof_tbl_rsp_valid ? header_q >> 1 : header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= '0;
      header_q      <= '0;
      header_live_q <= 1'b0;
    end else begin
      open_q   <= open_left + 7'(tbl_take);
      header_q <= header_left | (64'(tbl_take && eng_tbl_req_row == HEADER_ROW) << open_left);
      if (tbl_take && eng_tbl_req_row == HEADER_ROW) header_live_q <= live_q[u_ctx.ctx_tag_q[u_ctx.copy_ptr_q]];
    end
  end

  always_comb begin
    if (rst_n && prof_tbl_rsp_valid) begin
      assume (open_q != 7'd0);
      if (header_q[0] && header_live_q) assume (width_ok(prof_tbl_rsp_data[WIDTH_LSB+:8]));
    end
  end

  // every job offered to the band
  always_comb begin
    if (rst_n && lane_job_valid) begin
      assert (lane_job_qlen != 16'd0 && lane_job_tlen != 16'd0);
      assert (width_ok(lane_job_header[WIDTH_LSB+:8]));
    end
  end

  // table copy and contexts
  logic [6:0] answered;
  logic [5:0] reads;
  logic       copy;

  assign answered = {1'b0, u_ctx.tbl_rsp_index_q} + 7'(u_ctx.tbl_rsp_valid_q);
  assign reads = u_ctx.tbl_reads;
  assign copy = u_ctx.copy_ptr_q;

  always_comb begin
    if (rst_n) begin
      assert (u_ctx.tbl_req_index_q <= reads && answered <= {1'b0, u_ctx.tbl_req_index_q});
      assert (open_q == {1'b0, u_ctx.tbl_req_index_q} - answered);
      assert (header_q == ((open_q != 7'd0 && answered == 7'd0) ? 64'd1 : 64'd0));
      if (u_ctx.tbl_req_index_q != 6'd0 || u_ctx.tbl_rsp_valid_q) begin
        assert (u_ctx.ctx_held_q[copy] && !u_ctx.ctx_tbl_done_q[copy]);
      end
      if (u_ctx.tbl_rsp_valid_q && u_ctx.tbl_rsp_index_q == 6'd0 && !u_ctx.ctx_presented_q[copy]) begin
        assert (width_ok(u_ctx.tbl_rsp_data_q[WIDTH_LSB+:8]));
      end
      if (header_q[0] && !u_ctx.ctx_presented_q[copy]) assert (header_live_q);
      for (int index = 0; index < 2; index++) begin
        if (u_ctx.ctx_held_q[index] && !u_ctx.ctx_tbl_done_q[index]) begin
          assert (u_ctx.ctx_hdr_done_q[index] == (copy == 1'(index) && u_ctx.tbl_rsp_index_q != 6'd0));
        end
        if (u_ctx.ctx_held_q[index] && u_ctx.ctx_tbl_done_q[index]) assert (u_ctx.ctx_hdr_done_q[index]);
      end
      for (int index = 0; index < 2; index++) begin
        if (u_ctx.ctx_held_q[index]) assert (u_ctx.ctx_qlen_q[index] != 16'd0 && u_ctx.ctx_tlen_q[index] != 16'd0);
        if (u_ctx.ctx_held_q[index] && !u_ctx.ctx_presented_q[index]) begin
          assert (live_q[u_ctx.ctx_tag_q[index]] && !taken_q[u_ctx.ctx_tag_q[index]]);
          if (u_ctx.ctx_hdr_done_q[index]) assert (width_ok(u_ctx.ctx_header_q[index][WIDTH_LSB+:8]));
        end
      end
      if (u_ctx.ctx_held_q == 2'b11 && u_ctx.ctx_presented_q == 2'b00) begin
        assert (u_ctx.ctx_tag_q[0] != u_ctx.ctx_tag_q[1]);
      end
    end
  end

  // checks of cln_unpack_ctx_checker, each under its own name. read_slang rejects the checker's
  // implications, so it cannot be bound and its checks are restated as immediate assertions. Its
  // flush_has_job and rewind_in_range check the band, and table_response_expected is the profile store rule
  // assumed above, so they are left out.
  logic         taken_ctx_q;
  logic         req_wait_q;
  logic [  9:0] req_fields_q;
  logic         offer_wait_q;
  logic [140:0] offer_fields_q;
  logic         lane_back_q;
  logic         band_back_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_ctx_q      <= 1'b0;
      req_wait_q       <= 1'b0;
      req_fields_q     <= '0;
      offer_wait_q     <= 1'b0;
      offer_fields_q   <= '0;
      lane_back_q      <= 1'b0;
      band_back_held_q <= 1'b0;
    end else begin
      if (job_present) taken_ctx_q <= u_ctx.present_ptr_q;
      req_wait_q       <= eng_tbl_req_valid && !prof_tbl_req_ready;
      req_fields_q     <= {eng_tbl_req_slot, eng_tbl_req_copy, eng_tbl_req_row};
      offer_wait_q     <= lane_job_valid && !band_job_ready;
      offer_fields_q   <= {lane_job_tag, lane_job_header, lane_job_status};
      lane_back_q      <= lane_back;
      band_back_held_q <= band_back_held;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (req_wait_q) begin
        table_request_held :
        assert (eng_tbl_req_valid && {eng_tbl_req_slot, eng_tbl_req_copy, eng_tbl_req_row} == req_fields_q);
      end
      if (offer_wait_q) begin
        job_held :
        assert (disp_park || u_ctx.present_kill ||
                (lane_job_valid && {lane_job_tag, lane_job_header, lane_job_status} == offer_fields_q));
      end
      if (lane_back) begin
        lane_back_parked : assert ((disp_park || u_ctx.present_kill) && !band_back);
      end
      if (band_back_held) begin
        band_back_own_job : assert (band_back_tag == u_ctx.ctx_tag_q[taken_ctx_q]);
      end
      if (lane_back_q) begin
        back_ctx_dropped :
        assert (u_ctx.ctx_presented_q[!u_ctx.present_ptr_q] && u_ctx.ctx_flush_q[!u_ctx.present_ptr_q]);
      end
      if (band_back_held_q) begin
        band_back_ctx_dropped : assert (u_ctx.ctx_flush_q[taken_ctx_q]);
      end
      if (band_back) begin
        band_back_without_take : assert (!band_job_ready);
      end
      if (band_back && u_ctx.ctx_held_q[taken_ctx_q] && u_ctx.ctx_presented_q[taken_ctx_q] &&
          band_back_tag == u_ctx.ctx_tag_q[taken_ctx_q]) begin
        band_back_flushes_held_job : assert (band_back_held);
      end
      table_reads_bounded : assert (open_q <= 7'd33);
      if (u_ctx.tbl_rsp_last) begin
        table_copy_complete : assert (open_q == 7'd0);
      end
    end
  end

  // the lane's record of the band's job follows the next-job slot
  always_comb begin
    if (rst_n) begin
      assert (taken_ctx_q == u_ctx.band_ptr_q);
      if (u_ctx.band_held_q) assert (u_ctx.ctx_held_q[taken_ctx_q] && u_ctx.ctx_presented_q[taken_ctx_q]);
      if (next_valid_q && taken_q[next_tag_q]) begin
        if (u_ctx.band_held_q) assert (u_ctx.ctx_tag_q[taken_ctx_q] == next_tag_q);
        if (u_ctx.ctx_held_q[taken_ctx_q] && u_ctx.ctx_tag_q[taken_ctx_q] == next_tag_q) assert (u_ctx.band_held_q);
      end
    end
  end

  // a lane hand-back of a killed job in the cycle after the band's take, until the next take
  logic take_q;
  logic crossed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q    <= 1'b0;
      crossed_q <= 1'b0;
    end else begin
      take_q <= job_present;
      if (job_present) crossed_q <= 1'b0;
      else if (lane_back && take_q && !disp_park) crossed_q <= 1'b1;
    end
  end

  // reachable cases, a job of each context taken by the band, a header row read after a hand-back, and
  // the band's hand-back of its job after a kill made the lane hand back the other context
  always_comb begin
    if (rst_n) begin
      cover (lane_job_valid && band_job_ready && lane_job_status == 8'h00 && !u_ctx.present_ptr_q);
      cover (lane_job_valid && band_job_ready && lane_job_status == 8'h00 && u_ctx.present_ptr_q);
      cover (header_q[0] && prof_tbl_rsp_valid && !header_live_q);
      cover (band_back_held && crossed_q && u_ctx.present_ptr_q == taken_ctx_q);
    end
  end

endmodule
