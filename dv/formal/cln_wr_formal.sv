module cln_wr_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] watch_tag,
    input logic [511:0] regs_cq_base,
    input logic [ 31:0] regs_cq_size,
    input logic [  1:0] eng_res_valid,
    input logic [  9:0] eng_res_tag,
    input logic [ 15:0] eng_res_status,
    input logic [ 15:0] eng_res_flags,
    input logic [ 63:0] eng_res_score,
    input logic [ 31:0] eng_res_qstart,
    input logic [ 31:0] eng_res_qend,
    input logic [ 31:0] eng_res_tstart,
    input logic [ 31:0] eng_res_tend,
    input logic [ 63:0] eng_res_words,
    input logic [  1:0] eng_cig_valid,
    input logic [  9:0] eng_cig_tag,
    input logic [  1:0] eng_cig_first,
    input logic [ 63:0] eng_cig_word,
    input logic [ 63:0] eng_tag_reads,
    input logic         disp_cpl_valid,
    input logic [  4:0] disp_cpl_tag,
    input logic [  7:0] disp_cpl_status,
    input logic [ 63:0] disp_tag_cookie,
    input logic [  2:0] disp_tag_queue,
    input logic [ 15:0] disp_tag_sqidx,
    input logic [  2:0] disp_tag_slot,
    input logic [ 15:0] disp_tag_gen,
    input logic [  1:0] disp_tag_engine,
    input logic [ 63:0] disp_tag_raddr,
    input logic [ 31:0] disp_tag_rsize,
    input logic [ 31:0] disp_tag_abort,
    input logic [ 31:0] disp_tag_squash,
    input logic [ 31:0] disp_tag_map,
    input logic         map_cpl_valid,
    input logic [  4:0] map_cpl_tag,
    input logic [  7:0] map_cpl_status,
    input logic [ 31:0] map_cpl_score,
    input logic [ 15:0] map_cpl_minimizers,
    input logic [ 12:0] map_cpl_anchors,
    input logic [  2:0] map_cpl_chains,
    input logic [  7:0] map_cpl_flags,
    input logic [ 63:0] map_rec_addr,
    input logic [255:0] map_rec_data,
    input logic [  7:0] disp_q_reset_done,
    input logic         m_axi_awready,
    input logic         m_axi_wready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid
);

  localparam int ENGINES = 2;
  localparam int SOURCES = ENGINES + 2;
  localparam int MAP_SOURCE = ENGINES + 1;

  logic [        1:0] wr_res_ready;
  logic               wr_cpl_ready;
  logic [        4:0] wr_tag_rd_tag;
  logic               wr_release_valid;
  logic [        4:0] wr_release_tag;
  logic [       31:0] wr_tag_reads;
  logic [      127:0] wr_cq_tail;
  logic [        7:0] wr_cq_phase;
  logic [        7:0] wr_cpl_done;
  logic [        7:0] wr_q_fatal;
  logic [        4:0] m_axi_awid;
  logic [       63:0] m_axi_awaddr;
  logic [        7:0] m_axi_awlen;
  logic [        2:0] m_axi_awsize;
  logic [        1:0] m_axi_awburst;
  logic               m_axi_awlock;
  logic [        3:0] m_axi_awcache;
  logic [        2:0] m_axi_awprot;
  logic               m_axi_awvalid;
  logic [      255:0] m_axi_wdata;
  logic [       31:0] m_axi_wstrb;
  logic               m_axi_wlast;
  logic               m_axi_wvalid;
  logic               m_axi_bready;
  logic [ENGINES-1:0] wr_cig_ready;
  logic               wr_map_cpl_ready;
  logic [        4:0] wr_rec_rd_tag;
  logic               wr_ext_done_valid;
  logic [        4:0] wr_ext_done_tag;
  logic [        7:0] wr_ext_done_status;
  logic [       31:0] wr_ext_done_score;

  cln_wr #(
      .NUM_ENGINES(ENGINES)
  ) u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_cq_base      (regs_cq_base),
      .regs_cq_size      (regs_cq_size),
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
      .eng_cig_word      (eng_cig_word),
      .eng_tag_reads     (eng_tag_reads),
      .disp_cpl_valid    (disp_cpl_valid),
      .wr_cpl_ready      (wr_cpl_ready),
      .disp_cpl_tag      (disp_cpl_tag),
      .disp_cpl_status   (disp_cpl_status),
      .wr_tag_rd_tag     (wr_tag_rd_tag),
      .disp_tag_cookie   (disp_tag_cookie),
      .disp_tag_queue    (disp_tag_queue),
      .disp_tag_sqidx    (disp_tag_sqidx),
      .disp_tag_slot     (disp_tag_slot),
      .disp_tag_gen      (disp_tag_gen),
      .disp_tag_engine   (disp_tag_engine),
      .disp_tag_raddr    (disp_tag_raddr),
      .disp_tag_rsize    (disp_tag_rsize),
      .disp_tag_abort    (disp_tag_abort),
      .disp_tag_squash   (disp_tag_squash),
      .disp_tag_map      (disp_tag_map),
      .map_cpl_valid     (map_cpl_valid),
      .wr_map_cpl_ready  (wr_map_cpl_ready),
      .map_cpl_tag       (map_cpl_tag),
      .map_cpl_status    (map_cpl_status),
      .map_cpl_score     (map_cpl_score),
      .map_cpl_minimizers(map_cpl_minimizers),
      .map_cpl_anchors   (map_cpl_anchors),
      .map_cpl_chains    (map_cpl_chains),
      .map_cpl_flags     (map_cpl_flags),
      .wr_rec_rd_tag     (wr_rec_rd_tag),
      .map_rec_addr      (map_rec_addr),
      .map_rec_data      (map_rec_data),
      .wr_ext_done_valid (wr_ext_done_valid),
      .wr_ext_done_tag   (wr_ext_done_tag),
      .wr_ext_done_status(wr_ext_done_status),
      .wr_ext_done_score (wr_ext_done_score),
      .wr_release_valid  (wr_release_valid),
      .wr_release_tag    (wr_release_tag),
      .wr_tag_reads      (wr_tag_reads),
      .wr_cq_tail        (wr_cq_tail),
      .wr_cq_phase       (wr_cq_phase),
      .wr_cpl_done       (wr_cpl_done),
      .wr_q_fatal        (wr_q_fatal),
      .disp_q_reset_done (disp_q_reset_done),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready)
  );

  // one reset at the start, and one watched tag
  logic       init_q = 1'b1;
  logic [4:0] watch_q;

  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    watch_q <= watch_tag;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n && watch_tag == watch_q);
    end
  end

`ifdef CLN_FORMAL_COVER
  // the cover traces fix the fields that no check reads, to keep the search short
  always_comb begin
    assume (regs_cq_base == '0 && regs_cq_size == '0);
    assume (eng_res_status == '0 && eng_res_flags == '0 && eng_res_score == '0);
    assume (eng_res_qstart == '0 && eng_res_qend == '0 && eng_res_tstart == '0 && eng_res_tend == '0);
    assume (eng_res_words == '0 && eng_cig_word == '0 && disp_cpl_status == '0);
    assume (disp_tag_cookie == '0 && disp_tag_queue == '0 && disp_tag_sqidx == '0);
    assume (disp_tag_slot == '0 && disp_tag_gen == '0 && disp_tag_engine == '0);
    assume (disp_tag_raddr == 64'h1000 && disp_tag_rsize == 32'd32 && disp_tag_abort == '0);
    assume (disp_q_reset_done == '0 && m_axi_bresp == '0);
    assume (map_cpl_status == '0 && map_cpl_score == '0 && map_cpl_minimizers == '0);
    assume (map_cpl_anchors == '0 && map_cpl_chains == '0 && map_cpl_flags == '0);
    assume (map_rec_addr == 64'h2000 && map_rec_data == '0);
  end
`endif

  // results, dispatcher completions and map completions hold until taken
  logic [  SOURCES-1:0] offer_wait_q;
  logic [5*SOURCES-1:0] offer_tag_q;
  logic [  SOURCES-1:0] offer_valid;
  logic [  SOURCES-1:0] offer_ready;
  logic [5*SOURCES-1:0] offer_tag;

  assign offer_valid = {map_cpl_valid, disp_cpl_valid, eng_res_valid};
  assign offer_ready = {wr_map_cpl_ready, wr_cpl_ready, wr_res_ready};
  assign offer_tag   = {map_cpl_tag, disp_cpl_tag, eng_res_tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait_q <= '0;
      offer_tag_q  <= '0;
    end else begin
      offer_wait_q <= offer_valid & ~offer_ready;
      offer_tag_q  <= offer_tag;
    end
  end

  generate
    for (genvar source = 0; source < SOURCES; source++) begin : g_source
      always_comb begin
        if (rst_n && offer_wait_q[source]) begin
          assume (offer_valid[source] && offer_tag[5*source+:5] == offer_tag_q[5*source+:5]);
        end
      end
    end
  endgenerate

  // cigar words hold until taken, and each job sends its words ahead of its result
  logic [ENGINES-1:0] word_wait_q;
  logic [        9:0] word_tag_q;
  logic [ENGINES-1:0] word_first_q;
  logic [       63:0] word_data_q;
  logic [ENGINES-1:0] job_open_q;
  logic [        9:0] job_tag_q;
  logic [ENGINES-1:0] word_take;

  assign word_take = eng_cig_valid & wr_cig_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_wait_q  <= '0;
      word_tag_q   <= '0;
      word_first_q <= '0;
      word_data_q  <= '0;
      job_open_q   <= '0;
      job_tag_q    <= '0;
    end else begin
      word_wait_q  <= eng_cig_valid & ~wr_cig_ready;
      word_tag_q   <= eng_cig_tag;
      word_first_q <= eng_cig_first;
      word_data_q  <= eng_cig_word;
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (word_take[engine]) begin
          job_open_q[engine] <= 1'b1;
          job_tag_q[5*engine+:5] <= eng_cig_tag[5*engine+:5];
        end else if (eng_res_valid[engine] &&
                     eng_res_tag[5*engine+:5] == job_tag_q[5*engine+:5]) begin
          job_open_q[engine] <= 1'b0;
        end
      end
    end
  end

  generate
    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_word
      always_comb begin
        if (rst_n) begin
          if (word_wait_q[engine]) begin
            assume (eng_cig_valid[engine] &&
                    eng_cig_tag[5*engine+:5] == word_tag_q[5*engine+:5] &&
                    eng_cig_first[engine] == word_first_q[engine] &&
                    eng_cig_word[32*engine+:32] == word_data_q[32*engine+:32]);
          end
          if (eng_cig_valid[engine] && !eng_cig_first[engine]) begin
            assume (job_open_q[engine] && eng_cig_tag[5*engine+:5] == job_tag_q[5*engine+:5]);
          end
          if (eng_cig_valid[engine] && eng_res_valid[engine]) begin
            assume (eng_cig_tag[5*engine+:5] != eng_res_tag[5*engine+:5]);
          end
        end
      end
    end
  endgenerate

  // the watched tag belongs to one source from its first word or offer until the writer takes it
  logic               held_q;
  logic [SOURCES-1:0] own_q;
  logic               first_seen_q;
  logic               result_seen_q;
  logic [SOURCES-1:0] present;
  logic [SOURCES-1:0] offer_watch;
  logic [ENGINES-1:0] word_watch;
  logic               intake;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      offer_watch[source] = offer_valid[source] && offer_tag[5*source+:5] == watch_q;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      word_watch[engine] = eng_cig_valid[engine] && eng_cig_tag[5*engine+:5] == watch_q;
    end
    present = offer_watch | {2'b0, word_watch};
    intake  = |(offer_watch & offer_ready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q         <= '0;
      first_seen_q  <= 1'b0;
      result_seen_q <= 1'b0;
    end else if (intake) begin
      own_q         <= '0;
      first_seen_q  <= 1'b0;
      result_seen_q <= 1'b0;
    end else begin
      if (own_q == '0) own_q <= present;
      if (|(word_take & eng_cig_first & word_watch)) first_seen_q <= 1'b1;
      if (|offer_watch[ENGINES-1:0]) result_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((present & (present - 1'b1)) == '0);
      if (held_q) assume (present == '0);
      if (own_q != '0) assume ((present & ~own_q) == '0);
      if (result_seen_q || |offer_watch[ENGINES-1:0]) assume (word_watch == '0);
      if (first_seen_q) assume ((word_watch & eng_cig_first) == '0);
    end
  end

  // the map bit of the watched tag rises at rest and falls only after a release, and each map job offers
  // one map completion
  logic map_now;
  logic map_q;
  logic release_q;
  logic map_taken_q;
  logic release_watch;

  assign map_now = disp_tag_map[watch_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q       <= 1'b0;
      release_q   <= 1'b0;
      map_taken_q <= 1'b0;
    end else begin
      map_q     <= map_now;
      release_q <= release_watch;
      if (intake && offer_watch[MAP_SOURCE]) map_taken_q <= 1'b1;
      else if (release_watch) map_taken_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (map_now && !map_q) assume (!held_q && own_q == '0 && present == '0);
      if (map_q && !map_now) assume (release_q);
      if (release_q) assume (!map_now);
      if (offer_watch[MAP_SOURCE]) assume (map_now && !map_taken_q);
    end
  end

  // write responses only for writes whose address and data were accepted
  logic [5:0] aw_open_q;
  logic [5:0] w_open_q;
  logic       b_wait_q;
  logic [1:0] bresp_q;
  logic       b_take;

  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      b_wait_q  <= 1'b0;
      bresp_q   <= '0;
    end else begin
      aw_open_q <= aw_open_q + 6'(m_axi_awvalid && m_axi_awready) - 6'(b_take);
      w_open_q  <= w_open_q + 6'(m_axi_wvalid && m_axi_wready) - 6'(b_take);
      b_wait_q  <= m_axi_bvalid && !m_axi_bready;
      bresp_q   <= m_axi_bresp;
    end
  end

  always_comb begin
    if (rst_n && m_axi_bvalid) assume (aw_open_q != 6'd0 && w_open_q != 6'd0);
    if (rst_n && b_wait_q) assume (m_axi_bvalid && m_axi_bresp == bresp_q);
  end

  // life of the watched tag in the writer. A host job or a map completion goes from its intake to the
  // entry write or skip and the release, an extension from its intake to the record write or skip and
  // its wr_ext_done.
  localparam logic [2:0] TAG_OUT = 3'd0;
  localparam logic [2:0] TAG_TAKEN = 3'd1;
  localparam logic [2:0] TAG_ENDED = 3'd2;
  localparam logic [2:0] TAG_EXT = 3'd3;
  localparam logic [2:0] TAG_EXT_ENDED = 3'd4;

  logic [2:0] life_q;
  logic       write_watch;
  logic       skip_watch;
  logic       ext_done_watch;
  logic       issue_watch;
  logic       response_watch;
  logic       ext_intake;

  assign write_watch = u_wr.wr_move_s3 && u_wr.wr_tag_s3 == watch_q;
  assign skip_watch = u_wr.wr_skip && u_wr.wr_tag_s2 == watch_q;
  assign release_watch = wr_release_valid && wr_release_tag == watch_q;
  assign ext_done_watch = wr_ext_done_valid && wr_ext_done_tag == watch_q;
  assign issue_watch = u_wr.wr_issue_payload && u_wr.wr_issue_tag == watch_q;
  assign response_watch = u_wr.wr_b_payload_take && u_wr.wr_b_tag == watch_q;
  assign ext_intake = map_now && !offer_watch[MAP_SOURCE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      life_q <= TAG_OUT;
      held_q <= 1'b0;
    end else begin
      if (intake) life_q <= ext_intake ? TAG_EXT : TAG_TAKEN;
      if (write_watch || skip_watch) life_q <= life_q == TAG_EXT ? TAG_EXT_ENDED : TAG_ENDED;
      if (release_watch || ext_done_watch) life_q <= TAG_OUT;
      if (intake) held_q <= 1'b1;
      else if (release_watch || ext_done_watch) held_q <= 1'b0;
    end
  end

  // payload writes of the watched tag without a response
  logic [5:0] pend_watch;

  assign pend_watch = u_wr.wr_pend_count_q[6*watch_q+:6];

  // the watched tag leaves by a write and by a skip, and is taken in after a payload write
  logic written_q;
  logic skipped_q;
  logic paid_q;
  logic extended_q;
  logic ext_skipped_q;
  logic entry_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q       <= 1'b0;
      skipped_q       <= 1'b0;
      paid_q          <= 1'b0;
      extended_q      <= 1'b0;
      ext_skipped_q   <= 1'b0;
      entry_written_q <= 1'b0;
    end else begin
      if (write_watch) written_q <= 1'b1;
      if (skip_watch) skipped_q <= 1'b1;
      if (response_watch) paid_q <= 1'b1;
      else if (release_watch) paid_q <= 1'b0;
      if (ext_done_watch && !ext_skipped_q) extended_q <= 1'b1;
      else if (release_watch) extended_q <= 1'b0;
      if (skip_watch && life_q == TAG_EXT) ext_skipped_q <= 1'b1;
      else if (ext_done_watch) ext_skipped_q <= 1'b0;
      if (write_watch && life_q == TAG_TAKEN) entry_written_q <= 1'b1;
      else if (release_watch) entry_written_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (release_watch && written_q);
      cover (release_watch && skipped_q);
      cover (intake && paid_q);
      cover (ext_done_watch && ext_skipped_q);
      cover (ext_done_watch && !ext_skipped_q);
      cover (intake && offer_watch[MAP_SOURCE] && extended_q);
      cover (release_watch && map_now && entry_written_q);
      cover (u_wr.wr_defer_go && u_wr.wr_defer_tag == watch_q);
    end
  end

  // where the watched tag sits in the response queue, by kind of write
  localparam logic [1:0] KIND_ENTRY = 2'd0;
  localparam logic [1:0] KIND_PAYLOAD = 2'd1;
  localparam logic [1:0] KIND_CHAIN = 2'd2;
  localparam logic [1:0] KIND_RECORD = 2'd3;

  logic [5:0] b_hits;
  logic [5:0] b_payload_hits;
  logic [5:0] b_chain_hits;
  logic [5:0] b_record_hits;
  logic       b_record_seen;
  logic       b_record_first;

  always_comb begin
    b_hits = '0;
    b_payload_hits = '0;
    b_chain_hits = '0;
    b_record_hits = '0;
    b_record_seen = 1'b0;
    b_record_first = 1'b0;
    for (int entry = 0; entry < 32; entry++) begin
      if (6'(entry) < u_wr.u_b_fifo.count &&
          u_wr.u_b_fifo.fifo_array[5'(u_wr.u_b_fifo.fifo_rd_ptr + 5'(entry))][4:0] == watch_q) begin
        case (u_wr.u_b_fifo.fifo_array[5'(u_wr.u_b_fifo.fifo_rd_ptr+5'(entry))][9:8])
          KIND_ENTRY:   b_hits += 6'd1;
          KIND_PAYLOAD: b_payload_hits += 6'd1;
          KIND_CHAIN: begin
            b_chain_hits += 6'd1;
            if (b_record_seen) b_record_first = 1'b1;
          end
          default: begin
            b_record_hits += 6'd1;
            b_record_seen = 1'b1;
          end
        endcase
      end
    end
  end

  // one entry write or one skip per host intake or map completion, then one release, and one record write
  // or skip per extension, then one wr_ext_done
  always_comb begin
    if (rst_n) begin
      if (write_watch || skip_watch) begin
        assert ((life_q == TAG_TAKEN || life_q == TAG_EXT) && !(write_watch && skip_watch));
      end
      if (write_watch) assert (u_wr.wr_ext_s3 == (life_q == TAG_EXT));
      if (release_watch) assert (life_q == TAG_ENDED && !ext_done_watch);
      if (ext_done_watch) assert (life_q == TAG_EXT_ENDED);
      if (intake) assert (life_q == TAG_OUT);
    end
  end

  // a map tag is released only after its map completion, whose entry follows every write of its
  // extensions
  always_comb begin
    if (rst_n) begin
      if (release_watch && map_now) assert (map_taken_q);
      if (life_q == TAG_TAKEN || life_q == TAG_ENDED) assert (map_taken_q == map_now);
      if (intake && offer_watch[MAP_SOURCE]) begin
        assert (pend_watch == 6'd0 && b_chain_hits == 6'd0 && b_record_hits == 6'd0);
      end
      if (write_watch && life_q == TAG_TAKEN) begin
        assert (pend_watch == 6'd0 && b_chain_hits == 6'd0 && b_record_hits == 6'd0);
      end
    end
  end

  // payload writes of the watched tag end before its result is taken, and none follow
  logic [ENGINES-1:0] hold_watch;
  logic [ENGINES-1:0] out_watch;

  always_comb begin
    if (rst_n) begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (wr_res_ready[engine] && offer_watch[engine]) begin
          assert (pend_watch == 6'd0 && !hold_watch[engine] && !out_watch[engine] &&
                  !word_watch[engine]);
        end
      end
      if (write_watch || skip_watch || release_watch) assert (pend_watch == 6'd0);
      if (issue_watch) begin
        assert (!held_q);
        assert (!disp_tag_abort[watch_q] && !disp_tag_squash[watch_q] && !u_wr.wr_err_q[watch_q]);
      end
      if (response_watch) assert (pend_watch != 6'd0);
    end
  end

  // where the watched tag sits, used as induction strengthening
  localparam logic [2:0] LANE_IDLE = 3'd0;
  localparam logic [2:0] LANE_LOOKUP = 3'd1;
  localparam logic [2:0] LANE_RUN = 3'd6;

  generate
    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_lane
      logic [2:0] state;
      logic       taken;
      logic [4:0] lane_tag;
      logic       hold_valid;
      logic       out_valid;

      assign state = u_wr.g_lane[engine].u_lane.lane_state_q;
      assign taken = u_wr.g_lane[engine].u_lane.lane_taken_q;
      assign lane_tag = u_wr.g_lane[engine].u_lane.lane_tag_q;
      assign hold_valid = u_wr.g_lane[engine].u_lane.lane_hold_valid_q;
      assign out_valid = u_wr.g_lane[engine].u_lane.lane_out_valid_q;
      assign hold_watch[engine] = hold_valid && lane_tag == watch_q;
      assign out_watch[engine] = out_valid && u_wr.g_lane[engine].u_lane.lane_out_tag_q == watch_q;

      always_comb begin
        if (rst_n) begin
          assert (state <= LANE_RUN);
          if (state == LANE_IDLE) assert (!hold_valid && !out_valid);
          if (hold_valid) assert (state == LANE_RUN && taken);
          if (state != LANE_IDLE && state != LANE_RUN) assert (!taken);
          if (state != LANE_IDLE && (state != LANE_RUN || !taken)) begin
            assert (word_wait_q[engine] && word_first_q[engine] &&
                    word_tag_q[5*engine+:5] == lane_tag);
          end
          if (state == LANE_RUN && taken) assert (job_tag_q[5*engine+:5] == lane_tag);
          if (!own_q[engine]) assert (!hold_watch[engine] && !out_watch[engine]);
        end
      end
    end
  endgenerate

  logic in_s1;
  logic in_s2;
  logic in_s3;
  logic in_release;
  logic in_defer;
  logic in_ext_done;

  assign in_s1 = u_wr.wr_valid_s1 && u_wr.wr_tag_s1 == watch_q;
  assign in_s2 = u_wr.wr_valid_s2 && u_wr.wr_tag_s2 == watch_q;
  assign in_s3 = u_wr.wr_valid_s3 && u_wr.wr_tag_s3 == watch_q;
  assign in_release = u_wr.wr_release_valid_q && u_wr.wr_release_tag_q == watch_q;
  assign in_ext_done = u_wr.wr_ext_done_valid_q && u_wr.wr_ext_done_tag_q == watch_q;
  assign in_defer = u_wr.wr_defer_q[watch_q];

  // dispatcher completions of the watched tag waiting for the intake
  logic [2:0] in_cpl;

  always_comb begin
    in_cpl = '0;
    for (int entry = 0; entry < 2; entry++) begin
      if (2'(entry) < u_wr.u_cpl_fifo.count &&
          u_wr.u_cpl_fifo.fifo_array[1'(u_wr.u_cpl_fifo.fifo_rd_ptr + 1'(entry))][4:0] == watch_q) begin
        in_cpl += 3'd1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (held_q == (life_q != TAG_OUT));
      assert (life_q <= TAG_EXT_ENDED);
      assert (u_wr.wr_arb_ptr_q <= 2'(ENGINES + 1));
      assert (u_wr.wr_issue_ptr_q <= 2'(ENGINES));
      if (u_wr.wr_chain_s3) assert (u_wr.wr_valid_s3 && u_wr.wr_ext_s3);
      assert (u_wr.u_b_fifo.count <= 6'd32);
      assert (u_wr.u_b_fifo.count == 6'(5'(u_wr.u_b_fifo.fifo_wr_ptr - u_wr.u_b_fifo.fifo_rd_ptr)) ||
              (u_wr.u_b_fifo.count == 6'd32 && u_wr.u_b_fifo.fifo_wr_ptr == u_wr.u_b_fifo.fifo_rd_ptr));
      assert (u_wr.u_cpl_fifo.count <= 2'd2);
      assert (u_wr.u_cpl_fifo.count == 2'(1'(u_wr.u_cpl_fifo.fifo_wr_ptr - u_wr.u_cpl_fifo.fifo_rd_ptr)) ||
              (u_wr.u_cpl_fifo.count == 2'd2 && u_wr.u_cpl_fifo.fifo_wr_ptr == u_wr.u_cpl_fifo.fifo_rd_ptr));
      assert (pend_watch == b_payload_hits);
      assert (u_wr.wr_pend_q[watch_q] == (pend_watch != 6'd0));
      assert ((own_q & (own_q - 1'b1)) == '0);
      if (held_q) assert (own_q == '0);
      if (own_q == '0 || own_q[SOURCES-1:ENGINES] != '0) assert (pend_watch == 6'd0);
      if (first_seen_q || result_seen_q) assert (own_q != '0 && own_q[SOURCES-1:ENGINES] == '0);
      if (map_taken_q) assert (life_q == TAG_TAKEN || life_q == TAG_ENDED);
      if (own_q[MAP_SOURCE]) assert (map_now && !map_taken_q);
      assert (map_q == map_now || release_q || (map_now && life_q == TAG_OUT && own_q == '0));
      if (release_q) assert (life_q == TAG_OUT);
      assert (!b_record_first && b_chain_hits <= 6'd1 && b_record_hits <= 6'd1);
      if (life_q == TAG_OUT) begin
        assert (!in_s1 && !in_s2 && !in_s3 && in_cpl == 3'd0 && !in_release && !in_ext_done);
        assert (b_hits == 6'd0 && b_chain_hits == 6'd0 && b_record_hits == 6'd0);
      end
      if (life_q == TAG_TAKEN || life_q == TAG_EXT) begin
        assert (3'(in_s1) + 3'(in_s2) + 3'(in_s3) + in_cpl == 3'd1 && !in_release && !in_ext_done);
        assert (b_hits == 6'd0 && b_record_hits == 6'd0);
        if (in_cpl != 3'd0) assert (map_now == (life_q == TAG_EXT));
        if (in_s1) assert (u_wr.wr_ext_s1 == (life_q == TAG_EXT));
        if (in_s2) assert (u_wr.wr_ext_s2 == (life_q == TAG_EXT));
        if (in_s3) assert (u_wr.wr_ext_s3 == (life_q == TAG_EXT));
        if (!(in_s3 && life_q == TAG_EXT && !u_wr.wr_chain_s3)) assert (b_chain_hits == 6'd0);
      end
      if (life_q != TAG_ENDED) assert (!in_defer);
      if (life_q == TAG_ENDED) begin
        assert (!in_s1 && !in_s2 && !in_s3 && in_cpl == 3'd0 && !in_ext_done &&
                6'(in_release) + 6'(in_defer) + b_hits == 6'd1);
        assert (b_chain_hits == 6'd0 && b_record_hits == 6'd0);
      end
      if (life_q == TAG_EXT_ENDED) begin
        assert (!in_s1 && !in_s2 && !in_s3 && in_cpl == 3'd0 && !in_release && 6'(in_ext_done) + b_record_hits == 6'd1);
        assert (b_hits == 6'd0 && b_chain_hits <= b_record_hits);
      end
    end
  end

endmodule
