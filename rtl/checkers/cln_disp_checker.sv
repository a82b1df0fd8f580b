module cln_disp_checker #(
    parameter int NUM_ENGINES = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [  NUM_ENGINES-1:0] regs_eng_park,
    input logic [             47:0] disp_q_inflight,
    input logic [              7:0] regs_q_reset,
    input logic [              7:0] disp_q_reset_done,
    input logic                     disp_rdma_req_valid,
    input logic                     rdma_req_ready,
    input logic [             63:0] disp_rdma_req_addr,
    input logic                     rdma_rsp_valid,
    input logic                     disp_rdma_rsp_ready,
    input logic                     rdma_rsp_last,
    input logic [  NUM_ENGINES-1:0] disp_job_valid,
    input logic [  NUM_ENGINES-1:0] eng_job_ready,
    input logic [              4:0] disp_job_tag,
    input logic                     disp_pin_valid,
    input logic                     disp_cpl_valid,
    input logic                     wr_cpl_ready,
    input logic [              4:0] disp_cpl_tag,
    input logic [              7:0] disp_cpl_status,
    input logic                     wr_release_valid,
    input logic [              4:0] wr_release_tag,
    input logic [             31:0] disp_tag_busy_q,
    input logic [              4:0] disp_free_tag_q,
    input logic                     disp_decide,
    input logic [              2:0] disp_sel,
    input logic [              7:0] disp_elig_q,
    input logic [              2:0] disp_req_count_q,
    input logic                     disp_fetch_valid_s1,
    input logic                     disp_fetch_valid_s2,
    input logic                     disp_req_fifo_in_ready,
    input logic [              2:0] disp_req_fifo_count,
    input logic [              4:0] disp_meta_count,
    input logic                     disp_meta_out_valid,
    input logic                     disp_rsp_beat_q,
    input logic                     disp_chk_valid_q,
    input logic [              1:0] disp_job_count,
    input logic [              1:0] disp_bad_count,
    input logic                     disp_head_valid,
    input logic                     disp_head_cpl,
    input logic                     disp_head_pop,
    input logic                     disp_bad_push,
    input logic                     disp_ret_valid_q,
    input logic                     disp_ret_bind,
    input logic                     disp_new_bind,
    input logic [             31:0] disp_tag_back_q,
    input logic [  NUM_ENGINES-1:0] eng_handback_valid,
    input logic [5*NUM_ENGINES-1:0] eng_handback_tag,
    input logic                     disp_decide_q,
    input logic                     disp_tag_free_q,
    input logic                     disp_chk_free_q,
    input logic                     disp_map_valid,
    input logic                     map_ready,
    input logic                     map_ext_valid,
    input logic                     disp_ext_ready,
    input logic [              4:0] map_ext_tag,
    input logic                     disp_ext_bind,
    input logic                     disp_map_go,
    input logic                     disp_drop,
    input logic [             31:0] disp_tag_map_q,
    input logic [              3:0] disp_map_count_q,
    input logic [             31:0] disp_tag_pinned_q,
    input logic [              7:0] disp_q_held,
    input logic [             31:0] disp_tag_abort_q,
    input logic [             31:0] disp_tag_squash_q,
    input logic                     disp_stop_take,
    input logic [              4:0] disp_stop_tag,
    input logic                     disp_fetch_room_q
);

  logic       rsp_take;
  logic       job_bound;
  logic [8:0] inflight_sum;
  logic [5:0] waiting;

  assign rsp_take = rdma_rsp_valid && disp_rdma_rsp_ready;
  assign job_bound = disp_job_valid != 0;
  assign waiting = 6'(disp_meta_count) + 6'(disp_chk_valid_q) + 6'(disp_job_count) +
      6'(disp_bad_count);

  always_comb begin
    inflight_sum = '0;
    for (int queue = 0; queue < 8; queue++) begin
      inflight_sum += 9'(disp_q_inflight[6*queue+:6]);
    end
  end

  // descriptor reads accepted and still without their last beat
  logic [4:0] desc_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open_q <= '0;
    end else begin
      desc_open_q <= desc_open_q + 5'(disp_rdma_req_valid && rdma_req_ready) - 5'(rsp_take && rdma_rsp_last);
    end
  end

  // the first reset cycle only starts the asynchronous reset, flops settle by the second
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  // quiet in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |->
      !disp_rdma_req_valid && !disp_rdma_rsp_ready && !job_bound && !disp_cpl_valid &&
      !disp_pin_valid);

  // fetch issue
  decide_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) disp_decide |-> disp_elig_q[disp_sel]);

  decide_paced :
  assert property (@(posedge clk) disable iff (!rst_n) disp_decide |=> !disp_decide);

  decide_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) disp_decide |-> disp_fetch_room_q);

  decide_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_decide |-> !disp_tag_busy_q[disp_free_tag_q]);

  request_count :
  assert property (@(posedge clk) disable iff (!rst_n) disp_req_count_q ==
      3'(disp_req_fifo_count) + 3'(disp_fetch_valid_s1) + 3'(disp_fetch_valid_s2));

  decide_stage :
  assert property (@(posedge clk) disable iff (!rst_n) disp_decide_q == disp_fetch_valid_s1);

  free_tag_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disp_decide_q && disp_tag_free_q |-> !disp_tag_busy_q[disp_free_tag_q]);

  request_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_fetch_valid_s2 |-> disp_req_fifo_in_ready);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n) disp_rdma_req_valid && !rdma_req_ready |=>
      disp_rdma_req_valid && $stable(
      disp_rdma_req_addr
  ));

  request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_rdma_req_valid |-> disp_rdma_req_addr[5:0] == 0);

  // descriptor responses
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> disp_meta_out_valid);

  response_check_free :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> !disp_chk_valid_q);

  response_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_take |-> rdma_rsp_last == disp_rsp_beat_q);

  meta_per_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      6'(disp_meta_count) == 6'(disp_req_count_q) + 6'(desc_open_q));

  second_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n) disp_rsp_beat_q |-> desc_open_q != 5'd0);

  check_free_empty :
  assert property (@(posedge clk) disable iff (!rst_n) disp_chk_free_q |-> !disp_chk_valid_q);

  // binding
  bind_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(disp_job_valid));

  bind_lowest_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_bound |->
      (disp_job_valid & eng_job_ready & ~regs_eng_park) == disp_job_valid &&
      ((disp_job_valid - 1'b1) & eng_job_ready & ~regs_eng_park) == 0);

  bind_good_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_bound |->
      (disp_ret_valid_q || disp_ext_bind || (disp_head_valid && !disp_head_cpl)) &&
      disp_tag_busy_q[disp_job_tag]);

  pin_with_first_bind :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pin_valid == (disp_new_bind || disp_map_go) &&
      (disp_new_bind || disp_ret_bind || disp_ext_bind) == job_bound);

  // map jobs and their extensions
  map_stage_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) disp_map_valid |-> map_ready);

  map_tags_counted :
  assert property (@(posedge clk) disable iff (!rst_n) disp_map_count_q <= 4'd8 && 32'($countones(
      disp_tag_map_q
  )) == 32'(disp_map_count_q) && (disp_tag_map_q & ~disp_tag_busy_q) == '0);

  map_go_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) disp_map_go |-> disp_map_count_q < 4'd8);

  ext_under_map_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_ext_valid && disp_ext_ready |->
      disp_tag_map_q[map_ext_tag] && disp_tag_busy_q[map_ext_tag] && disp_tag_pinned_q[map_ext_tag]);

  // a map tag holds its pin, and reaches an engine only as an extension or its rebinding
  map_tag_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) (disp_tag_map_q & ~disp_tag_pinned_q) == '0);

  map_tag_bound_as_ext :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_job_valid != 0 && disp_tag_map_q[disp_job_tag] |->
      disp_ext_bind && map_ext_tag == disp_job_tag || disp_ret_bind);

  ext_behind_return :
  assert property (@(posedge clk) disable iff (!rst_n) disp_ext_bind |-> !disp_ret_valid_q && !disp_new_bind);

  drop_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) disp_drop |=> disp_q_held != '0);

  drop_cover :
  cover property (@(posedge clk) disable iff (!rst_n) disp_drop);

  // hand-back
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_handback
    handback_busy_tag :
    assert property (@(posedge clk) disable iff (!rst_n) eng_handback_valid[engine] |->
        disp_tag_busy_q[eng_handback_tag[5*engine+:5]] && !disp_tag_back_q[eng_handback_tag[5*engine+:5]]);
  end

  back_tags_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (disp_tag_back_q & ~disp_tag_busy_q) == '0);

  // completions without an engine
  cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n) disp_cpl_valid && !wr_cpl_ready |=>
      disp_cpl_valid && $stable(
      disp_cpl_tag
  ) && $stable(
      disp_cpl_status
  ));

  cpl_not_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_cpl_valid |-> disp_cpl_status != 8'h00 && disp_tag_busy_q[disp_cpl_tag]);

  tag_table_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {disp_head_pop, disp_bad_push, disp_ret_bind, disp_ext_bind, disp_map_go}
  ));

  // a handed-back job of a stopped queue is offered at once, whatever waits for an engine
  stopped_back_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (disp_tag_back_q & (disp_tag_abort_q | disp_tag_squash_q)) != '0 |-> ##[0:1] disp_cpl_valid);

  stop_take_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) disp_stop_take |->
      disp_cpl_valid && wr_cpl_ready && disp_cpl_tag == disp_stop_tag &&
      (disp_tag_abort_q[disp_stop_tag] || disp_tag_squash_q[disp_stop_tag]));

  // tags and credits
  release_busy_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_release_valid |-> disp_tag_busy_q[wr_release_tag]);

  inflight_matches_tags :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_sum == 9'($countones(
      disp_tag_busy_q
  )));

  waiting_jobs_hold_tags :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= 6'($countones(disp_tag_busy_q)));

  // test plan covers
  logic [7:0] reset_with_jobs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_with_jobs_q <= '0;
    end else begin
      for (int queue = 0; queue < 8; queue++) begin
        if (regs_q_reset[queue] && disp_q_inflight[6*queue+:6] != '0) begin
          reset_with_jobs_q[queue] <= 1'b1;
        end else if (disp_q_reset_done[queue]) begin
          reset_with_jobs_q[queue] <= 1'b0;
        end
      end
    end
  end

  reset_done_with_jobs :
  cover property (@(posedge clk) disable iff (!rst_n) (disp_q_reset_done & reset_with_jobs_q) != '0);

endmodule
