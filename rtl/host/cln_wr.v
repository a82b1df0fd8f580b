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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] disp_tag_raddr,
    input  wire [31:0] disp_tag_rsize,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] disp_tag_abort,
    input  wire [31:0] disp_tag_squash,

    // release and ring state
    output wire         wr_release_valid,
    output wire [  4:0] wr_release_tag,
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
  localparam TAG_W = CLN_TAG_W;
  localparam B_DEPTH = 16;
  localparam B_W = CLN_QUEUE_W + TAG_W;
  localparam [31:0] SOURCE_COUNT = NUM_SOURCES;
  localparam [SOURCE_W-1:0] SOURCE_LAST = SOURCE_COUNT[SOURCE_W-1:0] - 1'b1;
  localparam [NUM_ENGINES-1:0] ENGINE_ONE = 1;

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

  // cigar words are accepted and dropped until the payload path is in place
  assign wr_cig_ready = {NUM_ENGINES{1'b1}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   wr_cig_unused = |{eng_cig_valid, eng_cig_tag, eng_cig_first, eng_cig_word};
  /* verilator lint_on UNUSEDSIGNAL */

  // result intake
  reg  [   SOURCE_W-1:0] wr_arb_ptr_q;
  reg                    wr_valid_s1;
  reg                    wr_aged_s1;
  reg  [      TAG_W-1:0] wr_tag_s1;
  reg  [            7:0] wr_status_s1;
  reg  [            7:0] wr_flags_s1;
  reg  [           31:0] wr_score_s1;
  reg  [           63:0] wr_spans_s1;
  reg  [           31:0] wr_words_s1;
  reg  [      TAG_W-1:0] wr_take_tag;
  reg  [            7:0] wr_take_status;
  reg  [            7:0] wr_take_flags;
  reg  [           31:0] wr_take_score;
  reg  [           63:0] wr_take_spans;
  reg  [           31:0] wr_take_words;
  wire                   wr_move_s1;

  wire [NUM_SOURCES-1:0] wr_requests = {disp_cpl_valid, eng_res_valid};
  wire                   wr_take = !wr_valid_s1 && |wr_requests;
  wire [   SOURCE_W-1:0] wr_grant = next_source(wr_requests, wr_arb_ptr_q);
  wire                   wr_take_cpl = wr_grant == SOURCE_LAST;

  assign wr_res_ready = wr_take && !wr_take_cpl ? ENGINE_ONE << wr_grant : {NUM_ENGINES{1'b0}};
  assign wr_cpl_ready = wr_take && wr_take_cpl;

  integer engine;
  always @* begin
    wr_take_tag = disp_cpl_tag;
    wr_take_status = disp_cpl_status;
    wr_take_flags = 8'd0;
    wr_take_score = 32'd0;
    wr_take_spans = 64'd0;
    wr_take_words = 32'd0;
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      if (wr_grant == engine[SOURCE_W-1:0]) begin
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
  wire wr_take_abort = disp_tag_abort[wr_take_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_arb_ptr_q <= {SOURCE_W{1'b0}};
      wr_valid_s1  <= 1'b0;
      wr_aged_s1   <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_arb_ptr_q <= wr_grant == SOURCE_LAST ? {SOURCE_W{1'b0}} : wr_grant + 1'b1;
        wr_valid_s1  <= 1'b1;
        wr_aged_s1   <= 1'b0;
      end else if (wr_move_s1) begin
        wr_valid_s1 <= 1'b0;
        wr_aged_s1  <= 1'b0;
      end else if (wr_valid_s1) begin
        wr_aged_s1 <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_take) begin
      wr_tag_s1 <= wr_take_tag;
      if (wr_take_abort) begin
        wr_status_s1 <= CLN_ST_ABORTED;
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
  assign wr_tag_rd_tag = wr_tag_s1;

  reg             wr_valid_s2;
  reg [TAG_W-1:0] wr_tag_s2;
  reg [      7:0] wr_status_s2;
  reg [      7:0] wr_flags_s2;
  reg [     31:0] wr_score_s2;
  reg [     63:0] wr_spans_s2;
  reg [     31:0] wr_words_s2;
  reg [     63:0] wr_cookie_s2;
  reg [      2:0] wr_queue_s2;
  reg [     15:0] wr_sqidx_s2;
  reg [      2:0] wr_slot_s2;
  reg [     15:0] wr_gen_s2;
  reg [      1:0] wr_engine_s2;

  assign wr_move_s1 = wr_valid_s1 && wr_aged_s1 && !wr_valid_s2;

  always @(posedge clk) begin
    if (wr_move_s1) begin
      wr_tag_s2 <= wr_tag_s1;
      wr_status_s2 <= wr_status_s1;
      wr_flags_s2 <= wr_flags_s1;
      wr_score_s2 <= wr_score_s1;
      wr_spans_s2 <= wr_spans_s1;
      wr_words_s2 <= wr_words_s1;
      wr_cookie_s2 <= disp_tag_cookie;
      wr_queue_s2 <= disp_tag_queue;
      wr_sqidx_s2 <= disp_tag_sqidx;
      wr_slot_s2 <= disp_tag_slot;
      wr_gen_s2 <= disp_tag_gen;
      wr_engine_s2 <= disp_tag_engine;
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
  wire wr_move_s3;

  wire wr_squash_s2 = disp_tag_squash[wr_tag_s2];
  wire wr_skip = wr_valid_s2 && wr_squash_s2;
  wire wr_move_s2 = wr_valid_s2 && !wr_squash_s2 && !wr_valid_s3;
  wire [127:0] wr_alloc_masked;
  wire [11:0] wr_alloc_idx = wr_alloc_masked[16*wr_queue_s2+:12];
  wire wr_alloc_phase = wr_alloc_phase_q[wr_queue_s2];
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
    end else begin
      if (wr_move_s1) begin
        wr_valid_s2 <= 1'b1;
      end else if (wr_move_s2 || wr_skip) begin
        wr_valid_s2 <= 1'b0;
      end
      if (wr_move_s2) begin
        wr_valid_s3 <= 1'b1;
      end else if (wr_move_s3) begin
        wr_valid_s3 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_move_s2) begin
      wr_entry_s3 <= wr_entry;
      wr_lo_s3 <= {1'b0, regs_cq_base[64*wr_queue_s2+5+:12]} + {1'b0, wr_alloc_idx};
      wr_hi_s3 <= regs_cq_base[64*wr_queue_s2+17+:47];
      wr_queue_s3 <= wr_queue_s2;
      wr_tag_s3 <= wr_tag_s2;
    end
  end

  // write issue
  reg            wr_awvalid_q;
  reg  [   63:0] wr_awaddr_q;
  reg            wr_wvalid_q;
  reg  [  255:0] wr_wdata_q;
  wire           wr_b_in_ready;
  wire           wr_b_out_valid;
  wire [B_W-1:0] wr_b_out;

  // fifo occupancy used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    4:0] wr_b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_move_s3 = wr_valid_s3 && !wr_awvalid_q && !wr_wvalid_q && wr_b_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_awvalid_q <= 1'b0;
      wr_wvalid_q  <= 1'b0;
    end else begin
      if (wr_move_s3) begin
        wr_awvalid_q <= 1'b1;
      end else if (m_axi_awready) begin
        wr_awvalid_q <= 1'b0;
      end
      if (wr_move_s3) begin
        wr_wvalid_q <= 1'b1;
      end else if (m_axi_wready) begin
        wr_wvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_move_s3) begin
      wr_awaddr_q <= {wr_hi_s3 + {46'd0, wr_lo_s3[12]}, wr_lo_s3[11:0], 5'd0};
      wr_wdata_q  <= wr_entry_s3;
    end
  end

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
  assign m_axi_wstrb = {CLN_AXI_STRB_W{1'b1}};
  assign m_axi_wlast = 1'b1;
  assign m_axi_wvalid = wr_wvalid_q;

  // write responses return in issue order
  cln_fifo #(
      .DATA_W(B_W),
      .DEPTH (B_DEPTH)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_move_s3),
      .in_ready (wr_b_in_ready),
      .in_data  ({wr_queue_s3, wr_tag_s3}),
      .out_valid(wr_b_out_valid),
      .out_ready(m_axi_bvalid && m_axi_bready),
      .out_data (wr_b_out),
      .count    (wr_b_count)
  );

  // a skip owns the release port for its cycle
  assign m_axi_bready = wr_b_out_valid && !wr_skip;

  wire [      2:0] wr_b_queue = wr_b_out[TAG_W+:CLN_QUEUE_W];
  wire [TAG_W-1:0] wr_b_tag = wr_b_out[0+:TAG_W];
  wire             wr_b_take = m_axi_bvalid && m_axi_bready;
  wire             wr_b_live = wr_b_take && !disp_tag_squash[wr_b_tag];
  wire             wr_b_error = m_axi_bresp != CLN_RESP_OKAY;

  // ring state
  reg  [    127:0] wr_tail_q;
  reg  [      7:0] wr_phase_q;
  reg  [      7:0] wr_cpl_done_q;
  reg  [      7:0] wr_fatal_q;
  reg              wr_release_valid_q;
  reg  [TAG_W-1:0] wr_release_tag_q;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire [15:0] wr_mask = ring_mask(regs_cq_size[4*queue+:4]);
      wire [15:0] wr_tail_next = ((wr_tail_q[16*queue+:16] & wr_mask) + 16'd1) & wr_mask;
      wire [15:0] wr_alloc_next_q = (wr_alloc_masked[16*queue+:16] + 16'd1) & wr_mask;

      // a size written while the queue is idle must not leave an index outside the ring
      assign wr_alloc_masked[16*queue+:16] = wr_alloc_idx_q[16*queue+:16] & wr_mask;
      wire wr_b_hit = wr_b_live && wr_b_queue == queue;
      wire wr_alloc_hit = wr_move_s2 && wr_queue_s2 == queue;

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

  // release, together with the tail so the credit count never dips
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_release_valid_q <= 1'b0;
      wr_release_tag_q   <= {TAG_W{1'b0}};
    end else begin
      wr_release_valid_q <= wr_b_take || wr_skip;
      if (wr_b_take) begin
        wr_release_tag_q <= wr_b_tag;
      end else if (wr_skip) begin
        wr_release_tag_q <= wr_tag_s2;
      end
    end
  end

  assign wr_release_valid = wr_release_valid_q;
  assign wr_release_tag = wr_release_tag_q;
  assign wr_cq_tail = wr_tail_q;
  assign wr_cq_phase = wr_phase_q;
  assign wr_cpl_done = wr_cpl_done_q;
  assign wr_q_fatal = wr_fatal_q;

endmodule
