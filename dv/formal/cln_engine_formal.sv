module cln_engine_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         disp_job_valid,
    input logic [  4:0] disp_job_tag,
    input logic [  1:0] disp_job_mode,
    input logic         disp_job_protein,
    input logic         disp_job_cigar,
    input logic         disp_job_qrc,
    input logic         disp_job_qenc,
    input logic         disp_job_tenc,
    input logic [  1:0] disp_job_qoff,
    input logic [  1:0] disp_job_toff,
    input logic [ 63:0] disp_job_qaddr,
    input logic [ 63:0] disp_job_taddr,
    input logic [ 15:0] disp_job_qlen,
    input logic [ 15:0] disp_job_tlen,
    input logic [  2:0] disp_job_slot,
    input logic         disp_job_copy,
    input logic         disp_park,
    input logic [ 31:0] disp_tag_kill,
    input logic         prof_tbl_req_ready,
    input logic         prof_tbl_rsp_valid,
    input logic [255:0] prof_tbl_rsp_data,
    input logic         rdma_req_ready,
    input logic         rdma_rsp_valid,
    input logic [255:0] rdma_rsp_data,
    input logic [  5:0] rdma_rsp_bytes,
    input logic         rdma_rsp_last,
    input logic         rdma_rsp_error,
    input logic         wr_res_ready,
    input logic         wr_cig_ready
);

  localparam int TAGS = 32;
  localparam int CELLS = 4;

  logic        eng_job_ready;
  logic        eng_handback_valid;
  logic [ 4:0] eng_handback_tag;
  logic        eng_busy;
  logic [31:0] eng_tag_reads;
  logic [ 6:0] eng_cells;
  logic        eng_tbl_req_valid;
  logic [ 2:0] eng_tbl_req_slot;
  logic        eng_tbl_req_copy;
  logic [ 5:0] eng_tbl_req_row;
  logic        eng_rdma_req_valid;
  logic [63:0] eng_rdma_req_addr;
  logic [19:0] eng_rdma_req_len;
  logic        eng_rdma_rsp_ready;
  logic        eng_res_valid;
  logic [ 4:0] eng_res_tag;
  logic [ 7:0] eng_res_status;
  logic [ 7:0] eng_res_flags;
  logic [31:0] eng_res_score;
  logic [15:0] eng_res_qstart;
  logic [15:0] eng_res_qend;
  logic [15:0] eng_res_tstart;
  logic [15:0] eng_res_tend;
  logic [31:0] eng_res_words;
  logic        eng_cig_valid;
  logic [ 4:0] eng_cig_tag;
  logic        eng_cig_first;
  logic [31:0] eng_cig_word;

  cln_engine #(
      .NUM_CELLS(CELLS)
  ) u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .disp_job_valid    (disp_job_valid),
      .eng_job_ready     (eng_job_ready),
      .disp_job_tag      (disp_job_tag),
      .disp_job_mode     (disp_job_mode),
      .disp_job_protein  (disp_job_protein),
      .disp_job_cigar    (disp_job_cigar),
      .disp_job_qrc      (disp_job_qrc),
      .disp_job_qenc     (disp_job_qenc),
      .disp_job_tenc     (disp_job_tenc),
      .disp_job_qoff     (disp_job_qoff),
      .disp_job_toff     (disp_job_toff),
      .disp_job_qaddr    (disp_job_qaddr),
      .disp_job_taddr    (disp_job_taddr),
      .disp_job_qlen     (disp_job_qlen),
      .disp_job_tlen     (disp_job_tlen),
      .disp_job_slot     (disp_job_slot),
      .disp_job_copy     (disp_job_copy),
      .disp_park         (disp_park),
      .disp_tag_kill     (disp_tag_kill),
      .eng_handback_valid(eng_handback_valid),
      .eng_handback_tag  (eng_handback_tag),
      .eng_busy          (eng_busy),
      .eng_tag_reads     (eng_tag_reads),
      .eng_cells         (eng_cells),
      .eng_tbl_req_valid (eng_tbl_req_valid),
      .prof_tbl_req_ready(prof_tbl_req_ready),
      .eng_tbl_req_slot  (eng_tbl_req_slot),
      .eng_tbl_req_copy  (eng_tbl_req_copy),
      .eng_tbl_req_row   (eng_tbl_req_row),
      .prof_tbl_rsp_valid(prof_tbl_rsp_valid),
      .prof_tbl_rsp_data (prof_tbl_rsp_data),
      .eng_rdma_req_valid(eng_rdma_req_valid),
      .rdma_req_ready    (rdma_req_ready),
      .eng_rdma_req_addr (eng_rdma_req_addr),
      .eng_rdma_req_len  (eng_rdma_req_len),
      .rdma_rsp_valid    (rdma_rsp_valid),
      .eng_rdma_rsp_ready(eng_rdma_rsp_ready),
      .rdma_rsp_data     (rdma_rsp_data),
      .rdma_rsp_bytes    (rdma_rsp_bytes),
      .rdma_rsp_last     (rdma_rsp_last),
      .rdma_rsp_error    (rdma_rsp_error),
      .eng_res_valid     (eng_res_valid),
      .wr_res_ready      (wr_res_ready),
      .eng_res_tag       (eng_res_tag),
      .eng_res_status    (eng_res_status),
      .eng_res_flags     (eng_res_flags),
      .eng_res_score     (eng_res_score),
      .eng_res_qstart    (eng_res_qstart),
      .eng_res_qend      (eng_res_qend),
      .eng_res_tstart    (eng_res_tstart),
      .eng_res_tend      (eng_res_tend),
      .eng_res_words     (eng_res_words),
      .eng_cig_valid     (eng_cig_valid),
      .wr_cig_ready      (wr_cig_ready),
      .eng_cig_tag       (eng_cig_tag),
      .eng_cig_first     (eng_cig_first),
      .eng_cig_word      (eng_cig_word)
  );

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

`ifdef CLN_FORMAL_COVER
  // the cover traces fix the fields that no check reads, to keep the search short
  always_comb begin
    assume (disp_job_qaddr == '0 && disp_job_taddr == '0 && disp_job_qoff == '0 && disp_job_toff == '0);
    assume (!disp_job_protein && !disp_job_qrc && !disp_job_qenc && !disp_job_tenc);
  end
`endif

  // jobs held by this engine, from acceptance to the result taken or the hand-back
  logic [TAGS-1:0] live_q;
  logic            accept;
  logic            result_take;

  assign accept = disp_job_valid && eng_job_ready;
  assign result_take = eng_res_valid && wr_res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (accept && disp_job_tag == tag) begin
          live_q[tag] <= 1'b1;
        end else if ((result_take && eng_res_tag == tag) ||
                     (eng_handback_valid && eng_handback_tag == tag)) begin
          live_q[tag] <= 1'b0;
        end
      end
    end
  end

  // the dispatcher binds a tag that no engine holds, and only to a ready engine that is not parked
  always_comb begin
    if (rst_n && disp_job_valid) begin
      assume (eng_job_ready && !disp_park && !live_q[disp_job_tag]);
    end
  end

  // table rows answered one for one, sequence beats only for reads still open
  logic [3:0] tbl_open_q;
  logic [4:0] read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_open_q  <= '0;
      read_open_q <= '0;
    end else begin
      tbl_open_q <= tbl_open_q + 4'(eng_tbl_req_valid && prof_tbl_req_ready) - 4'(prof_tbl_rsp_valid);
      read_open_q <= read_open_q + 5'(eng_rdma_req_valid && rdma_req_ready) -
          5'(rdma_rsp_valid && eng_rdma_rsp_ready && rdma_rsp_last);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (prof_tbl_rsp_valid) assume (tbl_open_q != 4'd0);
      if (rdma_rsp_valid) assume (read_open_q != 5'd0);
    end
  end

  // one end per job, and nothing for a tag this engine does not hold
  always_comb begin
    if (rst_n) begin
      if (eng_res_valid) assert (live_q[eng_res_tag]);
      if (eng_handback_valid) begin
        assert (live_q[eng_handback_tag]);
        assert (!(eng_res_valid && eng_res_tag == eng_handback_tag));
        assert (!(eng_cig_valid && eng_cig_tag == eng_handback_tag));
      end
      if (eng_cig_valid) assert (live_q[eng_cig_tag]);
    end
  end

  // results and cigar words hold until taken
  logic        res_wait_q;
  logic [ 4:0] res_tag_q;
  logic        word_wait_q;
  logic [ 4:0] word_tag_q;
  logic        word_first_q;
  logic [31:0] word_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_wait_q   <= 1'b0;
      res_tag_q    <= '0;
      word_wait_q  <= 1'b0;
      word_tag_q   <= '0;
      word_first_q <= 1'b0;
      word_data_q  <= '0;
    end else begin
      res_wait_q   <= eng_res_valid && !wr_res_ready;
      res_tag_q    <= eng_res_tag;
      word_wait_q  <= eng_cig_valid && !wr_cig_ready;
      word_tag_q   <= eng_cig_tag;
      word_first_q <= eng_cig_first;
      word_data_q  <= eng_cig_word;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (res_wait_q) assert (eng_res_valid && eng_res_tag == res_tag_q);
      if (word_wait_q) begin
        assert (eng_cig_valid && eng_cig_tag == word_tag_q && eng_cig_first == word_first_q &&
                eng_cig_word == word_data_q);
      end
    end
  end

  // cigar words of one job follow its first word and end before its result is offered
  logic [TAGS-1:0] first_q;
  logic [TAGS-1:0] offered_q;
  logic            job_open_q;
  logic [     4:0] job_tag_q;
  logic            word_take;

  assign word_take = eng_cig_valid && wr_cig_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q    <= '0;
      offered_q  <= '0;
      job_open_q <= 1'b0;
      job_tag_q  <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (accept && disp_job_tag == tag) begin
          first_q[tag]   <= 1'b0;
          offered_q[tag] <= 1'b0;
        end else begin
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
    end
  end

  always_comb begin
    if (rst_n && eng_cig_valid) begin
      if (!eng_cig_first) assert (job_open_q && eng_cig_tag == job_tag_q);
      if (eng_cig_first) assert (!first_q[eng_cig_tag]);
      assert (!offered_q[eng_cig_tag]);
      assert (!(eng_res_valid && eng_res_tag == eng_cig_tag));
    end
  end

  // a result after cigar words, a killed job that still ends, and a hand-back after a result
  logic [TAGS-1:0] killed_q;
  logic            ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_q <= '0;
      ended_q  <= 1'b0;
    end else begin
      killed_q <= (killed_q | (disp_tag_kill & live_q)) & live_q;
      if (result_take) ended_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (result_take);
      cover (result_take && first_q[eng_res_tag]);
      cover (result_take && killed_q[eng_res_tag]);
      cover (eng_handback_valid && ended_q);
    end
  end

endmodule
