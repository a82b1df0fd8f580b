module cln_wr_checker #(
    parameter int NUM_ENGINES = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [          NUM_ENGINES-1:0] eng_res_valid,
    input logic [          NUM_ENGINES-1:0] wr_res_ready,
    input logic [        5*NUM_ENGINES-1:0] eng_res_tag,
    input logic [        8*NUM_ENGINES-1:0] eng_res_status,
    input logic [          NUM_ENGINES-1:0] eng_cig_valid,
    input logic [          NUM_ENGINES-1:0] wr_cig_ready,
    input logic [        5*NUM_ENGINES-1:0] eng_cig_tag,
    input logic [          NUM_ENGINES-1:0] eng_cig_first,
    input logic [       32*NUM_ENGINES-1:0] eng_cig_word,
    input logic                             disp_cpl_valid,
    input logic                             wr_cpl_ready,
    input logic                             wr_cpl_valid,
    input logic                             wr_cpl_pop,
    input logic                             map_cpl_valid,
    input logic                             wr_map_cpl_ready,
    input logic [                      4:0] map_cpl_tag,
    input logic                             wr_ext_done_valid,
    input logic [                      4:0] wr_ext_done_tag,
    input logic [                      4:0] disp_cpl_tag,
    input logic                             wr_release_valid,
    input logic [                      4:0] wr_release_tag,
    input logic [                      7:0] wr_cpl_done,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic [                     63:0] m_axi_awaddr,
    input logic                             m_axi_wvalid,
    input logic                             m_axi_wready,
    input logic [                    255:0] m_axi_wdata,
    input logic                             m_axi_bvalid,
    input logic                             m_axi_bready,
    input logic                             wr_b_error,
    input logic                             wr_overflow_s1,
    input logic                             wr_b_out_valid,
    input logic [                      5:0] wr_b_count,
    input logic                             wr_valid_s1,
    input logic                             wr_aged_s1,
    input logic                             wr_move_s1,
    input logic                             wr_skip,
    input logic                             wr_b_entry_take,
    input logic                             wr_b_payload_take,
    input logic [                      4:0] wr_b_tag,
    input logic                             wr_issue_payload,
    input logic [                      4:0] wr_issue_tag,
    input logic                             wr_issue,
    input logic [                      1:0] wr_issue_kind,
    input logic                             wr_b_take,
    input logic [                      1:0] wr_b_kind,
    input logic                             wr_ext_s3,
    input logic                             wr_move_s3,
    input logic [                      4:0] wr_tag_s3,
    input logic [                      4:0] wr_tag_s2,
    input logic [                     31:0] disp_tag_abort,
    input logic [                     31:0] disp_tag_squash,
    input logic [                     31:0] wr_err_q,
    input logic [                     31:0] wr_pend_q,
    input logic [                 6*32-1:0] wr_pend_count_q,
    input logic [$clog2(NUM_ENGINES+2)-1:0] wr_arb_ptr_q,
    input logic [$clog2(NUM_ENGINES+1)-1:0] wr_issue_ptr_q,
    input logic [                     31:0] wr_reads_q,
    input logic [                     31:0] wr_defer_q,
    input logic                             wr_end,
    input logic [                      4:0] wr_end_tag,
    input logic                             wr_end_wait
);

  localparam int NUM_TAGS = 32;
  localparam logic [1:0] KIND_CHAIN = 2'd2;
  localparam logic [1:0] KIND_RECORD = 2'd3;

  // payload writes without a response, per tag
  logic [5:0] open_q[NUM_TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        open_q[tag] <= '0;
      end
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        open_q[tag] <= open_q[tag] + 6'(wr_issue_payload && wr_issue_tag == 5'(tag)) -
            6'(wr_b_payload_take && wr_b_tag == 5'(tag));
      end
    end
  end

  // chain and record beats without a response, per tag
  logic [5:0] record_open_q[NUM_TAGS];
  logic       record_issue;
  logic       record_take;

  assign record_issue = wr_issue && (wr_issue_kind == KIND_CHAIN || wr_issue_kind == KIND_RECORD);
  assign record_take  = wr_b_take && (wr_b_kind == KIND_CHAIN || wr_b_kind == KIND_RECORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        record_open_q[tag] <= '0;
      end
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        record_open_q[tag] <= record_open_q[tag] + 6'(record_issue && wr_issue_tag == 5'(tag)) -
            6'(record_take && wr_b_tag == 5'(tag));
      end
    end
  end

  // tags taken in and not yet released, or for an extension not yet ended
  logic [NUM_TAGS-1:0] intake_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        logic taken;

        taken = disp_cpl_valid && wr_cpl_ready && disp_cpl_tag == 5'(tag) ||
            map_cpl_valid && wr_map_cpl_ready && map_cpl_tag == 5'(tag);
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          if (eng_res_valid[engine] && wr_res_ready[engine] && eng_res_tag[5*engine+:5] == 5'(tag)) begin
            taken = 1'b1;
          end
        end
        if (taken) intake_q[tag] <= 1'b1;
        else if (wr_release_valid && wr_release_tag == 5'(tag) ||
                 wr_ext_done_valid && wr_ext_done_tag == 5'(tag)) begin
          intake_q[tag] <= 1'b0;
        end
      end
    end
  end

  // the first reset cycle only starts the asynchronous reset, flops settle by the second
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  // quiet in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> wr_res_ready == 0 && wr_cig_ready == 0 &&
      !wr_cpl_ready &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !wr_release_valid && wr_cpl_done == 0);

  // result intake
  take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wr_cpl_pop, wr_res_ready}
  ) && (wr_res_ready & ~eng_res_valid) == 0 && (wr_cpl_pop -> wr_cpl_valid));

  tag_read_aged :
  assert property (@(posedge clk) disable iff (!rst_n) wr_move_s1 |-> wr_valid_s1 && wr_aged_s1);

  // engine results hold until taken, and wait for the payload of their job
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    logic [4:0] last_tag_q;
    logic       started_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_tag_q <= '0;
        started_q  <= 1'b0;
      end else if (eng_cig_valid[engine] && wr_cig_ready[engine]) begin
        last_tag_q <= eng_cig_tag[5*engine+:5];
        started_q  <= 1'b1;
      end
    end

    word_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_cig_valid[engine] && !wr_cig_ready[engine] |=> eng_cig_valid[engine] &&
        $stable(
        eng_cig_tag[5*engine+:5]
    ) && $stable(
        eng_cig_first[engine]
    ) && $stable(
        eng_cig_word[32*engine+:32]
    ));

    word_of_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_cig_valid[engine] && !eng_cig_first[engine] |->
        started_q && eng_cig_tag[5*engine+:5] == last_tag_q);

    result_after_words :
    assert property (@(posedge clk) disable iff (!rst_n) wr_res_ready[engine] |->
        !(eng_cig_valid[engine] && eng_cig_tag[5*engine+:5] == eng_res_tag[5*engine+:5]) &&
        open_q[eng_res_tag[5*engine+:5]] == 0);

    result_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_res_valid[engine] && !wr_res_ready[engine] |=> eng_res_valid[engine] &&
        $stable(
        eng_res_tag[5*engine+:5]
    ) && $stable(
        eng_res_status[8*engine+:8]
    ));

    // the lane registers sit in the lane instance of the writer, so they are reached by name from here
    result_lane_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_res_valid[engine] && wr_res_ready[engine] |->
        !(g_lane[engine].u_lane.lane_hold_valid_q &&
          g_lane[engine].u_lane.lane_tag_q == eng_res_tag[5*engine+:5]) &&
        !(g_lane[engine].u_lane.lane_out_valid_q &&
          g_lane[engine].u_lane.lane_out_tag_q == eng_res_tag[5*engine+:5]));
  end

  // write channels
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ));

  b_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready |-> wr_b_out_valid);

  aw_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> wr_b_count != 0);

  // completion entries and squash releases follow the payload responses
  entry_after_payload :
  assert property (@(posedge clk) disable iff (!rst_n) wr_move_s3 |-> open_q[wr_tag_s3] == 0);

  skip_after_payload :
  assert property (@(posedge clk) disable iff (!rst_n) wr_skip |-> open_q[wr_tag_s2] == 0);

  payload_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue_payload |->
      !disp_tag_abort[wr_issue_tag] && !disp_tag_squash[wr_issue_tag] && !wr_err_q[wr_issue_tag]);

  release_after_payload :
  assert property (@(posedge clk) disable iff (!rst_n) wr_release_valid |-> open_q[wr_release_tag] == 0);

  no_payload_after_intake :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue_payload |-> !intake_q[wr_issue_tag]);

  // an extension ends after both beats of its record, and a map completion and every completion entry
  // come after the writes of the tag's extensions
  ext_done_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_ext_done_valid |-> record_open_q[wr_ext_done_tag] == 0 && open_q[wr_ext_done_tag] == 0);

  map_cpl_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_cpl_valid && wr_map_cpl_ready |-> record_open_q[map_cpl_tag] == 0 && open_q[map_cpl_tag] == 0);

  entry_after_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_move_s3 && !wr_ext_s3 |-> record_open_q[wr_tag_s3] == 0);

  payload_response_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) wr_b_payload_take |-> open_q[wr_b_tag] != 0);

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    pending_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_pend_count_q[6*tag+:6] == open_q[tag] && wr_pend_q[tag] == (open_q[tag] != 0));
  end

  source_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wr_arb_ptr_q) <= NUM_ENGINES + 1 && 32'(wr_issue_ptr_q) <= NUM_ENGINES);

  // release port
  release_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_skip && wr_b_entry_take));

  // a squashed tag is released only once the lanes report no read of it, and waits at most once
  logic [NUM_TAGS-1:0] squash_last_q;
  logic [NUM_TAGS-1:0] reads_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squash_last_q <= '0;
      reads_last_q  <= '0;
    end else begin
      squash_last_q <= disp_tag_squash;
      reads_last_q  <= wr_reads_q;
    end
  end

  squash_release_without_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_release_valid |-> !(squash_last_q[wr_release_tag] && reads_last_q[wr_release_tag]));

  defer_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_end |-> !wr_defer_q[wr_end_tag]);

  defer_squashed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_defer_q & ~disp_tag_squash) == '0 && !(wr_release_valid && wr_defer_q[wr_release_tag]));

  done_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_done != 0 |-> $onehot(
      wr_cpl_done
  ) && wr_release_valid);

  // test plan covers
  payload_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) wr_b_payload_take && wr_b_error);

  cigar_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) wr_move_s1 && wr_overflow_s1);

  two_engines_write :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(eng_cig_valid & wr_cig_ready) > 1);

  release_waits_for_reads :
  cover property (@(posedge clk) disable iff (!rst_n) wr_end && wr_end_wait);

  completion_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) disp_cpl_valid && !wr_cpl_ready && wr_cpl_valid);

endmodule
