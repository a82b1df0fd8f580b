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
    input  wire        map_chain_cancel,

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

  wire [ 48:0] chain_cur_q;
  wire [783:0] chain_cand;
  wire [ 15:0] chain_cand_valid;
  wire [  4:0] chain_k_q;
  wire [ 15:0] chain_maxdist_q;
  wire [ 15:0] chain_maxgap_q;
  wire [  7:0] chain_wlin_q;
  wire [  7:0] chain_wlog_q;
  wire         chain_add_valid;
  wire [  1:0] chain_add_phase;
  wire [271:0] chain_add_f;
  wire         score_first_ok;
  wire [ 17:0] score_first_cost;
  wire [ 95:0] score_mid_q;

  // lane 8 never takes d = 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire         score_high_first_ok;
  wire [ 17:0] score_high_first_cost;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_map_chain_ctrl u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .map_chain_start_valid(map_chain_start_valid),
      .chain_start_ready    (chain_start_ready),
      .map_chain_count      (map_chain_count),
      .map_chain_k          (map_chain_k),
      .map_chain_maxdist    (map_chain_maxdist),
      .map_chain_maxgap     (map_chain_maxgap),
      .map_chain_wlin       (map_chain_wlin),
      .map_chain_wlog       (map_chain_wlog),
      .map_chain_cancel     (map_chain_cancel),
      .chain_rd_en          (chain_rd_en),
      .chain_rd_addr        (chain_rd_addr),
      .chain_rd_anchor      (map_chain_rd_data[48:0]),
      .chain_wr_en          (chain_wr_en),
      .chain_wr_addr        (chain_wr_addr),
      .chain_wr_data        (chain_wr_data),
      .chain_done_valid     (chain_done_valid),
      .map_chain_done_ready (map_chain_done_ready),
      .chain_cur_q          (chain_cur_q),
      .chain_cand           (chain_cand),
      .chain_cand_valid     (chain_cand_valid),
      .chain_k_q            (chain_k_q),
      .chain_maxdist_q      (chain_maxdist_q),
      .chain_maxgap_q       (chain_maxgap_q),
      .chain_wlin_q         (chain_wlin_q),
      .chain_wlog_q         (chain_wlog_q),
      .chain_add_valid      (chain_add_valid),
      .chain_add_phase      (chain_add_phase),
      .chain_add_f          (chain_add_f),
      .score_first_ok       (score_first_ok),
      .score_first_cost     (score_first_cost),
      .score_mid_q          (score_mid_q)
  );

  // lanes 0 to 7
  cln_map_chain_score #(
      .FIRST_LANE(0)
  ) u_score_low (
      .clk             (clk),
      .chain_cur_q     (chain_cur_q),
      .chain_cand      (chain_cand[391:0]),
      .chain_cand_valid(chain_cand_valid[7:0]),
      .chain_k_q       (chain_k_q),
      .chain_maxdist_q (chain_maxdist_q),
      .chain_maxgap_q  (chain_maxgap_q),
      .chain_wlin_q    (chain_wlin_q),
      .chain_wlog_q    (chain_wlog_q),
      .chain_add_valid (chain_add_valid),
      .chain_add_phase (chain_add_phase),
      .chain_add_f     (chain_add_f[135:0]),
      .score_first_ok  (score_first_ok),
      .score_first_cost(score_first_cost),
      .score_mid_q     (score_mid_q[47:0])
  );

  // lanes 8 to 15
  cln_map_chain_score #(
      .FIRST_LANE(8)
  ) u_score_high (
      .clk             (clk),
      .chain_cur_q     (chain_cur_q),
      .chain_cand      (chain_cand[783:392]),
      .chain_cand_valid(chain_cand_valid[15:8]),
      .chain_k_q       (chain_k_q),
      .chain_maxdist_q (chain_maxdist_q),
      .chain_maxgap_q  (chain_maxgap_q),
      .chain_wlin_q    (chain_wlin_q),
      .chain_wlog_q    (chain_wlog_q),
      .chain_add_valid (chain_add_valid),
      .chain_add_phase (chain_add_phase),
      .chain_add_f     (chain_add_f[271:136]),
      .score_first_ok  (score_high_first_ok),
      .score_first_cost(score_high_first_cost),
      .score_mid_q     (score_mid_q[95:48])
  );

endmodule
