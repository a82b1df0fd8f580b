module cln_regs #(
    parameter NUM_ENGINES = 4,
    parameter NUM_CELLS   = 64
) (
    input wire clk,
    input wire rst_n,

    // axi4-lite slave, byte lanes come from wstrb
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_axil_awaddr,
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq,

    // queue configuration
    output wire [            7:0] regs_q_enable,
    output wire [            7:0] regs_q_drain,
    output wire [           63:0] regs_q_weight,
    output wire [            7:0] regs_q_abort,
    output wire [            7:0] regs_q_reset,
    output wire [          511:0] regs_sq_base,
    output wire [          511:0] regs_cq_base,
    output wire [           31:0] regs_sq_size,
    output wire [           31:0] regs_cq_size,
    output wire [          127:0] regs_sq_tail,
    output wire [          127:0] regs_cq_head,
    output wire [NUM_ENGINES-1:0] regs_eng_park,

    // queue state
    input wire [127:0] disp_sq_head,
    input wire [ 47:0] disp_q_inflight,
    input wire [  7:0] disp_q_idle,
    input wire [  7:0] disp_q_abort_busy,
    input wire [  7:0] disp_q_reset_busy,
    input wire [  7:0] disp_q_reset_done,
    input wire [127:0] wr_cq_tail,
    input wire [  7:0] wr_cq_phase,
    input wire [  7:0] wr_cpl_done,
    input wire [  7:0] wr_q_fatal,

    // engines
    input wire [  NUM_ENGINES-1:0] eng_busy,
    input wire [7*NUM_ENGINES-1:0] eng_cells,

    // profile store
    output wire [ 63:0] regs_prof_addr,
    output wire         regs_prof_cmd_valid,
    output wire [  2:0] regs_prof_cmd_slot,
    input  wire         prof_busy,
    input  wire         prof_result_valid,
    input  wire [  3:0] prof_result_code,
    input  wire [  2:0] prof_result_slot,
    input  wire [ 15:0] prof_result_gen,
    input  wire [  7:0] prof_slot_committing,
    input  wire [ 95:0] prof_pins,
    input  wire [127:0] prof_slot_gen,
    input  wire [  7:0] prof_slot_copy
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_QUEUES = CLN_NUM_QUEUES;
  localparam IRQ_W = CLN_IRQ_FATAL + 1;
  localparam CELLS_SUM_W = 7 + $clog2(NUM_ENGINES + 1);
  localparam [5:0] QUEUE_BLOCK_FIRST = CLN_REG_QUEUE_BASE[11:6];
  localparam [5:0] QUEUE_BLOCK_LAST = QUEUE_BLOCK_FIRST + NUM_QUEUES[5:0] - 6'd1;
  localparam [6:0] PROF_SLOT_BLOCK = CLN_REG_PROF_SLOT[11:5];
  localparam [6:0] PROF_PINS_BLOCK = CLN_REG_PROF_PINS[11:5];
  localparam [31:0] BUILD_VALUE = {
    8'd0,
    NUM_CELLS[7:0],
    4'd0,
    NUM_ENGINES[3:0],
    5'd0,
    CLN_HAS_ADAPTIVE[0],
    CLN_HAS_PROTEIN[0],
    CLN_HAS_TRACEBACK[0]
  };

  // write channel
  reg         regs_aw_full_q;
  reg  [11:2] regs_aw_addr_q;
  reg         regs_w_full_q;
  reg  [31:0] regs_w_data_q;
  reg  [ 3:0] regs_w_strb_q;
  reg         regs_bvalid_q;
  wire        regs_wr_exec;
  wire [31:0] regs_wr_mask;
  wire [31:0] regs_wr_keep;
  wire [31:0] regs_wr_bits;

  // awready and wready follow the synchronized reset directly, so a write held by the host from the
  // first cycle after reset is accepted as soon as the reset releases
  assign s_axil_awready = rst_n && !regs_aw_full_q;
  assign s_axil_wready = rst_n && !regs_w_full_q;
  assign s_axil_bvalid = regs_bvalid_q;
  assign s_axil_bresp = CLN_RESP_OKAY;

  assign regs_wr_exec = regs_aw_full_q && regs_w_full_q && !regs_bvalid_q;
  assign regs_wr_mask = {
    {8{regs_w_strb_q[3]}}, {8{regs_w_strb_q[2]}}, {8{regs_w_strb_q[1]}}, {8{regs_w_strb_q[0]}}
  };
  assign regs_wr_keep = ~regs_wr_mask;
  assign regs_wr_bits = regs_w_data_q & regs_wr_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_aw_full_q <= 1'b0;
      regs_w_full_q  <= 1'b0;
      regs_bvalid_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        regs_aw_full_q <= 1'b1;
      end else if (regs_wr_exec) begin
        regs_aw_full_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        regs_w_full_q <= 1'b1;
      end else if (regs_wr_exec) begin
        regs_w_full_q <= 1'b0;
      end
      if (regs_wr_exec) begin
        regs_bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        regs_bvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      regs_aw_addr_q <= s_axil_awaddr[11:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      regs_w_data_q <= s_axil_wdata;
      regs_w_strb_q <= s_axil_wstrb;
    end
  end

  // write decode
  wire [9:0] regs_wr_word = regs_aw_addr_q;
  wire [5:0] regs_wr_block = regs_aw_addr_q[11:6];
  wire [5:0] regs_wr_offset = {regs_aw_addr_q[5:2], 2'b00};
  wire [2:0] regs_wr_queue = regs_wr_block[2:0] - QUEUE_BLOCK_FIRST[2:0];
  wire regs_wr_in_queue = regs_wr_block >= QUEUE_BLOCK_FIRST && regs_wr_block <= QUEUE_BLOCK_LAST;

  wire regs_wr_irq_status = regs_wr_exec && regs_wr_word == CLN_REG_IRQ_STATUS[11:2];
  wire regs_wr_irq_enable = regs_wr_exec && regs_wr_word == CLN_REG_IRQ_ENABLE[11:2];
  wire regs_wr_prof_lo = regs_wr_exec && regs_wr_word == CLN_REG_PROF_ADDR_LO[11:2];
  wire regs_wr_prof_hi = regs_wr_exec && regs_wr_word == CLN_REG_PROF_ADDR_HI[11:2];
  wire regs_wr_prof_cmd = regs_wr_exec && regs_wr_word == CLN_REG_PROF_CMD[11:2];
  wire regs_wr_park = regs_wr_exec && regs_wr_word == CLN_REG_ENG_PARK[11:2];

  // global registers
  reg [IRQ_W-1:0] regs_irq_status_q;
  reg [IRQ_W-1:0] regs_irq_enable_q;
  reg [63:0] regs_prof_addr_q;
  reg regs_prof_cmd_valid_q;
  reg [2:0] regs_prof_cmd_slot_q;
  reg [3:0] regs_prof_code_q;
  reg [2:0] regs_prof_slot_q;
  reg [15:0] regs_prof_gen_q;
  reg [NUM_ENGINES-1:0] regs_park_q;
  reg regs_irq_q;
  reg [7:0] regs_fatal_seen_q;
  wire [7:0] regs_q_cause;
  wire [IRQ_W-1:0] regs_irq_set;
  wire regs_prof_failed = prof_result_code == CLN_PRES_REJECTED ||
      prof_result_code == CLN_PRES_READ_ERR;
  wire [IRQ_W-1:0] regs_irq_clear;
  wire [IRQ_W-1:0] regs_irq_next;

  assign regs_irq_set = {
    |(wr_q_fatal & ~regs_fatal_seen_q),
    prof_result_valid && regs_prof_failed,
    prof_result_valid && prof_result_code == CLN_PRES_DONE,
    regs_q_cause
  };
  assign regs_irq_clear = regs_wr_irq_status ? regs_wr_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};
  assign regs_irq_next = (regs_irq_status_q & ~regs_irq_clear) | regs_irq_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_q <= {IRQ_W{1'b0}};
      regs_irq_enable_q <= {IRQ_W{1'b0}};
      regs_prof_addr_q <= 64'd0;
      regs_prof_cmd_valid_q <= 1'b0;
      regs_prof_cmd_slot_q <= 3'd0;
      regs_prof_code_q <= CLN_PRES_NONE;
      regs_prof_slot_q <= 3'd0;
      regs_prof_gen_q <= 16'd0;
      regs_park_q <= {NUM_ENGINES{1'b0}};
      regs_irq_q <= 1'b0;
      regs_fatal_seen_q <= 8'd0;
    end else begin
      regs_irq_status_q <= regs_irq_next;
      regs_irq_q <= |(regs_irq_next & regs_irq_enable_q);
      regs_fatal_seen_q <= wr_q_fatal;
      if (regs_wr_irq_enable) begin
        regs_irq_enable_q <= regs_irq_enable_q & regs_wr_keep[IRQ_W-1:0] | regs_wr_bits[IRQ_W-1:0];
      end
      if (regs_wr_prof_lo) begin
        regs_prof_addr_q[31:0] <= regs_prof_addr_q[31:0] & regs_wr_keep | regs_wr_bits;
      end
      if (regs_wr_prof_hi) begin
        regs_prof_addr_q[63:32] <= regs_prof_addr_q[63:32] & regs_wr_keep | regs_wr_bits;
      end
      // unwritten bytes of the command count as zero
      regs_prof_cmd_valid_q <= regs_wr_prof_cmd && regs_wr_bits[CLN_PCMD_GO];
      if (regs_wr_prof_cmd) begin
        regs_prof_cmd_slot_q <= regs_wr_bits[2:0];
      end
      if (prof_result_valid) begin
        regs_prof_code_q <= prof_result_code;
        regs_prof_slot_q <= prof_result_slot;
        if (prof_result_code == CLN_PRES_DONE) begin
          regs_prof_gen_q <= prof_result_gen;
        end
      end
      if (regs_wr_park) begin
        regs_park_q <= regs_park_q & regs_wr_keep[NUM_ENGINES-1:0] | regs_wr_bits[NUM_ENGINES-1:0];
      end
    end
  end

  assign irq = regs_irq_q;
  assign regs_prof_addr = regs_prof_addr_q;
  assign regs_prof_cmd_valid = regs_prof_cmd_valid_q;
  assign regs_prof_cmd_slot = regs_prof_cmd_slot_q;
  assign regs_eng_park = regs_park_q;

  // cell counter
  reg     [7*NUM_ENGINES-1:0] regs_cells_in_q;
  reg     [  CELLS_SUM_W-1:0] regs_cells_sum_q;
  reg     [             31:0] regs_cells_lo_q;
  reg                         regs_cells_carry_q;
  reg     [             31:0] regs_cells_hi_q;
  reg     [             31:0] regs_cells_lo_d_q;
  reg     [             31:0] regs_cells_hi_latch_q;
  reg     [  CELLS_SUM_W-1:0] regs_cells_sum;
  wire    [             32:0] regs_cells_lo_next;

  integer                     engine;
  always @* begin
    regs_cells_sum = {CELLS_SUM_W{1'b0}};
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      regs_cells_sum = regs_cells_sum + {{(CELLS_SUM_W - 7) {1'b0}}, regs_cells_in_q[7*engine+:7]};
    end
  end

  assign regs_cells_lo_next = {1'b0, regs_cells_lo_q} +
      {{(33 - CELLS_SUM_W) {1'b0}}, regs_cells_sum_q};

  // the high word takes the carry one cycle late, so {hi, delayed lo} is always a consistent pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cells_in_q <= {7 * NUM_ENGINES{1'b0}};
      regs_cells_sum_q <= {CELLS_SUM_W{1'b0}};
      regs_cells_lo_q <= 32'd0;
      regs_cells_carry_q <= 1'b0;
      regs_cells_hi_q <= 32'd0;
      regs_cells_lo_d_q <= 32'd0;
    end else begin
      regs_cells_in_q <= eng_cells;
      regs_cells_sum_q <= regs_cells_sum;
      {regs_cells_carry_q, regs_cells_lo_q} <= regs_cells_lo_next;
      regs_cells_hi_q <= regs_cells_hi_q + {31'd0, regs_cells_carry_q};
      regs_cells_lo_d_q <= regs_cells_lo_q;
    end
  end

  // queue registers
  wire [255:0] regs_coal;
  wire [255:0] regs_count;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      reg  [63:0] regs_sq_base_q;
      reg  [63:0] regs_cq_base_q;
      reg  [ 3:0] regs_sq_size_q;
      reg  [ 3:0] regs_cq_size_q;
      reg  [15:0] regs_sq_tail_q;
      reg  [15:0] regs_cq_head_q;
      reg         regs_enable_q;
      reg         regs_drain_q;
      reg  [ 7:0] regs_weight_q;
      reg         regs_abort_q;
      reg         regs_reset_q;
      reg  [31:0] regs_coal_q;
      reg  [31:0] regs_count_q;
      reg  [ 7:0] regs_coal_count_q;
      reg  [23:0] regs_coal_timer_q;
      reg         regs_coal_run_q;

      wire        regs_hit = regs_wr_exec && regs_wr_in_queue && regs_wr_queue == queue;
      wire        regs_cfg_open = !regs_enable_q && disp_q_idle[queue];
      wire        regs_ctrl_hit = regs_hit && regs_wr_offset == CLN_QREG_CTRL;
      wire        regs_abort_hit = regs_ctrl_hit && regs_wr_bits[CLN_QCTRL_ABORT];
      wire        regs_reset_hit = regs_ctrl_hit && regs_wr_bits[CLN_QCTRL_RESET];
      wire [15:0] regs_ctrl_old = {regs_weight_q, 6'd0, regs_drain_q, regs_enable_q};
      wire [15:0] regs_ctrl_new = regs_ctrl_old & regs_wr_keep[15:0] | regs_wr_bits[15:0];

      // configuration and doorbells
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_sq_base_q <= 64'd0;
          regs_cq_base_q <= 64'd0;
          regs_sq_size_q <= 4'd0;
          regs_cq_size_q <= 4'd0;
          regs_sq_tail_q <= 16'd0;
          regs_cq_head_q <= 16'd0;
          regs_enable_q <= 1'b0;
          regs_drain_q <= 1'b0;
          regs_weight_q <= 8'd0;
          regs_abort_q <= 1'b0;
          regs_reset_q <= 1'b0;
          regs_coal_q <= 32'd0;
        end else begin
          regs_abort_q <= regs_abort_hit;
          regs_reset_q <= regs_reset_hit;

          if (disp_q_reset_done[queue]) begin
            regs_sq_tail_q <= 16'd0;
            regs_cq_head_q <= 16'd0;
          end

          if (regs_hit) begin
            case (regs_wr_offset)
              CLN_QREG_SQ_BASE_LO: begin
                if (regs_cfg_open) begin
                  regs_sq_base_q[31:6] <= regs_sq_base_q[31:6] & regs_wr_keep[31:6] |
                      regs_wr_bits[31:6];
                end
              end
              CLN_QREG_SQ_BASE_HI: begin
                if (regs_cfg_open) begin
                  regs_sq_base_q[63:32] <= regs_sq_base_q[63:32] & regs_wr_keep | regs_wr_bits;
                end
              end
              CLN_QREG_CQ_BASE_LO: begin
                if (regs_cfg_open) begin
                  regs_cq_base_q[31:5] <= regs_cq_base_q[31:5] & regs_wr_keep[31:5] |
                      regs_wr_bits[31:5];
                end
              end
              CLN_QREG_CQ_BASE_HI: begin
                if (regs_cfg_open) begin
                  regs_cq_base_q[63:32] <= regs_cq_base_q[63:32] & regs_wr_keep | regs_wr_bits;
                end
              end
              CLN_QREG_SIZE: begin
                if (regs_cfg_open && regs_wr_mask[0]) begin
                  regs_sq_size_q <= regs_w_data_q[3:0];
                end
                if (regs_cfg_open && regs_wr_mask[8]) begin
                  regs_cq_size_q <= regs_w_data_q[11:8];
                end
              end
              CLN_QREG_SQ_TAIL: begin
                regs_sq_tail_q <= regs_sq_tail_q & regs_wr_keep[15:0] | regs_wr_bits[15:0];
              end
              CLN_QREG_CQ_HEAD: begin
                regs_cq_head_q <= regs_cq_head_q & regs_wr_keep[15:0] | regs_wr_bits[15:0];
              end
              CLN_QREG_CTRL: begin
                regs_enable_q <= regs_ctrl_new[CLN_QCTRL_ENABLE] && !regs_reset_hit;
                regs_drain_q  <= regs_ctrl_new[CLN_QCTRL_DRAIN] && !regs_reset_hit;
                regs_weight_q <= regs_ctrl_new[CLN_QCTRL_WEIGHT_LSB+:8];
              end
              CLN_QREG_COAL: begin
                regs_coal_q <= regs_coal_q & regs_wr_keep | regs_wr_bits;
              end
              default: begin
              end
            endcase
          end
        end
      end

      // completion count and coalescing
      wire [ 7:0] regs_coal_threshold = regs_coal_q[7:0] == 8'd0 ? 8'd1 : regs_coal_q[7:0];
      wire [23:0] regs_coal_limit = regs_coal_q[31:8];
      wire [ 8:0] regs_coal_count_next = {1'b0, regs_coal_count_q} + 9'd1;
      wire        regs_coal_count_fire = regs_coal_count_next >= {1'b0, regs_coal_threshold};
      wire        regs_coal_timer_fire = regs_coal_run_q && regs_coal_timer_q == 24'd1;

      assign regs_q_cause[queue] = wr_cpl_done[queue] && regs_coal_count_fire ||
          regs_coal_timer_fire;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_count_q <= 32'd0;
          regs_coal_count_q <= 8'd0;
          regs_coal_timer_q <= 24'd0;
          regs_coal_run_q <= 1'b0;
        end else begin
          if (wr_cpl_done[queue]) begin
            regs_count_q <= regs_count_q + 32'd1;
          end
          if (regs_q_cause[queue]) begin
            regs_coal_count_q <= 8'd0;
            regs_coal_run_q   <= 1'b0;
          end else begin
            if (wr_cpl_done[queue]) begin
              regs_coal_count_q <= regs_coal_count_next[7:0];
            end
            if (wr_cpl_done[queue] && !regs_coal_run_q && regs_coal_limit != 24'd0) begin
              regs_coal_run_q   <= 1'b1;
              regs_coal_timer_q <= regs_coal_limit;
            end else if (regs_coal_run_q) begin
              regs_coal_timer_q <= regs_coal_timer_q - 24'd1;
            end
          end
        end
      end

      assign regs_q_enable[queue] = regs_enable_q;
      assign regs_q_drain[queue] = regs_drain_q;
      assign regs_q_weight[8*queue+:8] = regs_weight_q;
      assign regs_q_abort[queue] = regs_abort_q;
      assign regs_q_reset[queue] = regs_reset_q;
      assign regs_sq_base[64*queue+:64] = regs_sq_base_q;
      assign regs_cq_base[64*queue+:64] = regs_cq_base_q;
      assign regs_sq_size[4*queue+:4] = regs_sq_size_q;
      assign regs_cq_size[4*queue+:4] = regs_cq_size_q;
      assign regs_sq_tail[16*queue+:16] = regs_sq_tail_q;
      assign regs_cq_head[16*queue+:16] = regs_cq_head_q;
      assign regs_coal[32*queue+:32] = regs_coal_q;
      assign regs_count[32*queue+:32] = regs_count_q;
    end
  endgenerate

  // read channel
  reg regs_rd_busy_q;
  reg regs_rd_s1_q;
  reg regs_rd_s2_q;
  reg [11:2] regs_rd_addr_q;
  reg [31:0] regs_rd_global_q;
  reg [31:0] regs_rd_queue_q;
  reg regs_rd_in_queue_q;
  reg regs_rvalid_q;
  reg [31:0] regs_rdata_q;
  reg [31:0] regs_rd_global;
  reg [31:0] regs_rd_queue_value;

  wire [9:0] regs_rd_word = regs_rd_addr_q;
  wire [5:0] regs_rd_block = regs_rd_addr_q[11:6];
  wire [6:0] regs_rd_slot_block = regs_rd_addr_q[11:5];
  wire [2:0] regs_rd_slot = regs_rd_addr_q[4:2];
  wire [5:0] regs_rd_offset = {regs_rd_addr_q[5:2], 2'b00};
  wire [2:0] regs_rd_queue = regs_rd_block[2:0] - QUEUE_BLOCK_FIRST[2:0];
  wire regs_rd_in_queue = regs_rd_block >= QUEUE_BLOCK_FIRST && regs_rd_block <= QUEUE_BLOCK_LAST;
  wire regs_rd_cells_lo = regs_rd_s1_q && regs_rd_word == CLN_REG_CELLS_LO[11:2];

  assign s_axil_arready = rst_n && !regs_rd_busy_q;
  assign s_axil_rvalid  = regs_rvalid_q;
  assign s_axil_rdata   = regs_rdata_q;
  assign s_axil_rresp   = CLN_RESP_OKAY;

  // global read mux
  always @* begin
    regs_rd_global = 32'd0;
    case (regs_rd_word)
      CLN_REG_VERSION[11:2]: regs_rd_global = CLN_VERSION;
      CLN_REG_BUILD[11:2]: regs_rd_global = BUILD_VALUE;
      CLN_REG_IRQ_STATUS[11:2]: regs_rd_global[IRQ_W-1:0] = regs_irq_status_q;
      CLN_REG_IRQ_ENABLE[11:2]: regs_rd_global[IRQ_W-1:0] = regs_irq_enable_q;
      CLN_REG_PROF_ADDR_LO[11:2]: regs_rd_global = regs_prof_addr_q[31:0];
      CLN_REG_PROF_ADDR_HI[11:2]: regs_rd_global = regs_prof_addr_q[63:32];
      CLN_REG_PROF_STATUS[11:2]: begin
        // busy until the command's result is latched, so a read never pairs idle with a stale result
        regs_rd_global[0] = prof_busy | regs_prof_cmd_valid_q | prof_result_valid;
        regs_rd_global[7:4] = regs_prof_code_q;
        regs_rd_global[10:8] = regs_prof_slot_q;
        regs_rd_global[31:16] = regs_prof_gen_q;
      end
      CLN_REG_ENG_PARK[11:2]: regs_rd_global[NUM_ENGINES-1:0] = regs_park_q;
      CLN_REG_ENG_STATUS[11:2]: begin
        regs_rd_global[NUM_ENGINES-1:0] = regs_park_q & ~eng_busy;
        regs_rd_global[8+:NUM_ENGINES]  = eng_busy;
      end
      CLN_REG_CELLS_LO[11:2]: regs_rd_global = regs_cells_lo_d_q;
      CLN_REG_CELLS_HI[11:2]: regs_rd_global = regs_cells_hi_latch_q;
      default: begin
        if (regs_rd_slot_block == PROF_SLOT_BLOCK) begin
          regs_rd_global[15:0] = prof_slot_gen[16*regs_rd_slot+:16];
          regs_rd_global[16]   = prof_slot_copy[regs_rd_slot];
          regs_rd_global[17]   = prof_slot_committing[regs_rd_slot];
        end
        if (regs_rd_slot_block == PROF_PINS_BLOCK) begin
          regs_rd_global[5:0]  = prof_pins[12*regs_rd_slot+:6];
          regs_rd_global[13:8] = prof_pins[12*regs_rd_slot+6+:6];
        end
      end
    endcase
  end

  // queue read mux
  always @* begin
    regs_rd_queue_value = 32'd0;
    case (regs_rd_offset)
      CLN_QREG_SQ_BASE_LO: regs_rd_queue_value = regs_sq_base[64*regs_rd_queue+:32];
      CLN_QREG_SQ_BASE_HI: regs_rd_queue_value = regs_sq_base[64*regs_rd_queue+32+:32];
      CLN_QREG_CQ_BASE_LO: regs_rd_queue_value = regs_cq_base[64*regs_rd_queue+:32];
      CLN_QREG_CQ_BASE_HI: regs_rd_queue_value = regs_cq_base[64*regs_rd_queue+32+:32];
      CLN_QREG_SIZE: begin
        regs_rd_queue_value[3:0]  = regs_sq_size[4*regs_rd_queue+:4];
        regs_rd_queue_value[11:8] = regs_cq_size[4*regs_rd_queue+:4];
      end
      CLN_QREG_SQ_TAIL: regs_rd_queue_value[15:0] = regs_sq_tail[16*regs_rd_queue+:16];
      CLN_QREG_SQ_HEAD: regs_rd_queue_value[15:0] = disp_sq_head[16*regs_rd_queue+:16];
      CLN_QREG_CQ_HEAD: regs_rd_queue_value[15:0] = regs_cq_head[16*regs_rd_queue+:16];
      CLN_QREG_CQ_TAIL: begin
        regs_rd_queue_value[15:0] = wr_cq_tail[16*regs_rd_queue+:16];
        regs_rd_queue_value[31]   = wr_cq_phase[regs_rd_queue];
      end
      CLN_QREG_CTRL: begin
        regs_rd_queue_value[CLN_QCTRL_ENABLE] = regs_q_enable[regs_rd_queue];
        regs_rd_queue_value[CLN_QCTRL_DRAIN] = regs_q_drain[regs_rd_queue];
        regs_rd_queue_value[CLN_QCTRL_WEIGHT_LSB+:8] = regs_q_weight[8*regs_rd_queue+:8];
      end
      CLN_QREG_STATUS: begin
        regs_rd_queue_value[CLN_QSTAT_IDLE] = disp_q_idle[regs_rd_queue];
        regs_rd_queue_value[CLN_QSTAT_ABORT_BUSY] = disp_q_abort_busy[regs_rd_queue];
        regs_rd_queue_value[CLN_QSTAT_RESET_BUSY] = disp_q_reset_busy[regs_rd_queue];
        regs_rd_queue_value[CLN_QSTAT_FATAL] = wr_q_fatal[regs_rd_queue];
        regs_rd_queue_value[CLN_QSTAT_INFLIGHT_LSB+:6] = disp_q_inflight[6*regs_rd_queue+:6];
      end
      CLN_QREG_COAL: regs_rd_queue_value = regs_coal[32*regs_rd_queue+:32];
      CLN_QREG_COUNT: regs_rd_queue_value = regs_count[32*regs_rd_queue+:32];
      default: begin
      end
    endcase
  end

  // read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rd_busy_q <= 1'b0;
      regs_rd_s1_q <= 1'b0;
      regs_rd_s2_q <= 1'b0;
      regs_rvalid_q <= 1'b0;
      regs_cells_hi_latch_q <= 32'd0;
    end else begin
      regs_rd_s1_q <= s_axil_arvalid && s_axil_arready;
      regs_rd_s2_q <= regs_rd_s1_q;
      if (s_axil_arvalid && s_axil_arready) begin
        regs_rd_busy_q <= 1'b1;
      end else if (regs_rvalid_q && s_axil_rready) begin
        regs_rd_busy_q <= 1'b0;
      end
      if (regs_rd_s2_q) begin
        regs_rvalid_q <= 1'b1;
      end else if (s_axil_rready) begin
        regs_rvalid_q <= 1'b0;
      end
      if (regs_rd_cells_lo) begin
        regs_cells_hi_latch_q <= regs_cells_hi_q;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      regs_rd_addr_q <= s_axil_araddr[11:2];
    end
    if (regs_rd_s1_q) begin
      regs_rd_global_q   <= regs_rd_global;
      regs_rd_queue_q    <= regs_rd_queue_value;
      regs_rd_in_queue_q <= regs_rd_in_queue;
    end
    if (regs_rd_s2_q) begin
      regs_rdata_q <= regs_rd_in_queue_q ? regs_rd_queue_q : regs_rd_global_q;
    end
  end

endmodule
