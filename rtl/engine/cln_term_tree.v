module cln_term_tree #(
    parameter NUM_CELLS = 64
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    arr_pipe_adv,
    input  wire [20*NUM_CELLS-1:0] arr_rel,
    input  wire                    band_tok_valid,
    input  wire                    band_tok_empty,
    input  wire                    band_tok_first,
    input  wire                    band_tok_last,
    input  wire                    band_tok_kill,
    input  wire                    band_tok_err,
    input  wire [            15:0] band_tok_step,
    input  wire [            15:0] band_tok_i0,
    input  wire [            18:0] band_tok_diag,
    input  wire [             5:0] band_tok_kend,
    input  wire                    band_tok_row,
    input  wire [            24:0] band_tok_bound,
    input  wire [             7:0] band_tok_gap_extend,
    input  wire [   NUM_CELLS-1:0] band_tok_mat,
    output reg                     t1_valid_q,
    output reg                     t1_empty_q,
    output reg                     t1_kill_q,
    output reg                     t1_first_q,
    output reg                     t1_last_q,
    output reg                     t1_err_q,
    output reg  [            15:0] t1_step_q,
    output reg  [            15:0] t1_i0_q,
    output reg  [             5:0] t1_kend_q,
    output reg                     t1_row_q,
    output reg  [            24:0] t1_bound_q,
    output reg  [             7:0] t1_gap_extend_q,
    output reg  [            27:0] t1_skew_base_q,
    output reg  [             6:0] t1_cells_q,
    output reg  [            19:0] t1_rel_row_q,
    output wire                    max_valid,
    output wire [             5:0] max_index,
    output wire [            19:0] max_rel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = CLN_REL_W;
  localparam CMP_W = 16;
  localparam IDX_W = 6;
  localparam POS_W = 19;
  localparam SKEW_W = 28;
  localparam NODE_W = 1 + IDX_W + REL_W;
  localparam LOW_NODES = NUM_CELLS / 4;
  localparam TREE_NODES = 16;

  // cells of one step differ by less than 2^15, so 16 residue bits order them
  function automatic beats;
    input [NODE_W-1:0] low;
    input [NODE_W-1:0] high;
    reg [CMP_W-1:0] diff;
    begin
      diff  = low[CMP_W-1:0] - high[CMP_W-1:0];
      beats = high[NODE_W-1] && (!low[NODE_W-1] || diff[CMP_W-1]);
    end
  endfunction

  // four nodes in index order, all six compares in parallel, the lower index wins ties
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

  // s1 token, aligned with the array's loop registers
  reg                 s1_valid_q;
  reg                 s1_empty_q;
  reg                 s1_kill_q;
  reg                 s1_first_q;
  reg                 s1_last_q;
  reg                 s1_err_q;
  reg [         15:0] s1_step_q;
  reg [         15:0] s1_i0_q;
  reg [    POS_W-1:0] s1_diag_q;
  reg [          5:0] s1_kend_q;
  reg                 s1_row_q;
  reg [         24:0] s1_bound_q;
  reg [          7:0] s1_gap_extend_q;
  reg [NUM_CELLS-1:0] s1_mat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_empty_q <= 1'b0;
      s1_kill_q  <= 1'b0;
    end else if (arr_pipe_adv) begin
      s1_valid_q <= band_tok_valid || band_tok_kill;
      s1_empty_q <= band_tok_empty;
      s1_kill_q  <= band_tok_kill;
    end
  end

  always @(posedge clk) begin
    if (arr_pipe_adv) begin
      s1_first_q <= band_tok_first;
      s1_last_q <= band_tok_last;
      s1_err_q <= band_tok_err;
      s1_step_q <= band_tok_step;
      s1_i0_q <= band_tok_i0;
      s1_diag_q <= band_tok_diag;
      s1_kend_q <= band_tok_kend;
      s1_row_q <= band_tok_row;
      s1_bound_q <= band_tok_bound;
      s1_gap_extend_q <= band_tok_gap_extend;
      s1_mat_q <= band_tok_mat;
    end
  end

  // band maximum, first level
  wire [NODE_W*NUM_CELLS-1:0] leaf;
  wire [NODE_W*LOW_NODES-1:0] low_node;

  genvar leaf_idx;
  genvar group;
  generate
    for (leaf_idx = 0; leaf_idx < NUM_CELLS; leaf_idx = leaf_idx + 1) begin : g_leaf
      localparam [IDX_W-1:0] LEAF_INDEX = leaf_idx;
      assign leaf[NODE_W*leaf_idx+:NODE_W] = {
        s1_mat_q[leaf_idx], LEAF_INDEX, arr_rel[REL_W*leaf_idx+:REL_W]
      };
    end
    for (group = 0; group < LOW_NODES; group = group + 1) begin : g_low
      assign low_node[NODE_W*group+:NODE_W] = node_max4(leaf[4*NODE_W*group+:4*NODE_W]);
    end
  endgenerate

  // matrix cells of the step
  reg [6:0] cell_count;
  integer cell_idx;
  always @(*) begin
    cell_count = 7'd0;
    for (cell_idx = 0; cell_idx < NUM_CELLS; cell_idx = cell_idx + 1) begin
      cell_count = cell_count + {6'd0, s1_mat_q[cell_idx]};
    end
  end

  // e * (i - j) of the band maximum is e * (i0 - j0) + 2 * e * kmax
  wire [SKEW_W-1:0] skew_base_scaled = $signed(s1_diag_q) * $signed({1'b0, s1_gap_extend_q});

  // t1 stage
  reg [NODE_W*LOW_NODES-1:0] t1_node_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t1_empty_q <= 1'b0;
      t1_kill_q  <= 1'b0;
    end else if (arr_pipe_adv) begin
      t1_valid_q <= s1_valid_q;
      t1_empty_q <= s1_empty_q;
      t1_kill_q  <= s1_kill_q;
    end
  end

  always @(posedge clk) begin
    if (arr_pipe_adv) begin
      t1_first_q <= s1_first_q;
      t1_last_q <= s1_last_q;
      t1_err_q <= s1_err_q;
      t1_step_q <= s1_step_q;
      t1_i0_q <= s1_i0_q;
      t1_kend_q <= s1_kend_q;
      t1_row_q <= s1_row_q;
      t1_bound_q <= s1_bound_q;
      t1_gap_extend_q <= s1_gap_extend_q;
      t1_skew_base_q <= skew_base_scaled;
      t1_node_q <= low_node;
      t1_cells_q <= cell_count;
      t1_rel_row_q <= arr_rel[REL_W*s1_kend_q+:REL_W];
    end
  end

  // band maximum, second and third levels
  // a smaller array leaves the upper tree inputs as invalid nodes, which never win
  wire [NODE_W*TREE_NODES-1:0] tree_node;
  wire [4*NODE_W-1:0] mid_node;

  generate
    if (LOW_NODES < TREE_NODES) begin : g_pad
      assign tree_node = {{(NODE_W * (TREE_NODES - LOW_NODES)) {1'b0}}, t1_node_q};
    end else begin : g_full
      assign tree_node = t1_node_q;
    end

    for (group = 0; group < 4; group = group + 1) begin : g_mid
      assign mid_node[NODE_W*group+:NODE_W] = node_max4(tree_node[4*NODE_W*group+:4*NODE_W]);
    end
  endgenerate

  wire [NODE_W-1:0] top_node = node_max4(mid_node);

  assign max_valid = top_node[NODE_W-1];
  assign max_index = top_node[REL_W+:IDX_W];
  assign max_rel   = top_node[REL_W-1:0];

endmodule
