module cln_unpack_fetch_checker #(
    parameter int SLOTS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         eng_rdma_req_valid,
    input logic                         rdma_req_ready,
    input logic [                 63:0] eng_rdma_req_addr,
    input logic [                 19:0] eng_rdma_req_len,
    input logic                         rdma_rsp_valid,
    input logic                         eng_rdma_rsp_ready,
    input logic                         issue,
    input logic [                  1:0] issue_index,
    input logic [                  8:0] issued_q          [0:3],
    input logic                         run_ctx,
    input logic                         q_ok,
    input logic                         t_ok,
    input logic                         q_ctx,
    input logic                         t_ctx,
    input logic                         book_ready,
    input logic                         book_valid,
    input logic [$clog2(2*SLOTS+5)-1:0] book_count
);

  // request handshake
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_rdma_req_valid && !rdma_req_ready |=>
      eng_rdma_req_valid && $stable(
      eng_rdma_req_addr
  ) && $stable(
      eng_rdma_req_len
  ));

  request_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_rdma_req_valid |-> eng_rdma_req_len != 20'd0 && eng_rdma_req_len <= 20'd256);

  // the running job reads first, and a job behind it reads its start band only
  running_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_index[1] != run_ctx |-> !(q_ok && q_ctx == run_ctx) && !(t_ok && t_ctx == run_ctx));

  start_band_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_index[1] != run_ctx |-> issued_q[issue_index] < 9'd2);

  // every beat is taken at once, so a lane never holds a reorder-buffer slot
  response_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> eng_rdma_rsp_ready);

  // bookkeeping
  issue_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> book_ready);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdma_rsp_valid && eng_rdma_rsp_ready |-> book_valid);

  // every chunk slot of both windows and both slots of each start band window
  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) book_count <= ($clog2(
      2 * SLOTS + 5
  ))'(2 * SLOTS + 4));

endmodule
