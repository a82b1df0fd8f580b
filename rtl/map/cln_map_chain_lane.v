module cln_map_chain_lane (
    input wire clk,

    // anchor i and one candidate j
    input wire [31:0] chain_anc_r,
    input wire [15:0] chain_anc_q,
    input wire        chain_anc_strand,
    input wire        chain_cand_valid,
    input wire [31:0] chain_cand_r,
    input wire [15:0] chain_cand_q,
    input wire        chain_cand_strand,

    // job parameters, constant while the job runs
    input wire [ 4:0] chain_k,
    input wire [15:0] chain_maxdist,
    input wire [15:0] chain_maxgap,
    input wire [ 7:0] chain_wlin,
    input wire [ 7:0] chain_wlog,

    // six cycles later
    output reg               lane_ok_q,
    output reg signed [17:0] lane_cost_q
);

  localparam POS_W = 16;
  localparam LIN_W = 24;
  localparam LOG_W = 13;
  localparam BETA_W = 19;
  localparam BITS_W = 5;
  localparam COST_W = 18;

  // s1 differences
  // dr fits 16 bits when the high halves are equal, or differ by the borrow of the low halves
  wire [POS_W:0] lane_dr_low = {1'b0, chain_anc_r[POS_W-1:0]} - {1'b0, chain_cand_r[POS_W-1:0]};
  wire lane_hi_same = chain_anc_r[31:POS_W] == chain_cand_r[31:POS_W];
  wire lane_hi_next = {1'b0, chain_anc_r[31:POS_W]} == {1'b0, chain_cand_r[31:POS_W]} + 1'b1;

  reg lane_s1_ok_q;
  reg lane_s1_dr_fit_q;
  reg [POS_W-1:0] lane_s1_dr16_q;
  reg [POS_W : 0] lane_s1_dq_q;

  always @(posedge clk) begin
    lane_s1_ok_q     <= chain_cand_valid && chain_cand_strand == chain_anc_strand;
    lane_s1_dr_fit_q <= lane_dr_low[POS_W] ? lane_hi_next : lane_hi_same;
    lane_s1_dr16_q   <= lane_dr_low[POS_W-1:0];
    lane_s1_dq_q     <= {1'b0, chain_anc_q} - {1'b0, chain_cand_q};
  end

  // s2 distance limits
  wire [POS_W-1:0] lane_s1_dq16 = lane_s1_dq_q[POS_W-1:0];
  wire lane_s1_dr_ok = lane_s1_dr_fit_q && lane_s1_dr16_q != 0 && lane_s1_dr16_q <= chain_maxdist;
  wire lane_s1_dq_ok = !lane_s1_dq_q[POS_W] && lane_s1_dq16 != 0 && lane_s1_dq16 <= chain_maxdist;

  reg lane_s2_ok_q;
  reg [POS_W:0] lane_s2_diff_q;
  reg [POS_W-1:0] lane_s2_near_q;

  always @(posedge clk) begin
    lane_s2_ok_q   <= lane_s1_ok_q && lane_s1_dr_ok && lane_s1_dq_ok;
    lane_s2_diff_q <= {1'b0, lane_s1_dr16_q} - {1'b0, lane_s1_dq16};
    lane_s2_near_q <= lane_s1_dr16_q < lane_s1_dq16 ? lane_s1_dr16_q : lane_s1_dq16;
  end

  // s3 gap and min(dq, dr, k)
  // both distances lie in 1 to 65,535 on a valid candidate, so the gap fits 16 bits
  wire [POS_W-1:0] lane_s2_neg = {POS_W{1'b0}} - lane_s2_diff_q[POS_W-1:0];
  wire [POS_W-1:0] lane_s2_gap = lane_s2_diff_q[POS_W] ? lane_s2_neg : lane_s2_diff_q[POS_W-1:0];

  reg lane_s3_ok_q;
  reg [POS_W-1:0] lane_s3_gap_q;
  reg [4:0] lane_s3_near_q;

  always @(posedge clk) begin
    lane_s3_ok_q   <= lane_s2_ok_q && lane_s2_gap <= chain_maxgap;
    lane_s3_gap_q  <= lane_s2_gap;
    lane_s3_near_q <= lane_s2_near_q < {11'd0, chain_k} ? lane_s2_near_q[4:0] : chain_k;
  end

  // s4 products
  reg [BITS_W-1:0] lane_s3_bits;
  integer bit_idx;
  always @(*) begin
    lane_s3_bits = {BITS_W{1'b0}};
    for (bit_idx = 0; bit_idx < POS_W; bit_idx = bit_idx + 1) begin
      if (lane_s3_gap_q[bit_idx]) begin
        lane_s3_bits = bit_idx[BITS_W-1:0] + 1'b1;
      end
    end
  end

  reg             lane_s4_ok_q;
  // the bits below the weights' units are dropped by the shifts of beta
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LIN_W-1:0] lane_s4_lin_q;
  reg [LOG_W-1:0] lane_s4_log_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [      4:0] lane_s4_near_q;

  always @(posedge clk) begin
    lane_s4_ok_q   <= lane_s3_ok_q;
    lane_s4_lin_q  <= chain_wlin * lane_s3_gap_q;
    lane_s4_log_q  <= chain_wlog * lane_s3_bits;
    lane_s4_near_q <= lane_s3_near_q;
  end

  // s5 beta(g)
  reg              lane_s5_ok_q;
  reg [BETA_W-1:0] lane_s5_beta_q;
  reg [       4:0] lane_s5_near_q;

  always @(posedge clk) begin
    lane_s5_ok_q   <= lane_s4_ok_q;
    lane_s5_beta_q <= {1'b0, lane_s4_lin_q[LIN_W-1:6]} + {7'd0, lane_s4_log_q[LOG_W-1:1]};
    lane_s5_near_q <= lane_s4_near_q;
  end

  // s6 candidate cost without f(j)
  // drop a beta of 2^17 or more and keep the cost in 18 bits, because f(j) < 4,096 k < 2^17 and such a
  // candidate scores below zero
  wire lane_s5_beta_fit = lane_s5_beta_q[BETA_W-1:COST_W-1] == 2'b00;

  always @(posedge clk) begin
    lane_ok_q <= lane_s5_ok_q && lane_s5_beta_fit;
    lane_cost_q <= $signed(
        {{(COST_W - 5) {1'b0}}, lane_s5_near_q}
    ) - $signed(
        {1'b0, lane_s5_beta_q[COST_W-2:0]}
    );
  end

endmodule
