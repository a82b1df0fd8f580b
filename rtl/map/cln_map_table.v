module cln_map_table (
    input wire clk,
    input wire rst_n,

    // map jobs from the dispatcher
    input  wire        disp_map_valid,
    output wire        map_ready,
    input  wire [ 4:0] disp_map_tag,
    input  wire [63:0] disp_map_qaddr,
    input  wire [15:0] disp_map_qlen,
    input  wire        disp_map_qenc,
    input  wire [ 1:0] disp_map_qoff,
    input  wire [63:0] disp_map_taddr,
    input  wire [63:0] disp_map_raddr,
    input  wire [31:0] disp_map_rsize,
    input  wire        disp_map_cigar,
    input  wire [ 2:0] disp_map_slot,
    input  wire        disp_map_copy,
    input  wire [31:0] disp_tag_abort_q,
    input  wire [31:0] disp_tag_squash_q,

    // oldest waiting job for the contexts
    output wire        map_wait_valid,
    output wire [ 2:0] map_wait_entry,
    output wire [63:0] map_wait_qaddr,
    output wire [15:0] map_wait_qlen,
    output wire        map_wait_qenc,
    output wire [ 1:0] map_wait_qoff,
    output wire [63:0] map_wait_taddr,
    output wire [31:0] map_wait_rsize,
    output wire        map_wait_cigar,
    output wire [ 2:0] map_wait_slot,
    output wire        map_wait_copy,
    input  wire        map_wait_take,
    output wire [ 7:0] map_entry_kill_q,

    // context results
    input wire        map_info_valid,
    input wire [ 2:0] map_info_entry,
    input wire [63:0] map_info_ref_addr,
    input wire        map_info_ref_enc,
    input wire [ 2:0] map_info_chains,
    input wire [29:0] map_info_words,
    input wire [15:0] map_info_minimizers,
    input wire [12:0] map_info_anchors,
    input wire        map_info_truncated,
    input wire        map_front_end_valid,
    input wire [ 2:0] map_front_end_entry,
    input wire [ 7:0] map_front_end_status,
    input wire        map_back_end_valid,
    input wire [ 2:0] map_back_end_entry,
    input wire [ 2:0] map_back_end_chains,
    input wire        map_back_end_clipped,

    // kept chains
    input wire        map_chain_wr_en,
    input wire [ 4:0] map_chain_wr_addr,
    input wire        pick_chain_strand,
    input wire [31:0] pick_chain_r0,
    input wire [15:0] pick_chain_q0,
    input wire [31:0] pick_chain_r1,
    input wire [15:0] pick_chain_q1,
    input wire [20:0] pick_chain_score,
    input wire [12:0] pick_chain_anchors,
    input wire [31:0] pick_chain_ws,
    input wire [15:0] pick_chain_tlen,
    input wire [15:0] pick_chain_qoff,
    input wire        pick_chain_clip_start,
    input wire        pick_chain_clip_end,

    // extension jobs
    output wire        map_ext_valid,
    input  wire        disp_ext_ready,
    output wire [ 4:0] map_ext_tag,
    output wire        map_ext_cigar,
    output wire [ 2:0] map_ext_slot,
    output wire        map_ext_copy,
    output wire [63:0] map_ext_qaddr,
    output wire [ 1:0] map_ext_qoff,
    output wire        map_ext_qenc,
    output wire        map_ext_qrc,
    output wire [15:0] map_ext_qlen,
    output wire [63:0] map_ext_taddr,
    output wire [ 1:0] map_ext_toff,
    output wire        map_ext_tenc,
    output wire [15:0] map_ext_tlen,
    output wire [63:0] map_ext_raddr,
    output wire [31:0] map_ext_rsize,
    input  wire        wr_ext_done_valid,
    input  wire [ 4:0] wr_ext_done_tag,
    input  wire [ 7:0] wr_ext_done_status,
    input  wire [31:0] wr_ext_done_score,

    // chain records
    input  wire [  4:0] wr_rec_rd_tag,
    output wire [ 63:0] map_rec_addr,
    output reg  [255:0] map_rec_data,

    // map completions
    output wire        map_cpl_valid,
    input  wire        wr_map_cpl_ready,
    output wire [ 4:0] map_cpl_tag,
    output wire [ 7:0] map_cpl_status,
    output wire [31:0] map_cpl_score,
    output wire [15:0] map_cpl_minimizers,
    output wire [12:0] map_cpl_anchors,
    output wire [ 2:0] map_cpl_chains,
    output wire [ 7:0] map_cpl_flags,
    output wire        map_busy

);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JOBS = CLN_MAP_JOBS;
  localparam ENTRY_W = CLN_MAP_JOB_W;
  localparam TAG_W = CLN_TAG_W;
  localparam WORDS_W = 30;
  localparam CHAIN_ADDR_W = ENTRY_W + 2;
  localparam CHAIN_WORDS = JOBS * CLN_MAP_CHAINS;

  // window word of a chain
  localparam WIN_WS_LSB = 0;
  localparam WIN_TLEN_LSB = 32;
  localparam WIN_QOFF_LSB = 48;
  localparam WIN_MINUS = 64;
  localparam WIN_W = 65;

  // stored record word, the chain half of the record without its index and share words
  localparam REC_W = 197;
  localparam REC_SCORE_LSB = CLN_MAP_REC_SCORE_LSB;
  localparam REC_ANCHORS_LSB = REC_SCORE_LSB + 21;
  localparam REC_FLAGS_LSB = REC_ANCHORS_LSB + 13;

  // entry states
  localparam [2:0] ENTRY_FREE = 3'd0;
  localparam [2:0] ENTRY_WAIT = 3'd1;
  localparam [2:0] ENTRY_CTX = 3'd2;
  localparam [2:0] ENTRY_EXT = 3'd3;
  localparam [2:0] ENTRY_CPL = 3'd4;
  localparam [2:0] ENTRY_OUT = 3'd5;


  // oldest requester by the age matrix, one-hot
  function automatic [JOBS-1:0] oldest;
    input [JOBS-1:0] requests;
    input [JOBS*JOBS-1:0] older;
    integer entry;
    integer other;
    reg blocked;
    begin
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        blocked = 1'b0;
        for (other = 0; other < JOBS; other = other + 1) begin
          if (requests[other] && older[JOBS*other+entry]) begin
            blocked = 1'b1;
          end
        end
        oldest[entry] = requests[entry] && !blocked;
      end
    end
  endfunction

  function automatic [ENTRY_W-1:0] encode;
    input [JOBS-1:0] onehot;
    integer entry;
    begin
      encode = {ENTRY_W{1'b0}};
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        if (onehot[entry]) begin
          encode = entry[ENTRY_W-1:0];
        end
      end
    end
  endfunction

  function automatic ends_job;
    input [7:0] status;
    begin
      ends_job = status == CLN_ST_SEQ_READ_ERR || status == CLN_ST_WRITE_ERR ||
          status == CLN_ST_UNSUPPORTED || status == CLN_ST_ABORTED;
    end
  endfunction

  // descriptor fields
  reg     [      3*JOBS-1:0] map_state_q;
  reg     [   JOBS*JOBS-1:0] map_older_q;
  reg     [        JOBS-1:0] map_kill_q;
  reg     [  TAG_W*JOBS-1:0] map_tag_q;
  reg     [     64*JOBS-1:0] map_qaddr_q;
  reg     [     16*JOBS-1:0] map_qlen_q;
  reg     [        JOBS-1:0] map_qenc_q;
  reg     [      2*JOBS-1:0] map_qoff_q;
  reg     [     64*JOBS-1:0] map_taddr_q;
  reg     [     64*JOBS-1:0] map_raddr_q;
  reg     [     32*JOBS-1:0] map_rsize_q;
  reg     [        JOBS-1:0] map_cigar_q;
  reg     [      3*JOBS-1:0] map_slot_q;
  reg     [        JOBS-1:0] map_copy_q;

  // header fields and job results
  reg     [     64*JOBS-1:0] map_ref_addr_q;
  reg     [        JOBS-1:0] map_ref_enc_q;
  reg     [      3*JOBS-1:0] map_chains_q;
  reg     [WORDS_W*JOBS-1:0] map_words_q;
  reg     [     16*JOBS-1:0] map_minimizers_q;
  reg     [     13*JOBS-1:0] map_anchors_q;
  reg     [        JOBS-1:0] map_truncated_q;
  reg     [      3*JOBS-1:0] map_kept_q;
  reg     [        JOBS-1:0] map_clipped_q;
  reg     [      8*JOBS-1:0] map_status_q;
  reg     [     32*JOBS-1:0] map_best_q;
  reg     [        JOBS-1:0] map_has_best_q;

  // extensions
  reg     [      3*JOBS-1:0] map_ext_next_q;
  reg     [      2*JOBS-1:0] map_ext_cur_q;
  reg     [        JOBS-1:0] map_ext_busy_q;
  reg     [     64*JOBS-1:0] map_rec_base_q;

  reg     [     ENTRY_W-1:0] map_free_entry;
  reg     [        JOBS-1:0] map_free;
  reg     [        JOBS-1:0] map_wait_req;
  reg     [        JOBS-1:0] map_ext_req;
  reg     [        JOBS-1:0] map_cpl_req;
  reg     [        JOBS-1:0] map_rec_hit;
  reg     [        JOBS-1:0] map_done_hit;
  reg     [        JOBS-1:0] map_live;

  integer                    slot;

  always @* begin
    map_free_entry = {ENTRY_W{1'b0}};
    for (slot = JOBS - 1; slot >= 0; slot = slot - 1) begin
      map_free[slot] = map_state_q[3*slot+:3] == ENTRY_FREE;
      map_live[slot] = !map_free[slot];
      map_wait_req[slot] = map_state_q[3*slot+:3] == ENTRY_WAIT && !map_kill_q[slot];
      map_cpl_req[slot] = map_state_q[3*slot+:3] == ENTRY_CPL;
      map_rec_hit[slot] = map_state_q[3*slot+:3] == ENTRY_EXT &&
          map_tag_q[TAG_W*slot+:TAG_W] == wr_rec_rd_tag;
      if (map_free[slot]) begin
        map_free_entry = slot[ENTRY_W-1:0];
      end
    end
  end

  wire                  map_intake = disp_map_valid && map_ready;
  wire    [   JOBS-1:0] map_wait_pick = oldest(map_wait_req, map_older_q);
  wire    [ENTRY_W-1:0] map_wait_index = encode(map_wait_pick);
  wire    [ENTRY_W-1:0] map_rec_entry = encode(map_rec_hit);

  // extension issue state
  wire                  map_issue_busy;
  wire    [ENTRY_W-1:0] map_issue_entry_q;
  wire    [        1:0] map_issue_chain_q;
  wire    [       63:0] map_issue_rec_addr_q;
  wire                  map_ext_taken = map_ext_valid && disp_ext_ready;

  integer               ready_slot;

  always @* begin
    for (ready_slot = 0; ready_slot < JOBS; ready_slot = ready_slot + 1) begin
      map_ext_req[ready_slot] = map_state_q[3*ready_slot+:3] == ENTRY_EXT && !map_ext_busy_q[ready_slot] &&
          !map_kill_q[ready_slot] && map_status_q[8*ready_slot+:8] == CLN_ST_OK &&
          map_ext_next_q[3*ready_slot+:3] != map_kept_q[3*ready_slot+:3] &&
          !(map_issue_busy && map_issue_entry_q == ready_slot[ENTRY_W-1:0]);
    end
  end

  wire    [   JOBS-1:0] map_ext_pick = oldest(map_ext_req, map_older_q);
  wire    [ENTRY_W-1:0] map_ext_index = encode(map_ext_pick);
  wire                  map_issue_start = !map_issue_busy && map_ext_req != {JOBS{1'b0}};

  // extension ends, registered before the tag is matched
  reg                   map_done_valid_q;
  reg     [  TAG_W-1:0] map_done_tag_q;
  reg     [        7:0] map_done_status_q;
  reg     [       31:0] map_done_score_q;

  integer               done_slot;

  always @* begin
    for (done_slot = 0; done_slot < JOBS; done_slot = done_slot + 1) begin
      map_done_hit[done_slot] = map_done_valid_q && map_state_q[3*done_slot+:3] == ENTRY_EXT &&
          map_ext_busy_q[done_slot] && map_tag_q[TAG_W*done_slot+:TAG_W] == map_done_tag_q;
    end
  end

  wire [ENTRY_W-1:0] map_done_entry = encode(map_done_hit);
  wire map_done_ends = ends_job(map_done_status_q);
  wire [31:0] map_done_best = map_best_q[32*map_done_entry+:32];
  wire map_done_better = !map_has_best_q[map_done_entry] || $signed(
      map_done_score_q
  ) > $signed(
      map_done_best
  );

  // completion state
  reg map_cpl_valid_q;
  reg [ENTRY_W-1:0] map_cpl_entry_q;
  reg [TAG_W-1:0] map_cpl_tag_q;
  reg [7:0] map_cpl_status_q;
  reg [31:0] map_cpl_score_q;
  reg [15:0] map_cpl_minimizers_q;
  reg [12:0] map_cpl_anchors_q;
  reg [2:0] map_cpl_chains_q;
  reg [7:0] map_cpl_flags_q;

  wire [JOBS-1:0] map_cpl_pick = oldest(map_cpl_req, map_older_q);
  wire [ENTRY_W-1:0] map_cpl_index = encode(map_cpl_pick);
  wire map_cpl_start = !map_cpl_valid_q && map_cpl_req != {JOBS{1'b0}};
  wire map_cpl_taken = map_cpl_valid_q && wr_map_cpl_ready;

  // entries
  integer entry;
  integer other;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_state_q <= {3 * JOBS{1'b0}};
      map_older_q <= {JOBS * JOBS{1'b0}};
      map_kill_q <= {JOBS{1'b0}};
      map_tag_q <= {TAG_W * JOBS{1'b0}};
      map_qaddr_q <= {64 * JOBS{1'b0}};
      map_qlen_q <= {16 * JOBS{1'b0}};
      map_qenc_q <= {JOBS{1'b0}};
      map_qoff_q <= {2 * JOBS{1'b0}};
      map_taddr_q <= {64 * JOBS{1'b0}};
      map_raddr_q <= {64 * JOBS{1'b0}};
      map_rsize_q <= {32 * JOBS{1'b0}};
      map_cigar_q <= {JOBS{1'b0}};
      map_slot_q <= {3 * JOBS{1'b0}};
      map_copy_q <= {JOBS{1'b0}};
      map_ref_addr_q <= {64 * JOBS{1'b0}};
      map_ref_enc_q <= {JOBS{1'b0}};
      map_chains_q <= {3 * JOBS{1'b0}};
      map_words_q <= {WORDS_W * JOBS{1'b0}};
      map_minimizers_q <= {16 * JOBS{1'b0}};
      map_anchors_q <= {13 * JOBS{1'b0}};
      map_truncated_q <= {JOBS{1'b0}};
      map_kept_q <= {3 * JOBS{1'b0}};
      map_clipped_q <= {JOBS{1'b0}};
      map_status_q <= {8 * JOBS{1'b0}};
      map_best_q <= {32 * JOBS{1'b0}};
      map_has_best_q <= {JOBS{1'b0}};
      map_ext_next_q <= {3 * JOBS{1'b0}};
      map_ext_cur_q <= {2 * JOBS{1'b0}};
      map_ext_busy_q <= {JOBS{1'b0}};
      map_rec_base_q <= {64 * JOBS{1'b0}};
    end else begin
      for (entry = 0; entry < JOBS; entry = entry + 1) begin

        // intake, younger than every live entry
        if (map_intake && map_free_entry == entry[ENTRY_W-1:0]) begin
          map_state_q[3*entry+:3] <= ENTRY_WAIT;
          map_kill_q[entry] <= 1'b0;
          map_tag_q[TAG_W*entry+:TAG_W] <= disp_map_tag;
          map_qaddr_q[64*entry+:64] <= disp_map_qaddr;
          map_qlen_q[16*entry+:16] <= disp_map_qlen;
          map_qenc_q[entry] <= disp_map_qenc;
          map_qoff_q[2*entry+:2] <= disp_map_qenc ? {1'b0, disp_map_qoff[0]} : disp_map_qoff;
          map_taddr_q[64*entry+:64] <= disp_map_taddr;
          map_raddr_q[64*entry+:64] <= disp_map_raddr;
          map_rsize_q[32*entry+:32] <= disp_map_rsize;
          map_cigar_q[entry] <= disp_map_cigar;
          map_slot_q[3*entry+:3] <= disp_map_slot;
          map_copy_q[entry] <= disp_map_copy;
          map_chains_q[3*entry+:3] <= 3'd0;
          map_words_q[WORDS_W*entry+:WORDS_W] <= {WORDS_W{1'b0}};
          map_minimizers_q[16*entry+:16] <= 16'd0;
          map_anchors_q[13*entry+:13] <= 13'd0;
          map_truncated_q[entry] <= 1'b0;
          map_kept_q[3*entry+:3] <= 3'd0;
          map_clipped_q[entry] <= 1'b0;
          map_status_q[8*entry+:8] <= CLN_ST_OK;
          map_has_best_q[entry] <= 1'b0;
          map_ext_next_q[3*entry+:3] <= 3'd0;
          map_ext_busy_q[entry] <= 1'b0;
          for (other = 0; other < JOBS; other = other + 1) begin
            map_older_q[JOBS*entry+other] <= 1'b0;
            map_older_q[JOBS*other+entry] <= map_live[other];
          end
        end

        // abort and queue reset marks of the tag
        if (map_live[entry] && (disp_tag_abort_q[map_tag_q[TAG_W*entry+:TAG_W]] ||
                                disp_tag_squash_q[map_tag_q[TAG_W*entry+:TAG_W]])) begin
          map_kill_q[entry] <= 1'b1;
        end

        // a job killed while it waits never takes a context
        if (map_state_q[3*entry+:3] == ENTRY_WAIT && map_kill_q[entry]) begin
          map_state_q[3*entry+:3] <= ENTRY_CPL;
        end
        if (map_wait_take && map_wait_index == entry[ENTRY_W-1:0]) begin
          map_state_q[3*entry+:3] <= ENTRY_CTX;
        end

        // context results
        if (map_info_valid && map_info_entry == entry[ENTRY_W-1:0]) begin
          map_ref_addr_q[64*entry+:64] <= map_info_ref_addr;
          map_ref_enc_q[entry] <= map_info_ref_enc;
          map_chains_q[3*entry+:3] <= map_info_chains;
          map_words_q[WORDS_W*entry+:WORDS_W] <= map_info_words;
          map_minimizers_q[16*entry+:16] <= map_info_minimizers;
          map_anchors_q[13*entry+:13] <= map_info_anchors;
          map_truncated_q[entry] <= map_info_truncated;
        end
        if (map_front_end_valid && map_front_end_entry == entry[ENTRY_W-1:0]) begin
          map_state_q[3*entry+:3]  <= ENTRY_CPL;
          map_status_q[8*entry+:8] <= map_front_end_status;
        end
        if (map_back_end_valid && map_back_end_entry == entry[ENTRY_W-1:0]) begin
          map_state_q[3*entry+:3] <= map_back_end_chains == 3'd0 ? ENTRY_CPL : ENTRY_EXT;
          map_kept_q[3*entry+:3] <= map_back_end_chains;
          map_clipped_q[entry] <= map_back_end_clipped;
        end

        // extensions
        if (map_ext_taken && map_issue_entry_q == entry[ENTRY_W-1:0]) begin
          map_ext_busy_q[entry] <= 1'b1;
          map_ext_next_q[3*entry+:3] <= map_ext_next_q[3*entry+:3] + 3'd1;
          map_ext_cur_q[2*entry+:2] <= map_issue_chain_q;
          map_rec_base_q[64*entry+:64] <= map_issue_rec_addr_q;
        end
        if (map_done_hit[entry]) begin
          map_ext_busy_q[entry] <= 1'b0;
          if (map_done_ends) begin
            map_status_q[8*entry+:8] <= map_done_status_q;
          end else if (map_done_status_q == CLN_ST_OK && map_done_better) begin
            map_best_q[32*entry+:32] <= map_done_score_q;
            map_has_best_q[entry] <= 1'b1;
          end
        end
        if (map_state_q[3*entry+:3] == ENTRY_EXT && !map_ext_busy_q[entry] && !map_done_hit[entry] &&
            !(map_issue_busy && map_issue_entry_q == entry[ENTRY_W-1:0]) &&
            (map_kill_q[entry] || map_status_q[8*entry+:8] != CLN_ST_OK ||
             map_ext_next_q[3*entry+:3] == map_kept_q[3*entry+:3])) begin
          map_state_q[3*entry+:3] <= ENTRY_CPL;
        end

        // completion
        if (map_cpl_start && map_cpl_index == entry[ENTRY_W-1:0]) begin
          map_state_q[3*entry+:3] <= ENTRY_OUT;
        end
        if (map_cpl_taken && map_cpl_entry_q == entry[ENTRY_W-1:0]) begin
          map_state_q[3*entry+:3] <= ENTRY_FREE;
        end
      end
    end
  end

  // kept chains, one copy for the extension issue and one for the record port
  wire [WIN_W-1:0] map_win_wr_data;
  wire [WIN_W-1:0] map_win_rd_data;
  wire [REC_W-1:0] map_rec_wr_data;
  wire [REC_W-1:0] map_rec_rd_data;
  wire [CHAIN_ADDR_W-1:0] map_win_rd_addr = {map_ext_index, map_ext_next_q[3*map_ext_index+:2]};
  wire [CHAIN_ADDR_W-1:0] map_rec_rd_addr = {map_rec_entry, map_ext_cur_q[2*map_rec_entry+:2]};

  assign map_win_wr_data[WIN_WS_LSB+:32] = pick_chain_ws;
  assign map_win_wr_data[WIN_TLEN_LSB+:16] = pick_chain_tlen;
  assign map_win_wr_data[WIN_QOFF_LSB+:16] = pick_chain_qoff;
  assign map_win_wr_data[WIN_MINUS] = pick_chain_strand;

  assign map_rec_wr_data[CLN_MAP_REC_WS_LSB+:32] = pick_chain_ws;
  assign map_rec_wr_data[CLN_MAP_REC_TLEN_LSB+:16] = pick_chain_tlen;
  assign map_rec_wr_data[CLN_MAP_REC_QOFF_LSB+:16] = pick_chain_qoff;
  assign map_rec_wr_data[CLN_MAP_REC_R0_LSB+:32] = pick_chain_r0;
  assign map_rec_wr_data[CLN_MAP_REC_Q0_LSB+:16] = pick_chain_q0;
  assign map_rec_wr_data[CLN_MAP_REC_Q1_LSB+:16] = pick_chain_q1;
  assign map_rec_wr_data[CLN_MAP_REC_R1_LSB+:32] = pick_chain_r1;
  assign map_rec_wr_data[REC_SCORE_LSB+:21] = pick_chain_score;
  assign map_rec_wr_data[REC_ANCHORS_LSB+:13] = pick_chain_anchors;
  assign map_rec_wr_data[REC_FLAGS_LSB+CLN_MAP_REC_MINUS] = pick_chain_strand;
  assign map_rec_wr_data[REC_FLAGS_LSB+CLN_MAP_REC_CLIP_START] = pick_chain_clip_start;
  assign map_rec_wr_data[REC_FLAGS_LSB+CLN_MAP_REC_CLIP_END] = pick_chain_clip_end;

  cln_ram_1r1w #(
      .DATA_W(WIN_W),
      .DEPTH (CHAIN_WORDS),
      .ADDR_W(CHAIN_ADDR_W)
  ) u_windows (
      .clk    (clk),
      .wr_en  (map_chain_wr_en),
      .wr_addr(map_chain_wr_addr),
      .wr_data(map_win_wr_data),
      .rd_en  (map_issue_start),
      .rd_addr(map_win_rd_addr),
      .rd_data(map_win_rd_data)
  );

  cln_ram_1r1w #(
      .DATA_W(REC_W),
      .DEPTH (CHAIN_WORDS),
      .ADDR_W(CHAIN_ADDR_W)
  ) u_records (
      .clk    (clk),
      .wr_en  (map_chain_wr_en),
      .wr_addr(map_chain_wr_addr),
      .wr_data(map_rec_wr_data),
      .rd_en  (1'b1),
      .rd_addr(map_rec_rd_addr),
      .rd_data(map_rec_rd_data)
  );

  // record port
  reg [       63:0] map_rec_addr_q;
  reg [WORDS_W-1:0] map_rec_words_q;
  reg [        1:0] map_rec_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rec_addr_q  <= 64'd0;
      map_rec_words_q <= {WORDS_W{1'b0}};
      map_rec_index_q <= 2'd0;
    end else begin
      map_rec_addr_q  <= map_rec_base_q[64*map_rec_entry+:64];
      map_rec_words_q <= map_words_q[WORDS_W*map_rec_entry+:WORDS_W];
      map_rec_index_q <= map_ext_cur_q[2*map_rec_entry+:2];
    end
  end

  always @* begin
    map_rec_data = 256'd0;
    map_rec_data[CLN_MAP_REC_SCORE_LSB-1:0] = map_rec_rd_data[CLN_MAP_REC_SCORE_LSB-1:0];
    map_rec_data[CLN_MAP_REC_SCORE_LSB+:32] = {
      {11{map_rec_rd_data[REC_SCORE_LSB+20]}}, map_rec_rd_data[REC_SCORE_LSB+:21]
    };
    map_rec_data[CLN_MAP_REC_ANCHORS_LSB+:13] = map_rec_rd_data[REC_ANCHORS_LSB+:13];
    map_rec_data[CLN_MAP_REC_FLAGS_LSB+:3] = map_rec_rd_data[REC_FLAGS_LSB+:3];
    map_rec_data[CLN_MAP_REC_INDEX_LSB+:2] = map_rec_index_q;
    map_rec_data[CLN_MAP_REC_WORDS_LSB+:WORDS_W] = map_rec_words_q;
  end

  assign map_rec_addr = map_rec_addr_q;

  // extension issue, one at a time over every entry
  wire [ENTRY_W-1:0] issue = map_issue_entry_q;

  cln_map_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .map_issue_request   (map_issue_start),
      .map_issue_pick_entry(map_ext_index),
      .map_issue_pick_chain(map_ext_next_q[3*map_ext_index+:2]),
      .map_issue_busy      (map_issue_busy),
      .map_issue_entry_q   (map_issue_entry_q),
      .map_issue_chain_q   (map_issue_chain_q),
      .map_entry_qaddr     (map_qaddr_q[64*issue+:64]),
      .map_entry_qlen      (map_qlen_q[16*issue+:16]),
      .map_entry_qenc      (map_qenc_q[issue]),
      .map_entry_qoff      (map_qoff_q[2*issue+:2]),
      .map_entry_ref_addr  (map_ref_addr_q[64*issue+:64]),
      .map_entry_ref_enc   (map_ref_enc_q[issue]),
      .map_entry_raddr     (map_raddr_q[64*issue+:64]),
      .map_entry_chains    (map_chains_q[3*issue+:3]),
      .map_entry_words     (map_words_q[WORDS_W*issue+:WORDS_W]),
      .map_entry_tag       (map_tag_q[TAG_W*issue+:TAG_W]),
      .map_entry_cigar     (map_cigar_q[issue]),
      .map_entry_slot      (map_slot_q[3*issue+:3]),
      .map_entry_copy      (map_copy_q[issue]),
      .map_entry_killed    (map_kill_q[issue]),
      .map_win_rd_data     (map_win_rd_data),
      .map_ext_valid       (map_ext_valid),
      .disp_ext_ready      (disp_ext_ready),
      .map_ext_tag         (map_ext_tag),
      .map_ext_cigar       (map_ext_cigar),
      .map_ext_slot        (map_ext_slot),
      .map_ext_copy        (map_ext_copy),
      .map_ext_qaddr       (map_ext_qaddr),
      .map_ext_qoff        (map_ext_qoff),
      .map_ext_qenc        (map_ext_qenc),
      .map_ext_qrc         (map_ext_qrc),
      .map_ext_qlen        (map_ext_qlen),
      .map_ext_taddr       (map_ext_taddr),
      .map_ext_toff        (map_ext_toff),
      .map_ext_tenc        (map_ext_tenc),
      .map_ext_tlen        (map_ext_tlen),
      .map_ext_raddr       (map_ext_raddr),
      .map_ext_rsize       (map_ext_rsize),
      .map_issue_rec_addr_q(map_issue_rec_addr_q)
  );

  // extension ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_done_valid_q  <= 1'b0;
      map_done_tag_q    <= {TAG_W{1'b0}};
      map_done_status_q <= 8'd0;
      map_done_score_q  <= 32'd0;
    end else begin
      map_done_valid_q <= wr_ext_done_valid;
      if (wr_ext_done_valid) begin
        map_done_tag_q    <= wr_ext_done_tag;
        map_done_status_q <= wr_ext_done_status;
        map_done_score_q  <= wr_ext_done_score;
      end
    end
  end

  // an abort beats every other status, as the writer gives it to every job of an aborted queue
  wire [7:0] map_final_status = map_kill_q[map_cpl_index] ? CLN_ST_ABORTED :
      map_status_q[8*map_cpl_index+:8];
  wire map_final_ok = map_final_status == CLN_ST_OK;
  wire [2:0] map_final_kept = map_kept_q[3*map_cpl_index+:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_cpl_valid_q <= 1'b0;
      map_cpl_entry_q <= {ENTRY_W{1'b0}};
      map_cpl_tag_q <= {TAG_W{1'b0}};
      map_cpl_status_q <= 8'd0;
      map_cpl_score_q <= 32'd0;
      map_cpl_minimizers_q <= 16'd0;
      map_cpl_anchors_q <= 13'd0;
      map_cpl_chains_q <= 3'd0;
      map_cpl_flags_q <= 8'd0;
    end else begin
      if (map_cpl_start) begin
        map_cpl_valid_q <= 1'b1;
        map_cpl_entry_q <= map_cpl_index;
        map_cpl_tag_q <= map_tag_q[TAG_W*map_cpl_index+:TAG_W];
        map_cpl_status_q <= map_final_status;
        map_cpl_score_q <= map_final_ok && map_has_best_q[map_cpl_index] ?
            map_best_q[32*map_cpl_index+:32] : 32'd0;
        map_cpl_minimizers_q <= map_final_ok ? map_minimizers_q[16*map_cpl_index+:16] : 16'd0;
        map_cpl_anchors_q <= map_final_ok ? map_anchors_q[13*map_cpl_index+:13] : 13'd0;
        map_cpl_chains_q <= map_final_ok ? map_final_kept : 3'd0;
        map_cpl_flags_q <= 8'd0;
        map_cpl_flags_q[CLN_FLAG_NO_CHAIN] <= map_final_ok && map_final_kept == 3'd0;
        map_cpl_flags_q[CLN_FLAG_TRUNCATED] <= map_final_ok && map_truncated_q[map_cpl_index];
        map_cpl_flags_q[CLN_FLAG_WINDOW_CLIPPED] <= map_final_ok && map_clipped_q[map_cpl_index];
      end
      if (map_cpl_taken) begin
        map_cpl_valid_q <= 1'b0;
      end
    end
  end

  // ports
  assign map_ready = map_free != {JOBS{1'b0}};
  assign map_busy = map_live != {JOBS{1'b0}};
  assign map_entry_kill_q = map_kill_q;

  assign map_wait_valid = map_wait_req != {JOBS{1'b0}};
  assign map_wait_entry = map_wait_index;
  assign map_wait_qaddr = map_qaddr_q[64*map_wait_index+:64];
  assign map_wait_qlen = map_qlen_q[16*map_wait_index+:16];
  assign map_wait_qenc = map_qenc_q[map_wait_index];
  assign map_wait_qoff = map_qoff_q[2*map_wait_index+:2];
  assign map_wait_taddr = map_taddr_q[64*map_wait_index+:64];
  assign map_wait_rsize = map_rsize_q[32*map_wait_index+:32];
  assign map_wait_cigar = map_cigar_q[map_wait_index];
  assign map_wait_slot = map_slot_q[3*map_wait_index+:3];
  assign map_wait_copy = map_copy_q[map_wait_index];


  assign map_cpl_valid = map_cpl_valid_q;
  assign map_cpl_tag = map_cpl_tag_q;
  assign map_cpl_status = map_cpl_status_q;
  assign map_cpl_score = map_cpl_score_q;
  assign map_cpl_minimizers = map_cpl_minimizers_q;
  assign map_cpl_anchors = map_cpl_anchors_q;
  assign map_cpl_chains = map_cpl_chains_q;
  assign map_cpl_flags = map_cpl_flags_q;

endmodule
