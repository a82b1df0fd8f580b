module cln_map_chain_score #(
    // lane index of the first of the eight lanes
    parameter FIRST_LANE = 0
) (
    input wire clk,

    // anchor i and the candidates of this phase, one slice per lane
    input wire [ 48:0] chain_cur_q,
    input wire [391:0] chain_cand,
    input wire [  7:0] chain_cand_valid,

    // job parameters
    input wire [ 4:0] chain_k_q,
    input wire [15:0] chain_maxdist_q,
    input wire [15:0] chain_maxgap_q,
    input wire [ 7:0] chain_wlin_q,
    input wire [ 7:0] chain_wlog_q,

    // add stage, f(j) of each lane
    input wire         chain_add_valid,
    input wire [  1:0] chain_add_phase,
    input wire [135:0] chain_add_f,

    // first lane's cost, for d = 1
    output wire               score_first_ok,
    output wire signed [17:0] score_first_cost,

    // best of lanes 0 to 3 and of lanes 4 to 7, {valid, lane, sc}
    output reg [47:0] score_mid_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 8;
  localparam LANE_W = 4;
  localparam ANC_W = CLN_MAP_SORT_KEY_W;
  localparam F_W = CLN_MAP_CHAIN_F_W;
  localparam COST_W = CLN_MAP_CHAIN_COST_W;
  localparam SC_W = COST_W + 1;
  localparam NODE_W = 1 + LANE_W + SC_W;

  // parameters copied next to the lanes, to keep the products off the port
  reg [ 4:0] score_k_q;
  reg [15:0] score_maxdist_q;
  reg [15:0] score_maxgap_q;
  reg [ 7:0] score_wlin_q;
  reg [ 7:0] score_wlog_q;

  always @(posedge clk) begin
    score_k_q       <= chain_k_q;
    score_maxdist_q <= chain_maxdist_q;
    score_maxgap_q  <= chain_maxgap_q;
    score_wlin_q    <= chain_wlin_q;
    score_wlog_q    <= chain_wlog_q;
  end

  // candidate costs
  wire [       LANES-1:0] lane_ok;
  wire [COST_W*LANES-1:0] lane_cost;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ANC_W-1:0] cand = chain_cand[ANC_W*lane+:ANC_W];

      cln_map_chain_lane u_lane (
          .clk              (clk),
          .chain_anc_r      (chain_cur_q[CLN_MAP_ANC_R_LSB+:32]),
          .chain_anc_q      (chain_cur_q[CLN_MAP_ANC_Q_LSB+:16]),
          .chain_anc_strand (chain_cur_q[CLN_MAP_ANC_STRAND]),
          .chain_cand_valid (chain_cand_valid[lane]),
          .chain_cand_r     (cand[CLN_MAP_ANC_R_LSB+:32]),
          .chain_cand_q     (cand[CLN_MAP_ANC_Q_LSB+:16]),
          .chain_cand_strand(cand[CLN_MAP_ANC_STRAND]),
          .chain_k          (score_k_q),
          .chain_maxdist    (score_maxdist_q),
          .chain_maxgap     (score_maxgap_q),
          .chain_wlin       (score_wlin_q),
          .chain_wlog       (score_wlog_q),
          .lane_ok_q        (lane_ok[lane]),
          .lane_cost_q      (lane_cost[COST_W*lane+:COST_W])
      );
    end
  endgenerate

  assign score_first_ok   = lane_ok[0];
  assign score_first_cost = lane_cost[COST_W-1:0];

  // add stage, sc(j) = f(j) + cost
  reg [NODE_W*LANES-1:0] score_add_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_add
      localparam [LANE_W-1:0] LANE_INDEX = FIRST_LANE + lane;
      wire [F_W-1:0] add_f = chain_add_f[F_W*lane+:F_W];
      wire signed [SC_W-1:0] add_sc = $signed(
          {2'b00, add_f}
      ) + $signed(
          {lane_cost[COST_W*lane+COST_W-1], lane_cost[COST_W*lane+:COST_W]}
      );
      // d = 1 of phase 3 waits for f(i - 1) in the last stage
      wire add_ok = lane_ok[lane] && !(FIRST_LANE + lane == 0 && chain_add_phase == 2'd3);
      always @(posedge clk) begin
        score_add_q[NODE_W*lane+:NODE_W] <= {chain_add_valid && add_ok, LANE_INDEX, add_sc};
      end
    end
  endgenerate

  // 8 to 2
  genvar group;
  generate
    for (group = 0; group < 2; group = group + 1) begin : g_tree
      wire [NODE_W-1:0] group_max;

      cln_map_chain_max4 #(
          .SC_W  (SC_W),
          .NODE_W(NODE_W)
      ) u_max (
          .max_nodes(score_add_q[4*NODE_W*group+:4*NODE_W]),
          .max_node (group_max)
      );

      always @(posedge clk) begin
        score_mid_q[NODE_W*group+:NODE_W] <= group_max;
      end
    end
  endgenerate

endmodule
