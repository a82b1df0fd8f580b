module cln_map (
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

    // profile header row of the pinned copy
    output wire         map_tbl_req_valid,
    input  wire         prof_map_tbl_req_ready,
    output wire [  2:0] map_tbl_req_slot,
    output wire         map_tbl_req_copy,
    input  wire         prof_map_tbl_rsp_valid,
    input  wire [255:0] prof_tbl_rsp_data,

    // abort and queue reset marks
    input wire [31:0] disp_tag_abort_q,
    input wire [31:0] disp_tag_squash_q,

    // read clients
    output wire         map_hdr_rdma_req_valid,
    output wire [ 63:0] map_hdr_rdma_req_addr,
    output wire [ 19:0] map_hdr_rdma_req_len,
    output wire         map_hdr_rdma_rsp_ready,
    output wire         seed_rdma_req_valid,
    output wire [ 63:0] seed_rdma_req_addr,
    output wire [ 19:0] seed_rdma_req_len,
    output wire         seed_rdma_rsp_ready,
    output wire         look_bkt_rdma_req_valid,
    output wire [ 63:0] look_bkt_rdma_req_addr,
    output wire [ 19:0] look_bkt_rdma_req_len,
    output wire         look_bkt_rdma_rsp_ready,
    output wire         look_pos_rdma_req_valid,
    output wire [ 63:0] look_pos_rdma_req_addr,
    output wire [ 19:0] look_pos_rdma_req_len,
    output wire         look_pos_rdma_rsp_ready,
    input  wire [  3:0] rdma_req_ready,
    input  wire [  3:0] rdma_rsp_valid,
    input  wire [255:0] rdma_rsp_data,
    input  wire [  5:0] rdma_rsp_bytes,
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,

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
    output wire [255:0] map_rec_data,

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

  localparam BANKS = CLN_MAP_BANKS;
  localparam WORD_W = CLN_MAP_WORD_W;
  localparam ANC_IDX_W = CLN_MAP_ANC_IDX_W;
  localparam HDR = CLN_RDMA_CLI_MAP_HDR_OFS;
  localparam SEED = CLN_RDMA_CLI_MAP_SEED_OFS;
  localparam BKT = CLN_RDMA_CLI_MAP_BKT_OFS;
  localparam POS = CLN_RDMA_CLI_MAP_POS_OFS;

  // table and contexts
  wire                       map_wait_valid;
  wire [                2:0] map_wait_entry;
  wire [               63:0] map_wait_qaddr;
  wire [               15:0] map_wait_qlen;
  wire                       map_wait_qenc;
  wire [                1:0] map_wait_qoff;
  wire [               63:0] map_wait_taddr;
  wire [               31:0] map_wait_rsize;
  wire                       map_wait_cigar;
  wire [                2:0] map_wait_slot;
  wire                       map_wait_copy;
  wire                       map_wait_take;
  wire [                7:0] map_entry_kill_q;
  wire                       map_info_valid;
  wire [                2:0] map_info_entry;
  wire [               63:0] map_info_ref_addr;
  wire                       map_info_ref_enc;
  wire [                2:0] map_info_chains;
  wire [               29:0] map_info_words;
  wire [               15:0] map_info_minimizers;
  wire [               12:0] map_info_anchors;
  wire                       map_info_truncated;
  wire                       map_front_end_valid;
  wire [                2:0] map_front_end_entry;
  wire [                7:0] map_front_end_status;
  wire                       map_back_end_valid;
  wire [                2:0] map_back_end_entry;
  wire [                2:0] map_back_end_chains;
  wire                       map_back_end_clipped;
  wire                       map_chain_wr_en;
  wire [                4:0] map_chain_wr_addr;

  // bank roles
  wire [                1:0] map_front_bank_q;
  wire                       map_front_bank_live_q;
  wire [                1:0] map_back_bank0_q;
  wire [                1:0] map_back_bank1_q;
  wire                       map_back_sorted_q;
  wire                       map_route_sort;
  wire                       map_route_chain;
  wire                       map_route_pick;

  // anchor banks
  wire [          BANKS-1:0] map_bank_wr_en;
  wire [BANKS*ANC_IDX_W-1:0] map_bank_wr_addr;
  wire [   BANKS*WORD_W-1:0] map_bank_wr_data;
  wire [          BANKS-1:0] map_bank_rd_en;
  wire [BANKS*ANC_IDX_W-1:0] map_bank_rd_addr;
  wire [   BANKS*WORD_W-1:0] map_bank_rd_data;

  // seeder
  wire                       map_seed_start_valid;
  wire                       seed_start_ready;
  wire [               63:0] map_seed_addr;
  wire [               15:0] map_seed_len;
  wire                       map_seed_enc;
  wire [                1:0] map_seed_off;
  wire [                4:0] map_seed_k;
  wire [                5:0] map_seed_w;
  wire                       map_seed_cancel;
  wire                       seed_min_valid;
  wire                       look_min_ready;
  wire [               55:0] seed_min_hash;
  wire [               15:0] seed_min_pos;
  wire                       seed_min_strand;
  wire                       seed_min_end;
  wire                       seed_min_error;
  wire [               15:0] seed_min_count;

  // lookup
  wire                       map_look_start_valid;
  wire                       look_start_ready;
  wire [               63:0] map_look_bucket_addr;
  wire [               63:0] map_look_pos_addr;
  wire [                4:0] map_look_bits;
  wire [               15:0] map_look_repeat;
  wire [               31:0] map_look_reflen;
  wire [               15:0] map_look_qlen;
  wire [                4:0] map_look_k;
  wire                       map_look_cancel;
  wire                       look_anc_wr_en;
  wire [               11:0] look_anc_wr_addr;
  wire [               63:0] look_anc_wr_data;
  wire                       look_done_valid;
  wire                       map_look_done_ready;
  wire [               12:0] look_done_anchors;
  wire                       look_done_truncated;
  wire [               15:0] look_done_minimizers;
  wire                       look_done_index_error;
  wire                       look_done_seq_error;

  // sort
  wire                       map_sort_start_valid;
  wire                       sort_start_ready;
  wire [               12:0] map_sort_count;
  wire                       map_sort_cancel;
  wire                       sort_rd_en;
  wire                       sort_rd_sel;
  wire [               11:0] sort_rd_addr;
  wire [               63:0] map_sort_rd_data;
  wire                       sort_wr_en;
  wire                       sort_wr_sel;
  wire [               11:0] sort_wr_addr;
  wire [               63:0] sort_wr_data;
  wire                       sort_done_valid;
  wire                       map_sort_done_ready;
  wire                       sort_done_sel;

  // chaining
  wire                       map_chain_start_valid;
  wire                       chain_start_ready;
  wire [               12:0] map_chain_count;
  wire [                4:0] map_chain_k;
  wire [               15:0] map_chain_maxdist;
  wire [               15:0] map_chain_maxgap;
  wire [                7:0] map_chain_wlin;
  wire [                7:0] map_chain_wlog;
  wire                       map_chain_cancel;
  wire                       map_pick_cancel;
  wire                       chain_rd_en;
  wire [               11:0] chain_rd_addr;
  wire [               63:0] map_chain_rd_data;
  wire                       chain_wr_en;
  wire [               11:0] chain_wr_addr;
  wire [               63:0] chain_wr_data;
  wire                       chain_done_valid;
  wire                       map_chain_done_ready;

  // selection
  wire                       map_pick_start_valid;
  wire                       pick_start_ready;
  wire [               12:0] map_pick_count;
  wire [                2:0] map_pick_chains;
  wire [               15:0] map_pick_min_score;
  wire [                7:0] map_pick_min_anchors;
  wire [               15:0] map_pick_qlen;
  wire [               15:0] map_pick_margin;
  wire [               31:0] map_pick_reflen;
  wire                       pick_anc_rd_en;
  wire [               11:0] pick_anc_rd_addr;
  wire [               63:0] map_pick_anc_rd_data;
  wire                       pick_dp_rd_en;
  wire [               11:0] pick_dp_rd_addr;
  wire [               63:0] map_pick_dp_rd_data;
  wire                       pick_chain_valid;
  wire                       map_pick_chain_ready;
  wire                       pick_chain_strand;
  wire [               31:0] pick_chain_r0;
  wire [               15:0] pick_chain_q0;
  wire [               31:0] pick_chain_r1;
  wire [               15:0] pick_chain_q1;
  wire [               20:0] pick_chain_score;
  wire [               12:0] pick_chain_anchors;
  wire [               31:0] pick_chain_ws;
  wire [               15:0] pick_chain_tlen;
  wire [               15:0] pick_chain_qoff;
  wire                       pick_chain_clip_start;
  wire                       pick_chain_clip_end;
  wire                       pick_done_valid;
  wire                       map_pick_done_ready;
  wire [                2:0] pick_done_chains;

  // map table
  cln_map_table u_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_map_valid       (disp_map_valid),
      .map_ready            (map_ready),
      .disp_map_tag         (disp_map_tag),
      .disp_map_qaddr       (disp_map_qaddr),
      .disp_map_qlen        (disp_map_qlen),
      .disp_map_qenc        (disp_map_qenc),
      .disp_map_qoff        (disp_map_qoff),
      .disp_map_taddr       (disp_map_taddr),
      .disp_map_raddr       (disp_map_raddr),
      .disp_map_rsize       (disp_map_rsize),
      .disp_map_cigar       (disp_map_cigar),
      .disp_map_slot        (disp_map_slot),
      .disp_map_copy        (disp_map_copy),
      .disp_tag_abort_q     (disp_tag_abort_q),
      .disp_tag_squash_q    (disp_tag_squash_q),
      .map_wait_valid       (map_wait_valid),
      .map_wait_entry       (map_wait_entry),
      .map_wait_qaddr       (map_wait_qaddr),
      .map_wait_qlen        (map_wait_qlen),
      .map_wait_qenc        (map_wait_qenc),
      .map_wait_qoff        (map_wait_qoff),
      .map_wait_taddr       (map_wait_taddr),
      .map_wait_rsize       (map_wait_rsize),
      .map_wait_cigar       (map_wait_cigar),
      .map_wait_slot        (map_wait_slot),
      .map_wait_copy        (map_wait_copy),
      .map_wait_take        (map_wait_take),
      .map_entry_kill_q     (map_entry_kill_q),
      .map_info_valid       (map_info_valid),
      .map_info_entry       (map_info_entry),
      .map_info_ref_addr    (map_info_ref_addr),
      .map_info_ref_enc     (map_info_ref_enc),
      .map_info_chains      (map_info_chains),
      .map_info_words       (map_info_words),
      .map_info_minimizers  (map_info_minimizers),
      .map_info_anchors     (map_info_anchors),
      .map_info_truncated   (map_info_truncated),
      .map_front_end_valid  (map_front_end_valid),
      .map_front_end_entry  (map_front_end_entry),
      .map_front_end_status (map_front_end_status),
      .map_back_end_valid   (map_back_end_valid),
      .map_back_end_entry   (map_back_end_entry),
      .map_back_end_chains  (map_back_end_chains),
      .map_back_end_clipped (map_back_end_clipped),
      .map_chain_wr_en      (map_chain_wr_en),
      .map_chain_wr_addr    (map_chain_wr_addr),
      .pick_chain_strand    (pick_chain_strand),
      .pick_chain_r0        (pick_chain_r0),
      .pick_chain_q0        (pick_chain_q0),
      .pick_chain_r1        (pick_chain_r1),
      .pick_chain_q1        (pick_chain_q1),
      .pick_chain_score     (pick_chain_score),
      .pick_chain_anchors   (pick_chain_anchors),
      .pick_chain_ws        (pick_chain_ws),
      .pick_chain_tlen      (pick_chain_tlen),
      .pick_chain_qoff      (pick_chain_qoff),
      .pick_chain_clip_start(pick_chain_clip_start),
      .pick_chain_clip_end  (pick_chain_clip_end),
      .map_ext_valid        (map_ext_valid),
      .disp_ext_ready       (disp_ext_ready),
      .map_ext_tag          (map_ext_tag),
      .map_ext_cigar        (map_ext_cigar),
      .map_ext_slot         (map_ext_slot),
      .map_ext_copy         (map_ext_copy),
      .map_ext_qaddr        (map_ext_qaddr),
      .map_ext_qoff         (map_ext_qoff),
      .map_ext_qenc         (map_ext_qenc),
      .map_ext_qrc          (map_ext_qrc),
      .map_ext_qlen         (map_ext_qlen),
      .map_ext_taddr        (map_ext_taddr),
      .map_ext_toff         (map_ext_toff),
      .map_ext_tenc         (map_ext_tenc),
      .map_ext_tlen         (map_ext_tlen),
      .map_ext_raddr        (map_ext_raddr),
      .map_ext_rsize        (map_ext_rsize),
      .wr_ext_done_valid    (wr_ext_done_valid),
      .wr_ext_done_tag      (wr_ext_done_tag),
      .wr_ext_done_status   (wr_ext_done_status),
      .wr_ext_done_score    (wr_ext_done_score),
      .wr_rec_rd_tag        (wr_rec_rd_tag),
      .map_rec_addr         (map_rec_addr),
      .map_rec_data         (map_rec_data),
      .map_cpl_valid        (map_cpl_valid),
      .wr_map_cpl_ready     (wr_map_cpl_ready),
      .map_cpl_tag          (map_cpl_tag),
      .map_cpl_status       (map_cpl_status),
      .map_cpl_score        (map_cpl_score),
      .map_cpl_minimizers   (map_cpl_minimizers),
      .map_cpl_anchors      (map_cpl_anchors),
      .map_cpl_chains       (map_cpl_chains),
      .map_cpl_flags        (map_cpl_flags),
      .map_busy             (map_busy)
  );

  // contexts and bank roles
  cln_map_ctx u_ctx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .map_wait_valid        (map_wait_valid),
      .map_wait_entry        (map_wait_entry),
      .map_wait_qaddr        (map_wait_qaddr),
      .map_wait_qlen         (map_wait_qlen),
      .map_wait_qenc         (map_wait_qenc),
      .map_wait_qoff         (map_wait_qoff),
      .map_wait_taddr        (map_wait_taddr),
      .map_wait_rsize        (map_wait_rsize),
      .map_wait_cigar        (map_wait_cigar),
      .map_wait_slot         (map_wait_slot),
      .map_wait_copy         (map_wait_copy),
      .map_wait_take         (map_wait_take),
      .map_entry_kill_q      (map_entry_kill_q),
      .map_hdr_rdma_req_valid(map_hdr_rdma_req_valid),
      .hdr_req_ready         (rdma_req_ready[HDR]),
      .map_hdr_rdma_req_addr (map_hdr_rdma_req_addr),
      .map_hdr_rdma_req_len  (map_hdr_rdma_req_len),
      .hdr_rsp_valid         (rdma_rsp_valid[HDR]),
      .map_hdr_rdma_rsp_ready(map_hdr_rdma_rsp_ready),
      .rdma_rsp_data         (rdma_rsp_data),
      .rdma_rsp_last         (rdma_rsp_last),
      .rdma_rsp_error        (rdma_rsp_error),
      .map_tbl_req_valid     (map_tbl_req_valid),
      .prof_map_tbl_req_ready(prof_map_tbl_req_ready),
      .map_tbl_req_slot      (map_tbl_req_slot),
      .map_tbl_req_copy      (map_tbl_req_copy),
      .prof_map_tbl_rsp_valid(prof_map_tbl_rsp_valid),
      .prof_tbl_rsp_data     (prof_tbl_rsp_data),
      .map_seed_start_valid  (map_seed_start_valid),
      .seed_start_ready      (seed_start_ready),
      .map_seed_addr         (map_seed_addr),
      .map_seed_len          (map_seed_len),
      .map_seed_enc          (map_seed_enc),
      .map_seed_off          (map_seed_off),
      .map_seed_k            (map_seed_k),
      .map_seed_w            (map_seed_w),
      .map_seed_cancel       (map_seed_cancel),
      .seed_min_valid        (seed_min_valid),
      .look_min_ready        (look_min_ready),
      .seed_min_end          (seed_min_end),
      .map_look_start_valid  (map_look_start_valid),
      .look_start_ready      (look_start_ready),
      .map_look_bucket_addr  (map_look_bucket_addr),
      .map_look_pos_addr     (map_look_pos_addr),
      .map_look_bits         (map_look_bits),
      .map_look_repeat       (map_look_repeat),
      .map_look_reflen       (map_look_reflen),
      .map_look_qlen         (map_look_qlen),
      .map_look_k            (map_look_k),
      .map_look_cancel       (map_look_cancel),
      .look_done_valid       (look_done_valid),
      .map_look_done_ready   (map_look_done_ready),
      .look_done_anchors     (look_done_anchors),
      .look_done_truncated   (look_done_truncated),
      .look_done_minimizers  (look_done_minimizers),
      .look_done_index_error (look_done_index_error),
      .look_done_seq_error   (look_done_seq_error),
      .map_sort_start_valid  (map_sort_start_valid),
      .sort_start_ready      (sort_start_ready),
      .map_sort_count        (map_sort_count),
      .map_sort_cancel       (map_sort_cancel),
      .sort_done_valid       (sort_done_valid),
      .map_sort_done_ready   (map_sort_done_ready),
      .sort_done_sel         (sort_done_sel),
      .map_chain_start_valid (map_chain_start_valid),
      .chain_start_ready     (chain_start_ready),
      .map_chain_count       (map_chain_count),
      .map_chain_k           (map_chain_k),
      .map_chain_maxdist     (map_chain_maxdist),
      .map_chain_maxgap      (map_chain_maxgap),
      .map_chain_wlin        (map_chain_wlin),
      .map_chain_wlog        (map_chain_wlog),
      .map_chain_cancel      (map_chain_cancel),
      .chain_done_valid      (chain_done_valid),
      .map_chain_done_ready  (map_chain_done_ready),
      .map_pick_start_valid  (map_pick_start_valid),
      .pick_start_ready      (pick_start_ready),
      .map_pick_count        (map_pick_count),
      .map_pick_chains       (map_pick_chains),
      .map_pick_min_score    (map_pick_min_score),
      .map_pick_min_anchors  (map_pick_min_anchors),
      .map_pick_qlen         (map_pick_qlen),
      .map_pick_margin       (map_pick_margin),
      .map_pick_reflen       (map_pick_reflen),
      .map_pick_cancel       (map_pick_cancel),
      .pick_chain_valid      (pick_chain_valid),
      .map_pick_chain_ready  (map_pick_chain_ready),
      .pick_chain_clip_start (pick_chain_clip_start),
      .pick_chain_clip_end   (pick_chain_clip_end),
      .pick_done_valid       (pick_done_valid),
      .map_pick_done_ready   (map_pick_done_ready),
      .pick_done_chains      (pick_done_chains),
      .map_info_valid        (map_info_valid),
      .map_info_entry        (map_info_entry),
      .map_info_ref_addr     (map_info_ref_addr),
      .map_info_ref_enc      (map_info_ref_enc),
      .map_info_chains       (map_info_chains),
      .map_info_words        (map_info_words),
      .map_info_minimizers   (map_info_minimizers),
      .map_info_anchors      (map_info_anchors),
      .map_info_truncated    (map_info_truncated),
      .map_front_end_valid   (map_front_end_valid),
      .map_front_end_entry   (map_front_end_entry),
      .map_front_end_status  (map_front_end_status),
      .map_back_end_valid    (map_back_end_valid),
      .map_back_end_entry    (map_back_end_entry),
      .map_back_end_chains   (map_back_end_chains),
      .map_back_end_clipped  (map_back_end_clipped),
      .map_chain_wr_en       (map_chain_wr_en),
      .map_chain_wr_addr     (map_chain_wr_addr),
      .map_front_bank_q      (map_front_bank_q),
      .map_front_bank_live_q (map_front_bank_live_q),
      .map_back_bank0_q      (map_back_bank0_q),
      .map_back_bank1_q      (map_back_bank1_q),
      .map_back_sorted_q     (map_back_sorted_q),
      .map_route_sort        (map_route_sort),
      .map_route_chain       (map_route_chain),
      .map_route_pick        (map_route_pick)
  );

  // bank routing
  cln_map_route u_route (
      .clk                  (clk),
      .rst_n                (rst_n),
      .map_front_bank_q     (map_front_bank_q),
      .map_front_bank_live_q(map_front_bank_live_q),
      .map_back_bank0_q     (map_back_bank0_q),
      .map_back_bank1_q     (map_back_bank1_q),
      .map_back_sorted_q    (map_back_sorted_q),
      .map_route_sort       (map_route_sort),
      .map_route_chain      (map_route_chain),
      .map_route_pick       (map_route_pick),
      .look_anc_wr_en       (look_anc_wr_en),
      .look_anc_wr_addr     (look_anc_wr_addr),
      .look_anc_wr_data     (look_anc_wr_data),
      .sort_rd_en           (sort_rd_en),
      .sort_rd_sel          (sort_rd_sel),
      .sort_rd_addr         (sort_rd_addr),
      .map_sort_rd_data     (map_sort_rd_data),
      .sort_wr_en           (sort_wr_en),
      .sort_wr_sel          (sort_wr_sel),
      .sort_wr_addr         (sort_wr_addr),
      .sort_wr_data         (sort_wr_data),
      .chain_rd_en          (chain_rd_en),
      .chain_rd_addr        (chain_rd_addr),
      .map_chain_rd_data    (map_chain_rd_data),
      .chain_wr_en          (chain_wr_en),
      .chain_wr_addr        (chain_wr_addr),
      .chain_wr_data        (chain_wr_data),
      .pick_anc_rd_en       (pick_anc_rd_en),
      .pick_anc_rd_addr     (pick_anc_rd_addr),
      .map_pick_anc_rd_data (map_pick_anc_rd_data),
      .pick_dp_rd_en        (pick_dp_rd_en),
      .pick_dp_rd_addr      (pick_dp_rd_addr),
      .map_pick_dp_rd_data  (map_pick_dp_rd_data),
      .map_bank_wr_en       (map_bank_wr_en),
      .map_bank_wr_addr     (map_bank_wr_addr),
      .map_bank_wr_data     (map_bank_wr_data),
      .map_bank_rd_en       (map_bank_rd_en),
      .map_bank_rd_addr     (map_bank_rd_addr),
      .map_bank_rd_data     (map_bank_rd_data)
  );

  // anchor banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      cln_map_bank u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (map_bank_wr_en[bank]),
          .wr_addr(map_bank_wr_addr[ANC_IDX_W*bank+:ANC_IDX_W]),
          .wr_data(map_bank_wr_data[WORD_W*bank+:WORD_W]),
          .rd_en  (map_bank_rd_en[bank]),
          .rd_addr(map_bank_rd_addr[ANC_IDX_W*bank+:ANC_IDX_W]),
          .rd_data(map_bank_rd_data[WORD_W*bank+:WORD_W])
      );
    end
  endgenerate

  // parts
  cln_map_seed u_seed (
      .clk                 (clk),
      .rst_n               (rst_n),
      .map_seed_start_valid(map_seed_start_valid),
      .seed_start_ready    (seed_start_ready),
      .map_seed_addr       (map_seed_addr),
      .map_seed_len        (map_seed_len),
      .map_seed_enc        (map_seed_enc),
      .map_seed_off        (map_seed_off),
      .map_seed_k          (map_seed_k),
      .map_seed_w          (map_seed_w),
      .map_seed_cancel     (map_seed_cancel),
      .seed_rdma_req_valid (seed_rdma_req_valid),
      .rdma_req_ready      (rdma_req_ready[SEED]),
      .seed_rdma_req_addr  (seed_rdma_req_addr),
      .seed_rdma_req_len   (seed_rdma_req_len),
      .rdma_rsp_valid      (rdma_rsp_valid[SEED]),
      .seed_rdma_rsp_ready (seed_rdma_rsp_ready),
      .rdma_rsp_data       (rdma_rsp_data),
      .rdma_rsp_bytes      (rdma_rsp_bytes),
      .rdma_rsp_last       (rdma_rsp_last),
      .rdma_rsp_error      (rdma_rsp_error),
      .seed_min_valid      (seed_min_valid),
      .look_min_ready      (look_min_ready),
      .seed_min_hash       (seed_min_hash),
      .seed_min_pos        (seed_min_pos),
      .seed_min_strand     (seed_min_strand),
      .seed_min_end        (seed_min_end),
      .seed_min_error      (seed_min_error),
      .seed_min_count      (seed_min_count)
  );

  cln_map_lookup u_lookup (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .map_look_start_valid   (map_look_start_valid),
      .look_start_ready       (look_start_ready),
      .map_look_bucket_addr   (map_look_bucket_addr),
      .map_look_pos_addr      (map_look_pos_addr),
      .map_look_bits          (map_look_bits),
      .map_look_repeat        (map_look_repeat),
      .map_look_reflen        (map_look_reflen),
      .map_look_qlen          (map_look_qlen),
      .map_look_k             (map_look_k),
      .map_look_cancel        (map_look_cancel),
      .seed_min_valid         (seed_min_valid),
      .look_min_ready         (look_min_ready),
      .seed_min_hash          (seed_min_hash),
      .seed_min_pos           (seed_min_pos),
      .seed_min_strand        (seed_min_strand),
      .seed_min_end           (seed_min_end),
      .seed_min_error         (seed_min_error),
      .seed_min_count         (seed_min_count),
      .look_bkt_rdma_req_valid(look_bkt_rdma_req_valid),
      .rdma_bkt_req_ready     (rdma_req_ready[BKT]),
      .look_bkt_rdma_req_addr (look_bkt_rdma_req_addr),
      .look_bkt_rdma_req_len  (look_bkt_rdma_req_len),
      .look_bkt_rdma_rsp_ready(look_bkt_rdma_rsp_ready),
      .rdma_bkt_rsp_valid     (rdma_rsp_valid[BKT]),
      .rdma_bkt_rsp_data      (rdma_rsp_data),
      .rdma_bkt_rsp_bytes     (rdma_rsp_bytes),
      .rdma_bkt_rsp_last      (rdma_rsp_last),
      .rdma_bkt_rsp_error     (rdma_rsp_error),
      .look_pos_rdma_req_valid(look_pos_rdma_req_valid),
      .rdma_pos_req_ready     (rdma_req_ready[POS]),
      .look_pos_rdma_req_addr (look_pos_rdma_req_addr),
      .look_pos_rdma_req_len  (look_pos_rdma_req_len),
      .look_pos_rdma_rsp_ready(look_pos_rdma_rsp_ready),
      .rdma_pos_rsp_valid     (rdma_rsp_valid[POS]),
      .rdma_pos_rsp_data      (rdma_rsp_data),
      .rdma_pos_rsp_bytes     (rdma_rsp_bytes),
      .rdma_pos_rsp_last      (rdma_rsp_last),
      .rdma_pos_rsp_error     (rdma_rsp_error),
      .look_anc_wr_en         (look_anc_wr_en),
      .look_anc_wr_addr       (look_anc_wr_addr),
      .look_anc_wr_data       (look_anc_wr_data),
      .look_done_valid        (look_done_valid),
      .map_look_done_ready    (map_look_done_ready),
      .look_done_anchors      (look_done_anchors),
      .look_done_truncated    (look_done_truncated),
      .look_done_minimizers   (look_done_minimizers),
      .look_done_index_error  (look_done_index_error),
      .look_done_seq_error    (look_done_seq_error)
  );

  cln_map_sort u_sort (
      .clk                 (clk),
      .rst_n               (rst_n),
      .map_sort_start_valid(map_sort_start_valid),
      .sort_start_ready    (sort_start_ready),
      .map_sort_count      (map_sort_count),
      .map_sort_cancel     (map_sort_cancel),
      .sort_rd_en          (sort_rd_en),
      .sort_rd_sel         (sort_rd_sel),
      .sort_rd_addr        (sort_rd_addr),
      .map_sort_rd_data    (map_sort_rd_data),
      .sort_wr_en          (sort_wr_en),
      .sort_wr_sel         (sort_wr_sel),
      .sort_wr_addr        (sort_wr_addr),
      .sort_wr_data        (sort_wr_data),
      .sort_done_valid     (sort_done_valid),
      .map_sort_done_ready (map_sort_done_ready),
      .sort_done_sel       (sort_done_sel)
  );

  cln_map_chain u_chain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .map_chain_start_valid(map_chain_start_valid),
      .chain_start_ready    (chain_start_ready),
      .map_chain_count      (map_chain_count),
      .map_chain_k          (map_chain_k),
      .map_chain_maxdist    (map_chain_maxdist),
      .map_chain_maxgap     (map_chain_maxgap),
      .map_chain_wlin       (map_chain_wlin),
      .map_chain_wlog       (map_chain_wlog),
      .map_chain_cancel     (map_chain_cancel),
      .chain_rd_en          (chain_rd_en),
      .chain_rd_addr        (chain_rd_addr),
      .map_chain_rd_data    (map_chain_rd_data),
      .chain_wr_en          (chain_wr_en),
      .chain_wr_addr        (chain_wr_addr),
      .chain_wr_data        (chain_wr_data),
      .chain_done_valid     (chain_done_valid),
      .map_chain_done_ready (map_chain_done_ready)
  );

  cln_map_pick u_pick (
      .clk                  (clk),
      .rst_n                (rst_n),
      .map_pick_start_valid (map_pick_start_valid),
      .pick_start_ready     (pick_start_ready),
      .map_pick_count       (map_pick_count),
      .map_pick_chains      (map_pick_chains),
      .map_pick_min_score   (map_pick_min_score),
      .map_pick_min_anchors (map_pick_min_anchors),
      .map_pick_qlen        (map_pick_qlen),
      .map_pick_margin      (map_pick_margin),
      .map_pick_reflen      (map_pick_reflen),
      .map_pick_cancel      (map_pick_cancel),
      .pick_anc_rd_en       (pick_anc_rd_en),
      .pick_anc_rd_addr     (pick_anc_rd_addr),
      .map_pick_anc_rd_data (map_pick_anc_rd_data),
      .pick_dp_rd_en        (pick_dp_rd_en),
      .pick_dp_rd_addr      (pick_dp_rd_addr),
      .map_pick_dp_rd_data  (map_pick_dp_rd_data),
      .pick_chain_valid     (pick_chain_valid),
      .map_pick_chain_ready (map_pick_chain_ready),
      .pick_chain_strand    (pick_chain_strand),
      .pick_chain_r0        (pick_chain_r0),
      .pick_chain_q0        (pick_chain_q0),
      .pick_chain_r1        (pick_chain_r1),
      .pick_chain_q1        (pick_chain_q1),
      .pick_chain_score     (pick_chain_score),
      .pick_chain_anchors   (pick_chain_anchors),
      .pick_chain_ws        (pick_chain_ws),
      .pick_chain_tlen      (pick_chain_tlen),
      .pick_chain_qoff      (pick_chain_qoff),
      .pick_chain_clip_start(pick_chain_clip_start),
      .pick_chain_clip_end  (pick_chain_clip_end),
      .pick_done_valid      (pick_done_valid),
      .map_pick_done_ready  (map_pick_done_ready),
      .pick_done_chains     (pick_done_chains)
  );

endmodule
