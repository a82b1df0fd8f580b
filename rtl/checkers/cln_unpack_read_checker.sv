module cln_unpack_read_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       disp_job_valid,
    input logic       eng_job_ready,
    input logic [4:0] disp_job_tag,
    input logic       eng_handback_valid,
    input logic [4:0] eng_handback_tag,
    input logic       eng_res_valid,
    input logic       wr_res_ready,
    input logic [4:0] eng_res_tag,
    input logic       fetch_issue,
    input logic       fetch_issue_ctx,
    input logic       qs_req_take,
    input logic       qr_ctx,
    input logic       ts_req_take,
    input logic       tr_ctx,
    input logic [9:0] ctx_tags
);

  // tags whose job the engine has handed back or whose result it has handed over, until the next binding
  logic [31:0] gone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gone_q <= '0;
    end else begin
      for (int tag = 0; tag < 32; tag++) begin
        if ((eng_handback_valid && eng_handback_tag == 5'(tag)) ||
            (eng_res_valid && wr_res_ready && eng_res_tag == 5'(tag))) begin
          gone_q[tag] <= 1'b1;
        end else if (disp_job_valid && eng_job_ready && disp_job_tag == 5'(tag)) begin
          gone_q[tag] <= 1'b0;
        end
      end
    end
  end

  // no read of a job after the engine has reported it gone
  main_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_issue |-> !gone_q[ctx_tags[5*fetch_issue_ctx+:5]]);

  query_start_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      qs_req_take |-> !gone_q[ctx_tags[5*qr_ctx+:5]]);

  target_start_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_req_take |-> !gone_q[ctx_tags[5*tr_ctx+:5]]);

endmodule
