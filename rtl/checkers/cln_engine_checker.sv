module cln_engine_checker #(
    parameter int NUM_CELLS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        disp_job_valid,
    input logic        eng_job_ready,
    input logic [ 4:0] disp_job_tag,
    input logic [ 1:0] disp_job_mode,
    input logic [63:0] disp_job_qaddr,
    input logic [63:0] disp_job_taddr,
    input logic [15:0] disp_job_qlen,
    input logic [15:0] disp_job_tlen,
    input logic [ 2:0] disp_job_slot,
    input logic        eng_busy,
    input logic [ 6:0] eng_cells,
    input logic        eng_res_valid,
    input logic        wr_res_ready,
    input logic [ 4:0] eng_res_tag
);

  job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_job_valid && !eng_job_ready |=>
      disp_job_valid && $stable(
      {disp_job_tag, disp_job_mode, disp_job_qaddr, disp_job_taddr, disp_job_qlen,
                                 disp_job_tlen, disp_job_slot}
  ));

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_res_valid && !wr_res_ready |=> eng_res_valid && $stable(
      eng_res_tag
  ));

  busy_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) eng_res_valid |-> eng_busy);

  cells_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(eng_cells) <= NUM_CELLS);

endmodule
