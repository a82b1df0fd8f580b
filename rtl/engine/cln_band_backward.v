module cln_band_backward #(
    parameter NUM_CELLS = 64,
    parameter COPIES    = (NUM_CELLS + 7) / 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              arr_load,
    input  wire              arr_adv,
    input  wire              stop_now,
    input  wire              cj_done,
    input  wire              cj_active_q,
    input  wire              fwd_rows_q,
    input  wire              cj_tiled_q,
    input  wire              cj_grouped_q,
    input  wire              cj_two_q,
    input  wire [      17:0] cj_step_q,
    input  wire [      15:0] cj_qlen_q,
    input  wire [      15:0] cj_tlen_q,
    input  wire              row_need,
    input  wire              sym_need,
    input  wire              lane_qrow_valid,
    input  wire              lane_qrow_error,
    input  wire              lane_tsym_valid,
    input  wire              lane_tsym_error,
    output wire              band_rewind_valid,
    input  wire              lane_rewind_ready,
    output wire [      15:0] band_rewind_qrow,
    output wire [      15:0] band_rewind_tsym,
    input  wire              tb_tile_ok,
    input  wire              tb_bwd_valid,
    input  wire              tb_bwd_walk,
    input  wire              tb_bwd_keep,
    input  wire [      16:0] tb_bwd_step,
    input  wire              tb_bwd_stop,
    output reg               band_bwd_err,
    output reg               band_bwd_end,
    output reg               band_keep_valid,
    output reg  [       7:0] band_keep_tile,
    output wire              bwd_idle,
    output wire              bwd_run,
    output reg               bwd_stop_q,
    output reg               bwd_refill_q,
    output wire              bwd_leave,
    output wire              bwd_tile_last,
    output wire              bwd_replay,
    output wire [       6:0] bwd_replay_kmax,
    output wire [      17:0] load_step,
    output wire              arr_restore,
    output wire [COPIES-1:0] arr_restore_copy,
    output wire              arr_restore_first,
    output wire              arr_fill,
    output wire [COPIES-1:0] arr_fill_copy,
    output wire              fill_row_in,
    output wire              fill_sym_in,
    output wire              ckpt_save,
    output wire [       4:0] ckpt_save_idx,
    output reg               ckpt_late,
    output wire              ckpt_load,
    output wire [       4:0] ckpt_load_idx,
    output wire              ckpt_next_valid,
    output wire [       4:0] ckpt_next_idx,
    input  wire              ckpt_load_done,
    input  wire              ckpt_busy,
    input  wire [      18:0] ckpt_i0,
    input  wire [      13:0] ckpt_kmax
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEP_W = 18;
  localparam POS_W = 19;
  localparam OFFSET_W = $clog2(CLN_TILE_STEPS);
  localparam OFFSET_TWO_W = $clog2(CLN_TILE_STEPS_TWO);
  localparam GROUP_W = $clog2(CLN_GROUP_STEPS / CLN_TILE_STEPS);
  localparam GROUP_TWO_W = $clog2(CLN_GROUP_STEPS / CLN_TILE_STEPS_TWO);
  localparam TILE_W = STEP_W - OFFSET_TWO_W;
  localparam PART_W = GROUP_TWO_W;
  localparam GROUP_STEP_W = $clog2(CLN_GROUP_STEPS);
  localparam [STEP_W-1:0] TILE_LAST = CLN_TILE_STEPS - 1;
  localparam [STEP_W-1:0] TILE_LAST_TWO = CLN_TILE_STEPS_TWO - 1;
  localparam [TILE_W-1:0] GROUP_MASK = ~((1 << GROUP_W) - 1);
  localparam [TILE_W-1:0] GROUP_MASK_TWO = ~((1 << GROUP_TWO_W) - 1);
  localparam FILL_W = $clog2(NUM_CELLS);
  localparam [FILL_W-1:0] FILL_LAST = {FILL_W{1'b1}};
  localparam [POS_W-1:0] CELLS_POS = NUM_CELLS - 1;

  localparam [2:0] BWD_IDLE = 3'd0;
  localparam [2:0] BWD_HOLD = 3'd1;
  localparam [2:0] BWD_LOAD = 3'd2;
  localparam [2:0] BWD_READ = 3'd3;
  localparam [2:0] BWD_REWIND = 3'd4;
  localparam [2:0] BWD_FILL = 3'd5;
  localparam [2:0] BWD_RUN = 3'd6;
  localparam [2:0] BWD_END = 3'd7;

  reg [2:0] bwd_state_q;
  reg [TILE_W-1:0] bwd_tile_q;
  reg [STEP_W-1:0] bwd_res_step_q;
  reg [FILL_W-1:0] fill_count_q;
  reg [POS_W-1:0] fill_i_q;
  reg [POS_W-1:0] fill_j_q;
  reg fill_row_in_q;
  reg fill_sym_in_q;
  reg [1:0] replay_q;
  reg [13:0] replay_kmax_q;

  assign bwd_idle = bwd_state_q == BWD_IDLE;
  assign bwd_run  = bwd_state_q == BWD_RUN;
  wire bwd_fill = bwd_state_q == BWD_FILL;

  // tiles of 1,024 steps, or 512 for a two-piece job, and groups of 8,192 steps in both
  function automatic [TILE_W-1:0] tile_of;
    input two;
    input [TILE_W-1:0] step_high;
    begin
      tile_of = two ? step_high : {1'b0, step_high[TILE_W-1:1]};
    end
  endfunction

  function automatic [STEP_W-1:0] step_of;
    input two;
    /* verilator lint_off UNUSEDSIGNAL */
    // a single-piece tile number never reaches its top bit
    input [TILE_W-1:0] tile;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      step_of = two ? {tile, {OFFSET_TWO_W{1'b0}}} : {tile[TILE_W-2:0], {OFFSET_W{1'b0}}};
    end
  endfunction

  function automatic [PART_W-1:0] part_of;
    input two;
    input [PART_W-1:0] tile_low;
    begin
      part_of = two ? tile_low : {1'b0, tile_low[GROUP_W-1:0]};
    end
  endfunction

  function automatic [TILE_W-1:0] group_tile;
    input two;
    input [TILE_W-1:0] tile;
    begin
      group_tile = tile & (two ? GROUP_MASK_TWO : GROUP_MASK);
    end
  endfunction

  // a refill runs from its group's checkpoint to the first step of the tile, saving the tiles between
  wire [TILE_W-1:0] load_tile = bwd_refill_q ? group_tile(cj_two_q, bwd_tile_q) : bwd_tile_q;
  assign load_step = step_of(cj_two_q, load_tile);
  wire [STEP_W-1:0] bwd_tile_step = step_of(cj_two_q, bwd_tile_q);
  wire [STEP_W-1:0] bwd_tile_end = bwd_tile_step | (cj_two_q ? TILE_LAST_TWO : TILE_LAST);
  wire bwd_res_tile = bwd_tile_q == tile_of(cj_two_q, bwd_res_step_q[STEP_W-1:OFFSET_TWO_W]);
  wire [STEP_W-1:0] bwd_run_end = bwd_res_tile ? bwd_res_step_q : bwd_tile_end;
  wire [STEP_W-1:0] bwd_end_step = bwd_refill_q ? bwd_tile_step : bwd_run_end;
  assign bwd_tile_last = arr_adv && bwd_run && (cj_step_q == bwd_end_step);
  wire tile_refill = cj_grouped_q && (part_of(cj_two_q, bwd_tile_q[PART_W-1:0]) == {PART_W{1'b0}});

  assign bwd_leave   = (bwd_state_q == BWD_END) && !ckpt_busy;

  // start band fill of a recompute, one row and one symbol per cycle whether in range or not
  // the range flags of a fill position are registered with it, so the stream handshakes start at a flop
  assign fill_row_in = fill_row_in_q;
  assign fill_sym_in = fill_sym_in_q;
  wire [POS_W-1:0] fill_i_start = ckpt_i0;
  wire [POS_W-1:0] fill_j_start = {1'b0, load_step} - ckpt_i0 - CELLS_POS;
  wire [POS_W-1:0] fill_i_inc = fill_i_q + 1'b1;
  wire [POS_W-1:0] fill_j_inc = fill_j_q + 1'b1;
  wire fill_ok = (!fill_row_in || lane_qrow_valid) && (!fill_sym_in || lane_tsym_valid);
  assign arr_fill = bwd_fill && fill_ok;
  wire fill_last = arr_fill && (fill_count_q == FILL_LAST);

  // a restored band replays the band maxima of the two steps before its checkpoint
  assign bwd_replay = replay_q[0];
  assign bwd_replay_kmax = replay_kmax_q[6:0];

  // restore and fill enables seen by the cells, each from its own copy of the read and fill states
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_enable_copy
      reg bwd_read_copy_q;
      reg bwd_fill_copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bwd_read_copy_q <= 1'b0;
          bwd_fill_copy_q <= 1'b0;
        end else begin
          if (ckpt_load) begin
            bwd_read_copy_q <= 1'b1;
          end else if (ckpt_load_done) begin
            bwd_read_copy_q <= 1'b0;
          end
          if (band_rewind_valid && lane_rewind_ready) begin
            bwd_fill_copy_q <= 1'b1;
          end else if (fill_last) begin
            bwd_fill_copy_q <= 1'b0;
          end
        end
      end

      assign arr_restore_copy[copy] = bwd_read_copy_q && ckpt_load_done && !bwd_stop_q;
      assign arr_fill_copy[copy] = bwd_fill_copy_q && fill_ok;
    end
  endgenerate

  // store entry of a tile. Group g keeps entry g, and the refilled tiles of one group take 16 plus their
  // place in the group (17 to 23, or 17 to 31 for a two-piece job), so a refill never writes over a group.
  function automatic [4:0] ckpt_entry;
    input grouped;
    input two;
    /* verilator lint_off UNUSEDSIGNAL */
    // a job has at most 128 tiles, or 256 of a two-piece job
    input [TILE_W-1:0] tile;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [PART_W-1:0] part;
    begin
      part = part_of(two, tile[PART_W-1:0]);
      if (!grouped) begin
        ckpt_entry = tile[4:0];
      end else if (part == {PART_W{1'b0}}) begin
        ckpt_entry = {1'b0, two ? tile[GROUP_TWO_W+:4] : tile[GROUP_W+:4]};
      end else begin
        ckpt_entry = {1'b1, part};
      end
    end
  endfunction

  // checkpoint saves of the forward pass and of a refill
  wire [TILE_W-1:0] step_tile = tile_of(cj_two_q, cj_step_q[STEP_W-1:OFFSET_TWO_W]);
  wire tile_start = (cj_step_q[OFFSET_TWO_W-1:0] == {OFFSET_TWO_W{1'b0}}) &&
      (cj_two_q || !cj_step_q[OFFSET_TWO_W]);
  wire group_start = cj_step_q[GROUP_STEP_W-1:0] == {GROUP_STEP_W{1'b0}};
  wire save_forward = cj_active_q && cj_tiled_q && tile_start && (!cj_grouped_q || group_start);
  wire save_refill = bwd_run && bwd_refill_q && tile_start && !group_start;
  assign ckpt_save = arr_adv && (save_forward || save_refill);
  assign ckpt_save_idx = ckpt_entry(cj_grouped_q, cj_two_q, step_tile);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_late <= 1'b0;
    end else begin
      ckpt_late <= ckpt_save;
    end
  end

  // tile of the last forward step that wrote a row, whose rows the store holds when the pass ends
  wire keep_step = arr_adv && cj_active_q && fwd_rows_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_keep_valid <= 1'b0;
    end else if (arr_load) begin
      band_keep_valid <= 1'b0;
    end else if (keep_step && cj_tiled_q) begin
      band_keep_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (keep_step) begin
      band_keep_tile <= step_tile[7:0];
    end
  end

  // backward pass, tiles from the result down, each restored, refetched, filled and recomputed
  wire fill_err = arr_fill && ((fill_row_in && lane_qrow_error) || (fill_sym_in && lane_tsym_error));
  wire run_err = arr_adv && bwd_run && ((row_need && lane_qrow_error) || (sym_need && lane_tsym_error));
  wire bwd_err = fill_err || run_err;

  // a kept tile is walked from the forward pass's rows, so the recompute starts at the tile below
  wire [TILE_W-1:0] res_tile = tile_of(cj_two_q, {1'b0, tb_bwd_step[16:OFFSET_TWO_W]});
  wire [TILE_W-1:0] first_tile = tb_bwd_keep ? res_tile - 1'b1 : res_tile;
  wire bwd_recompute = tb_bwd_walk && !(tb_bwd_keep && (res_tile == {TILE_W{1'b0}}));

  assign ckpt_load = (bwd_state_q == BWD_LOAD) && !bwd_stop_q && tb_tile_ok && !ckpt_busy;
  assign ckpt_load_idx = ckpt_entry(cj_grouped_q, cj_two_q, load_tile);
  assign arr_restore = (bwd_state_q == BWD_READ) && ckpt_load_done && !bwd_stop_q;
  assign arr_restore_first = load_tile == {TILE_W{1'b0}};
  assign band_rewind_valid = bwd_state_q == BWD_REWIND;
  assign band_rewind_qrow = fill_i_q[POS_W-1] ? 16'd0 : fill_i_q[15:0];
  assign band_rewind_tsym = fill_j_q[POS_W-1] ? 16'd0 : fill_j_q[15:0];

  // entry of the next load, named while a tile that saves nothing is recomputed
  wire [TILE_W-1:0] next_tile = bwd_tile_q - 1'b1;
  wire [TILE_W-1:0] next_load_tile = tile_refill ? group_tile(cj_two_q, next_tile) : next_tile;
  assign ckpt_next_valid = bwd_run && !bwd_refill_q && !bwd_stop_q && (bwd_tile_q != {TILE_W{1'b0}});
  assign ckpt_next_idx = ckpt_entry(cj_grouped_q, cj_two_q, next_load_tile);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_state_q <= BWD_IDLE;
      bwd_stop_q <= 1'b0;
      band_bwd_err <= 1'b0;
      band_bwd_end <= 1'b0;
      replay_q <= 2'b00;
    end else begin
      band_bwd_err <= bwd_err && !bwd_stop_q;
      band_bwd_end <= bwd_leave;
      if (bwd_leave) begin
        bwd_stop_q <= 1'b0;
      end else if (!bwd_idle && (tb_bwd_stop || bwd_err)) begin
        bwd_stop_q <= 1'b1;
      end
      if (arr_load) begin
        replay_q <= 2'b00;
      end else if (arr_restore) begin
        replay_q <= 2'b11;
      end else if (arr_adv) begin
        replay_q <= {1'b0, replay_q[1]};
      end
      case (bwd_state_q)
        BWD_IDLE: begin
          if ((stop_now || cj_done) && cj_tiled_q) begin
            bwd_state_q <= BWD_HOLD;
          end
        end
        BWD_HOLD: begin
          if (tb_bwd_valid) begin
            bwd_state_q <= bwd_recompute ? BWD_LOAD : BWD_END;
          end
        end
        BWD_LOAD: begin
          if (bwd_stop_q) begin
            bwd_state_q <= BWD_END;
          end else if (ckpt_load) begin
            bwd_state_q <= BWD_READ;
          end
        end
        BWD_READ: begin
          if (ckpt_load_done) begin
            bwd_state_q <= bwd_stop_q ? BWD_END : BWD_REWIND;
          end
        end
        BWD_REWIND: begin
          if (lane_rewind_ready) begin
            bwd_state_q <= BWD_FILL;
          end
        end
        BWD_FILL: begin
          if (fill_last) begin
            bwd_state_q <= (bwd_stop_q || fill_err) ? BWD_END : BWD_RUN;
          end
        end
        BWD_RUN: begin
          if (bwd_stop_q) begin
            bwd_state_q <= BWD_END;
          end else if (bwd_tile_last) begin
            bwd_state_q <= (!bwd_refill_q && (bwd_tile_q == {TILE_W{1'b0}})) ? BWD_END : BWD_LOAD;
          end
        end
        default: begin
          if (bwd_leave) begin
            bwd_state_q <= BWD_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((bwd_state_q == BWD_HOLD) && tb_bwd_valid) begin
      bwd_tile_q <= first_tile;
      bwd_res_step_q <= {1'b0, tb_bwd_step};
      bwd_refill_q <= cj_grouped_q && (part_of(cj_two_q, first_tile[PART_W-1:0]) != {PART_W{1'b0}});
    end else if (bwd_tile_last && bwd_refill_q) begin
      bwd_refill_q <= 1'b0;
    end else if (bwd_tile_last) begin
      bwd_tile_q   <= bwd_tile_q - 1'b1;
      bwd_refill_q <= tile_refill;
    end
    if (arr_restore) begin
      fill_count_q <= {FILL_W{1'b0}};
      fill_i_q <= fill_i_start;
      fill_j_q <= fill_j_start;
      fill_row_in_q <= !fill_i_start[POS_W-1] && (fill_i_start < {3'd0, cj_qlen_q});
      fill_sym_in_q <= !fill_j_start[POS_W-1] && (fill_j_start < {3'd0, cj_tlen_q});
      replay_kmax_q <= ckpt_kmax;
    end else if (arr_fill) begin
      fill_count_q <= fill_count_q + 1'b1;
      fill_i_q <= fill_i_inc;
      fill_j_q <= fill_j_inc;
      fill_row_in_q <= !fill_i_inc[POS_W-1] && (fill_i_inc < {3'd0, cj_qlen_q});
      fill_sym_in_q <= !fill_j_inc[POS_W-1] && (fill_j_inc < {3'd0, cj_tlen_q});
    end else if (arr_adv) begin
      replay_kmax_q <= {7'd0, replay_kmax_q[13:7]};
    end
  end

endmodule
