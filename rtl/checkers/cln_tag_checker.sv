module cln_tag_checker #(
    parameter int NUM_ENGINES = 4,
    parameter int TT_W        = 102,
    parameter int TB_W        = 98
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     disp_decide,
    input logic [              4:0] disp_free_tag_q,
    input logic [             31:0] disp_tag_busy_q,
    input logic [  NUM_ENGINES-1:0] disp_job_valid,
    input logic [              4:0] disp_job_tag,
    input logic [  NUM_ENGINES-1:0] eng_handback_valid,
    input logic [5*NUM_ENGINES-1:0] eng_handback_tag,
    input logic                     disp_cpl_valid,
    input logic                     wr_cpl_ready,
    input logic [              4:0] disp_cpl_tag,
    input logic [  NUM_ENGINES-1:0] eng_res_valid,
    input logic [  NUM_ENGINES-1:0] wr_res_ready,
    input logic [5*NUM_ENGINES-1:0] eng_res_tag,
    input logic                     wr_move_s3,
    input logic [              4:0] wr_tag_s3,
    input logic                     wr_skip,
    input logic [              4:0] wr_tag_s2,
    input logic                     wr_release_valid,
    input logic [              4:0] wr_release_tag,
    input logic [              7:0] prof_slot_copy,
    input logic                     disp_pin_valid,
    input logic [              2:0] disp_pin_slot,
    input logic                     disp_unpin_valid,
    input logic [              2:0] disp_unpin_slot,
    input logic                     disp_unpin_copy,
    input logic [  NUM_ENGINES-1:0] regs_eng_park,
    input logic [  NUM_ENGINES-1:0] eng_busy,
    input logic [             31:0] disp_tag_abort_q,
    input logic [             31:0] disp_tag_squash_q,
    input logic [              2:0] disp_job_slot,
    input logic [              1:0] disp_job_mode,
    input logic                     disp_job_copy,
    input logic [            127:0] prof_slot_gen,
    input logic [             15:0] disp_bind_gen,
    input logic                     tt_wr_en,
    input logic [              4:0] tt_wr_addr,
    input logic [         TT_W-1:0] tt_wr_data,
    input logic                     tb_wr_en,
    input logic [              4:0] tb_wr_addr,
    input logic [         TB_W-1:0] tb_wr_data,
    input logic                     disp_map_valid,
    input logic                     map_ready,
    input logic [              4:0] disp_map_tag,
    input logic [              2:0] disp_map_slot,
    input logic                     disp_map_copy,
    input logic [             31:0] disp_tag_map_q,
    input logic [              3:0] disp_map_count_q,
    input logic                     map_cpl_valid,
    input logic                     wr_map_cpl_ready,
    input logic [              4:0] map_cpl_tag,
    input logic                     disp_drop,
    input logic [              4:0] disp_drop_tag,
    input logic                     wr_ext_done_valid,
    input logic [              4:0] wr_ext_done_tag,
    input logic [             31:0] disp_tag_pinned_q,
    input logic [             95:0] disp_tag_slot_q,
    input logic [             31:0] disp_tag_copy_q,
    input logic [             31:0] disp_tag_back_q,
    input logic                     disp_ret_load,
    input logic [              4:0] disp_back_tag,
    input logic                     disp_ret_valid_q,

    // tags whose reads are in flight, per engine
    input logic [32*NUM_ENGINES-1:0] eng_tag_reads
);

  `include "cln_defs.vh"

  localparam int TAGS = 32;
  localparam int TT_GEN_LSB = 64 + CLN_QUEUE_W + CLN_RING_IDX_W + CLN_SLOT_W;
  localparam int TB_ENGINE_LSB = 0;
  localparam logic [2:0] TAG_FREE = 3'd0;
  localparam logic [2:0] TAG_FETCHED = 3'd1;
  localparam logic [2:0] TAG_BOUND = 3'd2;
  localparam logic [2:0] TAG_RESULT = 3'd3;
  localparam logic [2:0] TAG_ENDED = 3'd4;
  localparam logic [2:0] TAG_BACK = 3'd5;
  localparam logic [2:0] TAG_MAP = 3'd6;

  logic [   TAGS-1:0] issue;
  logic [   TAGS-1:0] bound;
  logic [   TAGS-1:0] handed_back;
  logic [   TAGS-1:0] back_wrong_engine;
  logic [   TAGS-1:0] result_wrong_engine;
  logic [        1:0] bind_engine;
  logic [   TAGS-1:0] cpl_taken;
  logic [   TAGS-1:0] result_taken;
  logic [   TAGS-1:0] written;
  logic [   TAGS-1:0] skipped;
  logic [   TAGS-1:0] released;
  logic [        2:0] life_q              [TAGS];
  logic [   TAGS-1:0] pinned_q;
  logic [ 4*TAGS-1:0] pin_copy_q;
  logic [ 2*TAGS-1:0] engine_q;
  logic [   TAGS-1:0] was_back_q;
  logic [16*TAGS-1:0] pin_gen_q;
  logic [   TAGS-1:0] map_go;
  logic [   TAGS-1:0] dropped;
  logic [   TAGS-1:0] map_cpl_taken;
  logic [   TAGS-1:0] ext_done;
  logic [   TAGS-1:0] map_q;
  logic [   TAGS-1:0] map_cpl_seen_q;

  logic [       15:0] bind_gen            [TAGS];

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      bind_gen[tag] = life_q[tag] == TAG_BACK ? pin_gen_q[16*tag+:16] : prof_slot_gen[16*disp_job_slot+:16];
    end
  end

  // events per tag
  always_comb begin
    bind_engine = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (disp_job_valid[engine]) bind_engine = 2'(engine);
    end
    for (int tag = 0; tag < TAGS; tag++) begin
      issue[tag] = disp_decide && disp_free_tag_q == 5'(tag);
      bound[tag] = disp_job_valid != 0 && disp_job_tag == 5'(tag);
      cpl_taken[tag] = disp_cpl_valid && wr_cpl_ready && disp_cpl_tag == 5'(tag);
      result_taken[tag] = 1'b0;
      result_wrong_engine[tag] = 1'b0;
      handed_back[tag] = 1'b0;
      back_wrong_engine[tag] = 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (eng_res_valid[engine] && wr_res_ready[engine] && eng_res_tag[5*engine+:5] == 5'(tag)) begin
          result_taken[tag] = 1'b1;
          if (engine_q[2*tag+:2] != 2'(engine)) result_wrong_engine[tag] = 1'b1;
        end
        if (eng_handback_valid[engine] && eng_handback_tag[5*engine+:5] == 5'(tag)) begin
          if (handed_back[tag] || engine_q[2*tag+:2] != 2'(engine)) back_wrong_engine[tag] = 1'b1;
          handed_back[tag] = 1'b1;
        end
      end
      map_go[tag] = disp_map_valid && map_ready && disp_map_tag == 5'(tag);
      dropped[tag] = disp_drop && disp_drop_tag == 5'(tag);
      map_cpl_taken[tag] = map_cpl_valid && wr_map_cpl_ready && map_cpl_tag == 5'(tag);
      ext_done[tag] = wr_ext_done_valid && wr_ext_done_tag == 5'(tag);
      written[tag] = wr_move_s3 && wr_tag_s3 == 5'(tag);
      skipped[tag] = wr_skip && wr_tag_s2 == 5'(tag);
      released[tag] = wr_release_valid && wr_release_tag == 5'(tag);
    end
  end

  // life of every tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        life_q[tag] <= TAG_FREE;
      end
      pinned_q       <= '0;
      pin_copy_q     <= '0;
      pin_gen_q      <= '0;
      engine_q       <= '0;
      was_back_q     <= '0;
      map_q          <= '0;
      map_cpl_seen_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (issue[tag]) life_q[tag] <= TAG_FETCHED;
        if (map_go[tag] || ext_done[tag]) life_q[tag] <= TAG_MAP;
        if (bound[tag]) life_q[tag] <= TAG_BOUND;
        if (handed_back[tag]) life_q[tag] <= TAG_BACK;
        if (cpl_taken[tag] || result_taken[tag] || map_cpl_taken[tag]) life_q[tag] <= TAG_RESULT;
        if (written[tag] || skipped[tag]) life_q[tag] <= TAG_ENDED;
        if (released[tag] || dropped[tag]) life_q[tag] <= TAG_FREE;

        if (issue[tag]) begin
          map_q[tag] <= 1'b0;
          map_cpl_seen_q[tag] <= 1'b0;
        end
        if (map_go[tag]) map_q[tag] <= 1'b1;
        if (map_cpl_taken[tag]) map_cpl_seen_q[tag] <= 1'b1;

        if (map_go[tag]) begin
          pinned_q[tag] <= 1'b1;
          pin_copy_q[4*tag+:4] <= {disp_pin_slot, prof_slot_copy[disp_pin_slot]};
          pin_gen_q[16*tag+:16] <= prof_slot_gen[16*disp_pin_slot+:16];
        end else if (bound[tag] && !pinned_q[tag]) begin
          pinned_q[tag] <= 1'b1;
          pin_copy_q[4*tag+:4] <= {disp_pin_slot, prof_slot_copy[disp_pin_slot]};
          pin_gen_q[16*tag+:16] <= prof_slot_gen[16*disp_pin_slot+:16];
        end else if (released[tag]) begin
          pinned_q[tag] <= 1'b0;
        end
        if (bound[tag]) engine_q[2*tag+:2] <= bind_engine;
        if (issue[tag]) was_back_q[tag] <= 1'b0;
        if (handed_back[tag]) was_back_q[tag] <= 1'b1;
      end
    end
  end

  // tag in the dispatcher's return register
  logic [4:0] ret_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_tag_q <= '0;
    end else if (disp_ret_load) begin
      ret_tag_q <= disp_back_tag;
    end
  end

  generate
    for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
      // one step of each kind per issue, in order
      issue_free :
      assert property (@(posedge clk) disable iff (!rst_n) issue[tag] |-> life_q[tag] == TAG_FREE);

      // a tag is held by one engine at a time, and only its first binding pins
      bind_fetched :
      assert property (@(posedge clk) disable iff (!rst_n)
          bound[tag] |-> life_q[tag] == TAG_FETCHED && !pinned_q[tag] && !map_q[tag] ||
          life_q[tag] == TAG_BACK || life_q[tag] == TAG_MAP && map_q[tag]);

      rebind_unpinned :
      assert property (@(posedge clk) disable iff (!rst_n) bound[tag] && was_back_q[tag] |-> !disp_pin_valid);

      pin_kept_when_back :
      assert property (@(posedge clk) disable iff (!rst_n) life_q[tag] == TAG_BACK |-> pinned_q[tag]);

      handback_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          handed_back[tag] |-> life_q[tag] == TAG_BOUND && !back_wrong_engine[tag]);

      // a handed-back job of an aborted or reset queue completes without a second binding
      cpl_fetched :
      assert property (@(posedge clk) disable iff (!rst_n)
          cpl_taken[tag] |-> !map_q[tag] && (life_q[tag] == TAG_FETCHED || life_q[tag] == TAG_BACK) ||
          map_q[tag] && (life_q[tag] == TAG_MAP || life_q[tag] == TAG_BACK) &&
          (disp_tag_abort_q[tag] || disp_tag_squash_q[tag]));

      result_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          result_taken[tag] |-> life_q[tag] == TAG_BOUND && !result_wrong_engine[tag]);

      write_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          written[tag] || skipped[tag] |-> life_q[tag] == TAG_RESULT && !(written[tag] && skipped[tag]));

      release_ended :
      assert property (@(posedge clk) disable iff (!rst_n)
          released[tag] |-> life_q[tag] == TAG_ENDED && (!map_q[tag] || map_cpl_seen_q[tag]));

      // a map job goes to the stage with its pin, gets one completion, and its extensions end in turn
      map_fetched :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_go[tag] |-> life_q[tag] == TAG_FETCHED && !pinned_q[tag] && disp_pin_valid &&
          disp_pin_slot == disp_map_slot);

      // a dropped descriptor leaves the dispatcher with nothing taken
      drop_fetched :
      assert property (@(posedge clk) disable iff (!rst_n) dropped[tag] |-> life_q[tag] == TAG_FETCHED);

      map_cpl_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_cpl_taken[tag] |-> map_q[tag] && life_q[tag] == TAG_MAP && !map_cpl_seen_q[tag]);

      map_cpl_from_back :
      assert property (@(posedge clk) disable iff (!rst_n)
          cpl_taken[tag] && map_q[tag] |-> life_q[tag] == TAG_BACK);

      ext_done_ended :
      assert property (@(posedge clk) disable iff (!rst_n)
          ext_done[tag] |-> map_q[tag] && life_q[tag] == TAG_ENDED && !map_cpl_seen_q[tag]);

      ext_holds_pin :
      assert property (@(posedge clk) disable iff (!rst_n)
          bound[tag] && map_q[tag] |-> pinned_q[tag] && !disp_pin_valid &&
          {disp_job_slot, disp_job_copy} == pin_copy_q[4*tag+:4] && disp_job_mode == 2'd2);

      map_marked :
      assert property (@(posedge clk) disable iff (!rst_n) disp_tag_map_q[tag] == (map_q[tag] && life_q[tag] != TAG_FREE));

      busy_while_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          disp_tag_busy_q[tag] == (life_q[tag] != TAG_FREE));

      // the release returns the pin the tag took, and only that one
      unpin_pinned :
      assert property (@(posedge clk) disable iff (!rst_n) released[tag] && pinned_q[tag] |=>
          disp_unpin_valid && {disp_unpin_slot, disp_unpin_copy} == $past(
          pin_copy_q[4*tag+:4]
      ));

      no_unpin_unpinned :
      assert property (@(posedge clk) disable iff (!rst_n)
          released[tag] && !pinned_q[tag] |=> !disp_unpin_valid);

      // a first binding pins, and a binding never meets a dispatcher completion of the same tag
      pin_at_first_bind :
      assert property (@(posedge clk) disable iff (!rst_n)
          bound[tag] && life_q[tag] != TAG_BACK && !map_q[tag] |-> disp_pin_valid);

      bind_or_complete :
      assert property (@(posedge clk) disable iff (!rst_n) !(bound[tag] && cpl_taken[tag]));

      // the dispatcher completes a handed-back job only when its queue is aborted or reset
      back_cpl_dropped :
      assert property (@(posedge clk) disable iff (!rst_n)
          cpl_taken[tag] && life_q[tag] == TAG_BACK |-> disp_tag_abort_q[tag] || disp_tag_squash_q[tag]);

      rebind_same_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          bound[tag] && life_q[tag] == TAG_BACK |->
          {disp_job_slot, disp_job_copy} == pin_copy_q[4*tag+:4] &&
          (map_q[tag] || disp_bind_gen == pin_gen_q[16*tag+:16]));

      // every binding rewrites the engine, and a first binding of a host job the generation
      bind_writes_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          bound[tag] |-> tb_wr_en && tb_wr_addr == 5'(tag) && tb_wr_data[TB_ENGINE_LSB+:2] == bind_engine &&
          (map_q[tag] || life_q[tag] == TAG_BACK ||
           tt_wr_en && tt_wr_addr == 5'(tag) && tt_wr_data[TT_GEN_LSB+:16] == bind_gen[tag]));

      map_writes_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_go[tag] |-> tt_wr_en && tt_wr_addr == 5'(tag) && tb_wr_en && tb_wr_addr == 5'(tag) &&
          tt_wr_data[TT_GEN_LSB+:16] == prof_slot_gen[16*disp_map_slot+:16]);

      // the dispatcher's own pin record and hand-back marks agree with the life of the tag
      pin_recorded :
      assert property (@(posedge clk) disable iff (!rst_n)
          disp_tag_pinned_q[tag] == pinned_q[tag] &&
          (!pinned_q[tag] || {disp_tag_slot_q[3*tag+:3], disp_tag_copy_q[tag]} == pin_copy_q[4*tag+:4]));

      back_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          (life_q[tag] == TAG_BACK) == (disp_tag_back_q[tag] || (disp_ret_valid_q && ret_tag_q == 5'(tag))) &&
          !(disp_tag_back_q[tag] && disp_ret_valid_q && ret_tag_q == 5'(tag)));
    end
  endgenerate

  pin_with_binding :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pin_valid |-> disp_job_valid != 0 || disp_map_valid && map_ready);

  map_pin_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_map_valid && map_ready |-> disp_job_valid == 0 && disp_map_copy == prof_slot_copy[disp_map_slot]);

  map_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      disp_tag_map_q
  )) == 32'(disp_map_count_q) && disp_map_count_q <= 4'(CLN_MAP_JOBS));

  unpin_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) disp_unpin_valid |-> $past(
      wr_release_valid
  ));

  // no lane reads for a tag once a queue reset has released it, or once it is handed out again
  logic [TAGS-1:0] lane_reads;

  always_comb begin
    lane_reads = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      lane_reads |= eng_tag_reads[32*engine+:32];
    end
  end

  logic [TAGS-1:0] squash_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squash_last_q <= '0;
    end else begin
      squash_last_q <= disp_tag_squash_q;
    end
  end

  squash_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_release_valid && squash_last_q[wr_release_tag] |-> !lane_reads[wr_release_tag]);

  issue_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) disp_decide |-> !lane_reads[disp_free_tag_q]);

  // test plan covers
  park_bound_job :
  cover property (@(posedge clk) disable iff (!rst_n) (regs_eng_park & eng_busy) != '0);

endmodule
