module cln_band_checker #(
    parameter int NUM_CELLS = 64,
    parameter int ROW_W     = 256,
    parameter int RES_DEPTH = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           lane_job_valid,
    input logic                           band_job_ready,
    input logic [                    4:0] lane_job_tag,
    input logic [                   15:0] lane_job_qlen,
    input logic [                   15:0] lane_job_tlen,
    input logic [                  127:0] lane_job_header,
    input logic [                    7:0] lane_job_status,
    input logic                           lane_qrow_valid,
    input logic                           band_qrow_ready,
    input logic [              ROW_W-1:0] lane_qrow_data,
    input logic                           lane_qrow_error,
    input logic                           lane_tsym_valid,
    input logic                           band_tsym_ready,
    input logic [                    4:0] lane_tsym_data,
    input logic                           lane_tsym_error,
    input logic                           band_flush,
    input logic                           band_rewind_valid,
    input logic                           lane_rewind_ready,
    input logic                           arr_load,
    input logic                           nj_valid_q,
    input logic                           nj_kill_q,
    input logic                           nj_refuse_q,
    input logic [                    6:0] nj_width_q,
    input logic                           start_run,
    input logic                           start_empty,
    input logic                           nj_cigar_q,
    input logic                           nj_tiled_q,
    input logic                           tb_start_ok,
    input logic                           tb_pend_q,
    input logic [$clog2(RES_DEPTH+1)-1:0] band_credit_q,
    input logic                           nj_ready,
    input logic                           credit_ok,
    input logic                           loop_free,
    input logic                           disp_park,
    input logic                           band_back,
    input logic                           job_start,
    input logic                           shadow_row_want,
    input logic                           shadow_sym_want,
    input logic [                   31:0] eng_tag_kill,
    input logic [                   15:0] nj_qlen_q,
    input logic [                   15:0] nj_tlen_q,
    input logic                           arr_adv,
    input logic                           cj_active_q,
    input logic [                   17:0] cj_step_q,
    input logic [                    2:0] bwd_state_q,
    input logic                           tb_bwd_valid,
    input logic                           tb_bwd_walk,
    input logic                           tb_bwd_keep,
    input logic [                   16:0] tb_bwd_step,
    input logic                           band_keep_valid,
    input logic [                    7:0] band_keep_tile,
    input logic                           cj_tiled_q,
    input logic                           cj_two_q,
    input logic [                    1:0] nj_mode_q,
    input logic                           band_tok_row,
    input logic                           ckpt_save,
    input logic [                    4:0] ckpt_save_idx,
    input logic                           ckpt_load,
    input logic [                    4:0] ckpt_load_idx,
    input logic                           arr_restore,
    input logic [                   17:0] load_step,
    input logic                           bwd_refill_q
);

  localparam [2:0] BWD_HOLD = 3'd1;

  // a rewind drops what the streams hold, as a flush does
  wire rewind = band_rewind_valid && lane_rewind_ready;

  // lane handshakes hold
  // only a park or a kill withdraws an offered job
  job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_job_valid && !band_job_ready && !eng_tag_kill[lane_job_tag] |=> disp_park ||
      lane_job_valid && $stable(
      {lane_job_tag, lane_job_qlen, lane_job_tlen, lane_job_header, lane_job_status}
  ));

  // a park or a kill may withdraw the items of a job it hands back
  row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_qrow_valid && !band_qrow_ready && !band_flush && !disp_park && !band_back && !rewind |=>
      lane_qrow_valid && $stable(
      {lane_qrow_data, lane_qrow_error}
  ));

  sym_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tsym_valid && !band_tsym_ready && !band_flush && !disp_park && !band_back && !rewind |=>
      lane_tsym_valid && $stable(
      {lane_tsym_data, lane_tsym_error}
  ));

  flush_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) band_flush |-> !band_qrow_ready && !band_tsym_ready);

  // job starts
  one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_run && start_empty));

  load_runs :
  assert property (@(posedge clk) disable iff (!rst_n) arr_load |-> nj_valid_q && !nj_refuse_q);

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(band_credit_q) <= RES_DEPTH);

  width_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      nj_valid_q && !nj_refuse_q |-> nj_width_q >= 7'd1 && 32'(nj_width_q) <= NUM_CELLS);

  // a parked band starts nothing and hands its next job back at once
  parked_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_park |-> !job_start && !shadow_row_want && !shadow_sym_want);

  back_next_job :
  assert property (@(posedge clk) disable iff (!rst_n) band_back |-> nj_valid_q && (disp_park || nj_kill_q));

  back_empties_slot :
  assert property (@(posedge clk) disable iff (!rst_n) band_back |=> !nj_valid_q);

  // pointer store
  cigar_start_on_free_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_run && nj_cigar_q |-> tb_start_ok && !tb_pend_q);

  // descriptor checks
  // a descriptor of query or target length 0 completes with BAD_LENGTH and never reaches an engine
  lengths_above_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      nj_valid_q && !nj_refuse_q |-> nj_qlen_q != 16'd0 && nj_tlen_q != 16'd0);

  // last step of the forward pass
  logic forward_taken_q;
  logic [17:0] forward_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_taken_q <= 1'b0;
      forward_last_q  <= '0;
    end else if (arr_load) begin
      forward_taken_q <= 1'b0;
    end else if (arr_adv && cj_active_q) begin
      forward_taken_q <= 1'b1;
      forward_last_q  <= cj_step_q;
    end
  end

  // the result step of a held tiled job is a step its forward pass took
  walk_on_forward_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      bwd_state_q == BWD_HOLD && tb_bwd_valid && tb_bwd_walk |->
      forward_taken_q && {1'b0, tb_bwd_step} <= forward_last_q);

  // first forward step whose band holds a matrix cell of the last query row, in a semi-global job
  logic forward_semi_q;
  logic forward_row_q;
  logic [17:0] forward_row_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_semi_q <= 1'b0;
      forward_row_q  <= 1'b0;
    end else if (arr_load) begin
      forward_semi_q <= nj_mode_q == 2'd1;
      forward_row_q  <= 1'b0;
    end else if (arr_adv && cj_active_q && band_tok_row && !forward_row_q) begin
      forward_row_q <= 1'b1;
      forward_row_step_q <= cj_step_q;
    end
  end

  function automatic logic [7:0] tile_of(input logic two, input logic [17:0] step);
    return two ? step[16:9] : {1'b0, step[16:10]};
  endfunction

  // the kept tile is the last tile of the forward pass, or the tile in which a semi-global job's last query
  // row enters the band when that comes earlier, and it holds the result step
  logic [7:0] kept_tile;
  assign kept_tile = (forward_semi_q && forward_row_q &&
                      tile_of(cj_two_q, forward_row_step_q) < tile_of(cj_two_q, forward_last_q)) ?
      tile_of(cj_two_q, forward_row_step_q) : tile_of(cj_two_q, forward_last_q);

  kept_tile_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      bwd_state_q == BWD_HOLD && tb_bwd_valid && tb_bwd_keep |->
      tb_bwd_walk && band_keep_valid && cj_tiled_q && tile_of(cj_two_q, {1'b0, tb_bwd_step}) == band_keep_tile &&
      band_keep_tile == kept_tile);

  kept_tile_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      bwd_state_q == BWD_HOLD && band_keep_valid |-> band_keep_tile == kept_tile);

  // checkpoint entries, with the step each one holds, and the lowest tile that the backward pass has
  // restored. Every tile below it may still be restored, from its own entry or through a group refill.
  localparam int ENTRIES = 32;

  logic [ENTRIES-1:0] entry_live_q;
  logic [17:0] entry_step_q[ENTRIES];
  logic [17:0] restored_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_live_q   <= '0;
      restored_low_q <= '1;
    end else if (arr_load) begin
      entry_live_q   <= '0;
      restored_low_q <= '1;
    end else begin
      if (ckpt_save) begin
        entry_live_q[ckpt_save_idx] <= 1'b1;
      end
      if (arr_restore && !bwd_refill_q) begin
        restored_low_q <= load_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ckpt_save) begin
      entry_step_q[ckpt_save_idx] <= cj_step_q;
    end
  end

  // a save never writes over an entry that a later restore still needs
  ckpt_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_save && !arr_load && entry_live_q[ckpt_save_idx] |->
      entry_step_q[ckpt_save_idx] >= restored_low_q);

  // and a load finds the state before the first step it restores
  ckpt_load_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_load |-> entry_live_q[ckpt_load_idx] && entry_step_q[ckpt_load_idx] == load_step);

  // test plan covers
  tile_kept :
  cover property (@(posedge clk) disable iff (!rst_n) bwd_state_q == BWD_HOLD && tb_bwd_valid && tb_bwd_keep);

  tile_kept_above_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      bwd_state_q == BWD_HOLD && tb_bwd_valid && tb_bwd_keep && band_keep_tile != 8'd0);

  semi_tile_kept_early :
  cover property (@(posedge clk) disable iff (!rst_n)
      bwd_state_q == BWD_HOLD && tb_bwd_valid && tb_bwd_keep && forward_semi_q &&
      band_keep_tile != tile_of(cj_two_q, forward_last_q));

  start_held_by_store :
  cover property (@(posedge clk) disable iff (!rst_n)
      nj_valid_q && !nj_refuse_q && nj_cigar_q && nj_ready && credit_ok && loop_free && !tb_start_ok);

endmodule
