module cln_disp #(
    parameter NUM_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    // queue configuration
    input wire [            7:0] regs_q_enable,
    input wire [            7:0] regs_q_drain,
    input wire [           63:0] regs_q_weight,
    input wire [            7:0] regs_q_abort,
    input wire [            7:0] regs_q_reset,
    input wire [          511:0] regs_sq_base,
    input wire [           31:0] regs_sq_size,
    input wire [           31:0] regs_cq_size,
    input wire [          127:0] regs_sq_tail,
    input wire [          127:0] regs_cq_head,
    input wire [NUM_ENGINES-1:0] regs_eng_park,

    // queue state
    output wire [127:0] disp_sq_head,
    output wire [ 47:0] disp_q_inflight,
    output wire [  7:0] disp_q_idle,
    output wire [  7:0] disp_q_abort_busy,
    output wire [  7:0] disp_q_reset_busy,
    output wire [  7:0] disp_q_reset_done,
    input  wire [127:0] wr_cq_tail,
    input  wire [  7:0] wr_q_fatal,

    // descriptor reads
    output wire         disp_rdma_req_valid,
    input  wire         rdma_req_ready,
    output wire [ 63:0] disp_rdma_req_addr,
    output wire [ 19:0] disp_rdma_req_len,
    input  wire         rdma_rsp_valid,
    output wire         disp_rdma_rsp_ready,
    input  wire [255:0] rdma_rsp_data,
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,

    // engines
    output wire [  NUM_ENGINES-1:0] disp_job_valid,
    input  wire [  NUM_ENGINES-1:0] eng_job_ready,
    output wire [              4:0] disp_job_tag,
    output wire [              1:0] disp_job_mode,
    output wire                     disp_job_protein,
    output wire                     disp_job_cigar,
    output wire                     disp_job_qrc,
    output wire                     disp_job_qenc,
    output wire                     disp_job_tenc,
    output wire [              1:0] disp_job_qoff,
    output wire [              1:0] disp_job_toff,
    output wire [             63:0] disp_job_qaddr,
    output wire [             63:0] disp_job_taddr,
    output wire [             15:0] disp_job_qlen,
    output wire [             15:0] disp_job_tlen,
    output wire [              2:0] disp_job_slot,
    output wire                     disp_job_copy,
    output wire [  NUM_ENGINES-1:0] disp_park,
    input  wire [  NUM_ENGINES-1:0] eng_handback_valid,
    input  wire [5*NUM_ENGINES-1:0] eng_handback_tag,

    // profile pins
    input  wire [127:0] prof_slot_gen,
    input  wire [  7:0] prof_slot_copy,
    output wire         disp_pin_valid,
    output wire [  2:0] disp_pin_slot,
    output wire         disp_unpin_valid,
    output wire [  2:0] disp_unpin_slot,
    output wire         disp_unpin_copy,

    // completions and tag table
    output wire        disp_cpl_valid,
    input  wire        wr_cpl_ready,
    output wire [ 4:0] disp_cpl_tag,
    output wire [ 7:0] disp_cpl_status,
    input  wire [ 4:0] wr_tag_rd_tag,
    output wire [63:0] disp_tag_cookie,
    output wire [ 2:0] disp_tag_queue,
    output wire [15:0] disp_tag_sqidx,
    output wire [ 2:0] disp_tag_slot,
    output wire [15:0] disp_tag_gen,
    output wire [ 1:0] disp_tag_engine,
    output wire [63:0] disp_tag_raddr,
    output wire [31:0] disp_tag_rsize,
    output wire [31:0] disp_tag_abort,
    output wire [31:0] disp_tag_squash,
    output wire [31:0] disp_tag_kill,
    output wire [31:0] disp_tag_map,
    input  wire        wr_release_valid,
    input  wire [ 4:0] wr_release_tag,
    input  wire [31:0] wr_tag_reads,

    // map jobs to the map stage
    output wire        disp_map_valid,
    input  wire        map_ready,
    output wire [ 4:0] disp_map_tag,
    output wire [63:0] disp_map_qaddr,
    output wire [15:0] disp_map_qlen,
    output wire        disp_map_qenc,
    output wire [ 1:0] disp_map_qoff,
    output wire [63:0] disp_map_taddr,
    output wire [63:0] disp_map_raddr,
    output wire [31:0] disp_map_rsize,
    output wire        disp_map_cigar,
    output wire [ 2:0] disp_map_slot,
    output wire        disp_map_copy,

    // extension jobs from the map stage
    input  wire        map_ext_valid,
    output wire        disp_ext_ready,
    input  wire [ 4:0] map_ext_tag,
    input  wire        map_ext_cigar,
    input  wire [ 2:0] map_ext_slot,
    input  wire        map_ext_copy,
    input  wire [63:0] map_ext_qaddr,
    input  wire [ 1:0] map_ext_qoff,
    input  wire        map_ext_qenc,
    input  wire        map_ext_qrc,
    input  wire [15:0] map_ext_qlen,
    input  wire [63:0] map_ext_taddr,
    input  wire [ 1:0] map_ext_toff,
    input  wire        map_ext_tenc,
    input  wire [15:0] map_ext_tlen,
    input  wire [63:0] map_ext_raddr,
    input  wire [31:0] map_ext_rsize
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // fetch decisions
  wire        disp_decide;
  wire [ 2:0] disp_sel;
  wire [ 2:0] disp_meta_queue;
  wire [15:0] disp_meta_sqidx;
  wire [ 4:0] disp_meta_tag;
  wire        disp_rsp_done;
  wire        disp_fetch_room_q;

  // tag state
  wire [ 4:0] disp_free_tag_q;
  wire        disp_tag_free_q;
  wire [31:0] disp_tag_busy_q;
  wire [31:0] disp_tag_abort_q;
  wire [31:0] disp_tag_squash_q;
  wire [ 2:0] disp_rel_queue;
  wire [31:0] disp_tag_map_q;
  wire [ 3:0] disp_map_count_q;

  // map dispatch, pins and drops
  wire        disp_map_go;
  wire [ 4:0] disp_pin_tag;
  wire        disp_drop;
  wire [ 7:0] disp_q_held;
  wire        disp_map_full = disp_map_count_q == CLN_MAP_JOBS[3:0];

  // binding and hand-backs
  // the queue head's binding is watched by the proofs only
  /* verilator lint_off UNUSEDSIGNAL */
  wire        disp_new_bind;
  wire [ 4:0] disp_head_tag;
  wire [ 2:0] disp_head_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] disp_tag_back_q;
  wire [ 4:0] disp_back_tag;
  wire        disp_ret_load;
  wire        disp_stop_take;
  wire [ 4:0] disp_stop_tag;

  cln_disp_arb u_arb (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_q_enable      (regs_q_enable),
      .regs_q_drain       (regs_q_drain),
      .regs_q_weight      (regs_q_weight),
      .regs_q_abort       (regs_q_abort),
      .regs_q_reset       (regs_q_reset),
      .regs_sq_base       (regs_sq_base),
      .regs_sq_size       (regs_sq_size),
      .regs_cq_size       (regs_cq_size),
      .regs_sq_tail       (regs_sq_tail),
      .regs_cq_head       (regs_cq_head),
      .disp_sq_head       (disp_sq_head),
      .disp_q_inflight    (disp_q_inflight),
      .disp_q_idle        (disp_q_idle),
      .disp_q_abort_busy  (disp_q_abort_busy),
      .disp_q_reset_busy  (disp_q_reset_busy),
      .disp_q_reset_done  (disp_q_reset_done),
      .wr_cq_tail         (wr_cq_tail),
      .wr_q_fatal         (wr_q_fatal),
      .disp_rdma_req_valid(disp_rdma_req_valid),
      .rdma_req_ready     (rdma_req_ready),
      .disp_rdma_req_addr (disp_rdma_req_addr),
      .disp_rdma_req_len  (disp_rdma_req_len),
      .disp_rsp_done      (disp_rsp_done),
      .disp_drop          (disp_drop),
      .disp_q_held        (disp_q_held),
      .disp_map_full      (disp_map_full),
      .disp_tag_free_q    (disp_tag_free_q && disp_fetch_room_q),
      .disp_free_tag_q    (disp_free_tag_q),
      .disp_decide        (disp_decide),
      .disp_sel           (disp_sel),
      .disp_meta_queue    (disp_meta_queue),
      .disp_meta_sqidx    (disp_meta_sqidx),
      .disp_meta_tag      (disp_meta_tag),
      .wr_release_valid   (wr_release_valid),
      .disp_rel_queue     (disp_rel_queue)
  );

  cln_disp_bind #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_bind (
      .clk                (clk),
      .rst_n              (rst_n),
      .rdma_rsp_valid     (rdma_rsp_valid),
      .disp_rdma_rsp_ready(disp_rdma_rsp_ready),
      .rdma_rsp_data      (rdma_rsp_data),
      .rdma_rsp_last      (rdma_rsp_last),
      .rdma_rsp_error     (rdma_rsp_error),
      .disp_rsp_done      (disp_rsp_done),
      .disp_meta_queue    (disp_meta_queue),
      .disp_meta_sqidx    (disp_meta_sqidx),
      .disp_meta_tag      (disp_meta_tag),
      .disp_decide        (disp_decide),
      .disp_fetch_room_q  (disp_fetch_room_q),
      .disp_q_held        (disp_q_held),
      .disp_map_count_q   (disp_map_count_q),
      .disp_drop          (disp_drop),
      .regs_eng_park      (regs_eng_park),
      .disp_job_valid     (disp_job_valid),
      .eng_job_ready      (eng_job_ready),
      .disp_job_tag       (disp_job_tag),
      .disp_job_mode      (disp_job_mode),
      .disp_job_protein   (disp_job_protein),
      .disp_job_cigar     (disp_job_cigar),
      .disp_job_qrc       (disp_job_qrc),
      .disp_job_qenc      (disp_job_qenc),
      .disp_job_tenc      (disp_job_tenc),
      .disp_job_qoff      (disp_job_qoff),
      .disp_job_toff      (disp_job_toff),
      .disp_job_qaddr     (disp_job_qaddr),
      .disp_job_taddr     (disp_job_taddr),
      .disp_job_qlen      (disp_job_qlen),
      .disp_job_tlen      (disp_job_tlen),
      .disp_job_slot      (disp_job_slot),
      .disp_job_copy      (disp_job_copy),
      .prof_slot_gen      (prof_slot_gen),
      .prof_slot_copy     (prof_slot_copy),
      .disp_pin_valid     (disp_pin_valid),
      .disp_pin_slot      (disp_pin_slot),
      .disp_pin_tag       (disp_pin_tag),
      .disp_map_valid     (disp_map_valid),
      .map_ready          (map_ready),
      .disp_map_go        (disp_map_go),
      .disp_map_tag       (disp_map_tag),
      .disp_map_qaddr     (disp_map_qaddr),
      .disp_map_qlen      (disp_map_qlen),
      .disp_map_qenc      (disp_map_qenc),
      .disp_map_qoff      (disp_map_qoff),
      .disp_map_taddr     (disp_map_taddr),
      .disp_map_raddr     (disp_map_raddr),
      .disp_map_rsize     (disp_map_rsize),
      .disp_map_cigar     (disp_map_cigar),
      .disp_map_slot      (disp_map_slot),
      .disp_map_copy      (disp_map_copy),
      .map_ext_valid      (map_ext_valid),
      .disp_ext_ready     (disp_ext_ready),
      .map_ext_tag        (map_ext_tag),
      .map_ext_cigar      (map_ext_cigar),
      .map_ext_slot       (map_ext_slot),
      .map_ext_copy       (map_ext_copy),
      .map_ext_qaddr      (map_ext_qaddr),
      .map_ext_qoff       (map_ext_qoff),
      .map_ext_qenc       (map_ext_qenc),
      .map_ext_qrc        (map_ext_qrc),
      .map_ext_qlen       (map_ext_qlen),
      .map_ext_taddr      (map_ext_taddr),
      .map_ext_toff       (map_ext_toff),
      .map_ext_tenc       (map_ext_tenc),
      .map_ext_tlen       (map_ext_tlen),
      .map_ext_raddr      (map_ext_raddr),
      .map_ext_rsize      (map_ext_rsize),
      .disp_tag_abort_q   (disp_tag_abort_q),
      .disp_tag_squash_q  (disp_tag_squash_q),
      .disp_new_bind      (disp_new_bind),
      .disp_head_tag      (disp_head_tag),
      .disp_head_slot     (disp_head_slot),
      .disp_tag_back_q    (disp_tag_back_q),
      .disp_back_tag      (disp_back_tag),
      .disp_ret_load      (disp_ret_load),
      .disp_stop_take     (disp_stop_take),
      .disp_stop_tag      (disp_stop_tag),
      .disp_cpl_valid     (disp_cpl_valid),
      .wr_cpl_ready       (wr_cpl_ready),
      .disp_cpl_tag       (disp_cpl_tag),
      .disp_cpl_status    (disp_cpl_status),
      .wr_tag_rd_tag      (wr_tag_rd_tag),
      .disp_tag_cookie    (disp_tag_cookie),
      .disp_tag_queue     (disp_tag_queue),
      .disp_tag_sqidx     (disp_tag_sqidx),
      .disp_tag_slot      (disp_tag_slot),
      .disp_tag_gen       (disp_tag_gen),
      .disp_tag_engine    (disp_tag_engine),
      .disp_tag_raddr     (disp_tag_raddr),
      .disp_tag_rsize     (disp_tag_rsize)
  );

  cln_disp_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_decide      (disp_decide),
      .disp_sel         (disp_sel),
      .disp_free_tag_q  (disp_free_tag_q),
      .disp_tag_free_q  (disp_tag_free_q),
      .regs_q_abort     (regs_q_abort),
      .regs_q_reset     (regs_q_reset),
      .disp_tag_busy_q  (disp_tag_busy_q),
      .disp_tag_abort_q (disp_tag_abort_q),
      .disp_tag_squash_q(disp_tag_squash_q),
      .disp_pin_valid   (disp_pin_valid),
      .disp_pin_tag     (disp_pin_tag),
      .disp_pin_slot    (disp_pin_slot),
      .prof_slot_copy   (prof_slot_copy),
      .disp_map_go      (disp_map_go),
      .disp_map_tag     (disp_map_tag),
      .disp_tag_map_q   (disp_tag_map_q),
      .disp_map_count_q (disp_map_count_q),
      .disp_drop        (disp_drop),
      .disp_drop_tag    (disp_meta_tag),
      .wr_release_valid (wr_release_valid),
      .wr_release_tag   (wr_release_tag),
      .wr_tag_reads     (wr_tag_reads),
      .disp_rel_queue   (disp_rel_queue),
      .disp_unpin_valid (disp_unpin_valid),
      .disp_unpin_slot  (disp_unpin_slot),
      .disp_unpin_copy  (disp_unpin_copy)
  );

  cln_disp_park #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_park (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_eng_park     (regs_eng_park),
      .disp_park         (disp_park),
      .eng_handback_valid(eng_handback_valid),
      .eng_handback_tag  (eng_handback_tag),
      .disp_ret_load     (disp_ret_load),
      .disp_stop_take    (disp_stop_take),
      .disp_stop_tag     (disp_stop_tag),
      .disp_tag_back_q   (disp_tag_back_q),
      .disp_back_tag     (disp_back_tag),
      .disp_tag_busy_q   (disp_tag_busy_q),
      .disp_tag_abort_q  (disp_tag_abort_q),
      .disp_tag_squash_q (disp_tag_squash_q),
      .disp_tag_kill     (disp_tag_kill)
  );

  assign disp_tag_abort = disp_tag_abort_q;
  assign disp_tag_squash = disp_tag_squash_q;
  assign disp_tag_map = disp_tag_map_q;

endmodule
