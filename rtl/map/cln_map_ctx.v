module cln_map_ctx (
    input wire clk,
    input wire rst_n,

    // oldest waiting job of the map table
    input  wire        map_wait_valid,
    input  wire [ 2:0] map_wait_entry,
    input  wire [63:0] map_wait_qaddr,
    input  wire [15:0] map_wait_qlen,
    input  wire        map_wait_qenc,
    input  wire [ 1:0] map_wait_qoff,
    input  wire [63:0] map_wait_taddr,
    input  wire [31:0] map_wait_rsize,
    input  wire        map_wait_cigar,
    input  wire [ 2:0] map_wait_slot,
    input  wire        map_wait_copy,
    output wire        map_wait_take,
    input  wire [ 7:0] map_entry_kill_q,

    // header read client
    output wire         map_hdr_rdma_req_valid,
    input  wire         hdr_req_ready,
    output wire [ 63:0] map_hdr_rdma_req_addr,
    output wire [ 19:0] map_hdr_rdma_req_len,
    input  wire         hdr_rsp_valid,
    output wire         map_hdr_rdma_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the reserved bytes of the header and every profile header field but the band width go unread
    input  wire [255:0] rdma_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,

    // profile header row
    output wire         map_tbl_req_valid,
    input  wire         prof_map_tbl_req_ready,
    output wire [  2:0] map_tbl_req_slot,
    output wire         map_tbl_req_copy,
    input  wire         prof_map_tbl_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [255:0] prof_tbl_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // seeder and lookup
    output wire        map_seed_start_valid,
    input  wire        seed_start_ready,
    output wire [63:0] map_seed_addr,
    output wire [15:0] map_seed_len,
    output wire        map_seed_enc,
    output wire [ 1:0] map_seed_off,
    output wire [ 4:0] map_seed_k,
    output wire [ 5:0] map_seed_w,
    output wire        map_seed_cancel,
    input  wire        seed_min_valid,
    input  wire        look_min_ready,
    input  wire        seed_min_end,
    output wire        map_look_start_valid,
    input  wire        look_start_ready,
    output wire [63:0] map_look_bucket_addr,
    output wire [63:0] map_look_pos_addr,
    output wire [ 4:0] map_look_bits,
    output wire [15:0] map_look_repeat,
    output wire [31:0] map_look_reflen,
    output wire [15:0] map_look_qlen,
    output wire [ 4:0] map_look_k,
    output wire        map_look_cancel,
    input  wire        look_done_valid,
    output wire        map_look_done_ready,
    input  wire [12:0] look_done_anchors,
    input  wire        look_done_truncated,
    input  wire [15:0] look_done_minimizers,
    input  wire        look_done_index_error,
    input  wire        look_done_seq_error,

    // sort, chaining and selection
    output wire        map_sort_start_valid,
    input  wire        sort_start_ready,
    output wire [12:0] map_sort_count,
    output wire        map_sort_cancel,
    input  wire        sort_done_valid,
    output wire        map_sort_done_ready,
    input  wire        sort_done_sel,
    output wire        map_chain_start_valid,
    input  wire        chain_start_ready,
    output wire [12:0] map_chain_count,
    output wire [ 4:0] map_chain_k,
    output wire [15:0] map_chain_maxdist,
    output wire [15:0] map_chain_maxgap,
    output wire [ 7:0] map_chain_wlin,
    output wire [ 7:0] map_chain_wlog,
    output wire        map_chain_cancel,
    input  wire        chain_done_valid,
    output wire        map_chain_done_ready,
    output wire        map_pick_start_valid,
    input  wire        pick_start_ready,
    output wire [12:0] map_pick_count,
    output wire [ 2:0] map_pick_chains,
    output wire [15:0] map_pick_min_score,
    output wire [ 7:0] map_pick_min_anchors,
    output wire [15:0] map_pick_qlen,
    output wire [15:0] map_pick_margin,
    output wire [31:0] map_pick_reflen,
    output wire        map_pick_cancel,
    input  wire        pick_chain_valid,
    output wire        map_pick_chain_ready,
    input  wire        pick_chain_clip_start,
    input  wire        pick_chain_clip_end,
    input  wire        pick_done_valid,
    output wire        map_pick_done_ready,
    input  wire [ 2:0] pick_done_chains,

    // bank roles
    output reg  [1:0] map_front_bank_q,
    output reg        map_front_bank_live_q,
    output reg  [1:0] map_back_bank0_q,
    output reg  [1:0] map_back_bank1_q,
    output reg        map_back_sorted_q,
    output wire       map_route_sort,
    output wire       map_route_chain,
    output wire       map_route_pick,

    // context results for the table
    output wire        map_info_valid,
    output wire [ 2:0] map_info_entry,
    output wire [63:0] map_info_ref_addr,
    output wire        map_info_ref_enc,
    output wire [ 2:0] map_info_chains,
    output wire [29:0] map_info_words,
    output wire [15:0] map_info_minimizers,
    output wire [12:0] map_info_anchors,
    output wire        map_info_truncated,
    output wire        map_front_end_valid,
    output wire [ 2:0] map_front_end_entry,
    output wire [ 7:0] map_front_end_status,
    output wire        map_back_end_valid,
    output wire [ 2:0] map_back_end_entry,
    output wire [ 2:0] map_back_end_chains,
    output wire        map_back_end_clipped,
    output wire        map_chain_wr_en,
    output wire [ 4:0] map_chain_wr_addr
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = CLN_MAP_JOB_W;
  localparam ANC_CNT_W = CLN_MAP_ANC_CNT_W;
  localparam BANKS = CLN_MAP_BANKS;
  localparam WORDS_W = 30;
  localparam HDR_BEAT_BITS = 256;

  // front context states
  localparam [2:0] FRONT_IDLE = 3'd0;
  localparam [2:0] FRONT_READ = 3'd1;
  localparam [2:0] FRONT_CHECK = 3'd2;
  localparam [2:0] FRONT_VERDICT = 3'd3;
  localparam [2:0] FRONT_RUN = 3'd4;
  localparam [2:0] FRONT_HANDOFF = 3'd5;

  // back context states
  localparam [2:0] BACK_IDLE = 3'd0;
  localparam [2:0] BACK_SORT = 3'd1;
  localparam [2:0] BACK_CHAIN = 3'd2;
  localparam [2:0] BACK_PICK = 3'd3;
  localparam [2:0] BACK_END = 3'd4;

  // bank owners
  localparam [1:0] OWNER_FREE = 2'd0;
  localparam [1:0] OWNER_FRONT = 2'd1;
  localparam [1:0] OWNER_BACK = 2'd2;

  localparam [1:0] BANK0 = 2'd0;
  localparam [1:0] BANK1 = 2'd1;
  localparam [1:0] BANK2 = 2'd2;

  function automatic [1:0] first_free;
    input [5:0] owners;
    input [1:0] skip;
    begin
      if (owners[1:0] == OWNER_FREE && skip != BANK0) begin
        first_free = BANK0;
      end else if (owners[3:2] == OWNER_FREE && skip != BANK1) begin
        first_free = BANK1;
      end else if (owners[5:4] == OWNER_FREE && skip != BANK2) begin
        first_free = BANK2;
      end else begin
        first_free = BANK0;
      end
    end
  endfunction

  // front context
  reg [2:0] map_front_state_q;
  reg [ENTRY_W-1:0] map_front_entry_q;
  reg [63:0] map_front_qaddr_q;
  reg [15:0] map_front_qlen_q;
  reg map_front_qenc_q;
  reg [1:0] map_front_qoff_q;
  reg [63:0] map_front_taddr_q;
  reg [31:0] map_front_rsize_q;
  reg map_front_cigar_q;
  reg [2:0] map_front_slot_q;
  reg map_front_copy_q;

  // header fields
  reg [63:0] map_hdr_ref_addr_q;
  reg [31:0] map_hdr_ref_len_q;
  reg map_hdr_ref_enc_q;
  reg [7:0] map_hdr_k_q;
  reg [7:0] map_hdr_w_q;
  reg [7:0] map_hdr_bits_q;
  reg [63:0] map_hdr_bkt_addr_q;
  reg [63:0] map_hdr_pos_addr_q;
  reg [15:0] map_hdr_repeat_q;
  reg [15:0] map_hdr_max_gap_q;
  reg [15:0] map_hdr_max_dist_q;
  reg [7:0] map_hdr_wlin_q;
  reg [7:0] map_hdr_wlog_q;
  reg [15:0] map_hdr_min_score_q;
  reg [7:0] map_hdr_min_anchors_q;
  reg [7:0] map_hdr_chains_q;
  reg [15:0] map_hdr_margin_q;
  reg [6:0] map_half_width_q;

  // read progress
  reg map_hdr_req_pend_q;
  reg map_hdr_rsp_pend_q;
  reg map_hdr_beat_q;
  reg map_hdr_error_q;
  reg map_tbl_req_pend_q;
  reg map_tbl_rsp_pend_q;
  reg map_hdr_ready_q;

  // checks
  reg map_bad_index_q;
  reg map_bad_buffer_q;
  reg [7:0] map_front_status_q;

  // share words, a bit-serial divide by the chain count
  reg [WORDS_W-1:0] map_div_num_q;
  reg [1:0] map_div_rem_q;
  reg [4:0] map_div_count_q;
  reg map_div_busy_q;

  // seeding and lookup
  reg map_seed_pend_q;
  reg map_seed_live_q;
  reg map_seed_cancel_q;
  reg map_look_pend_q;
  reg map_look_live_q;
  reg map_look_cancel_q;
  reg map_look_done_q;
  reg [ANC_CNT_W-1:0] map_front_anchors_q;
  reg map_front_truncated_q;
  reg [15:0] map_front_minimizers_q;

  // back context
  reg [2:0] map_back_state_q;
  reg [ENTRY_W-1:0] map_back_entry_q;
  reg map_back_start_q;
  reg map_back_cancel_q;
  reg [ANC_CNT_W-1:0] map_back_count_q;
  reg [4:0] map_back_k_q;
  reg [15:0] map_back_max_dist_q;
  reg [15:0] map_back_max_gap_q;
  reg [7:0] map_back_wlin_q;
  reg [7:0] map_back_wlog_q;
  reg [15:0] map_back_min_score_q;
  reg [7:0] map_back_min_anchors_q;
  reg [2:0] map_back_chains_q;
  reg [15:0] map_back_qlen_q;
  reg [15:0] map_back_margin_q;
  reg [31:0] map_back_ref_len_q;
  reg [2:0] map_back_kept_q;
  reg map_back_clipped_q;

  reg [2*BANKS-1:0] map_owner_q;

  wire map_front_kill = map_entry_kill_q[map_front_entry_q];
  wire map_back_kill = map_entry_kill_q[map_back_entry_q];

  // free banks for a lookup, and for the second bank of a handoff
  wire [1:0] map_free_bank = first_free(map_owner_q, 2'd3);
  wire [1:0] map_other_bank = first_free(map_owner_q, map_front_bank_q);

  // handshakes
  wire map_take = map_front_state_q == FRONT_IDLE && map_wait_valid;
  wire map_hdr_beat = hdr_rsp_valid && map_hdr_ready_q;
  wire map_seed_taken = map_seed_pend_q && seed_start_ready;
  wire map_look_taken = map_look_pend_q && look_start_ready;
  wire map_seed_end = seed_min_valid && look_min_ready && seed_min_end;
  wire map_look_done = look_done_valid && map_look_live_q;
  wire                 map_front_ready = map_front_state_q == FRONT_RUN && map_look_done_q &&
      !map_div_busy_q && !map_seed_live_q && !map_look_live_q;
  wire                 map_front_failed = map_front_status_q != CLN_ST_OK || map_front_kill ||
      map_front_anchors_q == {ANC_CNT_W{1'b0}};
  wire map_front_finish = map_front_ready && map_front_failed;
  wire map_handoff = map_front_state_q == FRONT_HANDOFF && map_back_state_q == BACK_IDLE;

  // a cancel waits for the start handshake and skips the cycle of the part's last beat, so an idle
  // part sees none
  wire                 map_seed_stop = map_front_kill && map_seed_live_q && !map_seed_pend_q &&
      !map_seed_cancel_q && !map_seed_end;
  wire                 map_look_stop = map_front_kill && map_look_live_q && !map_look_pend_q &&
      !map_look_cancel_q && !look_done_valid;
  wire                 map_reads_done = !map_hdr_req_pend_q && !map_hdr_rsp_pend_q &&
      !map_tbl_req_pend_q && !map_tbl_rsp_pend_q;

  wire map_sort_start = map_back_state_q == BACK_SORT && map_back_start_q;
  wire map_chain_start = map_back_state_q == BACK_CHAIN && map_back_start_q;
  wire map_pick_start = map_back_state_q == BACK_PICK && map_back_start_q;
  wire map_sort_done = map_back_state_q == BACK_SORT && !map_back_start_q && sort_done_valid;
  wire map_chain_done = map_back_state_q == BACK_CHAIN && !map_back_start_q && chain_done_valid;
  wire map_pick_chain = map_back_state_q == BACK_PICK && !map_back_start_q && pick_chain_valid;
  wire map_pick_done = map_back_state_q == BACK_PICK && !map_back_start_q && pick_done_valid;

  // the back context cancels its part by the rule of the front
  wire map_back_stop = map_back_kill && !map_back_start_q && !map_back_cancel_q;
  wire map_sort_stop = map_back_stop && map_back_state_q == BACK_SORT && !sort_done_valid;
  wire map_chain_stop = map_back_stop && map_back_state_q == BACK_CHAIN && !chain_done_valid;
  wire map_pick_stop = map_back_stop && map_back_state_q == BACK_PICK && !pick_done_valid;

  // range checks of the header
  wire [8:0] map_two_k = {map_hdr_k_q, 1'b0};
  wire [          9:0] map_buffer_need = {map_hdr_chains_q[2:0], 6'd0} +
      (map_front_cigar_q ? {5'd0, map_hdr_chains_q[2:0], 2'd0} : 10'd0);
  wire                 map_bad_index = map_hdr_ref_len_q == 32'd0 ||
      map_hdr_k_q < CLN_MAP_K_MIN || map_hdr_k_q > CLN_MAP_K_MAX ||
      map_hdr_w_q == 8'd0 || map_hdr_w_q > CLN_MAP_W_MAX ||
      map_hdr_bits_q < CLN_MAP_BITS_MIN || map_hdr_bits_q > CLN_MAP_BITS_MAX ||
      {1'b0, map_hdr_bits_q} > map_two_k || map_hdr_repeat_q == 16'd0 ||
      map_hdr_max_dist_q == 16'd0 || map_hdr_min_anchors_q == 8'd0 ||
      map_hdr_chains_q == 8'd0 || map_hdr_chains_q > CLN_MAP_CHAINS ||
      map_hdr_margin_q > {9'd0, map_half_width_q};
  wire                 map_bad_buffer = map_front_rsize_q[31:10] == 22'd0 &&
      map_front_rsize_q[9:0] < map_buffer_need;

  // quotient bit of the share divide
  wire [2:0] map_div_trial = {map_div_rem_q, map_div_num_q[WORDS_W-1]};
  wire map_div_bit = map_div_trial >= map_hdr_chains_q[2:0];
  wire [1:0] map_div_left = map_div_trial[1:0] - (map_div_bit ? map_hdr_chains_q[1:0] : 2'd0);
  wire [  WORDS_W-1:0] map_share_words = map_front_rsize_q[31:2] - {23'd0, map_hdr_chains_q[2:0], 4'd0};

  assign map_wait_take = map_take;

  // front context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_front_state_q <= FRONT_IDLE;
      map_front_entry_q <= {ENTRY_W{1'b0}};
      map_front_qaddr_q <= 64'd0;
      map_front_qlen_q <= 16'd0;
      map_front_qenc_q <= 1'b0;
      map_front_qoff_q <= 2'd0;
      map_front_taddr_q <= 64'd0;
      map_front_rsize_q <= 32'd0;
      map_front_cigar_q <= 1'b0;
      map_front_slot_q <= 3'd0;
      map_front_copy_q <= 1'b0;
      map_front_bank_q <= BANK0;
      map_front_bank_live_q <= 1'b0;
      map_hdr_req_pend_q <= 1'b0;
      map_hdr_rsp_pend_q <= 1'b0;
      map_hdr_beat_q <= 1'b0;
      map_hdr_error_q <= 1'b0;
      map_tbl_req_pend_q <= 1'b0;
      map_tbl_rsp_pend_q <= 1'b0;
      map_hdr_ready_q <= 1'b0;
      map_bad_index_q <= 1'b0;
      map_bad_buffer_q <= 1'b0;
      map_front_status_q <= CLN_ST_OK;
      map_seed_pend_q <= 1'b0;
      map_seed_live_q <= 1'b0;
      map_seed_cancel_q <= 1'b0;
      map_look_pend_q <= 1'b0;
      map_look_live_q <= 1'b0;
      map_look_cancel_q <= 1'b0;
      map_look_done_q <= 1'b0;
      map_front_anchors_q <= {ANC_CNT_W{1'b0}};
      map_front_truncated_q <= 1'b0;
      map_front_minimizers_q <= 16'd0;
    end else begin
      map_hdr_ready_q <= 1'b1;

      // job intake
      if (map_take) begin
        map_front_state_q <= FRONT_READ;
        map_front_entry_q <= map_wait_entry;
        map_front_qaddr_q <= map_wait_qaddr;
        map_front_qlen_q <= map_wait_qlen;
        map_front_qenc_q <= map_wait_qenc;
        map_front_qoff_q <= map_wait_qoff;
        map_front_taddr_q <= map_wait_taddr;
        map_front_rsize_q <= map_wait_rsize;
        map_front_cigar_q <= map_wait_cigar;
        map_front_slot_q <= map_wait_slot;
        map_front_copy_q <= map_wait_copy;
        map_hdr_req_pend_q <= 1'b1;
        map_hdr_rsp_pend_q <= 1'b1;
        map_hdr_beat_q <= 1'b0;
        map_hdr_error_q <= 1'b0;
        map_tbl_req_pend_q <= 1'b1;
        map_tbl_rsp_pend_q <= 1'b1;
        map_front_status_q <= CLN_ST_OK;
        map_look_done_q <= 1'b0;
        map_front_anchors_q <= {ANC_CNT_W{1'b0}};
        map_front_truncated_q <= 1'b0;
        map_front_minimizers_q <= 16'd0;
      end

      // header and profile row reads
      if (map_hdr_req_pend_q && hdr_req_ready) begin
        map_hdr_req_pend_q <= 1'b0;
      end
      if (map_hdr_beat && map_hdr_rsp_pend_q) begin
        map_hdr_beat_q <= 1'b1;
        if (rdma_rsp_error) begin
          map_hdr_error_q <= 1'b1;
        end
        if (rdma_rsp_last) begin
          map_hdr_rsp_pend_q <= 1'b0;
        end
      end
      if (map_tbl_req_pend_q && prof_map_tbl_req_ready) begin
        map_tbl_req_pend_q <= 1'b0;
      end
      if (prof_map_tbl_rsp_valid && !map_tbl_req_pend_q && map_tbl_rsp_pend_q) begin
        map_tbl_rsp_pend_q <= 1'b0;
      end
      if (map_front_state_q == FRONT_READ && map_reads_done) begin
        map_front_state_q <= FRONT_CHECK;
      end

      // checks in the order of the status table
      if (map_front_state_q == FRONT_CHECK) begin
        map_bad_index_q   <= map_bad_index;
        map_bad_buffer_q  <= map_bad_buffer;
        map_front_state_q <= FRONT_VERDICT;
      end
      if (map_front_state_q == FRONT_VERDICT) begin
        map_front_state_q <= FRONT_RUN;
        map_look_done_q   <= 1'b1;
        if (map_hdr_error_q) begin
          map_front_status_q <= CLN_ST_INDEX_READ_ERR;
        end else if (map_bad_index_q) begin
          map_front_status_q <= CLN_ST_BAD_INDEX;
        end else if (map_bad_buffer_q) begin
          map_front_status_q <= CLN_ST_BAD_BUFFER;
        end else if (!map_front_kill) begin
          map_front_bank_q <= map_free_bank;
          map_front_bank_live_q <= 1'b1;
          map_seed_pend_q <= 1'b1;
          map_seed_live_q <= 1'b1;
          map_seed_cancel_q <= 1'b0;
          map_look_pend_q <= 1'b1;
          map_look_live_q <= 1'b1;
          map_look_cancel_q <= 1'b0;
          map_look_done_q <= 1'b0;
        end
      end

      // seeding and lookup
      if (map_seed_taken) begin
        map_seed_pend_q <= 1'b0;
      end
      if (map_look_taken) begin
        map_look_pend_q <= 1'b0;
      end
      if (map_seed_end) begin
        map_seed_live_q <= 1'b0;
      end

      if (map_seed_stop) begin
        map_seed_cancel_q <= 1'b1;
      end
      if (map_look_stop) begin
        map_look_cancel_q <= 1'b1;
      end
      if (map_look_done) begin
        map_look_live_q <= 1'b0;
        map_look_done_q <= 1'b1;
        map_front_anchors_q <= look_done_anchors;
        map_front_truncated_q <= look_done_truncated;
        map_front_minimizers_q <= look_done_minimizers;
        if (look_done_seq_error) begin
          map_front_status_q <= CLN_ST_SEQ_READ_ERR;
        end else if (look_done_index_error) begin
          map_front_status_q <= CLN_ST_INDEX_READ_ERR;
        end
      end

      // end of the front part
      if (map_front_finish) begin
        map_front_state_q <= FRONT_IDLE;
        map_front_bank_live_q <= 1'b0;
      end else if (map_front_ready) begin
        map_front_state_q <= FRONT_HANDOFF;
      end
      if (map_handoff) begin
        map_front_state_q <= FRONT_IDLE;
        map_front_bank_live_q <= 1'b0;
      end
    end
  end


  // header beats, and the band width of the margin check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_hdr_ref_addr_q <= 64'd0;
      map_hdr_ref_len_q <= 32'd0;
      map_hdr_ref_enc_q <= 1'b0;
      map_hdr_k_q <= 8'd0;
      map_hdr_w_q <= 8'd0;
      map_hdr_bits_q <= 8'd0;
      map_hdr_bkt_addr_q <= 64'd0;
      map_hdr_pos_addr_q <= 64'd0;
      map_hdr_repeat_q <= 16'd0;
      map_hdr_max_gap_q <= 16'd0;
      map_hdr_max_dist_q <= 16'd0;
      map_hdr_wlin_q <= 8'd0;
      map_hdr_wlog_q <= 8'd0;
      map_hdr_min_score_q <= 16'd0;
      map_hdr_min_anchors_q <= 8'd0;
      map_hdr_chains_q <= 8'd0;
      map_hdr_margin_q <= 16'd0;
      map_half_width_q <= 7'd0;
    end else begin
      if (map_hdr_beat && map_hdr_rsp_pend_q && !map_hdr_beat_q) begin
        map_hdr_ref_addr_q <= rdma_rsp_data[CLN_MAP_HDR_REF_ADDR_LSB+:64];
        map_hdr_ref_len_q <= rdma_rsp_data[CLN_MAP_HDR_REF_LEN_LSB+:32];
        map_hdr_ref_enc_q <= rdma_rsp_data[CLN_MAP_HDR_REF_ENC_LSB];
        map_hdr_k_q <= rdma_rsp_data[CLN_MAP_HDR_K_LSB+:8];
        map_hdr_w_q <= rdma_rsp_data[CLN_MAP_HDR_W_LSB+:8];
        map_hdr_bits_q <= rdma_rsp_data[CLN_MAP_HDR_BITS_LSB+:8];
        map_hdr_bkt_addr_q <= rdma_rsp_data[CLN_MAP_HDR_BKT_ADDR_LSB+:64];
        map_hdr_pos_addr_q <= rdma_rsp_data[CLN_MAP_HDR_POS_ADDR_LSB+:64];
      end
      if (map_hdr_beat && map_hdr_rsp_pend_q && map_hdr_beat_q) begin
        map_hdr_repeat_q <= rdma_rsp_data[CLN_MAP_HDR_REPEAT_LSB-HDR_BEAT_BITS+:16];
        map_hdr_max_gap_q <= rdma_rsp_data[CLN_MAP_HDR_MAX_GAP_LSB-HDR_BEAT_BITS+:16];
        map_hdr_max_dist_q <= rdma_rsp_data[CLN_MAP_HDR_MAX_DIST_LSB-HDR_BEAT_BITS+:16];
        map_hdr_wlin_q <= rdma_rsp_data[CLN_MAP_HDR_WLIN_LSB-HDR_BEAT_BITS+:8];
        map_hdr_wlog_q <= rdma_rsp_data[CLN_MAP_HDR_WLOG_LSB-HDR_BEAT_BITS+:8];
        map_hdr_min_score_q <= rdma_rsp_data[CLN_MAP_HDR_MIN_SCORE_LSB-HDR_BEAT_BITS+:16];
        map_hdr_min_anchors_q <= rdma_rsp_data[CLN_MAP_HDR_MIN_ANCHORS_LSB-HDR_BEAT_BITS+:8];
        map_hdr_chains_q <= rdma_rsp_data[CLN_MAP_HDR_CHAINS_LSB-HDR_BEAT_BITS+:8];
        map_hdr_margin_q <= rdma_rsp_data[CLN_MAP_HDR_MARGIN_LSB-HDR_BEAT_BITS+:16];
      end
      if (prof_map_tbl_rsp_valid && !map_tbl_req_pend_q && map_tbl_rsp_pend_q) begin
        map_half_width_q <= prof_tbl_rsp_data[CLN_PROF_WIDTH_LSB+1+:7];
      end
    end
  end

  // share words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_div_num_q   <= {WORDS_W{1'b0}};
      map_div_rem_q   <= 2'd0;
      map_div_count_q <= 5'd0;
      map_div_busy_q  <= 1'b0;
    end else if (map_front_state_q == FRONT_VERDICT) begin
      map_div_num_q   <= map_share_words;
      map_div_rem_q   <= 2'd0;
      map_div_count_q <= WORDS_W[4:0];
      map_div_busy_q  <= !map_hdr_error_q && !map_bad_index_q && !map_bad_buffer_q;
    end else if (map_div_busy_q) begin
      map_div_num_q   <= {map_div_num_q[WORDS_W-2:0], map_div_bit};
      map_div_rem_q   <= map_div_left;
      map_div_count_q <= map_div_count_q - 5'd1;
      if (map_div_count_q == 5'd1) begin
        map_div_busy_q <= 1'b0;
      end
    end
  end

  // back context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_back_state_q <= BACK_IDLE;
      map_back_entry_q <= {ENTRY_W{1'b0}};
      map_back_bank0_q <= BANK0;
      map_back_bank1_q <= BANK1;
      map_back_sorted_q <= 1'b0;
      map_back_start_q <= 1'b0;
      map_back_cancel_q <= 1'b0;
      map_back_count_q <= {ANC_CNT_W{1'b0}};
      map_back_k_q <= 5'd0;
      map_back_max_dist_q <= 16'd0;
      map_back_max_gap_q <= 16'd0;
      map_back_wlin_q <= 8'd0;
      map_back_wlog_q <= 8'd0;
      map_back_min_score_q <= 16'd0;
      map_back_min_anchors_q <= 8'd0;
      map_back_chains_q <= 3'd0;
      map_back_qlen_q <= 16'd0;
      map_back_margin_q <= 16'd0;
      map_back_ref_len_q <= 32'd0;
      map_back_kept_q <= 3'd0;
      map_back_clipped_q <= 1'b0;
    end else begin
      if (map_handoff) begin
        map_back_state_q <= BACK_SORT;
        map_back_entry_q <= map_front_entry_q;
        map_back_bank0_q <= map_front_bank_q;
        map_back_bank1_q <= map_other_bank;
        map_back_start_q <= 1'b1;
        map_back_cancel_q <= 1'b0;
        map_back_count_q <= map_front_anchors_q;
        map_back_k_q <= map_hdr_k_q[4:0];
        map_back_max_dist_q <= map_hdr_max_dist_q;
        map_back_max_gap_q <= map_hdr_max_gap_q;
        map_back_wlin_q <= map_hdr_wlin_q;
        map_back_wlog_q <= map_hdr_wlog_q;
        map_back_min_score_q <= map_hdr_min_score_q;
        map_back_min_anchors_q <= map_hdr_min_anchors_q;
        map_back_chains_q <= map_hdr_chains_q[2:0];
        map_back_qlen_q <= map_front_qlen_q;
        map_back_margin_q <= map_hdr_margin_q;
        map_back_ref_len_q <= map_hdr_ref_len_q;
        map_back_kept_q <= 3'd0;
        map_back_clipped_q <= 1'b0;
      end

      // part starts
      if ((map_sort_start && sort_start_ready) || (map_chain_start && chain_start_ready) ||
          (map_pick_start && pick_start_ready)) begin
        map_back_start_q <= 1'b0;
      end

      if (map_sort_stop || map_chain_stop || map_pick_stop) begin
        map_back_cancel_q <= 1'b1;
      end

      // a killed job waits for the done of the part it is in and skips the rest
      if (map_sort_done) begin
        map_back_sorted_q <= sort_done_sel;
        map_back_state_q  <= map_back_kill ? BACK_END : BACK_CHAIN;
        map_back_start_q  <= !map_back_kill;
      end
      if (map_chain_done) begin
        map_back_state_q <= map_back_kill ? BACK_END : BACK_PICK;
        map_back_start_q <= !map_back_kill;
      end
      if (map_pick_chain) begin
        map_back_kept_q <= map_back_kept_q + 3'd1;
        map_back_clipped_q <= map_back_clipped_q || pick_chain_clip_start || pick_chain_clip_end;
      end
      if (map_pick_done) begin
        map_back_state_q <= BACK_END;
        map_back_kept_q  <= pick_done_chains;
      end
      if (map_back_state_q == BACK_END) begin
        map_back_state_q <= BACK_IDLE;
      end
    end
  end

  // bank owners
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_owner_q <= {2 * BANKS{1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (map_front_state_q == FRONT_VERDICT && !map_hdr_error_q && !map_bad_index_q &&
            !map_bad_buffer_q && !map_front_kill && map_free_bank == bank[1:0]) begin
          map_owner_q[2*bank+:2] <= OWNER_FRONT;
        end
        if (map_front_finish && map_front_bank_live_q && map_front_bank_q == bank[1:0]) begin
          map_owner_q[2*bank+:2] <= OWNER_FREE;
        end
        if (map_handoff && (map_front_bank_q == bank[1:0] || map_other_bank == bank[1:0])) begin
          map_owner_q[2*bank+:2] <= OWNER_BACK;
        end
        if (map_back_state_q == BACK_END && (map_back_bank0_q == bank[1:0] ||
                                             map_back_bank1_q == bank[1:0])) begin
          map_owner_q[2*bank+:2] <= OWNER_FREE;
        end
      end
    end
  end

  // roles for the bank routing
  assign map_route_sort = map_back_state_q == BACK_SORT;
  assign map_route_chain = map_back_state_q == BACK_CHAIN;
  assign map_route_pick = map_back_state_q == BACK_PICK;

  // read requests
  assign map_hdr_rdma_req_valid = map_hdr_req_pend_q;
  assign map_hdr_rdma_req_addr = map_front_taddr_q;
  assign map_hdr_rdma_req_len = CLN_MAP_HDR_BYTES[19:0];
  assign map_hdr_rdma_rsp_ready = map_hdr_ready_q;
  assign map_tbl_req_valid = map_tbl_req_pend_q;
  assign map_tbl_req_slot = map_front_slot_q;
  assign map_tbl_req_copy = map_front_copy_q;

  // seeder and lookup
  assign map_seed_start_valid = map_seed_pend_q;
  assign map_seed_addr = map_front_qaddr_q;
  assign map_seed_len = map_front_qlen_q;
  assign map_seed_enc = map_front_qenc_q;
  assign map_seed_off = map_front_qoff_q;
  assign map_seed_k = map_hdr_k_q[4:0];
  assign map_seed_w = map_hdr_w_q[5:0];
  assign map_seed_cancel = map_seed_stop;
  assign map_look_cancel = map_look_stop;
  assign map_look_start_valid = map_look_pend_q;
  assign map_look_bucket_addr = map_hdr_bkt_addr_q;
  assign map_look_pos_addr = map_hdr_pos_addr_q;
  assign map_look_bits = map_hdr_bits_q[4:0];
  assign map_look_repeat = map_hdr_repeat_q;
  assign map_look_reflen = map_hdr_ref_len_q;
  assign map_look_qlen = map_front_qlen_q;
  assign map_look_k = map_hdr_k_q[4:0];
  assign map_look_done_ready = map_look_live_q;

  // sort, chaining and selection
  assign map_sort_start_valid = map_sort_start;
  assign map_sort_count = map_back_count_q;
  assign map_sort_cancel = map_sort_stop;
  assign map_sort_done_ready = map_back_state_q == BACK_SORT && !map_back_start_q;
  assign map_chain_start_valid = map_chain_start;
  assign map_chain_count = map_back_count_q;
  assign map_chain_k = map_back_k_q;
  assign map_chain_maxdist = map_back_max_dist_q;
  assign map_chain_maxgap = map_back_max_gap_q;
  assign map_chain_wlin = map_back_wlin_q;
  assign map_chain_wlog = map_back_wlog_q;
  assign map_chain_cancel = map_chain_stop;
  assign map_chain_done_ready = map_back_state_q == BACK_CHAIN && !map_back_start_q;
  assign map_pick_start_valid = map_pick_start;
  assign map_pick_count = map_back_count_q;
  assign map_pick_chains = map_back_chains_q;
  assign map_pick_min_score = map_back_min_score_q;
  assign map_pick_min_anchors = map_back_min_anchors_q;
  assign map_pick_qlen = map_back_qlen_q;
  assign map_pick_margin = map_back_margin_q;
  assign map_pick_reflen = map_back_ref_len_q;
  assign map_pick_cancel = map_pick_stop;
  assign map_pick_chain_ready = map_back_state_q == BACK_PICK && !map_back_start_q;
  assign map_pick_done_ready = map_back_state_q == BACK_PICK && !map_back_start_q;

  // results for the table
  assign map_info_valid = map_front_ready;
  assign map_info_entry = map_front_entry_q;
  assign map_info_ref_addr = map_hdr_ref_addr_q;
  assign map_info_ref_enc = map_hdr_ref_enc_q;
  assign map_info_chains = map_hdr_chains_q[2:0];
  assign map_info_words = map_div_num_q;
  assign map_info_minimizers = map_front_minimizers_q;
  assign map_info_anchors = map_front_anchors_q;
  assign map_info_truncated = map_front_truncated_q;
  assign map_front_end_valid = map_front_finish;
  assign map_front_end_entry = map_front_entry_q;
  assign map_front_end_status = map_front_status_q;
  assign map_back_end_valid = map_back_state_q == BACK_END;
  assign map_back_end_entry = map_back_entry_q;
  assign map_back_end_chains = map_back_kept_q;
  assign map_back_end_clipped = map_back_clipped_q;
  assign map_chain_wr_en = map_pick_chain && map_back_kept_q < CLN_MAP_CHAINS[2:0];
  assign map_chain_wr_addr = {map_back_entry_q, map_back_kept_q[1:0]};

endmodule
