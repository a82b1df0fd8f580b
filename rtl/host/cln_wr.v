module cln_wr #(
    parameter NUM_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    // ring configuration
    input wire [511:0] regs_cq_base,
    input wire [ 31:0] regs_cq_size,

    // engine results
    input  wire [   NUM_ENGINES-1:0] eng_res_valid,
    output wire [   NUM_ENGINES-1:0] wr_res_ready,
    input  wire [ 5*NUM_ENGINES-1:0] eng_res_tag,
    input  wire [ 8*NUM_ENGINES-1:0] eng_res_status,
    input  wire [ 8*NUM_ENGINES-1:0] eng_res_flags,
    input  wire [32*NUM_ENGINES-1:0] eng_res_score,
    input  wire [16*NUM_ENGINES-1:0] eng_res_qstart,
    input  wire [16*NUM_ENGINES-1:0] eng_res_qend,
    input  wire [16*NUM_ENGINES-1:0] eng_res_tstart,
    input  wire [16*NUM_ENGINES-1:0] eng_res_tend,
    input  wire [32*NUM_ENGINES-1:0] eng_res_words,

    // cigar word streams
    input  wire [   NUM_ENGINES-1:0] eng_cig_valid,
    output wire [   NUM_ENGINES-1:0] wr_cig_ready,
    input  wire [ 5*NUM_ENGINES-1:0] eng_cig_tag,
    input  wire [   NUM_ENGINES-1:0] eng_cig_first,
    input  wire [32*NUM_ENGINES-1:0] eng_cig_word,

    // tags with a lane read in flight
    input wire [32*NUM_ENGINES-1:0] eng_tag_reads,

    // completions from the dispatcher
    input  wire       disp_cpl_valid,
    output wire       wr_cpl_ready,
    input  wire [4:0] disp_cpl_tag,
    input  wire [7:0] disp_cpl_status,

    // tag table
    output wire [ 4:0] wr_tag_rd_tag,
    input  wire [63:0] disp_tag_cookie,
    input  wire [ 2:0] disp_tag_queue,
    input  wire [15:0] disp_tag_sqidx,
    input  wire [ 2:0] disp_tag_slot,
    input  wire [15:0] disp_tag_gen,
    input  wire [ 1:0] disp_tag_engine,
    // result buffer of the job, for the cigar payload writes
    input  wire [63:0] disp_tag_raddr,
    input  wire [31:0] disp_tag_rsize,
    input  wire [31:0] disp_tag_abort,
    input  wire [31:0] disp_tag_squash,
    input  wire [31:0] disp_tag_map,

    // map jobs
    input  wire         map_cpl_valid,
    output wire         wr_map_cpl_ready,
    input  wire [  4:0] map_cpl_tag,
    input  wire [  7:0] map_cpl_status,
    input  wire [ 31:0] map_cpl_score,
    input  wire [ 15:0] map_cpl_minimizers,
    input  wire [ 12:0] map_cpl_anchors,
    input  wire [  2:0] map_cpl_chains,
    input  wire [  7:0] map_cpl_flags,
    output wire [  4:0] wr_rec_rd_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // a record starts on a 32-byte boundary of the checked result buffer
    input  wire [ 63:0] map_rec_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [255:0] map_rec_data,
    output wire         wr_ext_done_valid,
    output wire [  4:0] wr_ext_done_tag,
    output wire [  7:0] wr_ext_done_status,
    output wire [ 31:0] wr_ext_done_score,

    // release and ring state
    output wire         wr_release_valid,
    output wire [  4:0] wr_release_tag,
    output wire [ 31:0] wr_tag_reads,
    output wire [127:0] wr_cq_tail,
    output wire [  7:0] wr_cq_phase,
    output wire [  7:0] wr_cpl_done,
    output wire [  7:0] wr_q_fatal,
    input  wire [  7:0] disp_q_reset_done,

    // axi4 write master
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
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_QUEUES = CLN_NUM_QUEUES;
  localparam NUM_SOURCES = NUM_ENGINES + 1;
  localparam SOURCE_W = $clog2(NUM_SOURCES);
  localparam NUM_INTAKES = NUM_ENGINES + 2;
  localparam INTAKE_W = $clog2(NUM_INTAKES);
  localparam TAG_W = CLN_TAG_W;
  localparam NUM_TAGS = CLN_NUM_TAGS;
  localparam B_DEPTH = 32;
  localparam B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam B_W = 2 + CLN_QUEUE_W + TAG_W;
  localparam EXT_DEPTH = CLN_MAP_JOBS;
  localparam EXT_W = 8 + 32;
  localparam CPL_DEPTH = 2;
  localparam CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam CPL_W = 8 + TAG_W;
  localparam [31:0] SOURCE_COUNT = NUM_SOURCES;
  localparam [SOURCE_W-1:0] SOURCE_LAST = SOURCE_COUNT[SOURCE_W-1:0] - 1'b1;
  localparam [31:0] INTAKE_COUNT = NUM_INTAKES;
  localparam [INTAKE_W-1:0] INTAKE_LAST = INTAKE_COUNT[INTAKE_W-1:0] - 1'b1;
  localparam [INTAKE_W-1:0] INTAKE_CPL = INTAKE_LAST - 1'b1;
  localparam [NUM_ENGINES-1:0] ENGINE_ONE = 1;

  // kinds of write, in the response queue
  localparam [1:0] KIND_ENTRY = 2'd0;
  localparam [1:0] KIND_PAYLOAD = 2'd1;
  localparam [1:0] KIND_CHAIN = 2'd2;
  localparam [1:0] KIND_RECORD = 2'd3;

  function [15:0] ring_mask;
    input [3:0] log2_size;
    begin
      ring_mask = ~(16'hffff << log2_size);
    end
  endfunction

  // first requester at or after start, wrapping round
  function [SOURCE_W-1:0] next_source;
    input [NUM_SOURCES-1:0] requests;
    input [SOURCE_W-1:0] start;
    integer offset;
    reg [SOURCE_W-1:0] index;
    reg found;
    begin
      next_source = start;
      found = 1'b0;
      index = start;
      for (offset = 0; offset < NUM_SOURCES; offset = offset + 1) begin
        if (!found && requests[index]) begin
          next_source = index;
          found = 1'b1;
        end
        index = index == SOURCE_LAST ? {SOURCE_W{1'b0}} : index + 1'b1;
      end
    end
  endfunction

  // first requester at or after start, wrapping round, over the engines and both completion sources
  function [INTAKE_W-1:0] next_intake;
    input [NUM_INTAKES-1:0] requests;
    input [INTAKE_W-1:0] start;
    integer offset;
    reg [INTAKE_W-1:0] index;
    reg found;
    begin
      next_intake = start;
      found = 1'b0;
      index = start;
      for (offset = 0; offset < NUM_INTAKES; offset = offset + 1) begin
        if (!found && requests[index]) begin
          next_intake = index;
          found = 1'b1;
        end
        index = index == INTAKE_LAST ? {INTAKE_W{1'b0}} : index + 1'b1;
      end
    end
  endfunction

  // payload lanes, one per engine
  wire [    NUM_ENGINES-1:0] wr_lane_clear;
  wire [    NUM_ENGINES-1:0] wr_lane_rd_req;
  wire [  5*NUM_ENGINES-1:0] wr_lane_rd_tag;
  wire [    NUM_ENGINES-1:0] wr_lane_rd_grant;
  wire [    NUM_ENGINES-1:0] wr_lane_valid;
  wire [    NUM_ENGINES-1:0] wr_lane_take;
  wire [  5*NUM_ENGINES-1:0] wr_lane_tag;
  wire [ 64*NUM_ENGINES-1:0] wr_lane_addr;
  wire [256*NUM_ENGINES-1:0] wr_lane_data;
  wire [ 32*NUM_ENGINES-1:0] wr_lane_strb;
  reg  [       NUM_TAGS-1:0] wr_pend_q;
  reg                        wr_release_valid_q;
  reg  [          TAG_W-1:0] wr_release_tag_q;
  reg  [       NUM_TAGS-1:0] wr_err_q;
  wire [       NUM_TAGS-1:0] wr_lane_kill = disp_tag_squash | disp_tag_abort | wr_err_q;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_ENGINES; lane = lane + 1) begin : g_lane
      cln_wr_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .eng_cig_valid (eng_cig_valid[lane]),
          .wr_cig_ready  (wr_cig_ready[lane]),
          .eng_cig_tag   (eng_cig_tag[5*lane+:5]),
          .eng_cig_first (eng_cig_first[lane]),
          .eng_cig_word  (eng_cig_word[32*lane+:32]),
          .eng_res_valid (eng_res_valid[lane]),
          .eng_res_tag   (eng_res_tag[5*lane+:5]),
          .lane_res_clear(wr_lane_clear[lane]),
          .lane_rd_req   (wr_lane_rd_req[lane]),
          .lane_rd_tag   (wr_lane_rd_tag[5*lane+:5]),
          .lane_rd_grant (wr_lane_rd_grant[lane]),
          .disp_tag_raddr(disp_tag_raddr),
          .disp_tag_rsize(disp_tag_rsize),
          .lane_kill     (wr_lane_kill),
          .lane_out_valid(wr_lane_valid[lane]),
          .lane_out_take (wr_lane_take[lane]),
          .lane_out_tag  (wr_lane_tag[5*lane+:5]),
          .lane_out_addr (wr_lane_addr[64*lane+:64]),
          .lane_out_data (wr_lane_data[256*lane+:256]),
          .lane_out_strb (wr_lane_strb[32*lane+:32])
      );
    end
  endgenerate

  // buffer lookups go ahead of stage 1, which needs the port for a single cycle
  wire [NUM_ENGINES-1:0] wr_lane_rd_first = wr_lane_rd_req & (~wr_lane_rd_req + 1'b1);
  wire                   wr_lane_rd_any = |wr_lane_rd_req;
  reg  [            4:0] wr_lane_rd_pick;

  assign wr_lane_rd_grant = wr_lane_rd_first;

  integer reader;
  always @* begin
    wr_lane_rd_pick = 5'd0;
    for (reader = 0; reader < NUM_ENGINES; reader = reader + 1) begin
      if (wr_lane_rd_first[reader]) begin
        wr_lane_rd_pick = wr_lane_rd_tag[5*reader+:5];
      end
    end
  end

  // a result is taken only once every payload write of its job has its response
  reg [NUM_ENGINES-1:0] wr_res_clear;

  integer waiting;
  always @* begin
    for (waiting = 0; waiting < NUM_ENGINES; waiting = waiting + 1) begin
      wr_res_clear[waiting] = wr_lane_clear[waiting] && !wr_pend_q[eng_res_tag[5*waiting+:5]];
    end
  end

  // dispatcher completions wait in a queue of their own, so wr_cpl_ready comes from its count alone and
  // the dispatcher's next decision never waits for the intake arbiter. The abort mark and error bit are
  // sampled as a completion enters, in the cycle the dispatcher sees it taken
  reg wr_cpl_open_q;
  wire wr_cpl_in_ready;
  wire wr_cpl_valid;
  wire wr_cpl_pop;
  wire [CPL_W-1:0] wr_cpl_out;
  wire [7:0] wr_cpl_status = disp_tag_abort[disp_cpl_tag] ? CLN_ST_ABORTED :
      wr_err_q[disp_cpl_tag] ? CLN_ST_WRITE_ERR : disp_cpl_status;

  // fifo occupancy used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPL_COUNT_W-1:0] wr_cpl_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // the queue opens in the first cycle after reset, to keep wr_cpl_ready low in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cpl_open_q <= 1'b0;
    end else begin
      wr_cpl_open_q <= 1'b1;
    end
  end

  assign wr_cpl_ready = wr_cpl_open_q && wr_cpl_in_ready;

  cln_fifo #(
      .DATA_W(CPL_W),
      .DEPTH (CPL_DEPTH)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_cpl_valid && wr_cpl_open_q),
      .in_ready (wr_cpl_in_ready),
      .in_data  ({wr_cpl_status, disp_cpl_tag}),
      .out_valid(wr_cpl_valid),
      .out_ready(wr_cpl_pop),
      .out_data (wr_cpl_out),
      .count    (wr_cpl_count)
  );

  // result intake
  reg [INTAKE_W-1:0] wr_arb_ptr_q;
  reg wr_valid_s1;
  reg wr_ext_s1;
  reg wr_map_s1;
  reg wr_aged_s1;
  reg [TAG_W-1:0] wr_tag_s1;
  reg [7:0] wr_status_s1;
  reg [7:0] wr_flags_s1;
  reg [31:0] wr_score_s1;
  reg [63:0] wr_spans_s1;
  reg [31:0] wr_words_s1;
  reg [TAG_W-1:0] wr_take_tag;
  reg [7:0] wr_take_status;
  reg [7:0] wr_take_flags;
  reg [31:0] wr_take_score;
  reg [63:0] wr_take_spans;
  reg [31:0] wr_take_words;
  wire wr_move_s1;

  wire [NUM_INTAKES-1:0] wr_requests = {map_cpl_valid, wr_cpl_valid, eng_res_valid & wr_res_clear};
  wire wr_take = !wr_valid_s1 && |wr_requests;
  wire [INTAKE_W-1:0] wr_grant = next_intake(wr_requests, wr_arb_ptr_q);
  wire wr_take_cpl = wr_grant == INTAKE_CPL;
  wire wr_take_map = wr_grant == INTAKE_LAST;
  wire wr_take_result = !wr_take_cpl && !wr_take_map;

  assign wr_res_ready = wr_take && wr_take_result ? ENGINE_ONE << wr_grant : {NUM_ENGINES{1'b0}};
  assign wr_cpl_pop = wr_take && wr_take_cpl;
  assign wr_map_cpl_ready = wr_take && wr_take_map;

  integer engine;
  always @* begin
    if (wr_take_map) begin
      wr_take_tag = map_cpl_tag;
      wr_take_status = map_cpl_status;
      wr_take_flags = map_cpl_flags;
      wr_take_score = map_cpl_score;
      wr_take_spans = {3'd0, map_cpl_anchors, map_cpl_minimizers, 32'd0};
      wr_take_words = {29'd0, map_cpl_chains};
    end else begin
      wr_take_tag = wr_cpl_out[0+:TAG_W];
      wr_take_status = wr_cpl_out[TAG_W+:8];
      wr_take_flags = 8'd0;
      wr_take_score = 32'd0;
      wr_take_spans = 64'd0;
      wr_take_words = 32'd0;
    end
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      if (wr_grant == engine[INTAKE_W-1:0]) begin
        wr_take_tag = eng_res_tag[5*engine+:5];
        wr_take_status = eng_res_status[8*engine+:8];
        wr_take_flags = eng_res_flags[8*engine+:8];
        wr_take_score = eng_res_score[32*engine+:32];
        wr_take_spans = {
          eng_res_tend[16*engine+:16],
          eng_res_tstart[16*engine+:16],
          eng_res_qend[16*engine+:16],
          eng_res_qstart[16*engine+:16]
        };
        wr_take_words = eng_res_words[32*engine+:32];
      end
    end
  end

  // the abort mark is sampled once, as the result reaches the writer
  wire wr_take_abort = !wr_take_cpl && disp_tag_abort[wr_take_tag];
  wire wr_take_error = !wr_take_cpl && wr_err_q[wr_take_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_arb_ptr_q <= {INTAKE_W{1'b0}};
      wr_valid_s1  <= 1'b0;
      wr_aged_s1   <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_arb_ptr_q <= wr_grant == INTAKE_LAST ? {INTAKE_W{1'b0}} : wr_grant + 1'b1;
        wr_valid_s1  <= 1'b1;
        wr_aged_s1   <= 1'b0;
      end else if (wr_move_s1) begin
        wr_valid_s1 <= 1'b0;
        wr_aged_s1  <= 1'b0;
      end else if (wr_valid_s1) begin
        wr_aged_s1 <= !wr_lane_rd_any;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_take) begin
      wr_tag_s1 <= wr_take_tag;
      // a dispatcher completion under a map tag ends an extension that never reached an engine
      wr_ext_s1 <= !wr_take_map && disp_tag_map[wr_take_tag];
      wr_map_s1 <= wr_take_map;
      if (wr_take_abort) begin
        wr_status_s1 <= CLN_ST_ABORTED;
        wr_flags_s1  <= 8'd0;
        wr_score_s1  <= 32'd0;
        wr_spans_s1  <= 64'd0;
        wr_words_s1  <= 32'd0;
      end else if (wr_take_error) begin
        wr_status_s1 <= CLN_ST_WRITE_ERR;
        wr_flags_s1  <= 8'd0;
        wr_score_s1  <= 32'd0;
        wr_spans_s1  <= 64'd0;
        wr_words_s1  <= 32'd0;
      end else begin
        wr_status_s1 <= wr_take_status;
        wr_flags_s1  <= wr_take_flags;
        wr_score_s1  <= wr_take_score;
        wr_spans_s1  <= wr_take_spans;
        wr_words_s1  <= wr_take_words;
      end
    end
  end

  // tag table read, the data is valid from the second cycle in stage 1
  assign wr_tag_rd_tag = wr_lane_rd_any ? wr_lane_rd_pick : wr_tag_s1;
  wire             wr_overflow_s1 = !wr_map_s1 && wr_words_s1 > {2'd0, disp_tag_rsize[31:2]};

  reg              wr_valid_s2;
  reg  [TAG_W-1:0] wr_tag_s2;
  reg  [      7:0] wr_status_s2;
  reg  [      7:0] wr_flags_s2;
  reg  [     31:0] wr_score_s2;
  reg  [     63:0] wr_spans_s2;
  reg  [     31:0] wr_words_s2;
  reg  [     63:0] wr_cookie_s2;
  reg  [      2:0] wr_queue_s2;
  reg  [     15:0] wr_sqidx_s2;
  reg  [      2:0] wr_slot_s2;
  reg  [     15:0] wr_gen_s2;
  reg  [      1:0] wr_engine_s2;
  reg              wr_ext_s2;

  assign wr_move_s1 = wr_valid_s1 && wr_aged_s1 && !wr_valid_s2;

  always @(posedge clk) begin
    if (wr_move_s1) begin
      wr_tag_s2 <= wr_tag_s1;
      wr_status_s2 <= wr_overflow_s1 ? CLN_ST_CIGAR_OVERFLOW : wr_status_s1;
      wr_flags_s2 <= wr_flags_s1;
      wr_score_s2 <= wr_score_s1;
      wr_spans_s2 <= wr_spans_s1;
      wr_words_s2 <= wr_words_s1;
      wr_cookie_s2 <= disp_tag_cookie;
      wr_queue_s2 <= disp_tag_queue;
      wr_sqidx_s2 <= disp_tag_sqidx;
      wr_slot_s2 <= disp_tag_slot;
      wr_gen_s2 <= disp_tag_gen;
      wr_engine_s2 <= wr_map_s1 ? 2'd0 : disp_tag_engine;
      wr_ext_s2 <= wr_ext_s1;
    end
  end

  // entry allocation, squashed jobs are released without a write
  reg [127:0] wr_alloc_idx_q;
  reg [7:0] wr_alloc_phase_q;
  reg wr_valid_s3;
  reg [255:0] wr_entry_s3;
  reg [12:0] wr_lo_s3;
  reg [46:0] wr_hi_s3;
  reg [2:0] wr_queue_s3;
  reg [TAG_W-1:0] wr_tag_s3;
  reg wr_ext_s3;
  reg wr_chain_s3;
  reg [255:0] wr_chain_s3_data;
  reg [12:0] wr_rec_lo_s3;
  reg [7:0] wr_ext_status_s3;
  reg [31:0] wr_ext_score_s3;
  wire wr_move_s3;
  wire wr_issue_s3;

  // an extension writes its chain record instead of a ring entry. The map stage answers one cycle after
  // the tag, so the tag of stage 1 is shown as it moves and the record is valid from the first cycle of
  // stage 2
  assign wr_rec_rd_tag = wr_move_s1 ? wr_tag_s1 : wr_tag_s2;

  wire wr_squash_s2 = disp_tag_squash[wr_tag_s2];
  wire wr_skip = wr_valid_s2 && wr_squash_s2;
  wire wr_move_s2 = wr_valid_s2 && !wr_squash_s2 && !wr_valid_s3;
  wire [127:0] wr_alloc_masked;
  wire [11:0] wr_alloc_idx = wr_alloc_masked[16*wr_queue_s2+:12];
  wire wr_alloc_phase = wr_alloc_phase_q[wr_queue_s2] && !wr_ext_s2;
  wire [255:0] wr_entry = {
    wr_alloc_phase,
    5'd0,
    wr_engine_s2,
    1'b0,
    wr_queue_s2,
    1'b0,
    wr_slot_s2,
    wr_gen_s2,
    wr_sqidx_s2,
    wr_flags_s2,
    wr_status_s2,
    wr_words_s2,
    wr_spans_s2,
    wr_score_s2,
    wr_cookie_s2
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s2 <= 1'b0;
      wr_valid_s3 <= 1'b0;
      wr_chain_s3 <= 1'b0;
    end else begin
      if (wr_move_s1) begin
        wr_valid_s2 <= 1'b1;
      end else if (wr_move_s2 || wr_skip) begin
        wr_valid_s2 <= 1'b0;
      end
      if (wr_move_s2) begin
        wr_valid_s3 <= 1'b1;
        wr_chain_s3 <= wr_ext_s2;
      end else if (wr_move_s3) begin
        wr_valid_s3 <= 1'b0;
      end else if (wr_issue_s3) begin
        wr_chain_s3 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_move_s2) begin
      wr_entry_s3 <= wr_entry;
      if (wr_ext_s2) begin
        wr_lo_s3 <= {1'b0, map_rec_addr[16:5]};
        wr_hi_s3 <= map_rec_addr[63:17];
      end else begin
        wr_lo_s3 <= {1'b0, regs_cq_base[64*wr_queue_s2+5+:12]} + {1'b0, wr_alloc_idx};
        wr_hi_s3 <= regs_cq_base[64*wr_queue_s2+17+:47];
      end
      wr_rec_lo_s3 <= {1'b0, map_rec_addr[16:5]} + 13'd1;
      wr_chain_s3_data <= map_rec_data;
      wr_ext_status_s3 <= wr_status_s2;
      wr_ext_score_s3 <= wr_score_s2;
      wr_queue_s3 <= wr_queue_s2;
      wr_tag_s3 <= wr_tag_s2;
      wr_ext_s3 <= wr_ext_s2;
    end
  end

  // write issue, payload beats and completion entries share the channel in round robin
  reg wr_awvalid_q;
  reg [63:0] wr_awaddr_q;
  reg wr_wvalid_q;
  reg [255:0] wr_wdata_q;
  reg [31:0] wr_wstrb_q;
  reg [SOURCE_W-1:0] wr_issue_ptr_q;
  reg [63:0] wr_issue_addr;
  reg [255:0] wr_issue_data;
  reg [31:0] wr_issue_strb;
  reg [TAG_W-1:0] wr_issue_tag;
  wire wr_b_in_ready;
  wire wr_b_out_valid;
  wire [B_W-1:0] wr_b_out;

  // fifo occupancy used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [B_COUNT_W-1:0] wr_b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                    wr_issue_free = (!wr_awvalid_q || m_axi_awready) &&
      (!wr_wvalid_q || m_axi_wready) && wr_b_in_ready;
  wire [NUM_SOURCES-1:0] wr_issue_requests = {wr_valid_s3, wr_lane_valid};
  wire wr_issue = wr_issue_free && |wr_issue_requests;
  wire [SOURCE_W-1:0] wr_issue_grant = next_source(wr_issue_requests, wr_issue_ptr_q);
  wire wr_issue_entry = wr_issue_grant == SOURCE_LAST;
  assign wr_issue_s3 = wr_issue && wr_issue_entry;
  wire [1:0] wr_issue_kind = !wr_issue_entry ? KIND_PAYLOAD : !wr_ext_s3 ? KIND_ENTRY :
      wr_chain_s3 ? KIND_CHAIN : KIND_RECORD;

  // a record takes two beats, the chain half first
  assign wr_move_s3 = wr_issue_s3 && !wr_chain_s3;
  assign wr_lane_take = wr_issue && !wr_issue_entry ? ENGINE_ONE << wr_issue_grant :
      {NUM_ENGINES{1'b0}};

  integer source;
  always @* begin
    wr_issue_addr = {wr_hi_s3 + {46'd0, wr_lo_s3[12]}, wr_lo_s3[11:0], 5'd0};
    if (wr_ext_s3 && !wr_chain_s3) begin
      wr_issue_addr = {wr_hi_s3 + {46'd0, wr_rec_lo_s3[12]}, wr_rec_lo_s3[11:0], 5'd0};
    end
    wr_issue_data = wr_chain_s3 ? wr_chain_s3_data : wr_entry_s3;
    wr_issue_strb = {CLN_AXI_STRB_W{1'b1}};
    wr_issue_tag  = wr_tag_s3;
    for (source = 0; source < NUM_ENGINES; source = source + 1) begin
      if (wr_issue_grant == source[SOURCE_W-1:0]) begin
        wr_issue_addr = wr_lane_addr[64*source+:64];
        wr_issue_data = wr_lane_data[256*source+:256];
        wr_issue_strb = wr_lane_strb[32*source+:32];
        wr_issue_tag  = wr_lane_tag[5*source+:5];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_awvalid_q   <= 1'b0;
      wr_wvalid_q    <= 1'b0;
      wr_issue_ptr_q <= {SOURCE_W{1'b0}};
    end else begin
      if (wr_issue) begin
        wr_awvalid_q   <= 1'b1;
        wr_wvalid_q    <= 1'b1;
        wr_issue_ptr_q <= wr_issue_entry ? {SOURCE_W{1'b0}} : wr_issue_grant + 1'b1;
      end else begin
        if (m_axi_awready) begin
          wr_awvalid_q <= 1'b0;
        end
        if (m_axi_wready) begin
          wr_wvalid_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wr_issue) begin
      wr_awaddr_q <= wr_issue_addr;
      wr_wdata_q  <= wr_issue_data;
      wr_wstrb_q  <= wr_issue_strb;
    end
  end

  // every beat is its own burst under ID 0
  assign m_axi_awid = {CLN_AXI_ID_W{1'b0}};
  assign m_axi_awaddr = wr_awaddr_q;
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_awvalid = wr_awvalid_q;
  assign m_axi_wdata = wr_wdata_q;
  assign m_axi_wstrb = wr_wstrb_q;
  assign m_axi_wlast = 1'b1;
  assign m_axi_wvalid = wr_wvalid_q;

  // write responses return in issue order
  cln_fifo #(
      .DATA_W(B_W),
      .DEPTH (B_DEPTH)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_issue),
      .in_ready (wr_b_in_ready),
      .in_data  ({wr_issue_kind, wr_queue_s3, wr_issue_tag}),
      .out_valid(wr_b_out_valid),
      .out_ready(m_axi_bvalid && m_axi_bready),
      .out_data (wr_b_out),
      .count    (wr_b_count)
  );

  wire [      1:0] wr_b_kind = wr_b_out[B_W-1-:2];
  wire             wr_b_payload = wr_b_kind == KIND_PAYLOAD;
  wire [      2:0] wr_b_queue = wr_b_out[TAG_W+:CLN_QUEUE_W];
  wire [TAG_W-1:0] wr_b_tag = wr_b_out[0+:TAG_W];

  // a skip owns the release and extension ports for its cycle
  assign m_axi_bready = wr_b_out_valid && !(wr_skip && !wr_b_payload);

  wire wr_b_take = m_axi_bvalid && m_axi_bready;
  wire wr_b_entry_take = wr_b_take && wr_b_kind == KIND_ENTRY;
  wire wr_b_chain_take = wr_b_take && wr_b_kind == KIND_CHAIN;
  wire wr_b_record_take = wr_b_take && wr_b_kind == KIND_RECORD;
  wire wr_b_payload_take = wr_b_take && wr_b_payload;
  wire wr_b_live = wr_b_entry_take && !disp_tag_squash[wr_b_tag];
  wire wr_b_error = m_axi_bresp != CLN_RESP_OKAY;
  wire wr_issue_payload = wr_issue && !wr_issue_entry;

  // payload writes in flight and failed payload writes, per tag
  reg [B_COUNT_W*NUM_TAGS-1:0] wr_pend_count_q;

  genvar tag;
  generate
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin : g_tag
      wire [B_COUNT_W-1:0] wr_count = wr_pend_count_q[B_COUNT_W*tag+:B_COUNT_W];
      wire wr_up = wr_issue_payload && wr_issue_tag == tag;
      wire wr_down = wr_b_payload_take && wr_b_tag == tag;
      wire [B_COUNT_W-1:0] wr_count_next = wr_up && !wr_down ? wr_count + 1'b1 :
          wr_down && !wr_up ? wr_count - 1'b1 : wr_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_pend_count_q[B_COUNT_W*tag+:B_COUNT_W] <= {B_COUNT_W{1'b0}};
          wr_pend_q[tag] <= 1'b0;
          wr_err_q[tag] <= 1'b0;
        end else begin
          wr_pend_count_q[B_COUNT_W*tag+:B_COUNT_W] <= wr_count_next;
          wr_pend_q[tag] <= wr_count_next != {B_COUNT_W{1'b0}};
          if ((wr_down || (wr_b_take && !wr_b_entry_take && wr_b_tag == tag)) && wr_b_error) begin
            wr_err_q[tag] <= 1'b1;
          end else if (wr_release_valid_q && wr_release_tag_q == tag) begin
            wr_err_q[tag] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ring state
  reg [127:0] wr_tail_q;
  reg [  7:0] wr_phase_q;
  reg [  7:0] wr_cpl_done_q;
  reg [  7:0] wr_fatal_q;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire [15:0] wr_mask = ring_mask(regs_cq_size[4*queue+:4]);
      wire [15:0] wr_tail_next = ((wr_tail_q[16*queue+:16] & wr_mask) + 16'd1) & wr_mask;
      wire [15:0] wr_alloc_next_q = (wr_alloc_masked[16*queue+:16] + 16'd1) & wr_mask;

      // a size written while the queue is idle must not leave an index outside the ring
      assign wr_alloc_masked[16*queue+:16] = wr_alloc_idx_q[16*queue+:16] & wr_mask;
      wire wr_b_hit = wr_b_live && wr_b_queue == queue;
      wire wr_alloc_hit = wr_move_s2 && !wr_ext_s2 && wr_queue_s2 == queue;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_alloc_idx_q[16*queue+:16] <= 16'd0;
          wr_alloc_phase_q[queue] <= 1'b1;
          wr_tail_q[16*queue+:16] <= 16'd0;
          wr_phase_q[queue] <= 1'b1;
          wr_cpl_done_q[queue] <= 1'b0;
          wr_fatal_q[queue] <= 1'b0;
        end else begin
          wr_cpl_done_q[queue] <= wr_b_hit && !wr_b_error;
          if (disp_q_reset_done[queue]) begin
            wr_alloc_idx_q[16*queue+:16] <= 16'd0;
            wr_alloc_phase_q[queue] <= 1'b1;
            wr_tail_q[16*queue+:16] <= 16'd0;
            wr_phase_q[queue] <= 1'b1;
            wr_fatal_q[queue] <= 1'b0;
          end else begin
            if (wr_alloc_hit) begin
              wr_alloc_idx_q[16*queue+:16] <= wr_alloc_next_q;
              if (wr_alloc_next_q == 16'd0) begin
                wr_alloc_phase_q[queue] <= !wr_alloc_phase_q[queue];
              end
            end
            if (wr_b_hit) begin
              wr_tail_q[16*queue+:16] <= wr_tail_next;
              if (wr_tail_next == 16'd0) begin
                wr_phase_q[queue] <= !wr_phase_q[queue];
              end
              if (wr_b_error) begin
                wr_fatal_q[queue] <= 1'b1;
              end
            end
          end
        end
      end
    end
  endgenerate

  // tags with a lane read in flight, over every engine
  reg [NUM_TAGS-1:0] wr_reads;
  reg [NUM_TAGS-1:0] wr_reads_q;

  integer reporter;
  always @* begin
    wr_reads = {NUM_TAGS{1'b0}};
    for (reporter = 0; reporter < NUM_ENGINES; reporter = reporter + 1) begin
      wr_reads = wr_reads | eng_tag_reads[32*reporter+:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_reads_q <= {NUM_TAGS{1'b0}};
    end else begin
      wr_reads_q <= wr_reads;
    end
  end

  // a squashed tag whose job still has reads in flight is released only once they have returned, so the
  // queue reset does not end before them. Every other release goes ahead, and the dispatcher allocates
  // no tag while a read of its last job is in flight
  reg     [NUM_TAGS-1:0] wr_defer_q;
  reg     [   TAG_W-1:0] wr_defer_tag;
  wire                   wr_end = wr_b_entry_take || (wr_skip && !wr_ext_s2);
  wire    [   TAG_W-1:0] wr_end_tag = wr_b_entry_take ? wr_b_tag : wr_tag_s2;
  wire                   wr_end_wait = disp_tag_squash[wr_end_tag] && wr_reads_q[wr_end_tag];
  wire                   wr_end_free = wr_end && !wr_end_wait;
  wire    [NUM_TAGS-1:0] wr_defer_done = wr_defer_q & ~wr_reads_q;
  wire    [NUM_TAGS-1:0] wr_defer_first = wr_defer_done & (~wr_defer_done + 1'b1);
  wire                   wr_defer_go = !wr_end_free && |wr_defer_done;

  integer                deferred;
  always @* begin
    wr_defer_tag = {TAG_W{1'b0}};
    for (deferred = 0; deferred < NUM_TAGS; deferred = deferred + 1) begin
      if (wr_defer_first[deferred]) begin
        wr_defer_tag = deferred[TAG_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_defer_q <= {NUM_TAGS{1'b0}};
    end else begin
      wr_defer_q <= (wr_defer_q & ~(wr_defer_go ? wr_defer_first : {NUM_TAGS{1'b0}})) |
          (wr_end && wr_end_wait ? {{(NUM_TAGS - 1) {1'b0}}, 1'b1} << wr_end_tag : {NUM_TAGS{1'b0}});
    end
  end

  // release, together with the tail so the credit count never dips
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_release_valid_q <= 1'b0;
      wr_release_tag_q   <= {TAG_W{1'b0}};
    end else begin
      wr_release_valid_q <= wr_end_free || wr_defer_go;
      if (wr_end_free) begin
        wr_release_tag_q <= wr_end_tag;
      end else if (wr_defer_go) begin
        wr_release_tag_q <= wr_defer_tag;
      end
    end
  end

  // extension ends, after both beats of the record or at once for a squashed tag
  reg              wr_chain_err_q;
  reg              wr_ext_done_valid_q;
  reg  [TAG_W-1:0] wr_ext_done_tag_q;
  reg  [      7:0] wr_ext_done_status_q;
  reg  [     31:0] wr_ext_done_score_q;
  wire [EXT_W-1:0] wr_ext_out;
  wire             wr_ext_skip = wr_skip && wr_ext_s2;

  // fifo status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire             wr_ext_in_ready;
  wire             wr_ext_out_valid;
  wire [      3:0] wr_ext_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // one record per map job is in flight, so the fifo never fills
  cln_fifo #(
      .DATA_W(EXT_W),
      .DEPTH (EXT_DEPTH)
  ) u_ext_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_issue_s3 && wr_issue_kind == KIND_RECORD),
      .in_ready (wr_ext_in_ready),
      .in_data  ({wr_ext_status_s3, wr_ext_score_s3}),
      .out_valid(wr_ext_out_valid),
      .out_ready(wr_b_record_take),
      .out_data (wr_ext_out),
      .count    (wr_ext_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_chain_err_q <= 1'b0;
      wr_ext_done_valid_q <= 1'b0;
      wr_ext_done_tag_q <= {TAG_W{1'b0}};
      wr_ext_done_status_q <= 8'd0;
      wr_ext_done_score_q <= 32'd0;
    end else begin
      if (wr_b_chain_take) begin
        wr_chain_err_q <= wr_b_error;
      end
      wr_ext_done_valid_q <= wr_b_record_take || wr_ext_skip;
      if (wr_b_record_take) begin
        wr_ext_done_tag_q <= wr_b_tag;
        wr_ext_done_status_q <= wr_chain_err_q || wr_b_error ? CLN_ST_WRITE_ERR : wr_ext_out[32+:8];
        wr_ext_done_score_q <= wr_ext_out[0+:32];
      end else if (wr_ext_skip) begin
        wr_ext_done_tag_q <= wr_tag_s2;
        wr_ext_done_status_q <= wr_status_s2;
        wr_ext_done_score_q <= wr_score_s2;
      end
    end
  end

  assign wr_ext_done_valid = wr_ext_done_valid_q;
  assign wr_ext_done_tag = wr_ext_done_tag_q;
  assign wr_ext_done_status = wr_ext_done_status_q;
  assign wr_ext_done_score = wr_ext_done_score_q;

  assign wr_release_valid = wr_release_valid_q;
  assign wr_release_tag = wr_release_tag_q;
  assign wr_tag_reads = wr_reads_q;
  assign wr_cq_tail = wr_tail_q;
  assign wr_cq_phase = wr_phase_q;
  assign wr_cpl_done = wr_cpl_done_q;
  assign wr_q_fatal = wr_fatal_q;

endmodule
