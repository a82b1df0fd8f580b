module cln_map_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        disp_map_valid,
    input logic        map_ready,
    input logic [ 4:0] disp_map_tag,
    input logic        map_tbl_req_valid,
    input logic        prof_map_tbl_req_ready,
    input logic [ 2:0] map_tbl_req_slot,
    input logic        map_tbl_req_copy,
    input logic        map_hdr_rdma_req_valid,
    input logic [63:0] map_hdr_rdma_req_addr,
    input logic        seed_rdma_req_valid,
    input logic        look_bkt_rdma_req_valid,
    input logic        look_pos_rdma_req_valid,
    input logic [ 3:0] rdma_req_ready,
    input logic [31:0] disp_tag_abort_q,
    input logic [31:0] disp_tag_squash_q,
    input logic        map_ext_valid,
    input logic        disp_ext_ready,
    input logic [ 4:0] map_ext_tag,
    input logic [63:0] map_ext_qaddr,
    input logic [15:0] map_ext_qlen,
    input logic [63:0] map_ext_taddr,
    input logic [15:0] map_ext_tlen,
    input logic [63:0] map_ext_raddr,
    input logic [31:0] map_ext_rsize,
    input logic        wr_ext_done_valid,
    input logic [ 4:0] wr_ext_done_tag,
    input logic        map_cpl_valid,
    input logic        wr_map_cpl_ready,
    input logic [ 4:0] map_cpl_tag,
    input logic [ 7:0] map_cpl_status,
    input logic [31:0] map_cpl_score,
    input logic [15:0] map_cpl_minimizers,
    input logic [12:0] map_cpl_anchors,
    input logic [ 2:0] map_cpl_chains,
    input logic [ 7:0] map_cpl_flags,
    input logic        map_busy,
    input logic        map_seed_start_valid,
    input logic        seed_start_ready,
    input logic [63:0] map_seed_addr,
    input logic [15:0] map_seed_len,
    input logic        map_look_start_valid,
    input logic        look_start_ready,
    input logic [63:0] map_look_bucket_addr,
    input logic        map_sort_start_valid,
    input logic        sort_start_ready,
    input logic [12:0] map_sort_count,
    input logic        map_chain_start_valid,
    input logic        chain_start_ready,
    input logic [12:0] map_chain_count,
    input logic        map_pick_start_valid,
    input logic        pick_start_ready,
    input logic [12:0] map_pick_count,
    input logic        map_sort_cancel,
    input logic        map_chain_cancel,
    input logic        map_pick_cancel,
    input logic        sort_done_valid,
    input logic        chain_done_valid,
    input logic        pick_done_valid,
    input logic        look_done_valid,
    input logic        map_look_done_ready,
    input logic [12:0] look_done_anchors,
    input logic [ 2:0] map_bank_wr_en,
    input logic        look_anc_wr_en,
    input logic        sort_wr_en,
    input logic        chain_wr_en,
    input logic [ 5:0] map_owner_q,
    input logic [ 1:0] map_front_bank_q,
    input logic        map_front_bank_live_q,
    input logic [ 1:0] map_back_bank0_q,
    input logic [ 1:0] map_back_bank1_q,
    input logic [ 2:0] map_back_state_q,
    input logic [23:0] map_state_q,
    input logic [39:0] map_tag_q,
    input logic [ 3:0] rdma_rsp_valid,
    input logic        rdma_rsp_last,
    input logic        map_hdr_rsp_pend_q,
    input logic        map_hdr_beat_q
);

  localparam int TAGS = 32;
  localparam int JOBS = 8;
  localparam int BANKS = 3;
  localparam int ANCHORS = 4096;
  localparam logic [1:0] OWNER_FREE = 2'd0;
  localparam logic [1:0] OWNER_FRONT = 2'd1;
  localparam logic [1:0] OWNER_BACK = 2'd2;
  localparam logic [2:0] BACK_IDLE = 3'd0;
  localparam logic [2:0] BACK_SORT = 3'd1;
  localparam logic [2:0] BACK_CHAIN = 3'd2;
  localparam logic [2:0] BACK_PICK = 3'd3;
  localparam logic [2:0] BACK_END = 3'd4;
  // a cancelled sort offers its done within 6 cycles, and the back context ends in the cycle after it
  localparam int SORT_CANCEL_END = 7;
  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_EXT = 3'd3;

  wire intake = disp_map_valid && map_ready;
  wire ext_taken = map_ext_valid && disp_ext_ready;
  wire cpl_taken = map_cpl_valid && wr_map_cpl_ready;

  // map jobs taken in and not yet completed, and their extensions in flight
  logic [TAGS-1:0] held_q;
  logic [TAGS-1:0] ext_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      ext_q  <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (intake && disp_map_tag == 5'(tag)) held_q[tag] <= 1'b1;
        else if (cpl_taken && map_cpl_tag == 5'(tag)) held_q[tag] <= 1'b0;
        if (ext_taken && map_ext_tag == 5'(tag)) ext_q[tag] <= 1'b1;
        else if (wr_ext_done_valid && wr_ext_done_tag == 5'(tag)) ext_q[tag] <= 1'b0;
      end
    end
  end

  // entries with an extension phase, by tag
  logic [TAGS-1:0] ext_phase;
  logic [3:0] live_count;

  always_comb begin
    ext_phase  = '0;
    live_count = '0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (map_state_q[3*entry+:3] == ENTRY_EXT) ext_phase[map_tag_q[5*entry+:5]] = 1'b1;
      if (map_state_q[3*entry+:3] != ENTRY_FREE) live_count = live_count + 4'd1;
    end
  end

  // the first reset cycle only starts the asynchronous reset, flops settle by the second
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  // quiet in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> !map_ext_valid && !map_cpl_valid &&
      !map_hdr_rdma_req_valid && !map_tbl_req_valid && !map_busy && !seed_rdma_req_valid &&
      !look_bkt_rdma_req_valid && !look_pos_rdma_req_valid);

  // intake and completions
  intake_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) disp_map_valid |-> map_ready);

  ready_with_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) map_ready == (live_count < 4'(JOBS)) &&
      map_busy == (live_count != 0));

  intake_of_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) intake |-> !held_q[disp_map_tag]);

  one_completion_per_intake :
  assert property (@(posedge clk) disable iff (!rst_n) map_cpl_valid |-> held_q[map_cpl_tag] &&
      !ext_q[map_cpl_tag]);

  completion_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_cpl_valid && !wr_map_cpl_ready |=>
      map_cpl_valid && $stable(
      {map_cpl_tag, map_cpl_status, map_cpl_score, map_cpl_minimizers, map_cpl_anchors,
       map_cpl_chains, map_cpl_flags}
  ));

  failed_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n) map_cpl_valid && map_cpl_status != 8'h00 |->
      map_cpl_score == 0 && map_cpl_minimizers == 0 && map_cpl_anchors == 0 && map_cpl_chains == 0 &&
      map_cpl_flags == 0);

  // extensions
  extension_of_live_job :
  assert property (@(posedge clk) disable iff (!rst_n) map_ext_valid |-> held_q[map_ext_tag] &&
      ext_phase[map_ext_tag]);

  one_extension_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) map_ext_valid |-> !ext_q[map_ext_tag]);

  extension_end_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ext_done_valid |-> ext_q[wr_ext_done_tag]);

  // marks of the last cycle, which the table samples
  logic [TAGS-1:0] marked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marked_q <= '0;
    else marked_q <= disp_tag_abort_q | disp_tag_squash_q;
  end

  // an offer is held until taken, or withdrawn once the tag of its map job is aborted or reset
  extension_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_ext_valid && !disp_ext_ready |=>
      (map_ext_valid && $stable(
      {map_ext_tag, map_ext_qaddr, map_ext_qlen, map_ext_taddr, map_ext_tlen, map_ext_raddr, map_ext_rsize}
  )) || (!map_ext_valid && marked_q[map_ext_tag]));

  // requests and part starts hold until taken
  header_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_hdr_rdma_req_valid && !rdma_req_ready[0] |=>
      map_hdr_rdma_req_valid && $stable(
      map_hdr_rdma_req_addr
  ));

  // the header read of 64 bytes returns two beats, so the first is never the last
  header_beat_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rdma_rsp_valid[0] |-> map_hdr_rsp_pend_q &&
      (map_hdr_beat_q || !rdma_rsp_last));

  row_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_tbl_req_valid && !prof_map_tbl_req_ready |=>
      map_tbl_req_valid && $stable(
      {map_tbl_req_slot, map_tbl_req_copy}
  ));

  seed_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_seed_start_valid && !seed_start_ready |=>
      map_seed_start_valid && $stable(
      {map_seed_addr, map_seed_len}
  ));

  look_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_look_start_valid && !look_start_ready |=>
      map_look_start_valid && $stable(
      map_look_bucket_addr
  ));

  sort_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_sort_start_valid && !sort_start_ready |=>
      map_sort_start_valid && $stable(
      map_sort_count
  ));

  chain_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_chain_start_valid && !chain_start_ready |=>
      map_chain_start_valid && $stable(
      map_chain_count
  ));

  pick_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) map_pick_start_valid && !pick_start_ready |=>
      map_pick_start_valid && $stable(
      map_pick_count
  ));

  // cancels of the back context's parts, one per job, between the start handshake and the done
  logic back_cancelled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) back_cancelled_q <= 1'b0;
    else if (map_back_state_q == BACK_IDLE) back_cancelled_q <= 1'b0;
    else if (map_sort_cancel || map_chain_cancel || map_pick_cancel) back_cancelled_q <= 1'b1;
  end

  sort_cancel_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) map_sort_cancel |->
      map_back_state_q == BACK_SORT && !sort_start_ready && !map_sort_start_valid && !sort_done_valid);

  chain_cancel_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) map_chain_cancel |->
      map_back_state_q == BACK_CHAIN && !chain_start_ready && !map_chain_start_valid && !chain_done_valid);

  pick_cancel_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) map_pick_cancel |->
      map_back_state_q == BACK_PICK && !pick_start_ready && !map_pick_start_valid && !pick_done_valid);

  cancel_once :
  assert property (@(posedge clk) disable iff (!rst_n) map_sort_cancel || map_chain_cancel || map_pick_cancel |->
      !back_cancelled_q && 32'(map_sort_cancel) + 32'(map_chain_cancel) + 32'(map_pick_cancel) == 1);

  sort_cancel_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n) map_sort_cancel |->
      ##[1:SORT_CANCEL_END] map_back_state_q == BACK_END);

  sort_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) map_sort_cancel);

  // anchor counts
  anchors_in_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(look_done_valid && map_look_done_ready) || 32'(look_done_anchors) <= ANCHORS) &&
      (!map_sort_start_valid || 32'(map_sort_count) <= ANCHORS) &&
      (!map_chain_start_valid || 32'(map_chain_count) <= ANCHORS) &&
      (!map_pick_start_valid || 32'(map_pick_count) <= ANCHORS));

  // banks
  back_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) map_back_state_q != BACK_IDLE |->
      map_back_bank0_q != map_back_bank1_q && map_back_bank0_q < 2'(BANKS) &&
      map_back_bank1_q < 2'(BANKS) && map_owner_q[2*map_back_bank0_q+:2] == OWNER_BACK &&
      map_owner_q[2*map_back_bank1_q+:2] == OWNER_BACK);

  front_bank_owned :
  assert property (@(posedge clk) disable iff (!rst_n) map_front_bank_live_q |->
      map_front_bank_q < 2'(BANKS) && map_owner_q[2*map_front_bank_q+:2] == OWNER_FRONT);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    bank_written_by_owner :
    assert property (@(posedge clk) disable iff (!rst_n) map_bank_wr_en[bank] |->
        (map_owner_q[2*bank+:2] == OWNER_FRONT && look_anc_wr_en && map_front_bank_live_q &&
         map_front_bank_q == 2'(bank)) ||
        (map_owner_q[2*bank+:2] == OWNER_BACK && (sort_wr_en || chain_wr_en) &&
         (map_back_bank0_q == 2'(bank) || map_back_bank1_q == 2'(bank))));

    owner_code :
    assert property (@(posedge clk) disable iff (!rst_n) map_owner_q[2*bank+:2] != 2'd3);
  end

  // test plan covers
  two_contexts_busy :
  cover property (@(posedge clk) disable iff (!rst_n) map_front_bank_live_q && map_back_state_q != BACK_IDLE);

  extension_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) map_ext_valid && !disp_ext_ready);

  extension_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) map_ext_valid && !disp_ext_ready ##1 !map_ext_valid);

  table_full :
  cover property (@(posedge clk) disable iff (!rst_n) !map_ready);

endmodule
