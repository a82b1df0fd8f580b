module cln_pe #(
    parameter ROW_W = 256,
    parameter CELL_REL_W = 24,
    parameter CKPT_W = 76
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  pe_adv,
    input  wire                  pe_load,
    input  wire                  pe_first,
    input  wire                  pe_restore,
    input  wire                  pe_fill,
    input  wire                  pe_move_cur,
    input  wire                  pe_move_next,
    input  wire                  pe_local,
    input  wire [           8:0] pe_gap_o,
    input  wire [           8:0] pe_gap_e,
    input  wire [           8:0] pe_gap_oe,
    input  wire                  pe_live,
    input  wire                  pe_load_origin,
    input  wire                  pe_start_del,
    input  wire                  pe_start_ins,
    input  wire [           8:0] pe_start_h,
    input  wire [           8:0] pe_start_gap,
    input  wire [           8:0] prev_view_h,
    input  wire                  prev_view_hv,
    input  wire [           8:0] prev_view_i,
    input  wire                  prev_view_iv,
    input  wire [           8:0] next_view_h,
    input  wire                  next_view_hv,
    input  wire [           8:0] next_view_d,
    input  wire                  next_view_dv,
    input  wire                  prev_view_small,
    input  wire                  next_view_small,
    input  wire [     ROW_W-1:0] next_row,
    input  wire [           4:0] prev_sym,
    input  wire                  pe_shadow_row_we,
    input  wire [     ROW_W-1:0] pe_shadow_row,
    input  wire                  pe_shadow_sym_we,
    input  wire [           4:0] pe_shadow_sym,
    input  wire [CELL_REL_W-1:0] prev_rel,
    input  wire [CELL_REL_W-1:0] next_rel,
    input  wire [    CKPT_W-1:0] pe_ckpt_in,
    output wire [    CKPT_W-1:0] pe_ckpt,
    output wire [           8:0] view_h,
    output wire                  view_hv,
    output wire [           8:0] view_i,
    output wire                  view_iv,
    output wire [           8:0] view_d,
    output wire                  view_dv,
    output wire                  view_small,
    output reg  [     ROW_W-1:0] pe_row_q,
    output reg  [           4:0] pe_sym_q,
    output reg  [           8:0] pe_h_q,
    output reg                   pe_hv_q,
    output wire [CELL_REL_W-1:0] pe_rel_d,
    output reg  [           3:0] pe_ptr_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUB_SEL_W = 5;

  reg  [           8:0] pe_i_q;
  reg                   pe_iv_q;
  reg  [           8:0] pe_d_q;
  reg                   pe_dv_q;
  reg  [           8:0] pe_diag_q;
  reg                   pe_diag_v_q;
  reg                   pe_diag_small_q;
  reg  [     ROW_W-1:0] pe_shadow_row_q;
  reg  [           4:0] pe_shadow_sym_q;
  reg  [           8:0] pe_src_h_q;
  reg  [CELL_REL_W-1:0] pe_src_rel_q;
  reg                   pe_src_low_q;
  reg                   pe_src_near_q;

  wire                  ckpt_src_near;
  wire                  ckpt_src_low;
  wire [CELL_REL_W-1:0] ckpt_src_rel;
  wire [           8:0] ckpt_src_h;
  wire                  ckpt_diag_small;
  wire                  ckpt_diag_v;
  wire [           8:0] ckpt_diag;
  wire                  ckpt_dv;
  wire [           8:0] ckpt_d;
  wire                  ckpt_iv;
  wire [           8:0] ckpt_i;
  wire                  ckpt_hv;
  wire [           8:0] ckpt_h;
  assign {ckpt_src_near, ckpt_src_low, ckpt_src_rel, ckpt_src_h, ckpt_diag_small, ckpt_diag_v, ckpt_diag,
          ckpt_dv, ckpt_d, ckpt_iv, ckpt_i, ckpt_hv, ckpt_h} = pe_ckpt_in;

  wire [8:0] rel_step = pe_h_q - pe_src_h_q;

  // previous step as seen by this step
  assign view_h  = pe_first ? pe_start_h : pe_h_q;
  assign view_hv = pe_first ? (pe_start_del | pe_start_ins) : pe_hv_q;
  assign view_i  = pe_first ? pe_start_gap : pe_i_q;
  assign view_iv = pe_first ? pe_start_ins : pe_iv_q;
  assign view_d  = pe_first ? pe_start_gap : pe_d_q;
  assign view_dv = pe_first ? pe_start_del : pe_dv_q;

  // small is an exact H of 128 or less. Local H never goes below 0 and stays within 255 of its
  // residue source, so the source's class and the sign of the 9-bit step decide it without the wide add.
  wire h_low = !pe_h_q[8] && (!pe_h_q[7] || (pe_h_q[6:0] == 7'd0));
  assign view_small = pe_first || (h_low && (pe_src_low_q || (pe_src_near_q && rel_step[8])));

  // neighbour select
  wire [8:0] up_h = pe_move_cur ? view_h : prev_view_h;
  wire       up_hv = pe_move_cur ? view_hv : prev_view_hv;
  wire [8:0] up_i = pe_move_cur ? view_i : prev_view_i;
  wire       up_iv = pe_move_cur ? view_iv : prev_view_iv;
  wire [8:0] left_h = pe_move_cur ? next_view_h : view_h;
  wire       left_hv = pe_move_cur ? next_view_hv : view_hv;
  wire [8:0] left_d = pe_move_cur ? next_view_d : view_d;
  wire       left_dv = pe_move_cur ? next_view_dv : view_dv;
  wire       up_small = pe_move_cur ? view_small : prev_view_small;
  wire       left_small = pe_move_cur ? next_view_small : view_small;

  // gap terms
  wire [8:0] ins_open_h = up_h - pe_gap_oe;
  wire [8:0] ins_ext_h = up_i - pe_gap_e;
  wire [8:0] del_open_h = left_h - pe_gap_oe;
  wire [8:0] del_ext_h = left_d - pe_gap_e;

  // every compare is the sign of one 9-bit sum, formed from the registered operands
  /* verilator lint_off UNUSEDSIGNAL */
  // only the sign bit of each difference is used
  wire [8:0] ins_oe_diff = up_h - up_i - pe_gap_o;
  wire [8:0] del_oe_diff = left_h - left_d - pe_gap_o;
  wire [8:0] diag_io_diff = pe_diag_q - up_h + pe_gap_oe;
  wire [8:0] diag_ie_diff = pe_diag_q - up_i + pe_gap_e;
  wire [8:0] diag_do_diff = pe_diag_q - left_h + pe_gap_oe;
  wire [8:0] diag_de_diff = pe_diag_q - left_d + pe_gap_e;
  wire [8:0] ins_del_oo_diff = up_h - left_h;
  wire [8:0] ins_del_oe_diff = up_h - left_d - pe_gap_o;
  wire [8:0] ins_del_eo_diff = up_i - left_h + pe_gap_o;
  wire [8:0] ins_del_ee_diff = up_i - left_d;
  /* verilator lint_on UNUSEDSIGNAL */

  // open or extend
  wire       ins_open = !up_iv || (up_hv && !ins_oe_diff[8]);
  wire       ins_v = up_hv || up_iv;
  wire [8:0] ins_h = ins_open ? ins_open_h : ins_ext_h;
  wire       del_open = !left_dv || (left_hv && !del_oe_diff[8]);
  wire       del_v = left_hv || left_dv;
  wire [8:0] del_h = del_open ? del_open_h : del_ext_h;

  // h source
  wire       diag_ge_ins_val = ins_open ? !diag_io_diff[8] : !diag_ie_diff[8];
  wire       diag_ge_del_val = del_open ? !diag_do_diff[8] : !diag_de_diff[8];
  reg        ins_ge_del_val;
  always @(*) begin
    case ({
      ins_open, del_open
    })
      2'b11:   ins_ge_del_val = !ins_del_oo_diff[8];
      2'b10:   ins_ge_del_val = !ins_del_oe_diff[8];
      2'b01:   ins_ge_del_val = !ins_del_eo_diff[8];
      default: ins_ge_del_val = !ins_del_ee_diff[8];
    endcase
  end
  wire diag_ge_ins = !ins_v || (pe_diag_v_q && diag_ge_ins_val);
  wire diag_ge_del = !del_v || (pe_diag_v_q && diag_ge_del_val);
  wire ins_ge_del = !del_v || (ins_v && ins_ge_del_val);
  wire take_diag = diag_ge_ins && diag_ge_del;
  wire take_ins = !take_diag && ins_ge_del;

  wire [8:0] best_h = take_diag ? pe_diag_q : (take_ins ? ins_h : del_h);
  wire best_v = take_diag ? pe_diag_v_q : (take_ins ? ins_v : del_v);
  wire [1:0] best_src = take_diag ? CLN_SRC_DIAG : (take_ins ? CLN_SRC_INS : CLN_SRC_DEL);

  // local zero floor, a term with a source above 128 is positive
  wire terms_small = (!pe_diag_v_q || pe_diag_small_q) && (!ins_v || up_small) && (!del_v || left_small);
  wire floor_zero = pe_local && (!best_v || (terms_small && (best_h[8] || (best_h == 9'd0))));
  wire [8:0] h_new = floor_zero ? 9'd0 : best_h;
  wire hv_new = pe_live && (best_v || floor_zero);
  wire [3:0] ptr_new = {ins_v && ins_open, del_v && del_open, floor_zero ? CLN_SRC_ZERO : best_src};

  // loop registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_hv_q <= 1'b0;
      pe_iv_q <= 1'b0;
      pe_dv_q <= 1'b0;
    end else if (pe_restore) begin
      pe_hv_q <= ckpt_hv;
      pe_iv_q <= ckpt_iv;
      pe_dv_q <= ckpt_dv;
    end else if (pe_adv) begin
      pe_hv_q <= hv_new;
      pe_iv_q <= pe_live && ins_v;
      pe_dv_q <= pe_live && del_v;
    end
  end

  always @(posedge clk) begin
    if (pe_restore) begin
      pe_h_q <= ckpt_h;
      pe_i_q <= ckpt_i;
      pe_d_q <= ckpt_d;
    end else if (pe_adv) begin
      pe_h_q   <= h_new;
      pe_i_q   <= ins_h;
      pe_d_q   <= del_h;
      pe_ptr_q <= pe_live ? ptr_new : 4'd0;
    end
  end

  // next step contents, a fill shifts rows up and symbols down without a step
  wire row_step = pe_move_next == CLN_MOVE_DOWN;
  wire sym_step = pe_move_next == CLN_MOVE_RIGHT;
  wire [ROW_W-1:0] row_run = row_step ? next_row : pe_row_q;
  wire [4:0] sym_run = sym_step ? prev_sym : pe_sym_q;
  wire [ROW_W-1:0] row_next = pe_load ? pe_shadow_row_q : (pe_fill ? next_row : row_run);
  wire [4:0] sym_next = pe_load ? pe_shadow_sym_q : (pe_fill ? prev_sym : sym_run);

  // substitution select
  function automatic [CLN_SUB_W-1:0] sub_pick;
    input [ROW_W-1:0] row;
    input [4:0] sym;
    integer symbol;
    begin
      sub_pick = {CLN_SUB_W{1'b0}};
      for (symbol = 0; symbol < ROW_W / CLN_SUB_W; symbol = symbol + 1) begin
        if (sym == symbol[SUB_SEL_W-1:0]) begin
          sub_pick = row[symbol*CLN_SUB_W+:CLN_SUB_W];
        end
      end
    end
  endfunction

  // the load picks between two finished terms, so the broadcast load and step enables stay off the sum
  wire [CLN_SUB_W-1:0] sub_run = sub_pick(row_run, sym_run);
  wire [CLN_SUB_W-1:0] sub_load = sub_pick(pe_shadow_row_q, pe_shadow_sym_q);

  // diagonal term of the next step
  reg  [          8:0] dsrc_h;
  reg                  dsrc_v;
  reg                  dsrc_small;
  always @(*) begin
    case ({
      pe_move_cur, pe_move_next
    })
      {
        CLN_MOVE_RIGHT, CLN_MOVE_RIGHT
      } : begin
        dsrc_h = prev_view_h;
        dsrc_v = prev_view_hv;
        dsrc_small = prev_view_small;
      end
      {
        CLN_MOVE_DOWN, CLN_MOVE_DOWN
      } : begin
        dsrc_h = next_view_h;
        dsrc_v = next_view_hv;
        dsrc_small = next_view_small;
      end
      default: begin
        dsrc_h = view_h;
        dsrc_v = view_hv;
        dsrc_small = view_small;
      end
    endcase
  end

  wire [8:0] diag_run = dsrc_h + {sub_run[CLN_SUB_W-1], sub_run};
  wire [8:0] diag_load = {sub_load[CLN_SUB_W-1], sub_load};
  wire [8:0] diag_next = pe_load ? diag_load : diag_run;
  wire diag_v_next = pe_load ? pe_load_origin : dsrc_v;
  wire diag_small_next = pe_load || dsrc_small;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_diag_v_q <= 1'b0;
    end else if (pe_restore) begin
      pe_diag_v_q <= ckpt_diag_v;
    end else if (pe_adv || pe_load) begin
      pe_diag_v_q <= diag_v_next;
    end
  end

  always @(posedge clk) begin
    if (pe_restore) begin
      pe_diag_q <= ckpt_diag;
      pe_diag_small_q <= ckpt_diag_small;
    end else if (pe_adv || pe_load) begin
      pe_diag_q <= diag_next;
      pe_diag_small_q <= diag_small_next;
    end
    if (pe_adv || pe_load || pe_fill) begin
      pe_row_q <= row_next;
      pe_sym_q <= sym_next;
    end
  end

  // shadow start band
  always @(posedge clk) begin
    if (pe_shadow_row_we) begin
      pe_shadow_row_q <= pe_shadow_row;
    end
    if (pe_shadow_sym_we) begin
      pe_shadow_sym_q <= pe_shadow_sym;
    end
  end

  // cell residue beside the loop, its source is picked when the step is computed
  wire [8:0] other_h = (pe_move_cur == CLN_MOVE_DOWN) ? next_view_h : prev_view_h;
  wire [CELL_REL_W-1:0] other_rel = (pe_move_cur == CLN_MOVE_DOWN) ? next_rel : prev_rel;
  wire [8:0] src_h_next = view_hv ? view_h : other_h;
  wire [CELL_REL_W-1:0] src_rel_next = pe_first ? {{(CELL_REL_W - 9) {src_h_next[8]}}, src_h_next} :
      (view_hv ? pe_rel_d : other_rel);

  assign pe_rel_d = pe_src_rel_q + {{(CELL_REL_W - 9) {rel_step[8]}}, rel_step};

  // source class for the zero floor, 0 to 128 or 0 to 383
  wire src_low = (src_rel_next[CELL_REL_W-1:8] == {(CELL_REL_W - 8) {1'b0}}) &&
      (!src_rel_next[7] || (src_rel_next[6:0] == 7'd0));
  wire src_near = (src_rel_next[CELL_REL_W-1:9] == {(CELL_REL_W - 9) {1'b0}}) &&
      (!src_rel_next[8] || !src_rel_next[7]);

  always @(posedge clk) begin
    if (pe_restore) begin
      pe_src_h_q    <= ckpt_src_h;
      pe_src_rel_q  <= ckpt_src_rel;
      pe_src_low_q  <= ckpt_src_low;
      pe_src_near_q <= ckpt_src_near;
    end else if (pe_adv) begin
      pe_src_h_q    <= src_h_next;
      pe_src_rel_q  <= src_rel_next;
      pe_src_low_q  <= src_low;
      pe_src_near_q <= src_near;
    end
  end

  // checkpoint, the state one step hands to the next two
  assign pe_ckpt = {
    pe_src_near_q,
    pe_src_low_q,
    pe_src_rel_q,
    pe_src_h_q,
    pe_diag_small_q,
    pe_diag_v_q,
    pe_diag_q,
    pe_dv_q,
    pe_d_q,
    pe_iv_q,
    pe_i_q,
    pe_hv_q,
    pe_h_q
  };

endmodule
