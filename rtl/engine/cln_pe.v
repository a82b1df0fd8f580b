module cln_pe #(
    parameter ROW_W = 256,
    parameter CELL_REL_W = 24,
    parameter CKPT_W = 96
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
    input  wire                  pe_two,
    input  wire [           8:0] pe_gap_o2,
    input  wire [           8:0] pe_gap_e2,
    input  wire [           8:0] pe_gap_oe2,
    input  wire                  pe_gap_le,
    input  wire [           8:0] pe_gap_k_oo,
    input  wire [           8:0] pe_gap_k_oe,
    input  wire [           8:0] pe_gap_k_eo,
    input  wire [           8:0] pe_gap_k_ee,
    input  wire                  pe_live,
    input  wire                  pe_load_origin,
    input  wire                  pe_start_del,
    input  wire                  pe_start_ins,
    input  wire [           8:0] pe_start_h,
    input  wire [           8:0] pe_start_gap,
    input  wire [           8:0] pe_start_gap2,
    input  wire [           8:0] prev_view_h,
    input  wire                  prev_view_hv,
    input  wire [           8:0] prev_view_i,
    input  wire                  prev_view_iv,
    input  wire [           8:0] prev_view_i2,
    input  wire                  prev_view_i2v,
    input  wire [           8:0] next_view_h,
    input  wire                  next_view_hv,
    input  wire [           8:0] next_view_d,
    input  wire                  next_view_dv,
    input  wire [           8:0] next_view_d2,
    input  wire                  next_view_d2v,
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
    output wire [           8:0] view_i2,
    output wire                  view_i2v,
    output wire [           8:0] view_d2,
    output wire                  view_d2v,
    output wire                  view_small,
    output reg  [     ROW_W-1:0] pe_row_q,
    output reg  [           4:0] pe_sym_q,
    output reg  [           8:0] pe_h_q,
    output reg                   pe_hv_q,
    output wire [CELL_REL_W-1:0] pe_rel_d,
    output reg  [           7:0] pe_ptr_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUB_SEL_W = 5;

  // I and D are the first gap piece, I2 and D2 the second. A single-piece job keeps I2 and D2 invalid.
  reg  [           8:0] pe_i_q;
  reg                   pe_iv_q;
  reg  [           8:0] pe_d_q;
  reg                   pe_dv_q;
  reg  [           8:0] pe_i2_q;
  reg                   pe_i2v_q;
  reg  [           8:0] pe_d2_q;
  reg                   pe_d2v_q;
  reg  [           8:0] pe_diag_q;
  reg                   pe_diag_v_q;
  reg                   pe_diag_small_q;
  reg  [     ROW_W-1:0] pe_shadow_row_q;
  reg  [           4:0] pe_shadow_sym_q;
  reg  [           8:0] pe_src_h_q;
  reg  [CELL_REL_W-1:0] pe_src_rel_q;
  reg                   pe_src_low_q;
  reg                   pe_src_near_q;

  wire                  ckpt_d2v;
  wire [           8:0] ckpt_d2;
  wire                  ckpt_i2v;
  wire [           8:0] ckpt_i2;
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
  assign {ckpt_d2v, ckpt_d2, ckpt_i2v, ckpt_i2, ckpt_src_near, ckpt_src_low, ckpt_src_rel, ckpt_src_h,
          ckpt_diag_small, ckpt_diag_v, ckpt_diag, ckpt_dv, ckpt_d, ckpt_iv, ckpt_i, ckpt_hv, ckpt_h} = pe_ckpt_in;

  wire [8:0] rel_step = pe_h_q - pe_src_h_q;

  // previous step as seen by this step
  assign view_h   = pe_first ? pe_start_h : pe_h_q;
  assign view_hv  = pe_first ? (pe_start_del | pe_start_ins) : pe_hv_q;
  assign view_i   = pe_first ? pe_start_gap : pe_i_q;
  assign view_iv  = pe_first ? pe_start_ins : pe_iv_q;
  assign view_d   = pe_first ? pe_start_gap : pe_d_q;
  assign view_dv  = pe_first ? pe_start_del : pe_dv_q;
  assign view_i2  = pe_first ? pe_start_gap2 : pe_i2_q;
  assign view_i2v = pe_first ? (pe_start_ins & pe_two) : pe_i2v_q;
  assign view_d2  = pe_first ? pe_start_gap2 : pe_d2_q;
  assign view_d2v = pe_first ? (pe_start_del & pe_two) : pe_d2v_q;

  // small is an exact H of 128 or less. Local H never goes below 0 and stays within 255 of its
  // residue source, so the source's class and the sign of the 9-bit step decide it without the wide add.
  wire h_low = !pe_h_q[8] && (!pe_h_q[7] || (pe_h_q[6:0] == 7'd0));
  assign view_small = pe_first || (h_low && (pe_src_low_q || (pe_src_near_q && rel_step[8])));

  // neighbour select
  wire [8:0] up_h = pe_move_cur ? view_h : prev_view_h;
  wire       up_hv = pe_move_cur ? view_hv : prev_view_hv;
  wire [8:0] up_i = pe_move_cur ? view_i : prev_view_i;
  wire       up_iv = pe_move_cur ? view_iv : prev_view_iv;
  wire [8:0] up_i2 = pe_move_cur ? view_i2 : prev_view_i2;
  wire       up_i2v = pe_move_cur ? view_i2v : prev_view_i2v;
  wire [8:0] left_h = pe_move_cur ? next_view_h : view_h;
  wire       left_hv = pe_move_cur ? next_view_hv : view_hv;
  wire [8:0] left_d = pe_move_cur ? next_view_d : view_d;
  wire       left_dv = pe_move_cur ? next_view_dv : view_dv;
  wire [8:0] left_d2 = pe_move_cur ? next_view_d2 : view_d2;
  wire       left_d2v = pe_move_cur ? next_view_d2v : view_d2v;
  wire       up_small = pe_move_cur ? view_small : prev_view_small;
  wire       left_small = pe_move_cur ? next_view_small : view_small;

  // gap terms, the open and extend arm of each gap state
  wire [8:0] ins_open_h = up_h - pe_gap_oe;
  wire [8:0] ins_ext_h = up_i - pe_gap_e;
  wire [8:0] del_open_h = left_h - pe_gap_oe;
  wire [8:0] del_ext_h = left_d - pe_gap_e;
  wire [8:0] ins2_open_h = up_h - pe_gap_oe2;
  wire [8:0] ins2_ext_h = up_i2 - pe_gap_e2;
  wire [8:0] del2_open_h = left_h - pe_gap_oe2;
  wire [8:0] del2_ext_h = left_d2 - pe_gap_e2;

  // Every compare is the sign of one 9-bit sum of two registered operands and one job constant, and all
  // of them are formed side by side. The constants are O = o + e and X = e of each piece, and
  // k_oo = O2 - O1, k_oe = X2 - O1, k_eo = O2 - X1, k_ee = X2 - X1. The open arms of I1 and I2 (and of D1
  // and D2) differ by O2 - O1 alone, so that compare is the job flag pe_gap_le (O1 <= O2).
  /* verilator lint_off UNUSEDSIGNAL */
  // only the sign bit of each difference is used
  // open against extend within a gap state
  wire [8:0] ins_oe_diff = up_h - up_i - pe_gap_o;
  wire [8:0] del_oe_diff = left_h - left_d - pe_gap_o;
  wire [8:0] ins2_oe_diff = up_h - up_i2 - pe_gap_o2;
  wire [8:0] del2_oe_diff = left_h - left_d2 - pe_gap_o2;
  // diagonal against each gap state
  wire [8:0] diag_io_diff = pe_diag_q - up_h + pe_gap_oe;
  wire [8:0] diag_ie_diff = pe_diag_q - up_i + pe_gap_e;
  wire [8:0] diag_do_diff = pe_diag_q - left_h + pe_gap_oe;
  wire [8:0] diag_de_diff = pe_diag_q - left_d + pe_gap_e;
  wire [8:0] diag_i2o_diff = pe_diag_q - up_h + pe_gap_oe2;
  wire [8:0] diag_i2e_diff = pe_diag_q - up_i2 + pe_gap_e2;
  wire [8:0] diag_d2o_diff = pe_diag_q - left_h + pe_gap_oe2;
  wire [8:0] diag_d2e_diff = pe_diag_q - left_d2 + pe_gap_e2;
  // I1 against I2 and D1 against D2
  wire [8:0] ins_ins2_oe_diff = up_h - up_i2 + pe_gap_k_oe;
  wire [8:0] ins_ins2_eo_diff = up_i - up_h + pe_gap_k_eo;
  wire [8:0] ins_ins2_ee_diff = up_i - up_i2 + pe_gap_k_ee;
  wire [8:0] del_del2_oe_diff = left_h - left_d2 + pe_gap_k_oe;
  wire [8:0] del_del2_eo_diff = left_d - left_h + pe_gap_k_eo;
  wire [8:0] del_del2_ee_diff = left_d - left_d2 + pe_gap_k_ee;
  // I1 against D1, and I2 against D2 (the open arms of both pairs differ by up_h - left_h)
  wire [8:0] ins_del_oo_diff = up_h - left_h;
  wire [8:0] ins_del_oe_diff = up_h - left_d - pe_gap_o;
  wire [8:0] ins_del_eo_diff = up_i - left_h + pe_gap_o;
  wire [8:0] ins_del_ee_diff = up_i - left_d;
  wire [8:0] ins2_del2_oe_diff = up_h - left_d2 - pe_gap_o2;
  wire [8:0] ins2_del2_eo_diff = up_i2 - left_h + pe_gap_o2;
  wire [8:0] ins2_del2_ee_diff = up_i2 - left_d2;
  // I1 against D2
  wire [8:0] ins_del2_oo_diff = up_h - left_h + pe_gap_k_oo;
  wire [8:0] ins_del2_oe_diff = up_h - left_d2 + pe_gap_k_oe;
  wire [8:0] ins_del2_eo_diff = up_i - left_h + pe_gap_k_eo;
  wire [8:0] ins_del2_ee_diff = up_i - left_d2 + pe_gap_k_ee;
  // I2 against D1
  wire [8:0] ins2_del_oo_diff = up_h - left_h - pe_gap_k_oo;
  wire [8:0] ins2_del_oe_diff = up_h - left_d - pe_gap_k_eo;
  wire [8:0] ins2_del_eo_diff = up_i2 - left_h - pe_gap_k_oe;
  wire [8:0] ins2_del_ee_diff = up_i2 - left_d - pe_gap_k_ee;
  /* verilator lint_on UNUSEDSIGNAL */

  // open or extend, opening wins ties
  wire       ins_open = !up_iv || (up_hv && !ins_oe_diff[8]);
  wire       ins_v = up_hv || up_iv;
  wire [8:0] ins_h = ins_open ? ins_open_h : ins_ext_h;
  wire       del_open = !left_dv || (left_hv && !del_oe_diff[8]);
  wire       del_v = left_hv || left_dv;
  wire [8:0] del_h = del_open ? del_open_h : del_ext_h;
  wire       ins2_open = !up_i2v || (up_hv && !ins2_oe_diff[8]);
  wire       ins2_v = pe_two && (up_hv || up_i2v);
  wire [8:0] ins2_h = ins2_open ? ins2_open_h : ins2_ext_h;
  wire       del2_open = !left_d2v || (left_hv && !del2_oe_diff[8]);
  wire       del2_v = pe_two && (left_hv || left_d2v);
  wire [8:0] del2_h = del2_open ? del2_open_h : del2_ext_h;

  // a is at least b, from the compare of the arms that a and b take
  function automatic ge_arms;
    input open_a;
    input open_b;
    input ge_oo;
    input ge_oe;
    input ge_eo;
    input ge_ee;
    begin
      case ({
        open_a, open_b
      })
        2'b11:   ge_arms = ge_oo;
        2'b10:   ge_arms = ge_oe;
        2'b01:   ge_arms = ge_eo;
        default: ge_arms = ge_ee;
      endcase
    end
  endfunction

  wire ge_diag_ins = ins_open ? !diag_io_diff[8] : !diag_ie_diff[8];
  wire ge_diag_ins2 = ins2_open ? !diag_i2o_diff[8] : !diag_i2e_diff[8];
  wire ge_diag_del = del_open ? !diag_do_diff[8] : !diag_de_diff[8];
  wire ge_diag_del2 = del2_open ? !diag_d2o_diff[8] : !diag_d2e_diff[8];
  wire ge_ins_ins2 = ge_arms(
      ins_open,
      ins2_open,
      pe_gap_le,
      !ins_ins2_oe_diff[8],
      !ins_ins2_eo_diff[8],
      !ins_ins2_ee_diff[8]
  );
  wire ge_ins_del = ge_arms(
      ins_open,
      del_open,
      !ins_del_oo_diff[8],
      !ins_del_oe_diff[8],
      !ins_del_eo_diff[8],
      !ins_del_ee_diff[8]
  );
  wire ge_ins_del2 = ge_arms(
      ins_open,
      del2_open,
      !ins_del2_oo_diff[8],
      !ins_del2_oe_diff[8],
      !ins_del2_eo_diff[8],
      !ins_del2_ee_diff[8]
  );
  wire ge_ins2_del = ge_arms(
      ins2_open,
      del_open,
      !ins2_del_oo_diff[8],
      !ins2_del_oe_diff[8],
      !ins2_del_eo_diff[8],
      !ins2_del_ee_diff[8]
  );
  wire ge_ins2_del2 = ge_arms(
      ins2_open,
      del2_open,
      !ins_del_oo_diff[8],
      !ins2_del2_oe_diff[8],
      !ins2_del2_eo_diff[8],
      !ins2_del2_ee_diff[8]
  );
  wire ge_del_del2 = ge_arms(
      del_open,
      del2_open,
      pe_gap_le,
      !del_del2_oe_diff[8],
      !del_del2_eo_diff[8],
      !del_del2_ee_diff[8]
  );

  // h source, candidates in tie order diagonal, I1, I2, D1, D2. An earlier candidate beats a later one when
  // the later one is invalid, or both are valid and the earlier one is at least the later one.
  wire beat_diag_ins = !ins_v || (pe_diag_v_q && ge_diag_ins);
  wire beat_diag_ins2 = !ins2_v || (pe_diag_v_q && ge_diag_ins2);
  wire beat_diag_del = !del_v || (pe_diag_v_q && ge_diag_del);
  wire beat_diag_del2 = !del2_v || (pe_diag_v_q && ge_diag_del2);
  wire beat_ins_ins2 = !ins2_v || (ins_v && ge_ins_ins2);
  wire beat_ins_del = !del_v || (ins_v && ge_ins_del);
  wire beat_ins_del2 = !del2_v || (ins_v && ge_ins_del2);
  wire beat_ins2_del = !del_v || (ins2_v && ge_ins2_del);
  wire beat_ins2_del2 = !del2_v || (ins2_v && ge_ins2_del2);
  wire beat_del_del2 = !del2_v || (del_v && ge_del_del2);

  // a candidate leads when it beats every later one, and the first leader is taken
  wire lead_diag = beat_diag_ins && beat_diag_ins2 && beat_diag_del && beat_diag_del2;
  wire lead_ins = beat_ins_ins2 && beat_ins_del && beat_ins_del2;
  wire lead_ins2 = beat_ins2_del && beat_ins2_del2;
  wire lead_del = beat_del_del2;
  wire take_diag = lead_diag;
  wire take_ins = !lead_diag && lead_ins;
  wire take_ins2 = !lead_diag && !lead_ins && lead_ins2;
  wire take_del = !lead_diag && !lead_ins && !lead_ins2 && lead_del;
  wire take_del2 = !lead_diag && !lead_ins && !lead_ins2 && !lead_del;

  // one-hot select of the taken term
  wire [8:0] best_h = ({9{take_diag}} & pe_diag_q) | ({9{take_ins}} & ins_h) | ({9{take_ins2}} & ins2_h) |
      ({9{take_del}} & del_h) | ({9{take_del2}} & del2_h);
  wire best_v = (take_diag && pe_diag_v_q) || (take_ins && ins_v) || (take_ins2 && ins2_v) ||
      (take_del && del_v) || (take_del2 && del2_v);

  // Local zero floor. A term with a source above 128 is positive. When every valid term has a source of 128
  // or less, every arm is an exact 9-bit value (a local I or D is at least -O), so the floor holds when no
  // valid arm is above 0. The arms are tested side by side with the select, not after it, and with no valid
  // term at all the floor holds too.
  function automatic not_above_zero;
    input [8:0] value;
    begin
      not_above_zero = value[8] || (value == 9'd0);
    end
  endfunction

  wire terms_small = (!pe_diag_v_q || pe_diag_small_q) && (!(ins_v || ins2_v) || up_small) &&
      (!(del_v || del2_v) || left_small);
  wire ins_low = (!up_hv || not_above_zero(ins_open_h)) && (!up_iv || not_above_zero(ins_ext_h));
  wire del_low = (!left_hv || not_above_zero(
      del_open_h
  )) && (!left_dv || not_above_zero(
      del_ext_h
  ));
  wire ins2_low = (!up_hv || not_above_zero(
      ins2_open_h
  )) && (!up_i2v || not_above_zero(
      ins2_ext_h
  ));
  wire del2_low = (!left_hv || not_above_zero(
      del2_open_h
  )) && (!left_d2v || not_above_zero(
      del2_ext_h
  ));
  wire terms_low = (!pe_diag_v_q || not_above_zero(
      pe_diag_q
  )) && (!ins_v || ins_low) && (!del_v || del_low) && (!ins2_v || ins2_low) &&
      (!del2_v || del2_low);
  wire floor_zero = pe_local && terms_small && terms_low;
  wire [8:0] h_new = floor_zero ? 9'd0 : best_h;
  wire hv_new = pe_live && (best_v || floor_zero);

  // pointer byte, the 1.0 pointer in the low half for a single-piece job
  wire [1:0] src_one = floor_zero ? CLN_SRC_ZERO : (take_diag ? CLN_SRC_DIAG : (take_ins ? CLN_SRC_INS : CLN_SRC_DEL));
  wire [2:0] src_two = floor_zero ? CLN_SRC2_ZERO : (take_diag ? CLN_SRC2_DIAG : (take_ins ? CLN_SRC2_INS1 :
      (take_ins2 ? CLN_SRC2_INS2 : (take_del ? CLN_SRC2_DEL1 : CLN_SRC2_DEL2))));
  wire [7:0] ptr_one = {4'd0, ins_v && ins_open, del_v && del_open, src_one};
  wire [7:0] ptr_two = {
    1'b0, del2_v && del2_open, del_v && del_open, ins2_v && ins2_open, ins_v && ins_open, src_two
  };
  wire [7:0] ptr_new = pe_two ? ptr_two : ptr_one;

  // loop registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_hv_q  <= 1'b0;
      pe_iv_q  <= 1'b0;
      pe_dv_q  <= 1'b0;
      pe_i2v_q <= 1'b0;
      pe_d2v_q <= 1'b0;
    end else if (pe_restore) begin
      pe_hv_q  <= ckpt_hv;
      pe_iv_q  <= ckpt_iv;
      pe_dv_q  <= ckpt_dv;
      pe_i2v_q <= ckpt_i2v;
      pe_d2v_q <= ckpt_d2v;
    end else if (pe_adv) begin
      pe_hv_q  <= hv_new;
      pe_iv_q  <= pe_live && ins_v;
      pe_dv_q  <= pe_live && del_v;
      pe_i2v_q <= pe_live && ins2_v;
      pe_d2v_q <= pe_live && del2_v;
    end
  end

  always @(posedge clk) begin
    if (pe_restore) begin
      pe_h_q  <= ckpt_h;
      pe_i_q  <= ckpt_i;
      pe_d_q  <= ckpt_d;
      pe_i2_q <= ckpt_i2;
      pe_d2_q <= ckpt_d2;
    end else if (pe_adv) begin
      pe_h_q   <= h_new;
      pe_i_q   <= ins_h;
      pe_d_q   <= del_h;
      pe_i2_q  <= ins2_h;
      pe_d2_q  <= del2_h;
      pe_ptr_q <= pe_live ? ptr_new : 8'd0;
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

  // checkpoint, the state one step hands to the next two, with the second gap piece on top
  assign pe_ckpt = {
    pe_d2v_q,
    pe_d2_q,
    pe_i2v_q,
    pe_i2_q,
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
