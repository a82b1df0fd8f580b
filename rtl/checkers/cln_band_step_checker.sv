module cln_band_step_checker #(
    parameter int NUM_CELLS = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 arr_adv,
    input logic                 arr_load,
    input logic                 arr_pipe_adv,
    input logic [NUM_CELLS-1:0] arr_live,
    input logic [NUM_CELLS-1:0] band_tok_mat,
    input logic                 band_tok_row,
    input logic                 band_tok_valid,
    input logic                 band_tok_kill,
    input logic                 cj_active_q,
    input logic                 cj_more,
    input logic [         17:0] cj_step_q,
    input logic [         17:0] cj_last_q,
    input logic [          4:0] cj_tag_q,
    input logic                 cj_rows,
    input logic                 bwd_run,
    input logic                 tb_row_stall,
    input logic [         31:0] eng_tag_kill,
    input logic                 kill_now,
    input logic                 stop_now
);

  function automatic logic contiguous(input logic [NUM_CELLS-1:0] mask);
    return (((mask | (mask - 1'b1)) + 1'b1) & mask) == '0;
  endfunction

  // steps
  step_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) cj_active_q |-> cj_step_q <= cj_last_q);

  step_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv |-> (cj_active_q || bwd_run) && arr_pipe_adv);

  end_cell_live :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv && !cj_more |-> band_tok_row);

  // live and matrix intervals
  live_interval :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv |-> arr_live != '0 && contiguous(
      arr_live
  ));

  matrix_inside_live :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv |-> contiguous(
      band_tok_mat
  ) && (band_tok_mat & ~arr_live) == '0);

  // pointer store
  no_step_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) arr_adv && cj_rows |-> !tb_row_stall);

  // a killed job stops on the cycle after the band samples its mark
  kill_stops_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cj_active_q && eng_tag_kill[cj_tag_q] && !arr_load |=> !cj_active_q || kill_now || stop_now);

  kill_token_without_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_now |-> !arr_adv && !band_tok_valid && band_tok_kill && arr_pipe_adv);

  kill_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n) kill_now |=> !cj_active_q || $past(
      arr_load
  ));

endmodule
