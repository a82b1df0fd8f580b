module cln_disp_bind #(
    parameter NUM_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    // descriptor responses
    input  wire         rdma_rsp_valid,
    output wire         disp_rdma_rsp_ready,
    input  wire [255:0] rdma_rsp_data,
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,
    output wire         disp_rsp_done,
    input  wire [  2:0] disp_meta_queue,
    input  wire [ 15:0] disp_meta_sqidx,
    input  wire [  4:0] disp_meta_tag,

    // fetches and their room
    input  wire disp_decide,
    output reg  disp_fetch_room_q,

    // dropped map descriptors
    input  wire [7:0] disp_q_held,
    input  wire [3:0] disp_map_count_q,
    output wire       disp_drop,

    // engines
    input  wire [NUM_ENGINES-1:0] regs_eng_park,
    output wire [NUM_ENGINES-1:0] disp_job_valid,
    input  wire [NUM_ENGINES-1:0] eng_job_ready,
    output wire [            4:0] disp_job_tag,
    output wire [            1:0] disp_job_mode,
    output wire                   disp_job_protein,
    output wire                   disp_job_cigar,
    output wire                   disp_job_qrc,
    output wire                   disp_job_qenc,
    output wire                   disp_job_tenc,
    output wire [            1:0] disp_job_qoff,
    output wire [            1:0] disp_job_toff,
    output wire [           63:0] disp_job_qaddr,
    output wire [           63:0] disp_job_taddr,
    output wire [           15:0] disp_job_qlen,
    output wire [           15:0] disp_job_tlen,
    output wire [            2:0] disp_job_slot,
    output wire                   disp_job_copy,

    // profile pins
    input  wire [127:0] prof_slot_gen,
    input  wire [  7:0] prof_slot_copy,
    output wire         disp_pin_valid,
    output wire [  2:0] disp_pin_slot,
    output wire [  4:0] disp_pin_tag,

    // map jobs
    output wire        disp_map_valid,
    input  wire        map_ready,
    output wire        disp_map_go,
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

    // extension jobs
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
    input  wire [31:0] map_ext_rsize,

    // tag state
    input  wire [31:0] disp_tag_abort_q,
    input  wire [31:0] disp_tag_squash_q,
    output wire        disp_new_bind,
    output wire [ 4:0] disp_head_tag,
    output wire [ 2:0] disp_head_slot,

    // hand-backs
    input  wire [31:0] disp_tag_back_q,
    input  wire [ 4:0] disp_back_tag,
    output wire        disp_ret_load,
    output wire        disp_stop_take,
    output wire [ 4:0] disp_stop_tag,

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
    output wire [31:0] disp_tag_rsize
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_TAGS = CLN_NUM_TAGS;
  localparam TAG_W = CLN_TAG_W;
  localparam ENGINE_W = 2;
  localparam JOB_DEPTH = 2;
  localparam BAD_DEPTH = 2;

  // descriptor fields of the second beat
  localparam HI_QLEN_LSB = CLN_DESC_QLEN_LSB - 256;
  localparam HI_TLEN_LSB = CLN_DESC_TLEN_LSB - 256;
  localparam HI_RSIZE_LSB = CLN_DESC_RSIZE_LSB - 256;
  localparam HI_CTRL_LSB = CLN_DESC_CTRL_LSB - 256;
  localparam CTRL_W = 20;

  // job record
  localparam JOB_TAG_LSB = 0;
  localparam JOB_QUEUE_LSB = JOB_TAG_LSB + TAG_W;
  localparam JOB_SQIDX_LSB = JOB_QUEUE_LSB + CLN_QUEUE_W;
  localparam JOB_CTRL_LSB = JOB_SQIDX_LSB + CLN_RING_IDX_W;
  localparam JOB_QLEN_LSB = JOB_CTRL_LSB + CTRL_W;
  localparam JOB_TLEN_LSB = JOB_QLEN_LSB + CLN_LEN_W;
  localparam JOB_RSIZE_LSB = JOB_TLEN_LSB + CLN_LEN_W;
  localparam JOB_COOKIE_LSB = JOB_RSIZE_LSB + 32;
  localparam JOB_QADDR_LSB = JOB_COOKIE_LSB + 64;
  localparam JOB_TADDR_LSB = JOB_QADDR_LSB + 64;
  localparam JOB_RADDR_LSB = JOB_TADDR_LSB + 64;
  localparam JOB_W = JOB_RADDR_LSB + 64;

  // job table entry, the job as first bound with the copy and generation it pinned
  localparam JT_W = JOB_W + 1 + CLN_GEN_W;

  // tag table entry, the job's own fields
  localparam TT_COOKIE_LSB = 0;
  localparam TT_QUEUE_LSB = TT_COOKIE_LSB + 64;
  localparam TT_SQIDX_LSB = TT_QUEUE_LSB + CLN_QUEUE_W;
  localparam TT_SLOT_LSB = TT_SQIDX_LSB + CLN_RING_IDX_W;
  localparam TT_GEN_LSB = TT_SLOT_LSB + CLN_SLOT_W;
  localparam TT_W = TT_GEN_LSB + CLN_GEN_W;

  // tag table entry, the fields that every binding rewrites
  localparam TB_ENGINE_LSB = 0;
  localparam TB_RADDR_LSB = TB_ENGINE_LSB + ENGINE_W;
  localparam TB_RSIZE_LSB = TB_RADDR_LSB + 64;
  localparam TB_W = TB_RSIZE_LSB + 32;

  // extension control word, a local job of DNA
  localparam [1:0] MODE_LOCAL = 2'd2;

  // fifo status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] disp_job_count;
  wire [1:0] disp_bad_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // descriptor responses
  wire disp_rsp_take = rdma_rsp_valid && disp_rdma_rsp_ready;
  assign disp_rsp_done = disp_rsp_take && rdma_rsp_last;
  wire             disp_rsp_done_ok;

  // descriptor beats
  reg              disp_rsp_beat_q;
  reg              disp_rsp_err_q;
  reg  [    255:0] disp_desc_lo_q;
  reg  [    127:0] disp_desc_hi_q;
  reg              disp_chk_valid_q;
  reg              disp_chk_err_q;
  reg  [      2:0] disp_chk_queue_q;
  reg  [     15:0] disp_chk_sqidx_q;
  reg  [TAG_W-1:0] disp_chk_tag_q;
  wire             disp_chk_push;

  reg              disp_chk_free_q;

  assign disp_rdma_rsp_ready = disp_chk_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_rsp_beat_q  <= 1'b0;
      disp_rsp_err_q   <= 1'b0;
      disp_chk_valid_q <= 1'b0;
      disp_chk_err_q   <= 1'b0;
      disp_chk_free_q  <= 1'b0;
    end else begin
      disp_chk_free_q <= !disp_rsp_done && (!disp_chk_valid_q || disp_chk_push);
      if (disp_rsp_take) begin
        disp_rsp_beat_q <= !rdma_rsp_last;
        disp_rsp_err_q  <= rdma_rsp_error;
      end
      if (disp_rsp_done_ok) begin
        disp_chk_valid_q <= 1'b1;
        disp_chk_err_q   <= rdma_rsp_error || (disp_rsp_beat_q && disp_rsp_err_q);
      end else if (disp_chk_push) begin
        disp_chk_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (disp_rsp_take && !disp_rsp_beat_q) begin
      disp_desc_lo_q <= rdma_rsp_data;
    end
    if (disp_rsp_take && disp_rsp_beat_q) begin
      disp_desc_hi_q <= rdma_rsp_data[127:0];
    end
    if (disp_rsp_done) begin
      {disp_chk_queue_q, disp_chk_sqidx_q, disp_chk_tag_q} <= {
        disp_meta_queue, disp_meta_sqidx, disp_meta_tag
      };
    end
  end

  // descriptor checks
  wire [31:0] disp_chk_qlen = disp_desc_hi_q[HI_QLEN_LSB+:32];
  wire [31:0] disp_chk_tlen = disp_desc_hi_q[HI_TLEN_LSB+:32];
  wire [31:0] disp_chk_rsize = disp_desc_hi_q[HI_RSIZE_LSB+:32];
  wire [31:0] disp_chk_ctrl = disp_desc_hi_q[HI_CTRL_LSB+:32];
  wire [1:0] disp_chk_raddr = disp_desc_lo_q[CLN_DESC_RADDR_LSB+:2];
  wire [1:0] disp_chk_mode = disp_chk_ctrl[CLN_CTRL_MODE_LSB+:2];
  wire disp_chk_protein = disp_chk_ctrl[CLN_CTRL_PROTEIN];
  wire disp_chk_cigar = disp_chk_ctrl[CLN_CTRL_CIGAR];
  wire [2:0] disp_chk_slot = disp_chk_ctrl[CLN_CTRL_SLOT_LSB+:3];
  wire [4:0] disp_chk_raddr_line = disp_desc_lo_q[CLN_DESC_RADDR_LSB+:5];
  wire disp_chk_map = disp_chk_mode == CLN_MODE_MAP;
  wire disp_bad_mode = disp_chk_protein && (disp_chk_ctrl[CLN_CTRL_QRC] || disp_chk_map);
  wire disp_bad_qlen = disp_chk_qlen == 32'd0 || disp_chk_qlen > CLN_MAX_LEN;
  wire disp_bad_tlen = !disp_chk_map && (disp_chk_tlen == 32'd0 || disp_chk_tlen > CLN_MAX_LEN);
  wire disp_bad_profile = prof_slot_gen[16*disp_chk_slot+:16] == 16'd0;
  wire disp_bad_buffer = disp_chk_map ?
      disp_chk_raddr_line != 5'd0 || disp_chk_rsize < CLN_MAP_REC_BYTES :
      disp_chk_cigar && (disp_chk_raddr != 2'd0 || disp_chk_rsize < 32'd4);
  wire disp_no_traceback = disp_chk_cigar && CLN_HAS_TRACEBACK == 0;
  wire disp_no_protein = disp_chk_protein && CLN_HAS_PROTEIN == 0;
  reg [7:0] disp_chk_status;

  always @* begin
    if (disp_chk_err_q) begin
      disp_chk_status = CLN_ST_DESC_READ_ERR;
    end else if (disp_bad_mode) begin
      disp_chk_status = CLN_ST_BAD_MODE;
    end else if (disp_bad_qlen || disp_bad_tlen) begin
      disp_chk_status = CLN_ST_BAD_LENGTH;
    end else if (disp_bad_profile) begin
      disp_chk_status = CLN_ST_BAD_PROFILE;
    end else if (disp_bad_buffer) begin
      disp_chk_status = CLN_ST_BAD_BUFFER;
    end else if (disp_no_traceback || disp_no_protein) begin
      disp_chk_status = CLN_ST_UNSUPPORTED;
    end else begin
      disp_chk_status = CLN_ST_OK;
    end
  end

  wire disp_chk_bad = disp_chk_status != CLN_ST_OK;

  // a map descriptor is dropped while every map tag is held, counting the one in the check register,
  // and so is every later descriptor of its queue until the queue is fetched again
  localparam [4:0] MAP_JOBS = CLN_MAP_JOBS;
  localparam HI_MODE_LSB = HI_CTRL_LSB + CLN_CTRL_MODE_LSB;
  wire disp_rsp_error = rdma_rsp_error || (disp_rsp_beat_q && disp_rsp_err_q);
  wire disp_rsp_map = !disp_rsp_error && rdma_rsp_data[HI_MODE_LSB+:2] == CLN_MODE_MAP;
  wire [4:0] disp_map_held = {1'b0, disp_map_count_q} + {4'd0, disp_chk_valid_q && disp_chk_map};
  assign disp_drop = disp_rsp_done && (disp_q_held[disp_meta_queue] || (disp_rsp_map && disp_map_held >= MAP_JOBS));
  assign disp_rsp_done_ok = disp_rsp_done && !disp_drop;
  wire [JOB_W-1:0] disp_chk_job = {
    disp_desc_lo_q[CLN_DESC_RADDR_LSB+:64],
    disp_desc_lo_q[CLN_DESC_TADDR_LSB+:64],
    disp_desc_lo_q[CLN_DESC_QADDR_LSB+:64],
    disp_desc_lo_q[CLN_DESC_COOKIE_LSB+:64],
    disp_chk_rsize,
    disp_chk_tlen[15:0],
    disp_chk_qlen[15:0],
    disp_chk_ctrl[CTRL_W-1:0],
    disp_chk_sqidx_q,
    disp_chk_queue_q,
    disp_chk_tag_q
  };

  // good jobs wait for an engine in the job queue
  wire disp_good_in_ready;
  wire disp_fifo_valid;
  wire [JOB_W-1:0] disp_fifo_job;
  wire disp_fifo_pop;
  wire disp_head_valid;
  wire [JOB_W-1:0] disp_head;
  wire disp_head_pop;
  wire disp_tt_job;
  wire disp_good_push = disp_chk_valid_q && !disp_chk_bad && !disp_chk_map && disp_good_in_ready;

  cln_fifo #(
      .DATA_W(JOB_W),
      .DEPTH (JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_chk_valid_q && !disp_chk_bad && !disp_chk_map),
      .in_ready (disp_good_in_ready),
      .in_data  (disp_chk_job),
      .out_valid(disp_fifo_valid),
      .out_ready(disp_fifo_pop),
      .out_data (disp_fifo_job),
      .count    (disp_job_count)
  );

  // failed descriptors complete without waiting for the good jobs ahead of them, and their tag
  // table entry is written on the way in because the port is free in most cycles
  wire disp_bad_in_ready;
  wire disp_bad_valid;
  wire [TAG_W+7:0] disp_bad;
  wire disp_bad_push = disp_chk_valid_q && disp_chk_bad && disp_bad_in_ready && !disp_tt_job;
  wire disp_bad_pop;

  cln_fifo #(
      .DATA_W(TAG_W + 8),
      .DEPTH (BAD_DEPTH)
  ) u_bad_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_bad_push),
      .in_ready (disp_bad_in_ready),
      .in_data  ({disp_chk_status, disp_chk_tag_q}),
      .out_valid(disp_bad_valid),
      .out_ready(disp_bad_pop),
      .out_data (disp_bad),
      .count    (disp_bad_count)
  );

  // map jobs pin their slot and go to the map stage, the tag table port permitting
  assign disp_map_valid = disp_chk_valid_q && !disp_chk_bad && disp_chk_map && !disp_tt_job;
  assign disp_map_go = disp_map_valid && map_ready;
  assign disp_map_tag = disp_chk_tag_q;
  assign disp_map_qaddr = disp_desc_lo_q[CLN_DESC_QADDR_LSB+:64];
  assign disp_map_qlen = disp_chk_qlen[15:0];
  assign disp_map_qenc = disp_chk_ctrl[CLN_CTRL_QENC];
  assign disp_map_qoff = disp_chk_ctrl[CLN_CTRL_QOFF_LSB+:2];
  assign disp_map_taddr = disp_desc_lo_q[CLN_DESC_TADDR_LSB+:64];
  assign disp_map_raddr = disp_desc_lo_q[CLN_DESC_RADDR_LSB+:64];
  assign disp_map_rsize = disp_chk_rsize;
  assign disp_map_cigar = disp_chk_cigar;
  assign disp_map_slot = disp_chk_slot;
  assign disp_map_copy = prof_slot_copy[disp_chk_slot];

  assign disp_chk_push = disp_good_push || disp_bad_push || disp_map_go;

  // job table read port, shared by handed-back jobs and jobs that wait unbound
  reg disp_ret_valid_q;
  reg disp_wait_valid_q;
  wire [JT_W-1:0] disp_ret_entry;
  wire [JOB_W-1:0] disp_ret_job = disp_ret_entry[JOB_W-1:0];
  wire disp_ret_copy = disp_ret_entry[JOB_W];
  wire [CLN_GEN_W-1:0] disp_ret_gen = disp_ret_entry[JOB_W+1+:CLN_GEN_W];
  wire [TAG_W-1:0] disp_ret_tag = disp_ret_job[JOB_TAG_LSB+:TAG_W];

  // waiting places
  reg [NUM_TAGS-1:0] disp_tag_wait_q;
  reg [NUM_TAGS*NUM_TAGS-1:0] disp_wait_older_q;
  wire [NUM_TAGS-1:0] disp_tag_stop = disp_tag_abort_q | disp_tag_squash_q;
  wire [NUM_TAGS-1:0] disp_wait_live = disp_tag_wait_q & ~disp_tag_stop;
  wire [NUM_TAGS-1:0] disp_back_live = disp_tag_back_q & ~disp_tag_stop;
  wire disp_wait_any = |disp_wait_live;
  wire disp_back_any = |disp_back_live;

  // oldest waiting job of a live queue
  reg [NUM_TAGS-1:0] disp_wait_oldest;
  reg [TAG_W-1:0] disp_wait_tag;

  integer entry;
  always @* begin
    disp_wait_tag = {TAG_W{1'b0}};
    for (entry = NUM_TAGS - 1; entry >= 0; entry = entry - 1) begin
      disp_wait_oldest[entry] = disp_wait_live[entry] &&
          (disp_wait_older_q[NUM_TAGS*entry+:NUM_TAGS] & disp_wait_live) == {NUM_TAGS{1'b0}};
      if (disp_wait_oldest[entry]) begin
        disp_wait_tag = entry[TAG_W-1:0];
      end
    end
  end

  // the head is the oldest waiting job once it is read out, and the job queue's own head only while
  // no job waits in the job table
  wire disp_fifo_first = !disp_wait_valid_q && !disp_wait_any;
  assign disp_head_valid = disp_wait_valid_q || (disp_fifo_valid && disp_fifo_first);
  assign disp_head = disp_wait_valid_q ? disp_ret_job : disp_fifo_job;

  // binding, a handed-back job goes ahead of the queued ones and is not pinned again
  assign disp_head_tag = disp_head[JOB_TAG_LSB+:TAG_W];
  assign disp_head_slot = disp_head[JOB_CTRL_LSB+CLN_CTRL_SLOT_LSB+:3];
  wire disp_head_abort = disp_tag_stop[disp_head_tag];
  wire disp_head_cpl = disp_head_valid && disp_head_abort;
  wire disp_head_cpl_offered;
  wire disp_head_cpl_take;
  wire [NUM_ENGINES-1:0] disp_eng_free = eng_job_ready & ~regs_eng_park;
  wire [NUM_ENGINES-1:0] disp_eng_pick = disp_eng_free & (~disp_eng_free + 1'b1);
  // a handed-back job of an aborted or reset queue completes here instead of being bound again
  wire disp_ret_cpl = disp_ret_valid_q && disp_tag_stop[disp_ret_tag];
  wire disp_ret_cpl_take;
  wire disp_ret_bind = disp_ret_valid_q && !disp_ret_cpl && |disp_eng_free && !disp_head_cpl_offered;

  // the map stage withdraws the offer of an aborted or reset extension, which is never bound
  wire disp_ext_kill = disp_tag_stop[map_ext_tag];
  assign disp_ext_ready = !disp_ext_kill && !disp_ret_valid_q && |disp_eng_free && !disp_head_cpl_offered;
  wire disp_ext_bind = map_ext_valid && disp_ext_ready;
  assign disp_new_bind = disp_head_valid && !disp_head_cpl && |disp_eng_free && !disp_ret_valid_q &&
      !map_ext_valid;
  wire disp_bind = disp_ret_bind || disp_ext_bind || disp_new_bind;

  // a job queue head that cannot be bound moves to the job table when the table ports are free, so
  // the job queue, the check register and the read DMA behind them never wait for an engine
  wire [TAG_W-1:0] disp_fifo_tag = disp_fifo_job[JOB_TAG_LSB+:TAG_W];
  wire disp_fifo_stop = disp_tag_stop[disp_fifo_tag];
  wire disp_divert = disp_fifo_valid && !disp_head_pop && !disp_ret_bind && !disp_ext_bind &&
      (!disp_fifo_first || (disp_job_count == 2'd2 && !disp_fifo_stop));
  assign disp_fifo_pop = (disp_head_pop && !disp_wait_valid_q) || disp_divert;

  // extension job record, without cookie or ring position, which stay in the map job's tag table entry
  wire [CTRL_W-1:0] disp_ext_ctrl = {
    map_ext_toff,
    map_ext_qoff,
    6'd0,
    map_ext_tenc,
    map_ext_qenc,
    map_ext_qrc,
    map_ext_slot,
    map_ext_cigar,
    1'b0,
    MODE_LOCAL
  };
  wire [JOB_W-1:0] disp_ext_job = {
    map_ext_raddr,
    map_ext_taddr,
    map_ext_qaddr,
    64'd0,
    map_ext_rsize,
    map_ext_tlen,
    map_ext_qlen,
    disp_ext_ctrl,
    {CLN_RING_IDX_W{1'b0}},
    {CLN_QUEUE_W{1'b0}},
    map_ext_tag
  };

  /* verilator lint_off UNUSEDSIGNAL */
  // the result buffer, cookie and ring index go to the tag table only
  wire [JOB_W-1:0] disp_bind_job = disp_ret_valid_q ? disp_ret_job : map_ext_valid ? disp_ext_job : disp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTRL_W-1:0] disp_bind_ctrl = disp_bind_job[JOB_CTRL_LSB+:CTRL_W];
  wire [2:0] disp_bind_slot = disp_bind_ctrl[CLN_CTRL_SLOT_LSB+:3];
  wire [CLN_GEN_W-1:0] disp_bind_gen = disp_ret_valid_q ? disp_ret_gen : prof_slot_gen[16*disp_head_slot+:16];
  reg [ENGINE_W-1:0] disp_bind_engine;

  integer engine;
  always @* begin
    disp_bind_engine = {ENGINE_W{1'b0}};
    for (engine = NUM_ENGINES - 1; engine >= 0; engine = engine - 1) begin
      if (disp_eng_free[engine]) begin
        disp_bind_engine = engine[ENGINE_W-1:0];
      end
    end
  end

  assign disp_job_valid = disp_bind ? disp_eng_pick : {NUM_ENGINES{1'b0}};
  assign disp_job_tag = disp_bind_job[JOB_TAG_LSB+:TAG_W];
  assign disp_job_mode = disp_bind_ctrl[CLN_CTRL_MODE_LSB+:2];
  assign disp_job_protein = disp_bind_ctrl[CLN_CTRL_PROTEIN];
  assign disp_job_cigar = disp_bind_ctrl[CLN_CTRL_CIGAR];
  assign disp_job_qrc = disp_bind_ctrl[CLN_CTRL_QRC];
  assign disp_job_qenc = disp_bind_ctrl[CLN_CTRL_QENC];
  assign disp_job_tenc = disp_bind_ctrl[CLN_CTRL_TENC];
  assign disp_job_qoff = disp_bind_ctrl[CLN_CTRL_QOFF_LSB+:2];
  assign disp_job_toff = disp_bind_ctrl[CLN_CTRL_TOFF_LSB+:2];
  assign disp_job_qaddr = disp_bind_job[JOB_QADDR_LSB+:64];
  assign disp_job_taddr = disp_bind_job[JOB_TADDR_LSB+:64];
  assign disp_job_qlen = disp_bind_job[JOB_QLEN_LSB+:CLN_LEN_W];
  assign disp_job_tlen = disp_bind_job[JOB_TLEN_LSB+:CLN_LEN_W];
  assign disp_job_slot = disp_bind_slot;
  assign disp_job_copy = disp_ret_valid_q ? disp_ret_copy : map_ext_valid ? map_ext_copy :
      prof_slot_copy[disp_head_slot];

  assign disp_pin_valid = disp_new_bind || disp_map_go;
  assign disp_pin_slot = disp_map_go ? disp_chk_slot : disp_head_slot;
  assign disp_pin_tag = disp_map_go ? disp_chk_tag_q : disp_head_tag;

  // job table reads, a handed-back job first, and a waiting job gives way to a handed-back one while
  // it cannot be bound
  wire disp_wait_evict = disp_wait_valid_q && disp_back_any && !disp_head_pop && !disp_head_abort;
  wire disp_wait_leave = disp_wait_valid_q && (disp_head_pop || disp_wait_evict);
  wire disp_read_free = (!disp_ret_valid_q && !disp_wait_valid_q) || disp_ret_bind || disp_ret_cpl_take ||
      disp_wait_leave;
  assign disp_ret_load = disp_back_any && disp_read_free;
  wire disp_wait_load = !disp_back_any && |disp_wait_oldest && disp_read_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_ret_valid_q  <= 1'b0;
      disp_wait_valid_q <= 1'b0;
    end else begin
      if (disp_ret_load) begin
        disp_ret_valid_q <= 1'b1;
      end else if (disp_ret_bind || disp_ret_cpl_take) begin
        disp_ret_valid_q <= 1'b0;
      end
      if (disp_wait_load) begin
        disp_wait_valid_q <= 1'b1;
      end else if (disp_wait_leave) begin
        disp_wait_valid_q <= 1'b0;
      end
    end
  end

  // jobs of stopped queues complete from their marks, which stay set until the completion is taken
  reg disp_stop_valid_q;
  reg [TAG_W-1:0] disp_stop_tag_q;
  wire [NUM_TAGS-1:0] disp_stop_held = {{(NUM_TAGS - 1) {1'b0}}, disp_stop_valid_q} << disp_stop_tag_q;
  wire [NUM_TAGS-1:0] disp_stop_marks = (disp_tag_back_q | disp_tag_wait_q) & disp_tag_stop & ~disp_stop_held;
  reg [TAG_W-1:0] disp_stop_next;

  integer stop;
  always @* begin
    disp_stop_next = {TAG_W{1'b0}};
    for (stop = NUM_TAGS - 1; stop >= 0; stop = stop - 1) begin
      if (disp_stop_marks[stop]) begin
        disp_stop_next = stop[TAG_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_stop_valid_q <= 1'b0;
      disp_stop_tag_q   <= {TAG_W{1'b0}};
    end else if (!disp_stop_valid_q || disp_stop_take) begin
      disp_stop_valid_q <= |disp_stop_marks;
      disp_stop_tag_q   <= disp_stop_next;
    end
  end

  assign disp_stop_tag = disp_stop_tag_q;

  // a fetch is made only while fewer than WAIT_JOBS jobs are fetched and not yet bound or ended, the
  // limit that the order queue, check register and job queue once set by stalling
  localparam [4:0] WAIT_JOBS = 5'd19;
  reg [4:0] disp_wait_count_q;
  wire disp_stop_fresh = disp_stop_take && disp_tag_wait_q[disp_stop_tag_q];
  wire [4:0] disp_wait_ends = {4'd0, disp_new_bind || disp_map_go || disp_bad_push || disp_head_cpl_take} +
      {4'd0, disp_drop} + {4'd0, disp_stop_fresh};
  wire [4:0] disp_wait_count = disp_wait_count_q + {4'd0, disp_decide} - disp_wait_ends;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_wait_count_q <= 5'd0;
      disp_fetch_room_q <= 1'b1;
    end else begin
      disp_wait_count_q <= disp_wait_count;
      disp_fetch_room_q <= disp_wait_count < WAIT_JOBS;
    end
  end

  // wait marks, and for each waiting tag the tags that were already waiting when it arrived
  wire [NUM_TAGS-1:0] disp_wait_held = disp_tag_wait_q |
      ({{(NUM_TAGS - 1) {1'b0}}, disp_wait_valid_q} << disp_ret_tag);

  integer tag;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_tag_wait_q <= {NUM_TAGS{1'b0}};
    end else begin
      for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
        if ((disp_divert && disp_fifo_tag == tag[TAG_W-1:0]) ||
            (disp_wait_evict && disp_ret_tag == tag[TAG_W-1:0])) begin
          disp_tag_wait_q[tag] <= 1'b1;
        end else if ((disp_wait_load && disp_wait_tag == tag[TAG_W-1:0]) ||
                     (disp_stop_take && disp_stop_tag_q == tag[TAG_W-1:0])) begin
          disp_tag_wait_q[tag] <= 1'b0;
        end
      end
    end
  end

  wire [NUM_TAGS-1:0] disp_fifo_bit = {{(NUM_TAGS - 1) {1'b0}}, 1'b1} << disp_fifo_tag;

  integer older;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_wait_older_q <= {NUM_TAGS * NUM_TAGS{1'b0}};
    end else if (disp_divert) begin
      for (older = 0; older < NUM_TAGS; older = older + 1) begin
        if (disp_fifo_bit[older]) begin
          disp_wait_older_q[NUM_TAGS*older+:NUM_TAGS] <= disp_wait_held;
        end else begin
          disp_wait_older_q[NUM_TAGS*older+:NUM_TAGS] <=
              disp_wait_older_q[NUM_TAGS*older+:NUM_TAGS] & ~disp_fifo_bit;
        end
      end
    end
  end

  cln_ram_1r1w #(
      .DATA_W(JT_W),
      .DEPTH (NUM_TAGS),
      .ADDR_W(TAG_W)
  ) u_job_table (
      .clk(clk),
      .wr_en(disp_new_bind || disp_ext_bind || disp_divert),
      .wr_addr(disp_ext_bind ? map_ext_tag : disp_new_bind ? disp_head_tag : disp_fifo_tag),
      .wr_data(disp_ext_bind ? {{CLN_GEN_W{1'b0}}, map_ext_copy, disp_ext_job} :
               disp_new_bind ? {prof_slot_gen[16*disp_head_slot+:16], prof_slot_copy[disp_head_slot], disp_head} :
                               {{CLN_GEN_W{1'b0}}, 1'b0, disp_fifo_job}),
      .rd_en(disp_ret_load || disp_wait_load),
      .rd_addr(disp_ret_load ? disp_back_tag : disp_wait_tag),
      .rd_data(disp_ret_entry)
  );

  // completions without an engine, the source is held while wr_cpl_ready is low
  reg  disp_cpl_hold_q;
  reg  disp_cpl_from_bad_q;
  reg  disp_cpl_from_ret_q;
  reg  disp_cpl_from_stop_q;
  wire disp_cpl_from_bad = disp_cpl_hold_q ? disp_cpl_from_bad_q : disp_bad_valid;
  wire disp_cpl_from_ret = disp_cpl_hold_q ? disp_cpl_from_ret_q : disp_ret_cpl;
  wire disp_cpl_from_stop = disp_cpl_hold_q ? disp_cpl_from_stop_q : disp_stop_valid_q;
  wire disp_cpl_from_head = !disp_cpl_from_bad && !disp_cpl_from_ret && !disp_cpl_from_stop;
  wire disp_cpl_take = disp_cpl_valid && wr_cpl_ready;

  assign disp_cpl_valid = disp_cpl_from_bad ? disp_bad_valid : disp_cpl_from_ret ? disp_ret_cpl :
      disp_cpl_from_stop ? disp_stop_valid_q : disp_head_cpl;
  assign disp_cpl_tag = disp_cpl_from_bad ? disp_bad[0+:TAG_W] : disp_cpl_from_ret ? disp_ret_tag :
      disp_cpl_from_stop ? disp_stop_tag_q : disp_head_tag;
  assign disp_cpl_status = disp_cpl_from_bad ? disp_bad[TAG_W+:8] : CLN_ST_ABORTED;
  assign disp_bad_pop = disp_cpl_take && disp_cpl_from_bad;
  assign disp_ret_cpl_take = disp_cpl_take && !disp_cpl_from_bad && disp_cpl_from_ret;
  assign disp_stop_take = disp_cpl_take && !disp_cpl_from_bad && !disp_cpl_from_ret && disp_cpl_from_stop;
  // a rebinding waits for an offered completion, which takes the tag table port when accepted
  assign disp_head_cpl_offered = disp_head_cpl && disp_cpl_from_head;
  assign disp_head_cpl_take = disp_cpl_take && disp_cpl_from_head;
  assign disp_head_pop = disp_new_bind || disp_head_cpl_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_cpl_hold_q <= 1'b0;
      disp_cpl_from_bad_q <= 1'b0;
      disp_cpl_from_ret_q <= 1'b0;
      disp_cpl_from_stop_q <= 1'b0;
    end else begin
      disp_cpl_hold_q <= disp_cpl_valid && !wr_cpl_ready;
      disp_cpl_from_bad_q <= disp_cpl_from_bad;
      disp_cpl_from_ret_q <= disp_cpl_from_ret;
      disp_cpl_from_stop_q <= disp_cpl_from_stop;
    end
  end

  // tag table, the job's own fields written when a host job is first bound, moves to the job table or
  // leaves without an engine, a failed descriptor arrives or a map job goes to the stage, and the engine
  // and result buffer rewritten by every binding, so an extension's binding leaves its map job's fields
  // in place
  assign disp_tt_job = disp_head_pop || disp_ret_bind || disp_ext_bind || disp_divert;
  wire disp_tt_chk = disp_bad_push || disp_map_go;
  wire disp_tt_own = disp_head_pop || disp_divert;
  /* verilator lint_off UNUSEDSIGNAL */
  // the sequence fields go to the engine only
  wire [JOB_W-1:0] disp_own_rec = disp_head_pop ? disp_head : disp_fifo_job;
  wire [JOB_W-1:0] disp_tt_job_rec = disp_ret_bind ? disp_ret_job : disp_ext_bind ? disp_ext_job : disp_own_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TT_W-1:0] disp_tt_wr_data = disp_tt_own ? {
    disp_new_bind ? disp_bind_gen : 16'd0,
    disp_own_rec[JOB_CTRL_LSB+CLN_CTRL_SLOT_LSB+:3],
    disp_own_rec[JOB_SQIDX_LSB+:CLN_RING_IDX_W],
    disp_own_rec[JOB_QUEUE_LSB+:CLN_QUEUE_W],
    disp_own_rec[JOB_COOKIE_LSB+:64]
  } : {
    disp_map_go ? prof_slot_gen[16*disp_chk_slot+:16] : 16'd0,
    disp_chk_err_q ? 3'd0 : disp_chk_slot,
    disp_chk_sqidx_q,
    disp_chk_queue_q,
    disp_chk_err_q ? 64'd0 : disp_desc_lo_q[CLN_DESC_COOKIE_LSB+:64]
  };
  wire [TB_W-1:0] disp_tb_wr_data = disp_tt_job ? {
    disp_tt_job_rec[JOB_RSIZE_LSB+:32],
    disp_tt_job_rec[JOB_RADDR_LSB+:64],
    disp_bind ? disp_bind_engine : {ENGINE_W{1'b0}}
  } : {
    disp_map_go ? disp_chk_rsize : 32'd0,
    disp_map_go ? disp_desc_lo_q[CLN_DESC_RADDR_LSB+:64] : 64'd0,
    {ENGINE_W{1'b0}}
  };
  wire [TT_W-1:0] disp_tt_rd_data;
  wire [TB_W-1:0] disp_tb_rd_data;

  cln_ram_1r1w #(
      .DATA_W(TT_W),
      .DEPTH (NUM_TAGS),
      .ADDR_W(TAG_W)
  ) u_tag_table (
      .clk    (clk),
      .wr_en  (disp_tt_own || disp_tt_chk),
      .wr_addr(disp_tt_own ? disp_own_rec[JOB_TAG_LSB+:TAG_W] : disp_chk_tag_q),
      .wr_data(disp_tt_wr_data),
      .rd_en  (1'b1),
      .rd_addr(wr_tag_rd_tag),
      .rd_data(disp_tt_rd_data)
  );

  cln_ram_1r1w #(
      .DATA_W(TB_W),
      .DEPTH (NUM_TAGS),
      .ADDR_W(TAG_W)
  ) u_tag_bind (
      .clk    (clk),
      .wr_en  (disp_tt_job || disp_tt_chk),
      .wr_addr(disp_tt_job ? disp_tt_job_rec[JOB_TAG_LSB+:TAG_W] : disp_chk_tag_q),
      .wr_data(disp_tb_wr_data),
      .rd_en  (1'b1),
      .rd_addr(wr_tag_rd_tag),
      .rd_data(disp_tb_rd_data)
  );

  assign disp_tag_cookie = disp_tt_rd_data[TT_COOKIE_LSB+:64];
  assign disp_tag_queue = disp_tt_rd_data[TT_QUEUE_LSB+:CLN_QUEUE_W];
  assign disp_tag_sqidx = disp_tt_rd_data[TT_SQIDX_LSB+:CLN_RING_IDX_W];
  assign disp_tag_slot = disp_tt_rd_data[TT_SLOT_LSB+:CLN_SLOT_W];
  assign disp_tag_gen = disp_tt_rd_data[TT_GEN_LSB+:CLN_GEN_W];
  assign disp_tag_engine = disp_tb_rd_data[TB_ENGINE_LSB+:ENGINE_W];
  assign disp_tag_raddr = disp_tb_rd_data[TB_RADDR_LSB+:64];
  assign disp_tag_rsize = disp_tb_rd_data[TB_RSIZE_LSB+:32];

endmodule
