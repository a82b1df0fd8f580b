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
    input logic        disp_park,
    input logic        eng_handback_valid,
    input logic [ 4:0] eng_handback_tag,
    input logic        eng_busy,
    input logic [ 6:0] eng_cells,
    input logic        eng_tbl_req_valid,
    input logic        prof_tbl_req_ready,
    input logic        prof_tbl_rsp_valid,
    input logic        eng_rdma_req_valid,
    input logic        rdma_req_ready,
    input logic        rdma_rsp_valid,
    input logic        eng_rdma_rsp_ready,
    input logic        rdma_rsp_last,
    input logic        eng_res_valid,
    input logic        wr_res_ready,
    input logic [ 4:0] eng_res_tag,
    input logic        eng_cig_valid,
    input logic        wr_cig_ready,
    input logic [ 4:0] eng_cig_tag,
    input logic        eng_cig_first,
    input logic [31:0] eng_cig_word
);

  localparam int TAGS = 32;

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

  // jobs the engine holds, from acceptance to the result taken or the hand-back
  logic [TAGS-1:0] live_q;
  logic [TAGS-1:0] first_q;
  logic [TAGS-1:0] offered_q;
  logic            job_open_q;
  logic [     4:0] job_tag_q;
  logic [     3:0] tbl_open_q;
  logic [     4:0] read_open_q;
  logic            accept;
  logic            result_take;
  logic            word_take;

  assign accept = disp_job_valid && eng_job_ready;
  assign result_take = eng_res_valid && wr_res_ready;
  assign word_take = eng_cig_valid && wr_cig_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= '0;
      first_q     <= '0;
      offered_q   <= '0;
      job_open_q  <= 1'b0;
      job_tag_q   <= '0;
      tbl_open_q  <= '0;
      read_open_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (accept && disp_job_tag == tag) begin
          live_q[tag]    <= 1'b1;
          first_q[tag]   <= 1'b0;
          offered_q[tag] <= 1'b0;
        end else begin
          if ((result_take && eng_res_tag == tag) || (eng_handback_valid && eng_handback_tag == tag)) begin
            live_q[tag] <= 1'b0;
          end
          if (word_take && eng_cig_first && eng_cig_tag == tag) first_q[tag] <= 1'b1;
          if (eng_res_valid && eng_res_tag == tag) offered_q[tag] <= 1'b1;
        end
      end

      if (word_take) begin
        job_open_q <= 1'b1;
        job_tag_q  <= eng_cig_tag;
      end else if (eng_res_valid && eng_res_tag == job_tag_q) begin
        job_open_q <= 1'b0;
      end

      tbl_open_q <= tbl_open_q + 4'(eng_tbl_req_valid && prof_tbl_req_ready) - 4'(prof_tbl_rsp_valid);
      read_open_q <= read_open_q + 5'(eng_rdma_req_valid && rdma_req_ready) -
          5'(rdma_rsp_valid && eng_rdma_rsp_ready && rdma_rsp_last);
    end
  end

  // what the host side guarantees
  bind_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_job_valid |-> eng_job_ready && !disp_park && !live_q[disp_job_tag]);

  table_row_asked :
  assert property (@(posedge clk) disable iff (!rst_n) prof_tbl_rsp_valid |-> tbl_open_q != 4'd0);

  read_beat_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rdma_rsp_valid |-> read_open_q != 5'd0);

  // one end per job
  result_live :
  assert property (@(posedge clk) disable iff (!rst_n) eng_res_valid |-> live_q[eng_res_tag]);

  handback_live :
  assert property (@(posedge clk) disable iff (!rst_n) eng_handback_valid |-> live_q[eng_handback_tag]);

  handback_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_handback_valid |->
      !(eng_res_valid && eng_res_tag == eng_handback_tag) &&
      !(eng_cig_valid && eng_cig_tag == eng_handback_tag));

  // cigar words
  word_live :
  assert property (@(posedge clk) disable iff (!rst_n) eng_cig_valid |-> live_q[eng_cig_tag]);

  word_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cig_valid && !wr_cig_ready |=>
      eng_cig_valid && $stable(
      {eng_cig_tag, eng_cig_first, eng_cig_word}
  ));

  word_follows_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cig_valid && !eng_cig_first |-> job_open_q && eng_cig_tag == job_tag_q);

  one_first_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cig_valid && eng_cig_first |-> !first_q[eng_cig_tag]);

  word_before_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cig_valid |-> !offered_q[eng_cig_tag] && !(eng_res_valid && eng_res_tag == eng_cig_tag));

endmodule
