module cln_array #(
    parameter NUM_CELLS = 64,
    parameter ROW_W     = 256,
    parameter CKPT_W    = 96 * 64,
    parameter COPIES    = (NUM_CELLS + 7) / 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    arr_adv,
    input  wire                    arr_pipe_adv,
    input  wire                    arr_restore_first,
    /* verilator lint_off UNUSEDSIGNAL */
    // the cells take the copies, the array checker compares them with these
    input  wire                    arr_load,
    input  wire                    arr_restore,
    input  wire                    arr_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      COPIES-1:0] arr_adv_copy,
    input  wire [      COPIES-1:0] arr_load_copy,
    input  wire [      COPIES-1:0] arr_restore_copy,
    input  wire [      COPIES-1:0] arr_fill_copy,
    input  wire [      CKPT_W-1:0] arr_ckpt_in,
    output wire [      CKPT_W-1:0] arr_ckpt,
    input  wire [      COPIES-1:0] arr_move_cur_copy,
    input  wire [      COPIES-1:0] arr_move_next_copy,
    input  wire                    arr_load_local,
    input  wire [             7:0] arr_load_gap_open,
    input  wire [             7:0] arr_load_gap_extend,
    input  wire                    arr_load_gap_two,
    input  wire [             7:0] arr_load_gap_open2,
    input  wire [             7:0] arr_load_gap_extend2,
    input  wire [             5:0] arr_load_center,
    input  wire [   NUM_CELLS-1:0] arr_live,
    input  wire [       ROW_W-1:0] arr_row_data,
    input  wire [             4:0] arr_sym_data,
    input  wire                    arr_shadow_row_we,
    input  wire [             5:0] arr_shadow_row_idx,
    input  wire                    arr_shadow_sym_we,
    input  wire [             5:0] arr_shadow_sym_idx,
    output wire                    arr_res_valid,
    output wire [ 9*NUM_CELLS-1:0] arr_h,
    output wire [   NUM_CELLS-1:0] arr_hv,
    output wire [20*NUM_CELLS-1:0] arr_rel,
    output wire [ 8*NUM_CELLS-1:0] arr_ptr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = CLN_CELL_REL_W;
  localparam PE_CKPT_W = CLN_PE_CKPT_W;
  localparam COPY_CELLS = (NUM_CELLS + COPIES - 1) / COPIES;
  localparam PTR_W = CLN_PTR2_W;

  reg arr_res_tok_q;

  // gap terms of the job being loaded. Every sum of job constants that the cells compare against is formed
  // here and registered with the load, so the cell loop only adds one constant to two registered operands.
  wire [8:0] load_gap_o = {1'b0, arr_load_gap_open};
  wire [8:0] load_gap_e = {1'b0, arr_load_gap_extend};
  wire [8:0] load_gap_oe = load_gap_o + load_gap_e;
  wire [8:0] load_gap_o2 = {1'b0, arr_load_gap_open2};
  wire [8:0] load_gap_e2 = {1'b0, arr_load_gap_extend2};
  wire [8:0] load_gap_oe2 = load_gap_o2 + load_gap_e2;
  // each O is at most 510, so the 9-bit compare is exact
  wire load_gap_le = load_gap_oe <= load_gap_oe2;
  wire [8:0] load_gap_k_oo = load_gap_o2 + load_gap_e2 - load_gap_o - load_gap_e;
  wire [8:0] load_gap_k_oe = load_gap_e2 - load_gap_o - load_gap_e;
  wire [8:0] load_gap_k_eo = load_gap_o2 + load_gap_e2 - load_gap_e;
  wire [8:0] load_gap_k_ee = load_gap_e2 - load_gap_e;
  wire [8:0] load_start_gap = 9'd0 - load_gap_oe;
  wire [8:0] load_start_gap2 = 9'd0 - load_gap_oe2;
  // step -1 holds H = -min(O1, O2) on its two edge cells, -O1 in a single-piece job
  wire [8:0] load_start_edge = (arr_load_gap_two && !load_gap_le) ? load_start_gap2 : load_start_gap;
  wire [8:0] load_start_h = arr_load_local ? 9'd0 : load_start_edge;

  // residue token
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_res_tok_q <= 1'b0;
    end else if (arr_pipe_adv) begin
      arr_res_tok_q <= arr_adv;
    end
  end

  // step controls, one copy per group of cells
  wire [  COPIES-1:0] copy_first;
  wire [  COPIES-1:0] copy_local;
  wire [9*COPIES-1:0] copy_gap_o;
  wire [9*COPIES-1:0] copy_gap_e;
  wire [9*COPIES-1:0] copy_gap_oe;
  wire [9*COPIES-1:0] copy_start_gap;
  wire [9*COPIES-1:0] copy_start_h;
  wire [  COPIES-1:0] copy_two;
  wire [9*COPIES-1:0] copy_gap_o2;
  wire [9*COPIES-1:0] copy_gap_e2;
  wire [9*COPIES-1:0] copy_gap_oe2;
  wire [  COPIES-1:0] copy_gap_le;
  wire [9*COPIES-1:0] copy_gap_k_oo;
  wire [9*COPIES-1:0] copy_gap_k_oe;
  wire [9*COPIES-1:0] copy_gap_k_eo;
  wire [9*COPIES-1:0] copy_gap_k_ee;
  wire [9*COPIES-1:0] copy_start_gap2;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      reg       first_q;
      reg       local_q;
      reg [8:0] gap_o_q;
      reg [8:0] gap_e_q;
      reg [8:0] gap_oe_q;
      reg [8:0] start_gap_q;
      reg [8:0] start_h_q;
      reg       two_q;
      reg [8:0] gap_o2_q;
      reg [8:0] gap_e2_q;
      reg [8:0] gap_oe2_q;
      reg       gap_le_q;
      reg [8:0] gap_k_oo_q;
      reg [8:0] gap_k_oe_q;
      reg [8:0] gap_k_eo_q;
      reg [8:0] gap_k_ee_q;
      reg [8:0] start_gap2_q;

      // keep stops synthesis from merging the equal copies back into one register
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_q <= 1'b0;
        end else if (arr_load_copy[copy]) begin
          first_q <= 1'b1;
        end else if (arr_restore_copy[copy]) begin
          first_q <= arr_restore_first;
        end else if (arr_adv_copy[copy]) begin
          first_q <= 1'b0;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (arr_load_copy[copy]) begin
          local_q <= arr_load_local;
          gap_o_q <= load_gap_o;
          gap_e_q <= load_gap_e;
          gap_oe_q <= load_gap_oe;
          start_gap_q <= load_start_gap;
          start_h_q <= load_start_h;
          two_q <= arr_load_gap_two;
          gap_o2_q <= load_gap_o2;
          gap_e2_q <= load_gap_e2;
          gap_oe2_q <= load_gap_oe2;
          gap_le_q <= load_gap_le;
          gap_k_oo_q <= load_gap_k_oo;
          gap_k_oe_q <= load_gap_k_oe;
          gap_k_eo_q <= load_gap_k_eo;
          gap_k_ee_q <= load_gap_k_ee;
          start_gap2_q <= load_start_gap2;
        end
      end

      assign copy_first[copy] = first_q;
      assign copy_local[copy] = local_q;
      assign copy_gap_o[9*copy+:9] = gap_o_q;
      assign copy_gap_e[9*copy+:9] = gap_e_q;
      assign copy_gap_oe[9*copy+:9] = gap_oe_q;
      assign copy_start_gap[9*copy+:9] = start_gap_q;
      assign copy_start_h[9*copy+:9] = start_h_q;
      assign copy_two[copy] = two_q;
      assign copy_gap_o2[9*copy+:9] = gap_o2_q;
      assign copy_gap_e2[9*copy+:9] = gap_e2_q;
      assign copy_gap_oe2[9*copy+:9] = gap_oe2_q;
      assign copy_gap_le[copy] = gap_le_q;
      assign copy_gap_k_oo[9*copy+:9] = gap_k_oo_q;
      assign copy_gap_k_oe[9*copy+:9] = gap_k_oe_q;
      assign copy_gap_k_eo[9*copy+:9] = gap_k_eo_q;
      assign copy_gap_k_ee[9*copy+:9] = gap_k_ee_q;
      assign copy_start_gap2[9*copy+:9] = start_gap2_q;
    end
  endgenerate

  assign arr_res_valid = arr_res_tok_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // the edge cells leave one neighbour slice of these buses unread
  wire [ 9*NUM_CELLS-1:0] view_h;
  wire [   NUM_CELLS-1:0] view_hv;
  wire [ 9*NUM_CELLS-1:0] view_i;
  wire [   NUM_CELLS-1:0] view_iv;
  wire [ 9*NUM_CELLS-1:0] view_d;
  wire [   NUM_CELLS-1:0] view_dv;
  wire [ 9*NUM_CELLS-1:0] view_i2;
  wire [   NUM_CELLS-1:0] view_i2v;
  wire [ 9*NUM_CELLS-1:0] view_d2;
  wire [   NUM_CELLS-1:0] view_d2v;
  wire [   NUM_CELLS-1:0] view_small;
  wire [ROW_W*NUM_CELLS-1:0] row_q;
  wire [ 5*NUM_CELLS-1:0] sym_q;
  wire [REL_W*NUM_CELLS-1:0] cell_rel;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar idx;
  generate
    for (idx = 0; idx < NUM_CELLS; idx = idx + 1) begin : g_cell
      localparam [5:0] CELL_IDX = idx;

      wire [8:0] prev_view_h;
      wire prev_view_hv;
      wire [8:0] prev_view_i;
      wire prev_view_iv;
      wire [8:0] prev_view_i2;
      wire prev_view_i2v;
      wire [4:0] prev_sym;
      wire [REL_W-1:0] prev_rel;
      wire [8:0] next_view_h;
      wire next_view_hv;
      wire [8:0] next_view_d;
      wire next_view_dv;
      wire [8:0] next_view_d2;
      wire next_view_d2v;
      wire prev_view_small;
      wire next_view_small;
      wire [ROW_W-1:0] next_row;
      wire [REL_W-1:0] next_rel;

      // upper neighbour
      if (idx == 0) begin : g_top
        assign prev_view_h     = 9'd0;
        assign prev_view_hv    = 1'b0;
        assign prev_view_i     = 9'd0;
        assign prev_view_iv    = 1'b0;
        assign prev_view_i2    = 9'd0;
        assign prev_view_i2v   = 1'b0;
        assign prev_view_small = 1'b1;
        assign prev_sym        = arr_sym_data;
        assign prev_rel        = {REL_W{1'b0}};
      end else begin : g_inner_top
        assign prev_view_h     = view_h[9*(idx-1)+:9];
        assign prev_view_hv    = view_hv[idx-1];
        assign prev_view_i     = view_i[9*(idx-1)+:9];
        assign prev_view_iv    = view_iv[idx-1];
        assign prev_view_i2    = view_i2[9*(idx-1)+:9];
        assign prev_view_i2v   = view_i2v[idx-1];
        assign prev_view_small = view_small[idx-1];
        assign prev_sym        = sym_q[5*(idx-1)+:5];
        assign prev_rel        = cell_rel[REL_W*(idx-1)+:REL_W];
      end

      // lower neighbour
      if (idx == NUM_CELLS - 1) begin : g_bottom
        assign next_view_h     = 9'd0;
        assign next_view_hv    = 1'b0;
        assign next_view_d     = 9'd0;
        assign next_view_dv    = 1'b0;
        assign next_view_d2    = 9'd0;
        assign next_view_d2v   = 1'b0;
        assign next_view_small = 1'b1;
        assign next_row        = arr_row_data;
        assign next_rel        = {REL_W{1'b0}};
      end else begin : g_inner_bottom
        assign next_view_h     = view_h[9*(idx+1)+:9];
        assign next_view_hv    = view_hv[idx+1];
        assign next_view_d     = view_d[9*(idx+1)+:9];
        assign next_view_dv    = view_dv[idx+1];
        assign next_view_d2    = view_d2[9*(idx+1)+:9];
        assign next_view_d2v   = view_d2v[idx+1];
        assign next_view_small = view_small[idx+1];
        assign next_row        = row_q[ROW_W*(idx+1)+:ROW_W];
        assign next_rel        = cell_rel[REL_W*(idx+1)+:REL_W];
      end

      localparam COPY_IDX = idx / COPY_CELLS;

      // start flags of the job being loaded
      reg start_del_q;
      reg start_ins_q;
      always @(posedge clk) begin
        if (arr_load_copy[COPY_IDX]) begin
          start_del_q <= (arr_load_center != 6'd0) && (CELL_IDX == arr_load_center - 6'd1);
          start_ins_q <= CELL_IDX == arr_load_center;
        end
      end

      cln_pe #(
          .ROW_W     (ROW_W),
          .CELL_REL_W(REL_W),
          .CKPT_W    (PE_CKPT_W)
      ) u_pe (
          .clk             (clk),
          .rst_n           (rst_n),
          .pe_adv          (arr_adv_copy[COPY_IDX]),
          .pe_load         (arr_load_copy[COPY_IDX]),
          .pe_first        (copy_first[COPY_IDX]),
          .pe_restore      (arr_restore_copy[COPY_IDX]),
          .pe_fill         (arr_fill_copy[COPY_IDX]),
          .pe_move_cur     (arr_move_cur_copy[COPY_IDX]),
          .pe_move_next    (arr_move_next_copy[COPY_IDX]),
          .pe_local        (copy_local[COPY_IDX]),
          .pe_gap_o        (copy_gap_o[9*COPY_IDX+:9]),
          .pe_gap_e        (copy_gap_e[9*COPY_IDX+:9]),
          .pe_gap_oe       (copy_gap_oe[9*COPY_IDX+:9]),
          .pe_two          (copy_two[COPY_IDX]),
          .pe_gap_o2       (copy_gap_o2[9*COPY_IDX+:9]),
          .pe_gap_e2       (copy_gap_e2[9*COPY_IDX+:9]),
          .pe_gap_oe2      (copy_gap_oe2[9*COPY_IDX+:9]),
          .pe_gap_le       (copy_gap_le[COPY_IDX]),
          .pe_gap_k_oo     (copy_gap_k_oo[9*COPY_IDX+:9]),
          .pe_gap_k_oe     (copy_gap_k_oe[9*COPY_IDX+:9]),
          .pe_gap_k_eo     (copy_gap_k_eo[9*COPY_IDX+:9]),
          .pe_gap_k_ee     (copy_gap_k_ee[9*COPY_IDX+:9]),
          .pe_live         (arr_live[idx]),
          .pe_load_origin  (CELL_IDX == arr_load_center),
          .pe_start_del    (start_del_q),
          .pe_start_ins    (start_ins_q),
          .pe_start_h      (copy_start_h[9*COPY_IDX+:9]),
          .pe_start_gap    (copy_start_gap[9*COPY_IDX+:9]),
          .pe_start_gap2   (copy_start_gap2[9*COPY_IDX+:9]),
          .prev_view_h     (prev_view_h),
          .prev_view_hv    (prev_view_hv),
          .prev_view_i     (prev_view_i),
          .prev_view_iv    (prev_view_iv),
          .prev_view_i2    (prev_view_i2),
          .prev_view_i2v   (prev_view_i2v),
          .next_view_h     (next_view_h),
          .next_view_hv    (next_view_hv),
          .next_view_d     (next_view_d),
          .next_view_dv    (next_view_dv),
          .next_view_d2    (next_view_d2),
          .next_view_d2v   (next_view_d2v),
          .prev_view_small (prev_view_small),
          .next_view_small (next_view_small),
          .next_row        (next_row),
          .prev_sym        (prev_sym),
          .pe_shadow_row_we(arr_shadow_row_we && (arr_shadow_row_idx == CELL_IDX)),
          .pe_shadow_row   (arr_row_data),
          .pe_shadow_sym_we(arr_shadow_sym_we && (arr_shadow_sym_idx == CELL_IDX)),
          .pe_shadow_sym   (arr_sym_data),
          .prev_rel        (prev_rel),
          .next_rel        (next_rel),
          .pe_ckpt_in      (arr_ckpt_in[PE_CKPT_W*idx+:PE_CKPT_W]),
          .pe_ckpt         (arr_ckpt[PE_CKPT_W*idx+:PE_CKPT_W]),
          .view_h          (view_h[9*idx+:9]),
          .view_hv         (view_hv[idx]),
          .view_i          (view_i[9*idx+:9]),
          .view_iv         (view_iv[idx]),
          .view_d          (view_d[9*idx+:9]),
          .view_dv         (view_dv[idx]),
          .view_i2         (view_i2[9*idx+:9]),
          .view_i2v        (view_i2v[idx]),
          .view_d2         (view_d2[9*idx+:9]),
          .view_d2v        (view_d2v[idx]),
          .view_small      (view_small[idx]),
          .pe_row_q        (row_q[ROW_W*idx+:ROW_W]),
          .pe_sym_q        (sym_q[5*idx+:5]),
          .pe_h_q          (arr_h[9*idx+:9]),
          .pe_hv_q         (arr_hv[idx]),
          .pe_rel_d        (cell_rel[REL_W*idx+:REL_W]),
          .pe_ptr_q        (arr_ptr[PTR_W*idx+:PTR_W])
      );

      // the band maximum orders cells of one step by their low residue bits
      assign arr_rel[CLN_REL_W*idx+:CLN_REL_W] = cell_rel[REL_W*idx+:CLN_REL_W];
    end
  endgenerate

endmodule
