module cln_tile_checker #(
    parameter int NUM_CELLS = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   band_info_valid,
    input logic                   band_info_cigar,
    input logic [            7:0] band_info_status,
    input logic [           15:0] band_info_qlen,
    input logic [           15:0] band_info_tlen,
    input logic                   band_info_two,
    input logic                   band_tok_valid,
    input logic                   band_tok_first,
    input logic                   arr_move_cur,
    input logic [8*NUM_CELLS-1:0] arr_ptr,
    input logic                   tb_row_valid,
    input logic                   tb_row_first,
    input logic                   tb_row_move,
    input logic                   tb_bwd_valid,
    input logic                   tb_bwd_walk,
    input logic                   tb_bwd_keep,
    input logic [           16:0] tb_bwd_step
);

  localparam int TILE_STEPS = 1024;
  localparam int TILE_STEPS_TWO = 512;

  // every pointer row of the forward pass, by step
  localparam int STORED_STEPS = 128 * TILE_STEPS;

  logic [8*NUM_CELLS:0] forward_rows[STORED_STEPS];
  int forward_job[STORED_STEPS];
  int job_count_q;
  int tile_steps_q;
  logic forward_tiled_q;
  logic forward_row_q;
  logic forward_move_q;
  int forward_step_q;
  int forward_next_q;

  // tile and step of each recomputed row
  logic recompute_q;
  logic recompute_started_q;
  int recompute_tile_q;
  int recompute_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_tiled_q <= 1'b0;
      forward_row_q <= 1'b0;
      forward_next_q <= 0;
      job_count_q <= 0;
      recompute_q <= 1'b0;
      recompute_started_q <= 1'b0;
    end else begin
      if (band_info_valid) begin
        tile_steps_q <= band_info_two ? TILE_STEPS_TWO : TILE_STEPS;
        forward_tiled_q <= band_info_cigar && (band_info_status == 8'h00) &&
            (int'(band_info_qlen) + int'(band_info_tlen) > (band_info_two ? TILE_STEPS_TWO : TILE_STEPS) + 1);
        recompute_q <= 1'b0;
        job_count_q <= job_count_q + 1;
      end
      // the token carries 16 bits of the step, and a job can run to step 131,068, so the steps are counted
      forward_row_q  <= band_tok_valid && forward_tiled_q;
      forward_step_q <= band_tok_first ? 0 : forward_next_q;
      forward_move_q <= arr_move_cur;
      if (band_tok_valid) begin
        forward_next_q <= band_tok_first ? 1 : forward_next_q + 1;
      end

      // a kept tile counts as the first tile, so the first recomputed row belongs to the tile below
      if (tb_bwd_valid && tb_bwd_walk) begin
        recompute_q <= 1'b1;
        recompute_started_q <= tb_bwd_keep;
        recompute_tile_q <= int'(tb_bwd_step) / tile_steps_q;
      end
      if (tb_row_valid && recompute_q) begin
        if (tb_row_first) begin
          recompute_index_q   <= 1;
          recompute_started_q <= 1'b1;
          if (recompute_started_q) begin
            recompute_tile_q <= recompute_tile_q - 1;
          end
        end else begin
          recompute_index_q <= recompute_index_q + 1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (forward_row_q && (forward_step_q < STORED_STEPS)) begin
      forward_rows[forward_step_q] <= {forward_move_q, arr_ptr};
      forward_job[forward_step_q]  <= job_count_q;
    end
  end

  // a recomputed row equals the forward pass's row of the same step
  int recompute_tile;
  int recompute_step;
  assign recompute_tile = (tb_row_first && recompute_started_q) ? recompute_tile_q - 1 : recompute_tile_q;
  assign recompute_step = recompute_tile * tile_steps_q + (tb_row_first ? 0 : recompute_index_q);

  // rows compared, read by the testbench so the check cannot pass without rows
  int rows_compared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_compared_q <= 0;
    end else if (tb_row_valid && recompute_q) begin
      rows_compared_q <= rows_compared_q + 1;
    end
  end

  // the row is compared in a register a cycle later, because a property that reads the arrays, even
  // through a net, makes the simulator sample both of them whole in every cycle
  logic recompute_check_q;
  logic recompute_match_q;

  always_ff @(posedge clk) begin
    recompute_check_q <= tb_row_valid && recompute_q;
    recompute_match_q <= recompute_step < STORED_STEPS && forward_job[recompute_step] == job_count_q &&
        forward_rows[recompute_step] == {tb_row_move, arr_ptr};
  end

  recompute_row_exact :
  assert property (@(posedge clk) disable iff (!rst_n) recompute_check_q |-> recompute_match_q);

endmodule
