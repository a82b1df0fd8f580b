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
    input logic       rdma_rsp_valid,
    input logic       eng_rdma_rsp_ready,
    input logic       rdma_rsp_last,
    input logic       fetch_issue,
    input logic       fetch_issue_ctx,
    input logic       qs_req_take,
    input logic       qr_ctx,
    input logic       ts_req_take,
    input logic       tr_ctx,
    input logic [9:0] ctx_tags,
    input logic [1:0] ctx_held_q,
    input logic [1:0] ctx_reads_q,

    // tags that the lane reports to the writer
    input logic [31:0] lane_tag_reads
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

  // context of every read in flight, in request order, as the responses return
  localparam int DEPTH = 16;

  logic [DEPTH-1:0] read_ctx_q;
  logic [      3:0] read_wr_q;
  logic [      3:0] read_rd_q;
  logic [      4:0] outstanding_q[2];
  logic             accept_ctx_q;
  logic             read_issue;
  logic             read_ctx;
  logic             read_end;

  assign read_issue = fetch_issue || qs_req_take || ts_req_take;
  assign read_ctx   = fetch_issue ? fetch_issue_ctx : qs_req_take ? qr_ctx : tr_ctx;
  assign read_end   = rdma_rsp_valid && eng_rdma_rsp_ready && rdma_rsp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wr_q        <= '0;
      read_rd_q        <= '0;
      outstanding_q[0] <= '0;
      outstanding_q[1] <= '0;
      accept_ctx_q     <= 1'b0;
    end else begin
      if (read_issue) begin
        read_ctx_q[read_wr_q] <= read_ctx;
        read_wr_q             <= read_wr_q + 1'b1;
      end
      if (read_end) begin
        read_rd_q <= read_rd_q + 1'b1;
      end
      for (int ctx = 0; ctx < 2; ctx++) begin
        outstanding_q[ctx] <= outstanding_q[ctx] + 5'(read_issue && read_ctx == 1'(ctx)) -
            5'(read_end && read_ctx_q[read_rd_q] == 1'(ctx));
      end
      if (disp_job_valid && eng_job_ready) begin
        accept_ctx_q <= !accept_ctx_q;
      end
    end
  end

  // a context takes its next job only once every read of its last job has returned, so no response of a
  // handed-back or stopped job can reach the job bound after it
  context_drained_at_binding :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_job_valid && eng_job_ready |-> outstanding_q[accept_ctx_q] == 5'd0);

  // every read in flight is reported under its job's tag, one cycle later, and nothing else is
  logic [1:0] reads_last_q;
  logic [9:0] tags_last_q;
  int         reported;
  int         reading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_last_q <= '0;
      tags_last_q  <= '0;
    end else begin
      reads_last_q <= ctx_reads_q;
      tags_last_q  <= ctx_tags;
    end
  end

  always_comb begin
    reported = $countones(lane_tag_reads);
    reading  = $countones(reads_last_q);
  end

  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_ctx
    reads_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_reads_q[ctx] == (outstanding_q[ctx] != 5'd0) && (!ctx_reads_q[ctx] || ctx_held_q[ctx]));

    reads_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        reads_last_q[ctx] |-> lane_tag_reads[tags_last_q[5*ctx+:5]]);
  end

  reads_only_reported :
  assert property (@(posedge clk) disable iff (!rst_n) reported <= reading);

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
