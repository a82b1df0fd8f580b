module cln_top #(
    parameter NUM_ENGINES = 4,
    parameter NUM_CELLS   = 64
) (
    input wire clk,
    input wire rst_n,

    // axi4-lite slave, protection is ignored
    input  wire [11:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // axi4 master
    output wire [  4:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    // every write uses id 0, so the response id carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  4:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  4:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  4:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire irq
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE0 = CLN_RDMA_CLI_LANE0;
  localparam MAP0 = LANE0 + NUM_ENGINES;
  localparam NUM_CLIENTS = MAP0 + CLN_RDMA_MAP_CLIENTS;
  localparam MAP_HDR = MAP0 + CLN_RDMA_CLI_MAP_HDR_OFS;
  localparam MAP_SEED = MAP0 + CLN_RDMA_CLI_MAP_SEED_OFS;
  localparam MAP_BKT = MAP0 + CLN_RDMA_CLI_MAP_BKT_OFS;
  localparam MAP_POS = MAP0 + CLN_RDMA_CLI_MAP_POS_OFS;
  localparam [NUM_CLIENTS-1:0] CLIENT_ONE = 1;
  localparam [NUM_CLIENTS-1:0] DEEP_CLIENTS = (CLIENT_ONE << MAP_BKT) | (CLIENT_ONE << MAP_POS);

  wire top_rst_n;

  cln_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(top_rst_n)
  );

  // registers to dispatcher, writer and profile store
  wire [               7:0] regs_q_enable;
  wire [               7:0] regs_q_drain;
  wire [              63:0] regs_q_weight;
  wire [               7:0] regs_q_abort;
  wire [               7:0] regs_q_reset;
  wire [             511:0] regs_sq_base;
  wire [             511:0] regs_cq_base;
  wire [              31:0] regs_sq_size;
  wire [              31:0] regs_cq_size;
  wire [             127:0] regs_sq_tail;
  wire [             127:0] regs_cq_head;
  wire [   NUM_ENGINES-1:0] regs_eng_park;
  wire [              63:0] regs_prof_addr;
  wire                      regs_prof_cmd_valid;
  wire [               2:0] regs_prof_cmd_slot;

  // dispatcher state
  wire [             127:0] disp_sq_head;
  wire [              47:0] disp_q_inflight;
  wire [               7:0] disp_q_idle;
  wire [               7:0] disp_q_abort_busy;
  wire [               7:0] disp_q_reset_busy;
  wire [               7:0] disp_q_reset_done;

  // writer state
  wire [             127:0] wr_cq_tail;
  wire [               7:0] wr_cq_phase;
  wire [               7:0] wr_cpl_done;
  wire [               7:0] wr_q_fatal;

  // profile store
  wire                      prof_busy;
  wire                      prof_result_valid;
  wire [               3:0] prof_result_code;
  wire [               2:0] prof_result_slot;
  wire [              15:0] prof_result_gen;
  wire [               7:0] prof_slot_committing;
  wire [              95:0] prof_pins;
  wire [             127:0] prof_slot_gen;
  wire [               7:0] prof_slot_copy;
  wire                      disp_pin_valid;
  wire [               2:0] disp_pin_slot;
  wire                      disp_unpin_valid;
  wire [               2:0] disp_unpin_slot;
  wire                      disp_unpin_copy;
  wire [   NUM_ENGINES-1:0] eng_tbl_req_valid;
  wire [   NUM_ENGINES-1:0] prof_tbl_req_ready;
  wire [ 3*NUM_ENGINES-1:0] eng_tbl_req_slot;
  wire [   NUM_ENGINES-1:0] eng_tbl_req_copy;
  wire [ 6*NUM_ENGINES-1:0] eng_tbl_req_row;
  wire [   NUM_ENGINES-1:0] prof_tbl_rsp_valid;
  wire [             255:0] prof_tbl_rsp_data;

  // read dma clients
  wire [   NUM_CLIENTS-1:0] rdma_req_valid;
  wire [   NUM_CLIENTS-1:0] rdma_req_ready;
  wire [64*NUM_CLIENTS-1:0] rdma_req_addr;
  wire [20*NUM_CLIENTS-1:0] rdma_req_len;
  wire [   NUM_CLIENTS-1:0] rdma_rsp_valid;
  wire [   NUM_CLIENTS-1:0] rdma_rsp_ready;
  wire [             255:0] rdma_rsp_data;
  wire [               5:0] rdma_rsp_bytes;
  wire                      rdma_rsp_last;
  wire                      rdma_rsp_error;

  // jobs
  wire [   NUM_ENGINES-1:0] disp_job_valid;
  wire [   NUM_ENGINES-1:0] eng_job_ready;
  wire [               4:0] disp_job_tag;
  wire [               1:0] disp_job_mode;
  wire                      disp_job_protein;
  wire                      disp_job_cigar;
  wire                      disp_job_qrc;
  wire                      disp_job_qenc;
  wire                      disp_job_tenc;
  wire [               1:0] disp_job_qoff;
  wire [               1:0] disp_job_toff;
  wire [              63:0] disp_job_qaddr;
  wire [              63:0] disp_job_taddr;
  wire [              15:0] disp_job_qlen;
  wire [              15:0] disp_job_tlen;
  wire [               2:0] disp_job_slot;
  wire                      disp_job_copy;
  wire [   NUM_ENGINES-1:0] disp_park;
  wire [   NUM_ENGINES-1:0] eng_handback_valid;
  wire [ 5*NUM_ENGINES-1:0] eng_handback_tag;
  wire [   NUM_ENGINES-1:0] eng_busy;
  wire [32*NUM_ENGINES-1:0] eng_tag_reads;
  wire [ 7*NUM_ENGINES-1:0] eng_cells;

  // results and completions
  wire [   NUM_ENGINES-1:0] eng_res_valid;
  wire [   NUM_ENGINES-1:0] wr_res_ready;
  wire [ 5*NUM_ENGINES-1:0] eng_res_tag;
  wire [ 8*NUM_ENGINES-1:0] eng_res_status;
  wire [ 8*NUM_ENGINES-1:0] eng_res_flags;
  wire [32*NUM_ENGINES-1:0] eng_res_score;
  wire [16*NUM_ENGINES-1:0] eng_res_qstart;
  wire [16*NUM_ENGINES-1:0] eng_res_qend;
  wire [16*NUM_ENGINES-1:0] eng_res_tstart;
  wire [16*NUM_ENGINES-1:0] eng_res_tend;
  wire [32*NUM_ENGINES-1:0] eng_res_words;
  wire [   NUM_ENGINES-1:0] eng_cig_valid;
  wire [   NUM_ENGINES-1:0] wr_cig_ready;
  wire [ 5*NUM_ENGINES-1:0] eng_cig_tag;
  wire [   NUM_ENGINES-1:0] eng_cig_first;
  wire [32*NUM_ENGINES-1:0] eng_cig_word;
  wire                      disp_cpl_valid;
  wire                      wr_cpl_ready;
  wire [               4:0] disp_cpl_tag;
  wire [               7:0] disp_cpl_status;
  wire [               4:0] wr_tag_rd_tag;
  wire [              63:0] disp_tag_cookie;
  wire [               2:0] disp_tag_queue;
  wire [              15:0] disp_tag_sqidx;
  wire [               2:0] disp_tag_slot;
  wire [              15:0] disp_tag_gen;
  wire [               1:0] disp_tag_engine;
  wire [              63:0] disp_tag_raddr;
  wire [              31:0] disp_tag_rsize;
  wire [              31:0] disp_tag_abort;
  wire [              31:0] disp_tag_squash;
  wire [              31:0] disp_tag_kill;
  wire                      wr_release_valid;
  wire [               4:0] wr_release_tag;
  wire [              31:0] wr_tag_reads;
  wire [              31:0] disp_tag_map;

  // map jobs and their extensions
  wire                      disp_map_valid;
  wire                      map_ready;
  wire [               4:0] disp_map_tag;
  wire [              63:0] disp_map_qaddr;
  wire [              15:0] disp_map_qlen;
  wire                      disp_map_qenc;
  wire [               1:0] disp_map_qoff;
  wire [              63:0] disp_map_taddr;
  wire [              63:0] disp_map_raddr;
  wire [              31:0] disp_map_rsize;
  wire                      disp_map_cigar;
  wire [               2:0] disp_map_slot;
  wire                      disp_map_copy;
  wire                      map_tbl_req_valid;
  wire                      prof_map_tbl_req_ready;
  wire [               2:0] map_tbl_req_slot;
  wire                      map_tbl_req_copy;
  wire                      prof_map_tbl_rsp_valid;
  wire                      map_ext_valid;
  wire                      disp_ext_ready;
  wire [               4:0] map_ext_tag;
  wire                      map_ext_cigar;
  wire [               2:0] map_ext_slot;
  wire                      map_ext_copy;
  wire [              63:0] map_ext_qaddr;
  wire [               1:0] map_ext_qoff;
  wire                      map_ext_qenc;
  wire                      map_ext_qrc;
  wire [              15:0] map_ext_qlen;
  wire [              63:0] map_ext_taddr;
  wire [               1:0] map_ext_toff;
  wire                      map_ext_tenc;
  wire [              15:0] map_ext_tlen;
  wire [              63:0] map_ext_raddr;
  wire [              31:0] map_ext_rsize;
  wire                      wr_ext_done_valid;
  wire [               4:0] wr_ext_done_tag;
  wire [               7:0] wr_ext_done_status;
  wire [              31:0] wr_ext_done_score;
  wire [               4:0] wr_rec_rd_tag;
  wire [              63:0] map_rec_addr;
  wire [             255:0] map_rec_data;
  wire                      map_cpl_valid;
  wire                      wr_map_cpl_ready;
  wire [               4:0] map_cpl_tag;
  wire [               7:0] map_cpl_status;
  wire [              31:0] map_cpl_score;
  wire [              15:0] map_cpl_minimizers;
  wire [              12:0] map_cpl_anchors;
  wire [               2:0] map_cpl_chains;
  wire [               7:0] map_cpl_flags;

  cln_regs #(
      .NUM_ENGINES(NUM_ENGINES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .regs_q_enable       (regs_q_enable),
      .regs_q_drain        (regs_q_drain),
      .regs_q_weight       (regs_q_weight),
      .regs_q_abort        (regs_q_abort),
      .regs_q_reset        (regs_q_reset),
      .regs_sq_base        (regs_sq_base),
      .regs_cq_base        (regs_cq_base),
      .regs_sq_size        (regs_sq_size),
      .regs_cq_size        (regs_cq_size),
      .regs_sq_tail        (regs_sq_tail),
      .regs_cq_head        (regs_cq_head),
      .regs_eng_park       (regs_eng_park),
      .disp_sq_head        (disp_sq_head),
      .disp_q_inflight     (disp_q_inflight),
      .disp_q_idle         (disp_q_idle),
      .disp_q_abort_busy   (disp_q_abort_busy),
      .disp_q_reset_busy   (disp_q_reset_busy),
      .disp_q_reset_done   (disp_q_reset_done),
      .wr_cq_tail          (wr_cq_tail),
      .wr_cq_phase         (wr_cq_phase),
      .wr_cpl_done         (wr_cpl_done),
      .wr_q_fatal          (wr_q_fatal),
      .eng_busy            (eng_busy),
      .eng_cells           (eng_cells),
      .regs_prof_addr      (regs_prof_addr),
      .regs_prof_cmd_valid (regs_prof_cmd_valid),
      .regs_prof_cmd_slot  (regs_prof_cmd_slot),
      .prof_busy           (prof_busy),
      .prof_result_valid   (prof_result_valid),
      .prof_result_code    (prof_result_code),
      .prof_result_slot    (prof_result_slot),
      .prof_result_gen     (prof_result_gen),
      .prof_slot_committing(prof_slot_committing),
      .prof_pins           (prof_pins),
      .prof_slot_gen       (prof_slot_gen),
      .prof_slot_copy      (prof_slot_copy)
  );

  cln_disp #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_disp (
      .clk                (clk),
      .rst_n              (top_rst_n),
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
      .regs_eng_park      (regs_eng_park),
      .disp_sq_head       (disp_sq_head),
      .disp_q_inflight    (disp_q_inflight),
      .disp_q_idle        (disp_q_idle),
      .disp_q_abort_busy  (disp_q_abort_busy),
      .disp_q_reset_busy  (disp_q_reset_busy),
      .disp_q_reset_done  (disp_q_reset_done),
      .wr_cq_tail         (wr_cq_tail),
      .wr_q_fatal         (wr_q_fatal),
      .disp_rdma_req_valid(rdma_req_valid[CLN_RDMA_CLI_DESC]),
      .rdma_req_ready     (rdma_req_ready[CLN_RDMA_CLI_DESC]),
      .disp_rdma_req_addr (rdma_req_addr[64*CLN_RDMA_CLI_DESC+:64]),
      .disp_rdma_req_len  (rdma_req_len[20*CLN_RDMA_CLI_DESC+:20]),
      .rdma_rsp_valid     (rdma_rsp_valid[CLN_RDMA_CLI_DESC]),
      .disp_rdma_rsp_ready(rdma_rsp_ready[CLN_RDMA_CLI_DESC]),
      .rdma_rsp_data      (rdma_rsp_data),
      .rdma_rsp_last      (rdma_rsp_last),
      .rdma_rsp_error     (rdma_rsp_error),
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
      .disp_park          (disp_park),
      .eng_handback_valid (eng_handback_valid),
      .eng_handback_tag   (eng_handback_tag),
      .prof_slot_gen      (prof_slot_gen),
      .prof_slot_copy     (prof_slot_copy),
      .disp_pin_valid     (disp_pin_valid),
      .disp_pin_slot      (disp_pin_slot),
      .disp_unpin_valid   (disp_unpin_valid),
      .disp_unpin_slot    (disp_unpin_slot),
      .disp_unpin_copy    (disp_unpin_copy),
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
      .disp_tag_rsize     (disp_tag_rsize),
      .disp_tag_abort     (disp_tag_abort),
      .disp_tag_squash    (disp_tag_squash),
      .disp_tag_kill      (disp_tag_kill),
      .disp_tag_map       (disp_tag_map),
      .wr_release_valid   (wr_release_valid),
      .wr_release_tag     (wr_release_tag),
      .wr_tag_reads       (wr_tag_reads),
      .disp_map_valid     (disp_map_valid),
      .map_ready          (map_ready),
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
      .map_ext_rsize      (map_ext_rsize)
  );

  cln_wr #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_wr (
      .clk               (clk),
      .rst_n             (top_rst_n),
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

  cln_rdma #(
      .NUM_CLIENTS (NUM_CLIENTS),
      .DEEP_CLIENTS(DEEP_CLIENTS)
  ) u_rdma (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .rdma_req_valid(rdma_req_valid),
      .rdma_req_ready(rdma_req_ready),
      .rdma_req_addr (rdma_req_addr),
      .rdma_req_len  (rdma_req_len),
      .rdma_rsp_valid(rdma_rsp_valid),
      .rdma_rsp_ready(rdma_rsp_ready),
      .rdma_rsp_data (rdma_rsp_data),
      .rdma_rsp_bytes(rdma_rsp_bytes),
      .rdma_rsp_last (rdma_rsp_last),
      .rdma_rsp_error(rdma_rsp_error),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  cln_prof #(
      .NUM_ENGINES(NUM_ENGINES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_prof (
      .clk                   (clk),
      .rst_n                 (top_rst_n),
      .regs_prof_addr        (regs_prof_addr),
      .regs_prof_cmd_valid   (regs_prof_cmd_valid),
      .regs_prof_cmd_slot    (regs_prof_cmd_slot),
      .prof_busy             (prof_busy),
      .prof_result_valid     (prof_result_valid),
      .prof_result_code      (prof_result_code),
      .prof_result_slot      (prof_result_slot),
      .prof_result_gen       (prof_result_gen),
      .prof_slot_committing  (prof_slot_committing),
      .prof_pins             (prof_pins),
      .prof_slot_gen         (prof_slot_gen),
      .prof_slot_copy        (prof_slot_copy),
      .disp_pin_valid        (disp_pin_valid),
      .disp_pin_slot         (disp_pin_slot),
      .disp_unpin_valid      (disp_unpin_valid),
      .disp_unpin_slot       (disp_unpin_slot),
      .disp_unpin_copy       (disp_unpin_copy),
      .eng_tbl_req_valid     (eng_tbl_req_valid),
      .prof_tbl_req_ready    (prof_tbl_req_ready),
      .eng_tbl_req_slot      (eng_tbl_req_slot),
      .eng_tbl_req_copy      (eng_tbl_req_copy),
      .eng_tbl_req_row       (eng_tbl_req_row),
      .prof_tbl_rsp_valid    (prof_tbl_rsp_valid),
      .prof_tbl_rsp_data     (prof_tbl_rsp_data),
      .map_tbl_req_valid     (map_tbl_req_valid),
      .prof_map_tbl_req_ready(prof_map_tbl_req_ready),
      .map_tbl_req_slot      (map_tbl_req_slot),
      .map_tbl_req_copy      (map_tbl_req_copy),
      .prof_map_tbl_rsp_valid(prof_map_tbl_rsp_valid),
      .prof_rdma_req_valid   (rdma_req_valid[CLN_RDMA_CLI_PROF]),
      .rdma_req_ready        (rdma_req_ready[CLN_RDMA_CLI_PROF]),
      .prof_rdma_req_addr    (rdma_req_addr[64*CLN_RDMA_CLI_PROF+:64]),
      .prof_rdma_req_len     (rdma_req_len[20*CLN_RDMA_CLI_PROF+:20]),
      .rdma_rsp_valid        (rdma_rsp_valid[CLN_RDMA_CLI_PROF]),
      .prof_rdma_rsp_ready   (rdma_rsp_ready[CLN_RDMA_CLI_PROF]),
      .rdma_rsp_data         (rdma_rsp_data),
      .rdma_rsp_bytes        (rdma_rsp_bytes),
      .rdma_rsp_last         (rdma_rsp_last),
      .rdma_rsp_error        (rdma_rsp_error)
  );

  // the busy flag of the map stage is not used at the top
  /* verilator lint_off UNUSEDSIGNAL */
  wire map_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_map u_map (
      .clk                    (clk),
      .rst_n                  (top_rst_n),
      .disp_map_valid         (disp_map_valid),
      .map_ready              (map_ready),
      .disp_map_tag           (disp_map_tag),
      .disp_map_qaddr         (disp_map_qaddr),
      .disp_map_qlen          (disp_map_qlen),
      .disp_map_qenc          (disp_map_qenc),
      .disp_map_qoff          (disp_map_qoff),
      .disp_map_taddr         (disp_map_taddr),
      .disp_map_raddr         (disp_map_raddr),
      .disp_map_rsize         (disp_map_rsize),
      .disp_map_cigar         (disp_map_cigar),
      .disp_map_slot          (disp_map_slot),
      .disp_map_copy          (disp_map_copy),
      .map_tbl_req_valid      (map_tbl_req_valid),
      .prof_map_tbl_req_ready (prof_map_tbl_req_ready),
      .map_tbl_req_slot       (map_tbl_req_slot),
      .map_tbl_req_copy       (map_tbl_req_copy),
      .prof_map_tbl_rsp_valid (prof_map_tbl_rsp_valid),
      .prof_tbl_rsp_data      (prof_tbl_rsp_data),
      .disp_tag_abort_q       (disp_tag_abort),
      .disp_tag_squash_q      (disp_tag_squash),
      .map_hdr_rdma_req_valid (rdma_req_valid[MAP_HDR]),
      .map_hdr_rdma_req_addr  (rdma_req_addr[64*MAP_HDR+:64]),
      .map_hdr_rdma_req_len   (rdma_req_len[20*MAP_HDR+:20]),
      .map_hdr_rdma_rsp_ready (rdma_rsp_ready[MAP_HDR]),
      .seed_rdma_req_valid    (rdma_req_valid[MAP_SEED]),
      .seed_rdma_req_addr     (rdma_req_addr[64*MAP_SEED+:64]),
      .seed_rdma_req_len      (rdma_req_len[20*MAP_SEED+:20]),
      .seed_rdma_rsp_ready    (rdma_rsp_ready[MAP_SEED]),
      .look_bkt_rdma_req_valid(rdma_req_valid[MAP_BKT]),
      .look_bkt_rdma_req_addr (rdma_req_addr[64*MAP_BKT+:64]),
      .look_bkt_rdma_req_len  (rdma_req_len[20*MAP_BKT+:20]),
      .look_bkt_rdma_rsp_ready(rdma_rsp_ready[MAP_BKT]),
      .look_pos_rdma_req_valid(rdma_req_valid[MAP_POS]),
      .look_pos_rdma_req_addr (rdma_req_addr[64*MAP_POS+:64]),
      .look_pos_rdma_req_len  (rdma_req_len[20*MAP_POS+:20]),
      .look_pos_rdma_rsp_ready(rdma_rsp_ready[MAP_POS]),
      .rdma_req_ready         (rdma_req_ready[MAP_POS:MAP_HDR]),
      .rdma_rsp_valid         (rdma_rsp_valid[MAP_POS:MAP_HDR]),
      .rdma_rsp_data          (rdma_rsp_data),
      .rdma_rsp_bytes         (rdma_rsp_bytes),
      .rdma_rsp_last          (rdma_rsp_last),
      .rdma_rsp_error         (rdma_rsp_error),
      .map_ext_valid          (map_ext_valid),
      .disp_ext_ready         (disp_ext_ready),
      .map_ext_tag            (map_ext_tag),
      .map_ext_cigar          (map_ext_cigar),
      .map_ext_slot           (map_ext_slot),
      .map_ext_copy           (map_ext_copy),
      .map_ext_qaddr          (map_ext_qaddr),
      .map_ext_qoff           (map_ext_qoff),
      .map_ext_qenc           (map_ext_qenc),
      .map_ext_qrc            (map_ext_qrc),
      .map_ext_qlen           (map_ext_qlen),
      .map_ext_taddr          (map_ext_taddr),
      .map_ext_toff           (map_ext_toff),
      .map_ext_tenc           (map_ext_tenc),
      .map_ext_tlen           (map_ext_tlen),
      .map_ext_raddr          (map_ext_raddr),
      .map_ext_rsize          (map_ext_rsize),
      .wr_ext_done_valid      (wr_ext_done_valid),
      .wr_ext_done_tag        (wr_ext_done_tag),
      .wr_ext_done_status     (wr_ext_done_status),
      .wr_ext_done_score      (wr_ext_done_score),
      .wr_rec_rd_tag          (wr_rec_rd_tag),
      .map_rec_addr           (map_rec_addr),
      .map_rec_data           (map_rec_data),
      .map_cpl_valid          (map_cpl_valid),
      .wr_map_cpl_ready       (wr_map_cpl_ready),
      .map_cpl_tag            (map_cpl_tag),
      .map_cpl_status         (map_cpl_status),
      .map_cpl_score          (map_cpl_score),
      .map_cpl_minimizers     (map_cpl_minimizers),
      .map_cpl_anchors        (map_cpl_anchors),
      .map_cpl_chains         (map_cpl_chains),
      .map_cpl_flags          (map_cpl_flags),
      .map_busy               (map_busy)
  );

  genvar engine;
  generate
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_engine
      cln_engine #(
          .NUM_CELLS(NUM_CELLS)
      ) u_engine (
          .clk               (clk),
          .rst_n             (top_rst_n),
          .disp_job_valid    (disp_job_valid[engine]),
          .eng_job_ready     (eng_job_ready[engine]),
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
          .disp_park         (disp_park[engine]),
          .disp_tag_kill     (disp_tag_kill),
          .eng_handback_valid(eng_handback_valid[engine]),
          .eng_handback_tag  (eng_handback_tag[5*engine+:5]),
          .eng_busy          (eng_busy[engine]),
          .eng_tag_reads     (eng_tag_reads[32*engine+:32]),
          .eng_cells         (eng_cells[7*engine+:7]),
          .eng_tbl_req_valid (eng_tbl_req_valid[engine]),
          .prof_tbl_req_ready(prof_tbl_req_ready[engine]),
          .eng_tbl_req_slot  (eng_tbl_req_slot[3*engine+:3]),
          .eng_tbl_req_copy  (eng_tbl_req_copy[engine]),
          .eng_tbl_req_row   (eng_tbl_req_row[6*engine+:6]),
          .prof_tbl_rsp_valid(prof_tbl_rsp_valid[engine]),
          .prof_tbl_rsp_data (prof_tbl_rsp_data),
          .eng_rdma_req_valid(rdma_req_valid[LANE0+engine]),
          .rdma_req_ready    (rdma_req_ready[LANE0+engine]),
          .eng_rdma_req_addr (rdma_req_addr[64*(LANE0+engine)+:64]),
          .eng_rdma_req_len  (rdma_req_len[20*(LANE0+engine)+:20]),
          .rdma_rsp_valid    (rdma_rsp_valid[LANE0+engine]),
          .eng_rdma_rsp_ready(rdma_rsp_ready[LANE0+engine]),
          .rdma_rsp_data     (rdma_rsp_data),
          .rdma_rsp_bytes    (rdma_rsp_bytes),
          .rdma_rsp_last     (rdma_rsp_last),
          .rdma_rsp_error    (rdma_rsp_error),
          .eng_res_valid     (eng_res_valid[engine]),
          .wr_res_ready      (wr_res_ready[engine]),
          .eng_res_tag       (eng_res_tag[5*engine+:5]),
          .eng_res_status    (eng_res_status[8*engine+:8]),
          .eng_res_flags     (eng_res_flags[8*engine+:8]),
          .eng_res_score     (eng_res_score[32*engine+:32]),
          .eng_res_qstart    (eng_res_qstart[16*engine+:16]),
          .eng_res_qend      (eng_res_qend[16*engine+:16]),
          .eng_res_tstart    (eng_res_tstart[16*engine+:16]),
          .eng_res_tend      (eng_res_tend[16*engine+:16]),
          .eng_res_words     (eng_res_words[32*engine+:32]),
          .eng_cig_valid     (eng_cig_valid[engine]),
          .wr_cig_ready      (wr_cig_ready[engine]),
          .eng_cig_tag       (eng_cig_tag[5*engine+:5]),
          .eng_cig_first     (eng_cig_first[engine]),
          .eng_cig_word      (eng_cig_word[32*engine+:32])
      );
    end
  endgenerate

endmodule
