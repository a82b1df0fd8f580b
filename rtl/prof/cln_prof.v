module cln_prof #(
    parameter NUM_ENGINES = 4,
    parameter NUM_CELLS   = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [             63:0] regs_prof_addr,
    input  wire                     regs_prof_cmd_valid,
    input  wire [              2:0] regs_prof_cmd_slot,
    output wire                     prof_busy,
    output reg                      prof_result_valid,
    output reg  [              3:0] prof_result_code,
    output reg  [              2:0] prof_result_slot,
    output reg  [             15:0] prof_result_gen,
    output wire [              7:0] prof_slot_committing,
    output wire [        8*2*6-1:0] prof_pins,
    output wire [         8*16-1:0] prof_slot_gen,
    output wire [              7:0] prof_slot_copy,
    input  wire                     disp_pin_valid,
    input  wire [              2:0] disp_pin_slot,
    input  wire                     disp_unpin_valid,
    input  wire [              2:0] disp_unpin_slot,
    input  wire                     disp_unpin_copy,
    input  wire [  NUM_ENGINES-1:0] eng_tbl_req_valid,
    output wire [  NUM_ENGINES-1:0] prof_tbl_req_ready,
    input  wire [3*NUM_ENGINES-1:0] eng_tbl_req_slot,
    input  wire [  NUM_ENGINES-1:0] eng_tbl_req_copy,
    input  wire [6*NUM_ENGINES-1:0] eng_tbl_req_row,
    output reg  [  NUM_ENGINES-1:0] prof_tbl_rsp_valid,
    output reg  [            255:0] prof_tbl_rsp_data,
    input  wire                     map_tbl_req_valid,
    output wire                     prof_map_tbl_req_ready,
    input  wire [              2:0] map_tbl_req_slot,
    input  wire                     map_tbl_req_copy,
    output reg                      prof_map_tbl_rsp_valid,
    output wire                     prof_rdma_req_valid,
    input  wire                     rdma_req_ready,
    output wire [             63:0] prof_rdma_req_addr,
    output wire [             19:0] prof_rdma_req_len,
    input  wire                     rdma_rsp_valid,
    output wire                     prof_rdma_rsp_ready,
    input  wire [            255:0] rdma_rsp_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // every beat of a profile image is full, so the byte count is not needed
    input  wire [              5:0] rdma_rsp_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     rdma_rsp_last,
    input  wire                     rdma_rsp_error
);

  // the shared definitions are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_COPIES = 2 * CLN_NUM_SLOTS;
  localparam COPY_W = CLN_SLOT_W + 1;
  localparam ROW_ADDR_W = 5;
  localparam ROW_SEL_W = 6;
  localparam ROW_W = CLN_AXI_DATA_W;
  localparam ENTRY_W = CLN_SUB_W;
  localparam ENTRIES = CLN_PROF_ROWS;
  localparam TREE_LEVELS = 5;
  localparam HDR_RAW_W = CLN_PROF_SMAX_DNA_LSB;
  localparam HDR_W = CLN_PROF_HDR_W;
  localparam SECOND_W = HDR_W - CLN_PROF_GO2_LSB;
  localparam BEAT_W = 6;
  localparam [BEAT_W-1:0] LAST_ROW_BEAT = CLN_PROF_ROWS;
  localparam [BEAT_W-1:0] DNA_ROW_BEATS = CLN_DNA_SYMS;
  localparam [19:0] IMAGE_BYTES = CLN_PROF_BYTES;
  localparam [ENTRY_W-1:0] ENTRY_MAX = 8'h7f;
  localparam [ENTRY_W-1:0] ENTRY_MIN = 8'h80;
  localparam [ENTRY_W-1:0] NUM_CELLS_BYTE = NUM_CELLS;
  localparam [CLN_GEN_W-1:0] GEN_LAST = {CLN_GEN_W{1'b1}};
  localparam [CLN_GEN_W-1:0] GEN_FIRST = 1;
  localparam [ENTRY_W+3:0] RANGE_LIMIT = CLN_PROF_RANGE_LIMIT;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REQ = 3'd1;
  localparam [2:0] ST_RECV = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_SUM = 3'd4;
  localparam [2:0] ST_DECIDE = 3'd5;

  integer                     index;

  // slot state
  reg     [    CLN_GEN_W-1:0] slot_gen_q   [0:CLN_NUM_SLOTS-1];
  reg     [CLN_NUM_SLOTS-1:0] slot_copy_q;
  reg     [    CLN_PIN_W-1:0] pin_count_q  [   0:NUM_COPIES-1];
  reg     [    HDR_RAW_W-1:0] copy_hdr_q   [   0:NUM_COPIES-1];
  reg     [    2*ENTRY_W-1:0] copy_smax_q  [   0:NUM_COPIES-1];
  reg     [     SECOND_W-1:0] copy_second_q[   0:NUM_COPIES-1];

  genvar slot_index;
  genvar copy_index;
  generate
    for (slot_index = 0; slot_index < CLN_NUM_SLOTS; slot_index = slot_index + 1) begin : g_slot_out
      assign prof_slot_gen[CLN_GEN_W*slot_index+:CLN_GEN_W] = slot_gen_q[slot_index];
    end
    for (copy_index = 0; copy_index < NUM_COPIES; copy_index = copy_index + 1) begin : g_pin_out
      assign prof_pins[CLN_PIN_W*copy_index+:CLN_PIN_W] = pin_count_q[copy_index];
    end
  endgenerate
  assign prof_slot_copy = slot_copy_q;

  // pin counts
  wire [COPY_W-1:0] pin_copy = {disp_pin_slot, slot_copy_q[disp_pin_slot]};
  wire [COPY_W-1:0] unpin_copy = {disp_unpin_slot, disp_unpin_copy};

  generate
    for (copy_index = 0; copy_index < NUM_COPIES; copy_index = copy_index + 1) begin : g_pin
      localparam [COPY_W-1:0] THIS_COPY = copy_index;

      wire pin_up = disp_pin_valid && pin_copy == THIS_COPY;
      wire pin_down = disp_unpin_valid && unpin_copy == THIS_COPY;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pin_count_q[copy_index] <= {CLN_PIN_W{1'b0}};
        end else if (pin_up && !pin_down) begin
          pin_count_q[copy_index] <= pin_count_q[copy_index] + 1'b1;
        end else if (pin_down && !pin_up) begin
          pin_count_q[copy_index] <= pin_count_q[copy_index] - 1'b1;
        end
      end
    end
  endgenerate

  // command check
  reg  [           2:0] commit_state_q;
  reg  [CLN_SLOT_W-1:0] commit_slot_q;
  reg  [    COPY_W-1:0] commit_copy_q;
  reg  [          63:0] commit_addr_q;
  reg  [ CLN_GEN_W-1:0] commit_gen_q;
  reg                   commit_error_q;

  wire [    COPY_W-1:0] cmd_shadow = {regs_prof_cmd_slot, !slot_copy_q[regs_prof_cmd_slot]};
  wire                  cmd_pinned = pin_count_q[cmd_shadow] != {CLN_PIN_W{1'b0}};
  wire                  cmd_refuse = regs_prof_cmd_valid && (prof_busy || cmd_pinned);
  wire                  cmd_start = regs_prof_cmd_valid && !prof_busy && !cmd_pinned;
  wire [ CLN_GEN_W-1:0] cmd_gen = slot_gen_q[regs_prof_cmd_slot];

  assign prof_busy = commit_state_q != ST_IDLE;
  assign prof_slot_committing = prof_busy ? (8'd1 << commit_slot_q) : 8'd0;
  assign prof_rdma_req_valid = commit_state_q == ST_REQ;
  assign prof_rdma_req_addr = commit_addr_q;
  assign prof_rdma_req_len = IMAGE_BYTES;
  assign prof_rdma_rsp_ready = commit_state_q == ST_RECV;

  wire              rsp_take = rdma_rsp_valid && prof_rdma_rsp_ready;

  // image beats
  reg               beat_valid_q;
  reg               beat_last_q;
  reg  [BEAT_W-1:0] beat_index_q;
  reg  [ ROW_W-1:0] beat_data_q;
  reg  [BEAT_W-1:0] rx_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_index_q <= {BEAT_W{1'b0}};
      rx_index_q   <= {BEAT_W{1'b0}};
    end else begin
      beat_valid_q <= rsp_take;
      beat_last_q  <= rsp_take && rdma_rsp_last;
      if (rsp_take) begin
        beat_index_q <= rx_index_q;
        rx_index_q   <= rdma_rsp_last ? {BEAT_W{1'b0}} : rx_index_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      beat_data_q <= rdma_rsp_data;
    end
  end

  wire beat_header = beat_valid_q && beat_index_q == {BEAT_W{1'b0}};
  wire beat_row = beat_valid_q && beat_index_q != {BEAT_W{1'b0}} && beat_index_q <= LAST_ROW_BEAT;
  wire beat_dna = beat_row && beat_index_q <= DNA_ROW_BEATS;
  wire [ROW_ADDR_W-1:0] beat_row_addr = beat_index_q[ROW_ADDR_W-1:0] - 1'b1;

  // header fields under check
  reg [ENTRY_W-1:0] hdr_open_q;
  reg [ENTRY_W-1:0] hdr_extend_q;
  reg [ENTRY_W-1:0] hdr_open2_q;
  reg [ENTRY_W-1:0] hdr_extend2_q;
  reg hdr_two_piece_q;
  reg hdr_width_ok_q;

  wire [ENTRY_W-1:0] beat_width = beat_data_q[CLN_PROF_WIDTH_LSB+:ENTRY_W];
  wire [ENTRY_W-1:0] beat_open2 = beat_data_q[ENTRY_W*CLN_PROF_IMG_GO2_BYTE+:ENTRY_W];
  wire [ENTRY_W-1:0] beat_extend2 = beat_data_q[ENTRY_W*CLN_PROF_IMG_GE2_BYTE+:ENTRY_W];
  wire beat_two_piece = beat_data_q[CLN_PROF_FLAGS_LSB+CLN_PROF_FLAG_TWO_PIECE];

  // the second piece reads 0 unless the flag asks for it
  wire [SECOND_W-1:0] beat_second = beat_two_piece ? {beat_extend2, beat_open2} : {SECOND_W{1'b0}};

  always @(posedge clk) begin
    if (beat_header) begin
      hdr_open_q      <= beat_data_q[CLN_PROF_GO_LSB+:ENTRY_W];
      hdr_extend_q    <= beat_data_q[CLN_PROF_GE_LSB+:ENTRY_W];
      hdr_open2_q     <= beat_open2;
      hdr_extend2_q   <= beat_extend2;
      hdr_two_piece_q <= beat_two_piece;
      hdr_width_ok_q  <= beat_width != {ENTRY_W{1'b0}} && beat_width <= NUM_CELLS_BYTE;
    end
  end

  // first gap symbol of each piece. These registers run without an enable, because the header beat comes
  // first and the table reduction behind it takes longer than the two stages here
  reg  [ENTRY_W:0] gap_first_q;
  reg  [ENTRY_W:0] gap_second_q;

  wire [ENTRY_W:0] gap_first_sum = {1'b0, hdr_open_q} + {1'b0, hdr_extend_q};
  wire [ENTRY_W:0] gap_second_sum = {1'b0, hdr_open2_q} + {1'b0, hdr_extend2_q};

  always @(posedge clk) begin
    gap_first_q  <= gap_first_sum;
    gap_second_q <= hdr_two_piece_q ? gap_second_sum : {(ENTRY_W + 1) {1'b0}};
  end

  // minimum and maximum of every row
  genvar level;
  genvar pair;
  generate
    for (level = 0; level < TREE_LEVELS; level = level + 1) begin : g_tree
      localparam IN_COUNT = ENTRIES >> level;
      localparam OUT_COUNT = IN_COUNT / 2;

      wire [ ENTRY_W*IN_COUNT-1:0] max_in;
      wire [ ENTRY_W*IN_COUNT-1:0] min_in;
      wire                         valid_in;
      wire                         last_in;
      reg  [ENTRY_W*OUT_COUNT-1:0] max_q;
      reg  [ENTRY_W*OUT_COUNT-1:0] min_q;
      reg                          valid_q;
      reg                          last_q;

      if (level == 0) begin : g_first
        assign max_in   = beat_data_q;
        assign min_in   = beat_data_q;
        assign valid_in = beat_row;
        assign last_in  = beat_last_q;
      end else begin : g_next
        assign max_in   = g_tree[level-1].max_q;
        assign min_in   = g_tree[level-1].min_q;
        assign valid_in = g_tree[level-1].valid_q;
        assign last_in  = g_tree[level-1].last_q;
      end

      for (pair = 0; pair < OUT_COUNT; pair = pair + 1) begin : g_pair
        wire signed [ENTRY_W-1:0] max_a = max_in[ENTRY_W*(2*pair)+:ENTRY_W];
        wire signed [ENTRY_W-1:0] max_b = max_in[ENTRY_W*(2*pair+1)+:ENTRY_W];
        wire signed [ENTRY_W-1:0] min_a = min_in[ENTRY_W*(2*pair)+:ENTRY_W];
        wire signed [ENTRY_W-1:0] min_b = min_in[ENTRY_W*(2*pair+1)+:ENTRY_W];

        always @(posedge clk) begin
          if (valid_in) begin
            max_q[ENTRY_W*pair+:ENTRY_W] <= (max_a > max_b) ? max_a : max_b;
            min_q[ENTRY_W*pair+:ENTRY_W] <= (min_a < min_b) ? min_a : min_b;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          last_q  <= 1'b0;
        end else begin
          valid_q <= valid_in;
          last_q  <= last_in;
        end
      end
    end
  endgenerate

  wire                      tree_valid = g_tree[TREE_LEVELS-1].valid_q;
  wire                      tree_last = g_tree[TREE_LEVELS-1].last_q;
  wire signed [ENTRY_W-1:0] tree_max = g_tree[TREE_LEVELS-1].max_q;
  wire signed [ENTRY_W-1:0] tree_min = g_tree[TREE_LEVELS-1].min_q;

  // maximum of rows and columns 0 to 4
  reg signed  [ENTRY_W-1:0] dna_pair_q                                 [0:2];
  reg signed  [ENTRY_W-1:0] dna_quad_q                                 [0:1];
  reg signed  [ENTRY_W-1:0] dna_max_q;
  reg                       dna_pair_valid_q;
  reg                       dna_quad_valid_q;
  reg                       dna_max_valid_q;

  wire signed [ENTRY_W-1:0] dna_entry                                  [0:4];
  generate
    for (pair = 0; pair < CLN_DNA_SYMS; pair = pair + 1) begin : g_dna_entry
      assign dna_entry[pair] = beat_data_q[ENTRY_W*pair+:ENTRY_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (beat_dna) begin
      dna_pair_q[0] <= (dna_entry[0] > dna_entry[1]) ? dna_entry[0] : dna_entry[1];
      dna_pair_q[1] <= (dna_entry[2] > dna_entry[3]) ? dna_entry[2] : dna_entry[3];
      dna_pair_q[2] <= dna_entry[4];
    end
    if (dna_pair_valid_q) begin
      dna_quad_q[0] <= (dna_pair_q[0] > dna_pair_q[1]) ? dna_pair_q[0] : dna_pair_q[1];
      dna_quad_q[1] <= dna_pair_q[2];
    end
    if (dna_quad_valid_q) begin
      dna_max_q <= (dna_quad_q[0] > dna_quad_q[1]) ? dna_quad_q[0] : dna_quad_q[1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dna_pair_valid_q <= 1'b0;
      dna_quad_valid_q <= 1'b0;
      dna_max_valid_q  <= 1'b0;
    end else begin
      dna_pair_valid_q <= beat_dna;
      dna_quad_valid_q <= dna_pair_valid_q;
      dna_max_valid_q  <= dna_quad_valid_q;
    end
  end

  // running extremes
  reg signed [ENTRY_W-1:0] acc_max_q;
  reg signed [ENTRY_W-1:0] acc_min_q;
  reg signed [ENTRY_W-1:0] acc_dna_q;

  always @(posedge clk) begin
    if (cmd_start) begin
      acc_max_q <= ENTRY_MIN;
      acc_min_q <= ENTRY_MAX;
      acc_dna_q <= ENTRY_MIN;
    end else begin
      if (tree_valid && tree_max > acc_max_q) begin
        acc_max_q <= tree_max;
      end
      if (tree_valid && tree_min < acc_min_q) begin
        acc_min_q <= tree_min;
      end
      if (dna_max_valid_q && dna_max_q > acc_dna_q) begin
        acc_dna_q <= dna_max_q;
      end
    end
  end

  // range check
  reg [ENTRY_W:0] range_table_q;
  reg [ENTRY_W+2:0] range_gap_q;

  wire [ENTRY_W:0] range_pos = acc_max_q[ENTRY_W-1] ? {(ENTRY_W + 1) {1'b0}} : {1'b0, acc_max_q};
  wire [ENTRY_W:0] range_neg = acc_min_q[ENTRY_W-1] ? -{acc_min_q[ENTRY_W-1], acc_min_q} :
                                                      {(ENTRY_W + 1) {1'b0}};
  wire [ENTRY_W:0] range_gap_max = (gap_second_q > gap_first_q) ? gap_second_q : gap_first_q;
  wire [ENTRY_W+3:0] range_total = {3'b000, range_table_q} + {1'b0, range_gap_q};
  wire range_ok = range_total <= RANGE_LIMIT;
  wire commit_pass = !commit_error_q && hdr_width_ok_q && range_ok;

  always @(posedge clk) begin
    if (commit_state_q == ST_SUM) begin
      range_table_q <= range_pos + range_neg;
      range_gap_q   <= {range_gap_max, 2'b00};
    end
  end

  wire [3:0] decide_code = commit_error_q ? CLN_PRES_READ_ERR :
                           commit_pass ? CLN_PRES_DONE : CLN_PRES_REJECTED;
  wire commit_end = commit_state_q == ST_DECIDE;
  wire commit_swap = commit_end && commit_pass;

  // commit sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= ST_IDLE;
      commit_slot_q  <= {CLN_SLOT_W{1'b0}};
      commit_copy_q  <= {COPY_W{1'b0}};
      commit_addr_q  <= 64'd0;
      commit_gen_q   <= {CLN_GEN_W{1'b0}};
      commit_error_q <= 1'b0;
    end else begin
      case (commit_state_q)
        ST_IDLE: begin
          if (cmd_start) begin
            commit_state_q <= ST_REQ;
            commit_slot_q  <= regs_prof_cmd_slot;
            commit_copy_q  <= cmd_shadow;
            commit_addr_q  <= regs_prof_addr;
            commit_gen_q   <= (cmd_gen == GEN_LAST) ? GEN_FIRST : cmd_gen + 1'b1;
            commit_error_q <= 1'b0;
          end
        end
        ST_REQ: begin
          if (rdma_req_ready) begin
            commit_state_q <= ST_RECV;
          end
        end
        ST_RECV: begin
          if (rsp_take) begin
            commit_error_q <= commit_error_q || rdma_rsp_error;
            if (rdma_rsp_last) begin
              commit_state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (tree_last) begin
            commit_state_q <= ST_SUM;
          end
        end
        ST_SUM: begin
          commit_state_q <= ST_DECIDE;
        end
        ST_DECIDE: begin
          commit_state_q <= ST_IDLE;
        end
        default: begin
          commit_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // swap and header
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_copy_q <= {CLN_NUM_SLOTS{1'b0}};
      for (index = 0; index < CLN_NUM_SLOTS; index = index + 1) begin
        slot_gen_q[index] <= {CLN_GEN_W{1'b0}};
      end
      for (index = 0; index < NUM_COPIES; index = index + 1) begin
        copy_hdr_q[index]    <= {HDR_RAW_W{1'b0}};
        copy_smax_q[index]   <= {(2 * ENTRY_W) {1'b0}};
        copy_second_q[index] <= {SECOND_W{1'b0}};
      end
    end else begin
      if (beat_header) begin
        copy_hdr_q[commit_copy_q]    <= beat_data_q[HDR_RAW_W-1:0];
        copy_second_q[commit_copy_q] <= beat_second;
      end
      if (commit_swap) begin
        slot_copy_q[commit_slot_q] <= !slot_copy_q[commit_slot_q];
        slot_gen_q[commit_slot_q]  <= commit_gen_q;
        copy_smax_q[commit_copy_q] <= {acc_max_q, acc_dna_q};
      end
    end
  end

  // results
  reg        result_held_q;
  reg  [3:0] result_held_code_q;

  // a refusal in the cycle a commit ends goes out first and the commit's result a cycle later, so the
  // result fields are left holding the commit's result
  wire       result_defer = commit_end && cmd_refuse;
  wire       result_commit = commit_end || result_held_q;
  wire [3:0] result_commit_code = result_held_q ? result_held_code_q : decide_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_result_valid  <= 1'b0;
      prof_result_code   <= CLN_PRES_NONE;
      prof_result_slot   <= {CLN_SLOT_W{1'b0}};
      prof_result_gen    <= {CLN_GEN_W{1'b0}};
      result_held_q      <= 1'b0;
      result_held_code_q <= CLN_PRES_NONE;
    end else begin
      prof_result_valid <= result_commit || cmd_refuse;
      result_held_q     <= result_defer;
      if (result_defer) begin
        result_held_code_q <= decide_code;
      end

      if (cmd_refuse) begin
        prof_result_code <= CLN_PRES_BUSY;
        prof_result_slot <= regs_prof_cmd_slot;
      end else if (result_commit) begin
        prof_result_code <= result_commit_code;
        prof_result_slot <= commit_slot_q;
        if (result_commit_code == CLN_PRES_DONE) begin
          prof_result_gen <= commit_gen_q;
        end
      end
    end
  end

  // table read arbitration, the map stage after the engines, asking for the header row only
  localparam READERS = NUM_ENGINES + 1;
  localparam [ROW_SEL_W-1:0] HEADER_ROW = 6'd32;
  wire [  READERS-1:0] tbl_req_valid = {map_tbl_req_valid, eng_tbl_req_valid};
  reg  [  READERS-1:0] tbl_mask_q;
  wire [  READERS-1:0] tbl_masked = tbl_req_valid & tbl_mask_q;
  wire [  READERS-1:0] tbl_pick = (|tbl_masked) ? tbl_masked : tbl_req_valid;
  wire [  READERS-1:0] tbl_grant = tbl_pick & (~tbl_pick + 1'b1);
  reg  [   COPY_W-1:0] tbl_sel_copy;
  reg  [ROW_SEL_W-1:0] tbl_sel_row;

  assign prof_tbl_req_ready = tbl_grant[NUM_ENGINES-1:0];
  assign prof_map_tbl_req_ready = tbl_grant[NUM_ENGINES];

  always @(*) begin
    tbl_sel_copy = {map_tbl_req_slot, map_tbl_req_copy};
    tbl_sel_row  = HEADER_ROW;
    for (index = 0; index < NUM_ENGINES; index = index + 1) begin
      if (tbl_grant[index]) begin
        tbl_sel_copy = {eng_tbl_req_slot[CLN_SLOT_W*index+:CLN_SLOT_W], eng_tbl_req_copy[index]};
        tbl_sel_row  = eng_tbl_req_row[ROW_SEL_W*index+:ROW_SEL_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_mask_q <= {READERS{1'b1}};
    end else if (|tbl_req_valid) begin
      tbl_mask_q <= ~((tbl_grant << 1) - 1'b1);
    end
  end

  // table read pipeline
  reg                 rd_valid_q;
  reg [  READERS-1:0] rd_engine_q;
  reg [   COPY_W-1:0] rd_copy_q;
  reg [ROW_SEL_W-1:0] rd_row_q;
  reg                 out_valid_q;
  reg [  READERS-1:0] out_engine_q;
  reg [   COPY_W-1:0] out_copy_q;
  reg                 out_header_q;
  reg [    HDR_W-1:0] out_hdr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q             <= 1'b0;
      rd_engine_q            <= {READERS{1'b0}};
      rd_copy_q              <= {COPY_W{1'b0}};
      rd_row_q               <= {ROW_SEL_W{1'b0}};
      out_valid_q            <= 1'b0;
      out_engine_q           <= {READERS{1'b0}};
      out_copy_q             <= {COPY_W{1'b0}};
      out_header_q           <= 1'b0;
      prof_tbl_rsp_valid     <= {NUM_ENGINES{1'b0}};
      prof_map_tbl_rsp_valid <= 1'b0;
    end else begin
      rd_valid_q <= |tbl_grant;
      if (|tbl_grant) begin
        rd_engine_q <= tbl_grant;
        rd_copy_q   <= tbl_sel_copy;
        rd_row_q    <= tbl_sel_row;
      end
      out_valid_q <= rd_valid_q;
      if (rd_valid_q) begin
        out_engine_q <= rd_engine_q;
        out_copy_q   <= rd_copy_q;
        out_header_q <= rd_row_q[ROW_SEL_W-1];
      end
      prof_tbl_rsp_valid <= out_valid_q ? out_engine_q[NUM_ENGINES-1:0] : {NUM_ENGINES{1'b0}};
      prof_map_tbl_rsp_valid <= out_valid_q && out_engine_q[NUM_ENGINES];
    end
  end

  always @(posedge clk) begin
    if (rd_valid_q) begin
      out_hdr_q <= {copy_second_q[rd_copy_q], copy_smax_q[rd_copy_q], copy_hdr_q[rd_copy_q]};
    end
  end

  // table rams, one per copy
  wire [ROW_W-1:0] ram_rd_data       [0:NUM_COPIES-1];
  wire             ram_wr = beat_row;

  generate
    for (copy_index = 0; copy_index < NUM_COPIES; copy_index = copy_index + 1) begin : g_copy
      localparam [COPY_W-1:0] THIS_COPY = copy_index;

      wire copy_wr = ram_wr && commit_copy_q == THIS_COPY;
      wire copy_rd = rd_valid_q && !rd_row_q[ROW_SEL_W-1] && rd_copy_q == THIS_COPY;

      cln_ram_1p #(
          .DATA_W(ROW_W),
          .DEPTH (CLN_PROF_ROWS),
          .ADDR_W(ROW_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .en     (copy_wr || copy_rd),
          .we     (copy_wr),
          .addr   (copy_wr ? beat_row_addr : rd_row_q[ROW_ADDR_W-1:0]),
          .wr_data(beat_data_q),
          .rd_data(ram_rd_data[copy_index])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (out_valid_q) begin
      prof_tbl_rsp_data <= out_header_q ? {{(ROW_W - HDR_W) {1'b0}}, out_hdr_q} :
                                          ram_rd_data[out_copy_q];
    end
  end

endmodule
