module cln_map_chain (
    input wire clk,
    input wire rst_n,

    // start
    input  wire        map_chain_start_valid,
    output wire        chain_start_ready,
    input  wire [12:0] map_chain_count,
    input  wire [ 4:0] map_chain_k,
    input  wire [15:0] map_chain_maxdist,
    input  wire [15:0] map_chain_maxgap,
    input  wire [ 7:0] map_chain_wlin,
    input  wire [ 7:0] map_chain_wlog,

    // sorted anchors
    output wire        chain_rd_en,
    output wire [11:0] chain_rd_addr,
    // bits [63:49] of an anchor word are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] map_chain_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // dp words
    output wire        chain_wr_en,
    output wire [11:0] chain_wr_addr,
    output wire [63:0] chain_wr_data,

    // end of the job
    output wire chain_done_valid,
    input  wire map_chain_done_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = CLN_MAP_ANC_IDX_W;
  localparam CNT_W = CLN_MAP_ANC_CNT_W;
  localparam F_W = CLN_MAP_F_W;
  localparam SC_W = CLN_MAP_CHAIN_SCORE_W;
  localparam WORD_W = CLN_MAP_WORD_W;
  localparam PREDS = CLN_MAP_PREDS;
  localparam LANES = 16;
  localparam LANE_W = 4;
  localparam DIST_W = 6;
  localparam ANC_W = CLN_MAP_SORT_KEY_W;
  localparam NODE_W = 1 + LANE_W + SC_W;
  // f(i - d) sits at hist[d - 2], or at hist[d - 3] while phase 0 is added
  localparam HIST = PREDS - 2;
  // lane stages, the add, two tree stages and the running maximum
  localparam STAGES = 10;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FIRST = 3'd1;
  localparam [2:0] ST_LOAD = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  // lower lane index wins ties, as it holds the larger j
  function automatic beats;
    input [NODE_W-1:0] low;
    input [NODE_W-1:0] high;
    begin
      beats = high[NODE_W-1] &&
          (!low[NODE_W-1] || $signed(high[SC_W-1:0]) > $signed(low[SC_W-1:0]));
    end
  endfunction

  // four nodes, all six compares in parallel
  function automatic [NODE_W-1:0] node_max4;
    input [4*NODE_W-1:0] nodes;
    reg [NODE_W-1:0] node_0;
    reg [NODE_W-1:0] node_1;
    reg [NODE_W-1:0] node_2;
    reg [NODE_W-1:0] node_3;
    reg beats_01;
    reg beats_02;
    reg beats_03;
    reg beats_12;
    reg beats_13;
    reg beats_23;
    begin
      {node_3, node_2, node_1, node_0} = nodes;
      beats_01 = beats(node_0, node_1);
      beats_02 = beats(node_0, node_2);
      beats_03 = beats(node_0, node_3);
      beats_12 = beats(node_1, node_2);
      beats_13 = beats(node_1, node_3);
      beats_23 = beats(node_2, node_3);
      node_max4 = ({NODE_W{!beats_01 && !beats_02 && !beats_03}} & node_0) |
          ({NODE_W{beats_01 && !beats_12 && !beats_13}} & node_1) |
          ({NODE_W{beats_02 && beats_12 && !beats_23}} & node_2) |
          ({NODE_W{beats_03 && beats_13 && beats_23}} & node_3);
    end
  endfunction

  // job control
  reg  [      2:0] chain_state_q;
  reg  [CNT_W-1:0] chain_count_q;
  reg  [      4:0] chain_k_q;
  reg  [     15:0] chain_maxdist_q;
  reg  [     15:0] chain_maxgap_q;
  reg  [      7:0] chain_wlin_q;
  reg  [      7:0] chain_wlog_q;
  reg  [      1:0] chain_phase_q;
  reg  [IDX_W-1:0] chain_index_q;
  reg              chain_rd_en_q;
  reg  [IDX_W-1:0] chain_rd_addr_q;
  reg  [CNT_W-1:0] chain_fin_count_q;
  reg              chain_wr_en_q;

  wire             chain_start = map_chain_start_valid && chain_state_q == ST_IDLE;
  wire             chain_run = chain_state_q == ST_RUN;
  wire [CNT_W-1:0] chain_next = {1'b0, chain_index_q} + 1'b1;
  wire             chain_last = chain_next == chain_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_count_q   <= {CNT_W{1'b0}};
      chain_k_q       <= 5'd0;
      chain_maxdist_q <= 16'd0;
      chain_maxgap_q  <= 16'd0;
      chain_wlin_q    <= 8'd0;
      chain_wlog_q    <= 8'd0;
    end else if (chain_start) begin
      chain_count_q   <= map_chain_count;
      chain_k_q       <= map_chain_k;
      chain_maxdist_q <= map_chain_maxdist;
      chain_maxgap_q  <= map_chain_maxgap;
      chain_wlin_q    <= map_chain_wlin;
      chain_wlog_q    <= map_chain_wlog;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_state_q   <= ST_IDLE;
      chain_phase_q   <= 2'd0;
      chain_index_q   <= {IDX_W{1'b0}};
      chain_rd_en_q   <= 1'b0;
      chain_rd_addr_q <= {IDX_W{1'b0}};
    end else begin
      chain_rd_en_q <= 1'b0;
      case (chain_state_q)
        ST_IDLE: begin
          if (map_chain_start_valid) begin
            chain_index_q   <= {IDX_W{1'b0}};
            chain_rd_addr_q <= {IDX_W{1'b0}};
            if (map_chain_count == {CNT_W{1'b0}}) begin
              chain_state_q <= ST_DONE;
            end else begin
              chain_state_q <= ST_FIRST;
              chain_rd_en_q <= 1'b1;
            end
          end
        end
        ST_FIRST: chain_state_q <= ST_LOAD;
        ST_LOAD: begin
          chain_state_q <= ST_RUN;
          chain_phase_q <= 2'd0;
        end
        ST_RUN: begin
          chain_phase_q <= chain_phase_q + 2'd1;
          if (chain_phase_q == 2'd0 && !chain_last) begin
            chain_rd_en_q   <= 1'b1;
            chain_rd_addr_q <= chain_next[IDX_W-1:0];
          end
          if (chain_phase_q == 2'd3) begin
            if (chain_last) begin
              chain_state_q <= ST_DRAIN;
            end else begin
              chain_index_q <= chain_next[IDX_W-1:0];
            end
          end
        end
        ST_DRAIN: begin
          if (chain_fin_count_q == chain_count_q && !chain_wr_en_q) begin
            chain_state_q <= ST_DONE;
          end
        end
        default: begin
          if (map_chain_done_ready) begin
            chain_state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign chain_start_ready = chain_state_q == ST_IDLE;
  assign chain_done_valid  = chain_state_q == ST_DONE;
  assign chain_rd_en       = chain_rd_en_q;
  assign chain_rd_addr     = chain_rd_addr_q;

  // anchor i and the 64 before it
  wire [      ANC_W-1:0] chain_rd_anchor = map_chain_rd_data[ANC_W-1:0];
  reg  [      ANC_W-1:0] chain_cur_q;
  reg  [      ANC_W-1:0] chain_next_q;
  reg  [ANC_W*PREDS-1:0] chain_window_q;
  reg  [      PREDS-1:0] chain_exists_q;

  wire                   chain_push = chain_run && chain_phase_q == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_exists_q <= {PREDS{1'b0}};
    end else if (chain_start) begin
      chain_exists_q <= {PREDS{1'b0}};
    end else if (chain_push) begin
      chain_exists_q <= {chain_exists_q[PREDS-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (chain_state_q == ST_LOAD) begin
      chain_cur_q <= chain_rd_anchor;
    end else if (chain_push) begin
      chain_cur_q <= chain_next_q;
    end
    if (chain_run && chain_phase_q == 2'd2) begin
      chain_next_q <= chain_rd_anchor;
    end
    if (chain_push) begin
      chain_window_q <= {chain_window_q[ANC_W*(PREDS-1)-1:0], chain_cur_q};
    end
  end

  // stage tokens, entry s belongs to the registers after stage s + 1
  reg [  STAGES-1:0] tok_valid_q;
  reg [2*STAGES-1:0] tok_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= {STAGES{1'b0}};
      tok_phase_q <= {(2 * STAGES) {1'b0}};
    end else begin
      tok_valid_q <= {tok_valid_q[STAGES-2:0], chain_run};
      tok_phase_q <= {tok_phase_q[2*STAGES-3:0], chain_phase_q};
    end
  end

  wire                  add_valid = tok_valid_q[5];
  wire [           1:0] add_phase = tok_phase_q[11:10];
  wire                  acc_valid = tok_valid_q[8];
  wire [           1:0] acc_phase = tok_phase_q[17:16];
  wire                  rest_valid = tok_valid_q[9] && tok_phase_q[19:18] == 2'd3;

  // candidate costs, lane l of phase p takes d = 16 (3 - p) + l + 1
  wire [     LANES-1:0] lane_ok;
  wire [SC_W*LANES-1:0] lane_cost;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg [ANC_W-1:0] cand;
      reg cand_valid;
      always @(*) begin
        case (chain_phase_q)
          2'd0: begin
            cand       = chain_window_q[ANC_W*(3*LANES+lane)+:ANC_W];
            cand_valid = chain_exists_q[3*LANES+lane];
          end
          2'd1: begin
            cand       = chain_window_q[ANC_W*(2*LANES+lane)+:ANC_W];
            cand_valid = chain_exists_q[2*LANES+lane];
          end
          2'd2: begin
            cand       = chain_window_q[ANC_W*(LANES+lane)+:ANC_W];
            cand_valid = chain_exists_q[LANES+lane];
          end
          default: begin
            cand       = chain_window_q[ANC_W*lane+:ANC_W];
            cand_valid = chain_exists_q[lane];
          end
        endcase
      end

      cln_map_chain_lane u_lane (
          .clk              (clk),
          .chain_anc_r      (chain_cur_q[CLN_MAP_ANC_R_LSB+:32]),
          .chain_anc_q      (chain_cur_q[CLN_MAP_ANC_Q_LSB+:16]),
          .chain_anc_strand (chain_cur_q[CLN_MAP_ANC_STRAND]),
          .chain_cand_valid (cand_valid),
          .chain_cand_r     (cand[CLN_MAP_ANC_R_LSB+:32]),
          .chain_cand_q     (cand[CLN_MAP_ANC_Q_LSB+:16]),
          .chain_cand_strand(cand[CLN_MAP_ANC_STRAND]),
          .chain_k          (chain_k_q),
          .chain_maxdist    (chain_maxdist_q),
          .chain_maxgap     (chain_maxgap_q),
          .chain_wlin       (chain_wlin_q),
          .chain_wlog       (chain_wlog_q),
          .lane_ok_q        (lane_ok[lane]),
          .lane_cost_q      (lane_cost[SC_W*lane+:SC_W])
      );
    end
  endgenerate

  // f history, newest first
  reg  [F_W*HIST-1:0] hist_f_q;
  reg  [     F_W-1:0] fin_f;
  wire                fin_push;

  always @(posedge clk) begin
    if (fin_push) begin
      hist_f_q <= {hist_f_q[F_W*(HIST-1)-1:0], fin_f};
    end
  end

  // add stage, sc(j) = f(j) + cost
  reg [NODE_W*LANES-1:0] add_node_q;
  reg add_c1_ok_q;
  reg signed [SC_W-1:0] add_c1_cost_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_add
      localparam [LANE_W-1:0] LANE_INDEX = lane;
      reg [F_W-1:0] add_f;
      always @(*) begin
        case (add_phase)
          2'd0: add_f = hist_f_q[F_W*(3*LANES+lane-2)+:F_W];
          2'd1: add_f = hist_f_q[F_W*(2*LANES+lane-1)+:F_W];
          2'd2: add_f = hist_f_q[F_W*(LANES+lane-1)+:F_W];
          default: add_f = hist_f_q[F_W*((lane+HIST-1)%HIST)+:F_W];
        endcase
      end
      wire signed [SC_W-1:0] add_sc = $signed({1'b0, add_f}) + $signed(lane_cost[SC_W*lane+:SC_W]);
      // d = 1 of phase 3 waits for f(i - 1) in the last stage
      wire add_ok = lane_ok[lane] && !(lane == 0 && add_phase == 2'd3);
      always @(posedge clk) begin
        add_node_q[NODE_W*lane+:NODE_W] <= {add_valid && add_ok, LANE_INDEX, add_sc};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (add_valid && add_phase == 2'd3) begin
      add_c1_ok_q   <= lane_ok[0];
      add_c1_cost_q <= lane_cost[SC_W-1:0];
    end
  end

  // 16 to 4, then 4 to 1
  reg [4*NODE_W-1:0] tree_mid_q;
  reg [  NODE_W-1:0] tree_top_q;

  genvar group;
  generate
    for (group = 0; group < 4; group = group + 1) begin : g_tree
      always @(posedge clk) begin
        tree_mid_q[NODE_W*group+:NODE_W] <= node_max4(add_node_q[4*NODE_W*group+:4*NODE_W]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    tree_top_q <= node_max4(tree_mid_q);
  end

  // best of d = 2 to 64 over the four phases, a later phase holds smaller d and wins ties
  wire top_valid = tree_top_q[NODE_W-1];
  wire [LANE_W-1:0] top_lane = tree_top_q[SC_W+:LANE_W];
  wire signed [SC_W-1:0] top_sc = tree_top_q[SC_W-1:0];

  reg run_valid_q;
  reg signed [SC_W-1:0] run_sc_q;
  reg [DIST_W-1:0] run_dist_q;

  always @(posedge clk) begin
    if (acc_valid && (acc_phase == 2'd0 || top_valid && (!run_valid_q || top_sc >= run_sc_q))) begin
      run_valid_q <= top_valid;
      run_sc_q    <= top_sc;
      run_dist_q  <= {~acc_phase, top_lane};
    end
  end

  // last two stages, the loop from f(i - 1) to f(i)
  reg                     fin_valid_q;
  reg                     rest_gt_q;
  reg signed  [ SC_W-1:0] rest_sc_q;
  reg         [IDX_W-1:0] rest_pred_q;
  reg                     last_ok_q;
  reg signed  [ SC_W-1:0] last_sc_q;
  reg         [IDX_W-1:0] last_pred_q;
  reg         [IDX_W-1:0] fin_pred;
  reg                     fin_pred_valid;

  wire        [IDX_W-1:0] fin_index = chain_fin_count_q[IDX_W-1:0];
  wire signed [ SC_W-1:0] chain_k_sc = $signed({{(SC_W - 5) {1'b0}}, chain_k_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= rest_valid;
    end
  end

  always @(posedge clk) begin
    if (rest_valid) begin
      rest_gt_q   <= run_valid_q && run_sc_q > chain_k_sc;
      rest_sc_q   <= run_sc_q;
      rest_pred_q <= fin_index - {{(IDX_W - DIST_W) {1'b0}}, run_dist_q} - 1'b1;
      last_ok_q   <= add_c1_ok_q;
      last_sc_q   <= $signed({1'b0, hist_f_q[F_W-1:0]}) + add_c1_cost_q;
      last_pred_q <= fin_index - 1'b1;
    end
  end

  // three compares in parallel, d = 1 wins ties
  wire last_gt = last_ok_q && last_sc_q > chain_k_sc;
  wire last_take = last_gt && (!rest_gt_q || last_sc_q >= rest_sc_q);
  wire rest_take = rest_gt_q && !last_take;

  always @(*) begin
    fin_f          = {{(F_W - 5) {1'b0}}, chain_k_q};
    fin_pred       = {IDX_W{1'b0}};
    fin_pred_valid = 1'b0;
    if (last_take) begin
      fin_f          = last_sc_q[F_W-1:0];
      fin_pred       = last_pred_q;
      fin_pred_valid = 1'b1;
    end else if (rest_take) begin
      fin_f          = rest_sc_q[F_W-1:0];
      fin_pred       = rest_pred_q;
      fin_pred_valid = 1'b1;
    end
  end

  assign fin_push = fin_valid_q;

  // dp word writes
  reg [ IDX_W-1:0] chain_wr_addr_q;
  reg [WORD_W-1:0] chain_wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_fin_count_q <= {CNT_W{1'b0}};
      chain_wr_en_q     <= 1'b0;
    end else begin
      chain_wr_en_q <= fin_push;
      if (chain_start) begin
        chain_fin_count_q <= {CNT_W{1'b0}};
      end else if (fin_push) begin
        chain_fin_count_q <= chain_fin_count_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fin_push) begin
      chain_wr_addr_q <= fin_index;
      chain_wr_data_q <= {
        {(WORD_W - CLN_MAP_DP_PRED_VALID - 1) {1'b0}}, fin_pred_valid, fin_pred, fin_f
      };
    end
  end

  assign chain_wr_en   = chain_wr_en_q;
  assign chain_wr_addr = chain_wr_addr_q;
  assign chain_wr_data = chain_wr_data_q;

endmodule
