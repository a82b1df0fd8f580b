module cln_map_chain_ctrl (
    input wire clk,
    input wire rst_n,

    // start and cancel
    input  wire        map_chain_start_valid,
    output wire        chain_start_ready,
    input  wire [12:0] map_chain_count,
    input  wire [ 4:0] map_chain_k,
    input  wire [15:0] map_chain_maxdist,
    input  wire [15:0] map_chain_maxgap,
    input  wire [ 7:0] map_chain_wlin,
    input  wire [ 7:0] map_chain_wlog,
    input  wire        map_chain_cancel,

    // sorted anchors
    output wire        chain_rd_en,
    output wire [11:0] chain_rd_addr,
    input  wire [48:0] chain_rd_anchor,

    // dp words
    output wire        chain_wr_en,
    output wire [11:0] chain_wr_addr,
    output wire [63:0] chain_wr_data,

    // end of the job
    output wire chain_done_valid,
    input  wire map_chain_done_ready,

    // anchor i and the candidates of this phase, one slice per lane
    output reg  [ 48:0] chain_cur_q,
    output wire [783:0] chain_cand,
    output wire [ 15:0] chain_cand_valid,

    // job parameters
    output reg [ 4:0] chain_k_q,
    output reg [15:0] chain_maxdist_q,
    output reg [15:0] chain_maxgap_q,
    output reg [ 7:0] chain_wlin_q,
    output reg [ 7:0] chain_wlog_q,

    // add stage, f(j) of each lane
    output wire         chain_add_valid,
    output wire [  1:0] chain_add_phase,
    output wire [271:0] chain_add_f,

    // lane 0's cost, and the best of each group of four lanes
    input wire               score_first_ok,
    input wire signed [17:0] score_first_cost,
    input wire        [95:0] score_mid_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = CLN_MAP_ANC_IDX_W;
  localparam CNT_W = CLN_MAP_ANC_CNT_W;
  localparam F_W = CLN_MAP_CHAIN_F_W;
  localparam COST_W = CLN_MAP_CHAIN_COST_W;
  localparam SC_W = COST_W + 1;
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

  // job control
  reg  [      2:0] chain_state_q;
  reg  [CNT_W-1:0] chain_count_q;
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

  // a cancel ends the job at this edge, also in the cycle of its start
  // handshake, and the done follows in the next cycle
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
            if (map_chain_count == {CNT_W{1'b0}} || map_chain_cancel) begin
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
      if (map_chain_cancel && chain_state_q != ST_IDLE && chain_state_q != ST_DONE) begin
        chain_state_q <= ST_DONE;
        chain_rd_en_q <= 1'b0;
      end
    end
  end

  assign chain_start_ready = chain_state_q == ST_IDLE;
  assign chain_done_valid  = chain_state_q == ST_DONE;
  assign chain_rd_en       = chain_rd_en_q;
  assign chain_rd_addr     = chain_rd_addr_q;

  // anchor i and the 64 before it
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

  // lane l of phase p takes d = 16 (3 - p) + l + 1
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_cand
      assign chain_cand[ANC_W*lane+:ANC_W] = chain_phase_q[1] ?
          (chain_phase_q[0] ? chain_window_q[ANC_W*lane+:ANC_W] :
                              chain_window_q[ANC_W*(LANES+lane)+:ANC_W]) :
          (chain_phase_q[0] ? chain_window_q[ANC_W*(2*LANES+lane)+:ANC_W] :
                              chain_window_q[ANC_W*(3*LANES+lane)+:ANC_W]);
      assign chain_cand_valid[lane] = chain_phase_q[1] ?
          (chain_phase_q[0] ? chain_exists_q[lane] : chain_exists_q[LANES+lane]) :
          (chain_phase_q[0] ? chain_exists_q[2*LANES+lane] : chain_exists_q[3*LANES+lane]);
    end
  endgenerate

  // stage tokens, entry s belongs to the registers after stage s + 1
  reg [  STAGES-1:0] tok_valid_q;
  reg [2*STAGES-1:0] tok_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= {STAGES{1'b0}};
      tok_phase_q <= {(2 * STAGES) {1'b0}};
    end else begin
      tok_valid_q <= map_chain_cancel ? {STAGES{1'b0}} : {tok_valid_q[STAGES-2:0], chain_run};
      tok_phase_q <= {tok_phase_q[2*STAGES-3:0], chain_phase_q};
    end
  end

  assign chain_add_valid = tok_valid_q[5];
  assign chain_add_phase = tok_phase_q[11:10];
  wire                acc_valid = tok_valid_q[8];
  wire [         1:0] acc_phase = tok_phase_q[17:16];
  wire                rest_valid = tok_valid_q[9] && tok_phase_q[19:18] == 2'd3;

  // f history, newest first
  reg  [F_W*HIST-1:0] hist_f_q;
  reg  [     F_W-1:0] fin_f;
  wire                fin_push;

  always @(posedge clk) begin
    if (fin_push) begin
      hist_f_q <= {hist_f_q[F_W*(HIST-1)-1:0], fin_f};
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hist
      assign chain_add_f[F_W*lane+:F_W] = chain_add_phase[1] ?
          (chain_add_phase[0] ? hist_f_q[F_W*((lane+HIST-1)%HIST)+:F_W] :
                                hist_f_q[F_W*(LANES+lane-1)+:F_W]) :
          (chain_add_phase[0] ? hist_f_q[F_W*(2*LANES+lane-1)+:F_W] :
                                hist_f_q[F_W*(3*LANES+lane-2)+:F_W]);
    end
  endgenerate

  // cost of d = 1, held until f(i - 1) is known
  reg                     add_c1_ok_q;
  reg signed [COST_W-1:0] add_c1_cost_q;

  always @(posedge clk) begin
    if (chain_add_valid && chain_add_phase == 2'd3) begin
      add_c1_ok_q   <= score_first_ok;
      add_c1_cost_q <= score_first_cost;
    end
  end

  // 4 to 1
  wire [NODE_W-1:0] tree_top;
  reg  [NODE_W-1:0] tree_top_q;

  cln_map_chain_max4 #(
      .SC_W  (SC_W),
      .NODE_W(NODE_W)
  ) u_max (
      .max_nodes(score_mid_q),
      .max_node (tree_top)
  );

  always @(posedge clk) begin
    tree_top_q <= tree_top;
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
      fin_valid_q <= rest_valid && !map_chain_cancel;
    end
  end

  always @(posedge clk) begin
    if (rest_valid) begin
      rest_gt_q <= run_valid_q && run_sc_q > chain_k_sc;
      rest_sc_q <= run_sc_q;
      rest_pred_q <= fin_index - {{(IDX_W - DIST_W) {1'b0}}, run_dist_q} - 1'b1;
      last_ok_q <= add_c1_ok_q;
      last_sc_q <= $signed(
          {2'b00, hist_f_q[F_W-1:0]}
      ) + $signed(
          {add_c1_cost_q[COST_W-1], add_c1_cost_q}
      );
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
      chain_wr_en_q <= fin_push && !map_chain_cancel;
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
        {(WORD_W - CLN_MAP_DP_PRED_VALID - 1) {1'b0}},
        fin_pred_valid,
        fin_pred,
        {(CLN_MAP_DP_PRED_LSB - F_W) {1'b0}},
        fin_f
      };
    end
  end

  assign chain_wr_en   = chain_wr_en_q;
  assign chain_wr_addr = chain_wr_addr_q;
  assign chain_wr_data = chain_wr_data_q;

endmodule
