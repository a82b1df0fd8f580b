module cln_band_rows_formal #(
    parameter int NUM_CELLS = 64,
    parameter int ROW_W     = 40,
    parameter int COPIES    = (NUM_CELLS + 7) / 8,
    parameter int CKPT_W    = 107 + 2 * NUM_CELLS
) (
    input logic clk,
    input logic rst_n,
    input logic lane_job_valid,
    input logic [4:0] lane_job_tag,
    input logic [1:0] lane_job_mode,
    input logic lane_job_cigar,
    input logic lane_job_protein,
    input logic [15:0] lane_job_qlen,
    input logic [15:0] lane_job_tlen,
    input logic [127:0] lane_job_header,
    input logic [7:0] lane_job_status,
    input logic lane_qrow_valid,
    input logic [ROW_W-1:0] lane_qrow_data,
    input logic lane_qrow_error,
    input logic lane_tsym_valid,
    input logic [4:0] lane_tsym_data,
    input logic lane_tsym_error,
    input logic lane_qstart_valid,
    input logic [ROW_W-1:0] lane_qstart_data,
    input logic lane_qstart_error,
    input logic lane_tstart_valid,
    input logic [4:0] lane_tstart_data,
    input logic lane_tstart_error,
    input logic lane_rewind_ready,
    input logic disp_park,
    input logic [31:0] eng_tag_kill,
    input logic term_kmax_valid,
    input logic [5:0] term_kmax,
    input logic term_kmax_has,
    input logic term_stop,
    input logic [1:0] term_stop_seq,
    input logic term_res_done,
    input logic tb_start_ok,
    input logic tb_row_stall,
    input logic tb_tile_ok,
    input logic tb_bwd_valid,
    input logic tb_bwd_walk,
    input logic tb_bwd_keep,
    input logic [16:0] tb_bwd_step,
    input logic tb_bwd_stop,
    input logic ckpt_load_done,
    input logic ckpt_busy,
    input logic [CKPT_W-1:0] ckpt_band_in
);

  logic band_job_ready;
  logic band_qrow_ready;
  logic band_tsym_ready;
  logic band_qstart_ready;
  logic band_tstart_ready;
  logic band_flush;
  logic band_rewind_valid;
  logic [15:0] band_rewind_qrow;
  logic [15:0] band_rewind_tsym;
  logic band_busy;
  logic band_back;
  logic [4:0] band_back_tag;
  logic arr_adv;
  logic arr_load;
  logic [COPIES-1:0] arr_adv_copy;
  logic [COPIES-1:0] arr_load_copy;
  logic [COPIES-1:0] arr_restore_copy;
  logic [COPIES-1:0] arr_fill_copy;
  logic arr_pipe_adv;
  logic arr_restore;
  logic arr_restore_first;
  logic arr_fill;
  logic arr_move_cur;
  logic [COPIES-1:0] arr_move_cur_copy;
  logic [COPIES-1:0] arr_move_next_copy;
  logic arr_load_local;
  logic [7:0] arr_load_gap_open;
  logic [7:0] arr_load_gap_extend;
  logic arr_load_gap_two;
  logic [7:0] arr_load_gap_open2;
  logic [7:0] arr_load_gap_extend2;
  logic [5:0] arr_load_center;
  logic [NUM_CELLS-1:0] arr_live;
  logic [ROW_W-1:0] arr_row_data;
  logic [4:0] arr_sym_data;
  logic arr_shadow_row_we;
  logic [5:0] arr_shadow_row_idx;
  logic arr_shadow_sym_we;
  logic [5:0] arr_shadow_sym_idx;
  logic band_info_valid;
  logic [1:0] band_info_seq;
  logic [4:0] band_info_tag;
  logic [1:0] band_info_mode;
  logic band_info_cigar;
  logic [7:0] band_info_status;
  logic [15:0] band_info_qlen;
  logic [15:0] band_info_tlen;
  logic [31:0] band_info_zdrop;
  logic [31:0] band_info_min;
  logic band_info_two;
  logic band_info_edge2;
  logic band_tok_valid;
  logic band_tok_empty;
  logic band_tok_first;
  logic band_tok_last;
  logic band_tok_kill;
  logic band_tok_err;
  logic [15:0] band_tok_step;
  logic [15:0] band_tok_i0;
  logic [18:0] band_tok_diag;
  logic [5:0] band_tok_kend;
  logic band_tok_row;
  logic [24:0] band_tok_bound;
  logic [7:0] band_tok_gap_extend;
  logic [NUM_CELLS-1:0] band_tok_mat;
  logic tb_row_valid;
  logic tb_row_first;
  logic tb_row_move;
  logic tb_row_last;
  logic tb_row_two;
  logic band_bwd_err;
  logic band_bwd_end;
  logic band_keep_valid;
  logic [7:0] band_keep_tile;
  logic ckpt_save;
  logic [4:0] ckpt_save_idx;
  logic [CKPT_W-1:0] ckpt_band;
  logic ckpt_late;
  logic [6:0] ckpt_late_data;
  logic ckpt_load;
  logic [4:0] ckpt_load_idx;
  logic ckpt_next_valid;
  logic [4:0] ckpt_next_idx;

  cln_band #(
      .NUM_CELLS(NUM_CELLS),
      .ROW_W    (ROW_W),
      .CKPT_W   (CKPT_W),
      .COPIES   (COPIES)
  ) u_band (
      .clk(clk),
      .rst_n(rst_n),
      .lane_job_valid(lane_job_valid),
      .band_job_ready(band_job_ready),
      .lane_job_tag(lane_job_tag),
      .lane_job_mode(lane_job_mode),
      .lane_job_cigar(lane_job_cigar),
      .lane_job_protein(lane_job_protein),
      .lane_job_qlen(lane_job_qlen),
      .lane_job_tlen(lane_job_tlen),
      .lane_job_header(lane_job_header),
      .lane_job_status(lane_job_status),
      .lane_qrow_valid(lane_qrow_valid),
      .band_qrow_ready(band_qrow_ready),
      .lane_qrow_data(lane_qrow_data),
      .lane_qrow_error(lane_qrow_error),
      .lane_tsym_valid(lane_tsym_valid),
      .band_tsym_ready(band_tsym_ready),
      .lane_tsym_data(lane_tsym_data),
      .lane_tsym_error(lane_tsym_error),
      .lane_qstart_valid(lane_qstart_valid),
      .band_qstart_ready(band_qstart_ready),
      .lane_qstart_data(lane_qstart_data),
      .lane_qstart_error(lane_qstart_error),
      .lane_tstart_valid(lane_tstart_valid),
      .band_tstart_ready(band_tstart_ready),
      .lane_tstart_data(lane_tstart_data),
      .lane_tstart_error(lane_tstart_error),
      .band_flush(band_flush),
      .band_rewind_valid(band_rewind_valid),
      .lane_rewind_ready(lane_rewind_ready),
      .band_rewind_qrow(band_rewind_qrow),
      .band_rewind_tsym(band_rewind_tsym),
      .band_busy(band_busy),
      .disp_park(disp_park),
      .eng_tag_kill(eng_tag_kill),
      .band_back(band_back),
      .band_back_tag(band_back_tag),
      .arr_adv(arr_adv),
      .arr_load(arr_load),
      .arr_adv_copy(arr_adv_copy),
      .arr_load_copy(arr_load_copy),
      .arr_restore_copy(arr_restore_copy),
      .arr_fill_copy(arr_fill_copy),
      .arr_pipe_adv(arr_pipe_adv),
      .arr_restore(arr_restore),
      .arr_restore_first(arr_restore_first),
      .arr_fill(arr_fill),
      .arr_move_cur(arr_move_cur),
      .arr_move_cur_copy(arr_move_cur_copy),
      .arr_move_next_copy(arr_move_next_copy),
      .arr_load_local(arr_load_local),
      .arr_load_gap_open(arr_load_gap_open),
      .arr_load_gap_extend(arr_load_gap_extend),
      .arr_load_gap_two(arr_load_gap_two),
      .arr_load_gap_open2(arr_load_gap_open2),
      .arr_load_gap_extend2(arr_load_gap_extend2),
      .arr_load_center(arr_load_center),
      .arr_live(arr_live),
      .arr_row_data(arr_row_data),
      .arr_sym_data(arr_sym_data),
      .arr_shadow_row_we(arr_shadow_row_we),
      .arr_shadow_row_idx(arr_shadow_row_idx),
      .arr_shadow_sym_we(arr_shadow_sym_we),
      .arr_shadow_sym_idx(arr_shadow_sym_idx),
      .band_info_valid(band_info_valid),
      .band_info_seq(band_info_seq),
      .band_info_tag(band_info_tag),
      .band_info_mode(band_info_mode),
      .band_info_cigar(band_info_cigar),
      .band_info_status(band_info_status),
      .band_info_qlen(band_info_qlen),
      .band_info_tlen(band_info_tlen),
      .band_info_zdrop(band_info_zdrop),
      .band_info_min(band_info_min),
      .band_info_two(band_info_two),
      .band_info_edge2(band_info_edge2),
      .band_tok_valid(band_tok_valid),
      .band_tok_empty(band_tok_empty),
      .band_tok_first(band_tok_first),
      .band_tok_last(band_tok_last),
      .band_tok_kill(band_tok_kill),
      .band_tok_err(band_tok_err),
      .band_tok_step(band_tok_step),
      .band_tok_i0(band_tok_i0),
      .band_tok_diag(band_tok_diag),
      .band_tok_kend(band_tok_kend),
      .band_tok_row(band_tok_row),
      .band_tok_bound(band_tok_bound),
      .band_tok_gap_extend(band_tok_gap_extend),
      .band_tok_mat(band_tok_mat),
      .term_kmax_valid(term_kmax_valid),
      .term_kmax(term_kmax),
      .term_kmax_has(term_kmax_has),
      .term_stop(term_stop),
      .term_stop_seq(term_stop_seq),
      .term_res_done(term_res_done),
      .tb_start_ok(tb_start_ok),
      .tb_row_stall(tb_row_stall),
      .tb_row_valid(tb_row_valid),
      .tb_row_first(tb_row_first),
      .tb_row_move(tb_row_move),
      .tb_row_last(tb_row_last),
      .tb_row_two(tb_row_two),
      .tb_tile_ok(tb_tile_ok),
      .tb_bwd_valid(tb_bwd_valid),
      .tb_bwd_walk(tb_bwd_walk),
      .tb_bwd_keep(tb_bwd_keep),
      .tb_bwd_step(tb_bwd_step),
      .tb_bwd_stop(tb_bwd_stop),
      .band_bwd_err(band_bwd_err),
      .band_bwd_end(band_bwd_end),
      .band_keep_valid(band_keep_valid),
      .band_keep_tile(band_keep_tile),
      .ckpt_save(ckpt_save),
      .ckpt_save_idx(ckpt_save_idx),
      .ckpt_band(ckpt_band),
      .ckpt_late(ckpt_late),
      .ckpt_late_data(ckpt_late_data),
      .ckpt_load(ckpt_load),
      .ckpt_load_idx(ckpt_load_idx),
      .ckpt_next_valid(ckpt_next_valid),
      .ckpt_next_idx(ckpt_next_idx),
      .ckpt_load_done(ckpt_load_done),
      .ckpt_busy(ckpt_busy),
      .ckpt_band_in(ckpt_band_in)
  );

  localparam int POS_W = 19;
  localparam int STEP_W = 18;
  localparam int TILE_W = 9;
  localparam int TILES = 256;
  localparam int ENTRIES = 32;
  localparam [2:0] BWD_HOLD = 3'd1;
  localparam [2:0] BWD_LOAD = 3'd2;
  localparam [2:0] BWD_READ = 3'd3;
  localparam [2:0] BWD_REWIND = 3'd4;
  localparam [2:0] BWD_FILL = 3'd5;
  localparam [2:0] BWD_RUN = 3'd6;
  localparam [7:0] STATUS_OK = 8'h00;
  localparam int WIDTH_LSB = 16;

  // fields of a saved and a loaded checkpoint
  logic [POS_W-1:0] save_i0;
  logic [POS_W-1:0] save_next_i0;
  logic [POS_W-1:0] load_i0;
  logic [POS_W-1:0] load_next_i0;

  assign save_i0 = ckpt_band[0+:POS_W];
  assign save_next_i0 = ckpt_band[POS_W+:POS_W];
  assign load_i0 = ckpt_band_in[0+:POS_W];
  assign load_next_i0 = ckpt_band_in[POS_W+:POS_W];

  function automatic logic above_end(input logic [POS_W-1:0] row, input logic [15:0] qlen);
    return $signed(row) < $signed({3'd0, qlen});
  endfunction

  // tiles of 1,024 steps, or 512 for a two-piece job, in groups of 8,192 steps
  function automatic logic [3:0] part(input logic two, input logic [TILE_W-1:0] tile);
    return two ? tile[3:0] : {1'b0, tile[2:0]};
  endfunction

  function automatic logic [TILE_W-1:0] group_first(input logic two, input logic [TILE_W-1:0] tile);
    return two ? {tile[TILE_W-1:4], 4'd0} : {tile[TILE_W-1:3], 3'd0};
  endfunction

  function automatic logic [STEP_W-1:0] tile_step(input logic two, input logic [TILE_W-1:0] tile);
    return two ? {tile, 9'd0} : {tile[TILE_W-2:0], 10'd0};
  endfunction

  function automatic logic [12:0] tile_offset(input logic two, input logic [STEP_W-1:0] at);
    return two ? {4'd0, at[8:0]} : {3'd0, at[9:0]};
  endfunction

  function automatic logic [4:0] entry(input logic grouped, input logic two,
                                       input logic [TILE_W-1:0] tile);
    if (!grouped) begin
      return tile[4:0];
    end else if (part(two, tile) == 4'd0) begin
      return {1'b0, two ? tile[7:4] : tile[6:3]};
    end else begin
      return {1'b1, part(two, tile)};
    end
  endfunction

  // least number of quiet cycles at a step offset from the last save
  function automatic logic quiet_after(input logic [12:0] offset, input logic [3:0] quiet);
    return {9'd0, quiet} >= (offset == 13'd0 || offset > 13'd16 ? 13'd15 : offset - 1'b1);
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

  // entries saved since the running job was loaded, the rows of every entry as last saved, the last
  // step of the forward pass and the open load
  logic loaded_q;
  logic [ENTRIES-1:0] saved_q;
  logic [POS_W-1:0] saved_i0_q[ENTRIES];
  logic [POS_W-1:0] saved_next_i0_q[ENTRIES];
  logic fwd_adv_q;
  logic [STEP_W-1:0] fwd_step_q;
  logic load_open_q;
  logic [4:0] load_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      saved_q <= '0;
      fwd_adv_q <= 1'b0;
      load_open_q <= 1'b0;
    end else begin
      if (arr_load) begin
        loaded_q  <= 1'b1;
        saved_q   <= '0;
        fwd_adv_q <= 1'b0;
      end else begin
        if (ckpt_save) begin
          saved_q[ckpt_save_idx] <= 1'b1;
        end
        if (arr_adv && u_band.cj_active_q) begin
          fwd_adv_q <= 1'b1;
        end
      end
      if (ckpt_load) begin
        load_open_q <= 1'b1;
      end else if (ckpt_load_done) begin
        load_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ckpt_save) begin
      saved_i0_q[ckpt_save_idx] <= save_i0;
      saved_next_i0_q[ckpt_save_idx] <= save_next_i0;
    end
    if (arr_adv && u_band.cj_active_q) begin
      fwd_step_q <= u_band.cj_step_q;
    end
    if (ckpt_load) begin
      load_idx_q <= ckpt_load_idx;
    end
  end

  // store requests, the cycles since the last one and the store's settled mark
  logic request;
  logic late_due_q;
  logic [3:0] quiet_q;
  logic settled_q;

  assign request = ckpt_save || ckpt_load || ckpt_next_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_due_q <= 1'b0;
      quiet_q <= 4'd15;
      settled_q <= 1'b1;
    end else begin
      late_due_q <= ckpt_save;
      quiet_q <= request ? 4'd0 : (quiet_q == 4'd15 ? quiet_q : quiet_q + 1'b1);
      settled_q <= !request && !ckpt_busy;
    end
  end

  logic [POS_W-1:0] qlen_pos;
  logic [POS_W-1:0] nj_start_i0;
  logic nj_right;
  logic [16:0] nj_sum;
  logic [2:0] bwd_state;
  logic grouped;
  logic two;
  logic nj_two;
  logic refill;
  logic [TILE_W-1:0] bwd_tile;
  logic [TILE_W-1:0] load_tile;
  logic [TILE_W-1:0] fwd_tile;
  logic [STEP_W-1:0] step;
  logic backward;

  assign qlen_pos = {3'd0, u_band.cj_qlen_q};
  assign nj_start_i0 = -POS_W'(u_band.nj_width_q[6:1]);
  assign nj_right = $signed(
      nj_start_i0 + POS_W'(u_band.nj_width_q)
  ) >= $signed(
      {3'd0, u_band.nj_qlen_q}
  );
  assign nj_sum = {1'b0, u_band.nj_qlen_q} + {1'b0, u_band.nj_tlen_q};
  assign bwd_state = u_band.u_backward.bwd_state_q;
  assign grouped = u_band.cj_grouped_q;
  assign two = u_band.cj_two_q;
  assign nj_two = u_band.nj_two_q;
  assign refill = u_band.bwd_refill_q;
  assign bwd_tile = u_band.u_backward.bwd_tile_q;
  assign load_tile = refill ? group_first(two, bwd_tile) : bwd_tile;
  assign fwd_tile = two ? fwd_step_q[STEP_W-1:9] : {1'b0, fwd_step_q[STEP_W-1:10]};
  assign step = u_band.cj_step_q;
  assign backward = bwd_state inside {BWD_LOAD, BWD_READ, BWD_REWIND, BWD_FILL, BWD_RUN};

  always_comb begin
    if (rst_n) begin
      // checked by cln_lane_jobs
      if (lane_job_valid && lane_job_status == STATUS_OK) begin
        assume (lane_job_header[WIDTH_LSB+:8] >= 8'd1 && 32'(lane_job_header[WIDTH_LSB+:8]) <= NUM_CELLS);
        assume (lane_job_qlen != 16'd0 && lane_job_tlen != 16'd0);
      end

      // checked by cln_ckpt_loads
      assume (!ckpt_load_done || load_open_q);
      assume (!ckpt_load_done || (load_i0 == saved_i0_q[load_idx_q] && load_next_i0 == saved_next_i0_q[load_idx_q]));
      assume (!ckpt_busy || (quiet_q < 4'd9 && !settled_q));

      // checked by walk_on_forward_step of the band checker
      assume (!(bwd_state == BWD_HOLD && tb_bwd_valid && tb_bwd_walk) ||
              (fwd_adv_q && {1'b0, tb_bwd_step} <= fwd_step_q));

      // checked by kept_tile_is_last of the band checker
      assume (!(bwd_state == BWD_HOLD && tb_bwd_valid && tb_bwd_keep) ||
              (tb_bwd_walk && band_keep_valid &&
               (two ? tb_bwd_step[16:9] : {1'b0, tb_bwd_step[16:10]}) == band_keep_tile));

      // job fields
      if (u_band.nj_valid_q && !u_band.nj_refuse_q) begin
        assert (u_band.nj_width_q >= 7'd1 && 32'(u_band.nj_width_q) <= NUM_CELLS);
        assert (u_band.nj_qlen_q != 16'd0 && u_band.nj_tlen_q != 16'd0);
      end

      // store requests
      assert (ckpt_late == late_due_q);
      if (ckpt_save) assert (!ckpt_busy && !load_open_q && (settled_q || quiet_q >= 4'd9));
      if (ckpt_load) assert (!ckpt_busy && !ckpt_save && !load_open_q);
      if (u_band.u_backward.bwd_idle && !(u_band.cj_active_q && u_band.cj_tiled_q && fwd_adv_q)) begin
        assert (settled_q);
      end
      if (u_band.cj_active_q && u_band.cj_tiled_q && fwd_adv_q) begin
        assert (quiet_after(grouped ? step[12:0] : tile_offset(two, step), quiet_q));
      end
      if (bwd_state == BWD_RUN && refill && step != tile_step(two, load_tile)) begin
        assert (quiet_after(tile_offset(two, step), quiet_q));
      end

      // next job
      assert (!(u_band.nj_valid_q && u_band.nj_geo_q) || u_band.u_step.nj_move_q == !nj_right);
      assert (!u_band.nj_valid_q || u_band.nj_grouped_q == (nj_sum > (nj_two ? 17'd16385 : 17'd32769)));
      assert (!u_band.nj_valid_q || !u_band.nj_tiled_q || nj_sum > (nj_two ? 17'd513 : 17'd1025));

      // running job
      assert (loaded_q || (u_band.u_backward.bwd_idle && !u_band.cj_active_q));
      assert (!ckpt_save || loaded_q);
      if (loaded_q) begin
        assert (u_band.u_step.cj_next_i0_q + u_band.u_step.cj_next_hi_q == qlen_pos - 1'b1);
        assert (above_end(u_band.u_step.cj_i0_q, u_band.cj_qlen_q));
        assert (above_end(u_band.u_step.cj_next_i0_q, u_band.cj_qlen_q));
        assert (u_band.u_step.cj_width_q >= 7'd1);
        assert (grouped || !u_band.cj_tiled_q || u_band.u_step.cj_last_q <= (two ? 18'd16383 : 18'd32767));
      end

      // every save and every entry saved in this job
      assert (!ckpt_save || (above_end(
          save_i0, u_band.cj_qlen_q
      ) && above_end(
          save_next_i0, u_band.cj_qlen_q
      )));
      for (int index = 0; index < ENTRIES; index++) begin
        assert (!saved_q[index] || (above_end(saved_i0_q[index], u_band.cj_qlen_q) &&
                                    above_end(saved_next_i0_q[index], u_band.cj_qlen_q)));
      end

      // forward pass, every tile it entered is saved
      if (u_band.cj_active_q) begin
        assert (fwd_adv_q ? step == fwd_step_q + 1'b1 : step == '0);
        assert (step <= u_band.u_step.cj_last_q);
      end
      if (loaded_q && fwd_adv_q) begin
        assert (fwd_step_q <= u_band.u_step.cj_last_q);
      end
      if (loaded_q && fwd_adv_q && u_band.cj_tiled_q) begin
        for (int tile = 0; tile < TILES; tile++) begin
          if (tile <= int'(fwd_tile) && (!grouped || part(two, TILE_W'(tile)) == 4'd0)) begin
            assert (saved_q[entry(grouped, two, TILE_W'(tile))]);
          end
        end
      end

      // backward pass
      assert (load_open_q == (bwd_state == BWD_READ));
      assert (!load_open_q || saved_q[load_idx_q]);
      if (!u_band.u_backward.bwd_idle) begin
        assert (loaded_q);
        assert (u_band.cj_tiled_q);
        assert (!u_band.cj_active_q);
      end
      if (backward) begin
        assert (fwd_adv_q);
        assert (bwd_tile <= fwd_tile);
        assert (!refill || (grouped && part(two, bwd_tile) != 4'd0));
        assert (saved_q[entry(grouped, two, load_tile)]);
        if (grouped && !refill) begin
          for (int index = 1; index < 16; index++) begin
            if (index <= int'(part(two, bwd_tile))) begin
              assert (saved_q[16+index]);
            end
          end
        end
      end
      if (bwd_state inside {BWD_REWIND, BWD_FILL}) begin
        assert (step == tile_step(two, load_tile));
      end
      if (bwd_state == BWD_RUN) begin
        assert (step >= tile_step(two, load_tile));
        assert (step <= u_band.u_backward.bwd_end_step);
      end
      if (refill && bwd_state inside {BWD_REWIND, BWD_FILL, BWD_RUN}) begin
        for (int index = 1; index < 16; index++) begin
          if (tile_step(
                  two, load_tile + TILE_W'(index)
              ) < step && index <= int'(part(
                  two, bwd_tile
              ))) begin
            assert (saved_q[16+index]);
          end
        end
      end

      // every load and restore
      assert (!ckpt_load || saved_q[ckpt_load_idx]);
      assert (!arr_restore || (above_end(
          load_i0, u_band.cj_qlen_q
      ) && above_end(
          load_next_i0, u_band.cj_qlen_q
      )));

      // reachable cases
      cover (ckpt_save && u_band.cj_tiled_q);
      cover (arr_restore && !load_i0[POS_W-1]);
      cover (u_band.u_backward.bwd_run && arr_adv && u_band.u_step.move_after == 1'b1);
      cover (arr_adv && u_band.cj_active_q && u_band.u_step.cj_next_i0_q == qlen_pos - 1'b1);
      cover (bwd_state == BWD_HOLD && tb_bwd_valid && tb_bwd_keep);
    end
  end

endmodule
