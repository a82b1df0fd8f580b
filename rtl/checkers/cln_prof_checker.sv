module cln_prof_checker #(
    parameter int NUM_ENGINES = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     regs_prof_cmd_valid,
    input logic                     prof_busy,
    input logic                     prof_result_valid,
    input logic [              3:0] prof_result_code,
    input logic [              2:0] prof_result_slot,
    input logic [              2:0] regs_prof_cmd_slot,
    input logic [        8*2*6-1:0] prof_pins,
    input logic [         8*16-1:0] prof_slot_gen,
    input logic [              7:0] prof_slot_copy,
    input logic                     disp_pin_valid,
    input logic [              2:0] disp_pin_slot,
    input logic                     disp_unpin_valid,
    input logic [              2:0] disp_unpin_slot,
    input logic                     disp_unpin_copy,
    input logic [  NUM_ENGINES-1:0] eng_tbl_req_valid,
    input logic [  NUM_ENGINES-1:0] prof_tbl_req_ready,
    input logic [6*NUM_ENGINES-1:0] eng_tbl_req_row,
    input logic [  NUM_ENGINES-1:0] prof_tbl_rsp_valid,
    input logic [            255:0] prof_tbl_rsp_data,
    input logic                     prof_rdma_req_valid,
    input logic                     rdma_req_ready,
    input logic [             63:0] prof_rdma_req_addr,
    input logic                     cmd_start,
    input logic                     cmd_refuse,
    input logic                     cmd_pinned,
    input logic                     commit_end,
    input logic                     commit_swap,
    input logic [             10:0] range_gap_q,
    input logic [              2:0] commit_slot_q,
    input logic                     result_held_q,
    input logic                     beat_row,
    input logic                     beat_header,
    input logic [            255:0] beat_data_q,
    input logic [              3:0] commit_copy_q,
    input logic                     rd_valid_q,
    input logic [              3:0] rd_copy_q,
    input logic [              5:0] rd_row_q
);

  `include "cln_defs.vh"

  localparam int COPIES = 16;
  localparam int PIN_MAX = 63;
  localparam int TAGS = 32;
  localparam logic [3:0] RESULT_DONE = 4'd1;
  localparam logic [3:0] RESULT_BUSY = 4'd3;
  localparam int FLAG_TWO_PIECE = CLN_PROF_FLAGS_LSB + CLN_PROF_FLAG_TWO_PIECE;
  localparam int IMAGE_SECOND_LSB = 8 * CLN_PROF_IMG_GO2_BYTE;
  localparam int IMAGE_EXTEND2_LSB = 8 * CLN_PROF_IMG_GE2_BYTE;

  logic [3:0] pin_copy;
  logic [3:0] unpin_copy;
  logic [6:0] model_pins  [COPIES];
  logic [1:0] busy_owed;
  logic       busy_result;
  logic [3:0] shadow_copy;

  assign pin_copy    = {disp_pin_slot, prof_slot_copy[disp_pin_slot]};
  assign unpin_copy  = {disp_unpin_slot, disp_unpin_copy};
  assign busy_result = prof_result_valid && prof_result_code == RESULT_BUSY;
  assign shadow_copy = {commit_slot_q, !prof_slot_copy[commit_slot_q]};

  // pin model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) model_pins[copy] <= '0;
    end else begin
      for (int copy = 0; copy < COPIES; copy++) begin
        model_pins[copy] <= model_pins[copy] + 7'(disp_pin_valid && pin_copy == 4'(copy)) -
            7'(disp_unpin_valid && unpin_copy == 4'(copy));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_owed <= '0;
    end else begin
      busy_owed <= busy_owed + 2'(cmd_refuse) - 2'(busy_result);
    end
  end

  generate
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      pin_conservation :
      assert property (@(posedge clk) disable iff (!rst_n)
          7'(prof_pins[6*copy+:6]) == model_pins[copy]);

      pin_one_per_tag :
      assert property (@(posedge clk) disable iff (!rst_n) model_pins[copy] <= 7'(TAGS));
    end

    for (genvar slot = 0; slot < 8; slot++) begin : g_slot
      swap_together :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          prof_slot_copy[slot]
      ) == $changed(
          prof_slot_gen[16*slot+:16]
      ));

      swap_reported :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          prof_slot_copy[slot]
      ) && !busy_result |-> prof_result_valid && prof_result_code == RESULT_DONE &&
          prof_result_slot == slot);

      swap_reported_after_refusal :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          prof_slot_copy[slot]
      ) && busy_result |=> prof_result_valid && prof_result_code == RESULT_DONE &&
          prof_result_slot == slot);

      swap_next_gen :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          prof_slot_gen[16*slot+:16]
      ) |-> prof_slot_gen[16*slot+:16] == (($past(
          prof_slot_gen[16*slot+:16]
      ) == 16'hffff) ? 16'd1 : $past(
          prof_slot_gen[16*slot+:16]
      ) + 16'd1));
    end
  endgenerate

  // pin bounds
  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_unpin_valid |-> prof_pins[6*unpin_copy+:6] != 6'd0);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pin_valid && !(disp_unpin_valid && unpin_copy == pin_copy) |->
      prof_pins[6*pin_copy+:6] != 6'(PIN_MAX));

  // the copy under commit is the unpinned shadow until the swap
  commit_into_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) prof_busy |-> commit_copy_q == shadow_copy);

  shadow_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_busy |-> prof_pins[6*commit_copy_q+:6] == 6'd0);

  swap_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_swap |-> prof_pins[6*commit_copy_q+:6] == 6'd0);

  pin_not_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_busy && disp_pin_valid |-> pin_copy != commit_copy_q);

  // busy rule
  busy_refuses :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_prof_cmd_valid && (prof_busy || cmd_pinned) |-> !cmd_start && cmd_refuse);

  idle_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_prof_cmd_valid && !prof_busy && !cmd_pinned |-> cmd_start);

  busy_answered :
  assert property (@(posedge clk) disable iff (!rst_n) busy_owed <= 2'd1);

  busy_owed_first :
  assert property (@(posedge clk) disable iff (!rst_n) busy_result |-> busy_owed != 2'd0);

  refused_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_refuse |=> busy_result && prof_result_slot == $past(
      regs_prof_cmd_slot
  ));

  // a refusal in the cycle a commit ends is reported first, and the commit's result last
  commit_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_end && !cmd_refuse |=> prof_result_valid && prof_result_code != RESULT_BUSY &&
      prof_result_slot == $past(
      commit_slot_q
  ));

  commit_reported_after_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_end && cmd_refuse |=> busy_result ##1 prof_result_valid &&
      prof_result_code != RESULT_BUSY && prof_result_slot == $past(
      commit_slot_q, 2
  ));

  // the command register never pulses in two cycles running, so nothing is refused while a result is held
  held_alone :
  assert property (@(posedge clk) disable iff (!rst_n) result_held_q |-> !regs_prof_cmd_valid);

  // table reads
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(prof_tbl_req_ready));

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prof_tbl_req_ready & ~eng_tbl_req_valid) == '0);

  one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(prof_tbl_rsp_valid));

  generate
    for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
      row_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_tbl_req_valid[engine] |-> eng_tbl_req_row[6*engine+:6] <= 6'd32);
    end
  endgenerate

  read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_q && !rd_row_q[5] && beat_row |-> rd_copy_q != commit_copy_q);

  // second gap piece of each copy, 0 unless the image sets the two-piece flag
  logic [15:0] model_second   [COPIES];
  logic [ 1:0] header_read_q;
  logic [15:0] header_second_q[     2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) model_second[copy] <= '0;
      header_read_q <= '0;
    end else begin
      if (beat_header) begin
        model_second[commit_copy_q] <= beat_data_q[FLAG_TWO_PIECE] ?
            beat_data_q[IMAGE_SECOND_LSB+:16] : 16'd0;
      end
      header_read_q <= {header_read_q[0], rd_valid_q && rd_row_q[5]};
    end
  end

  always_ff @(posedge clk) begin
    header_second_q <= '{model_second[rd_copy_q], header_second_q[0]};
  end

  // gap term of the range check, four times the larger open plus extend of the pieces in use
  logic [8:0] image_gap_first;
  logic [8:0] image_gap_second;
  logic [8:0] image_gap_larger;
  logic [8:0] model_gap;

  assign image_gap_first = 9'(beat_data_q[CLN_PROF_GO_LSB+:8]) + 9'(beat_data_q[CLN_PROF_GE_LSB+:8]);
  assign image_gap_second = beat_data_q[FLAG_TWO_PIECE] ?
      9'(beat_data_q[IMAGE_SECOND_LSB+:8]) + 9'(beat_data_q[IMAGE_EXTEND2_LSB+:8]) : 9'd0;
  assign image_gap_larger = (image_gap_second > image_gap_first) ? image_gap_second : image_gap_first;

  always_ff @(posedge clk) begin
    if (beat_header) model_gap <= image_gap_larger;
  end

  gap_term :
  assert property (@(posedge clk) disable iff (!rst_n) commit_end |-> range_gap_q == {model_gap, 2'b00});

  header_second_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_read_q[1] |-> prof_tbl_rsp_data[CLN_PROF_GO2_LSB+:16] == header_second_q[1]);

  header_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_read_q[1] |-> prof_tbl_rsp_data[255:CLN_PROF_HDR_W] == '0);

  // image request
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_rdma_req_valid && !rdma_req_ready |=> prof_rdma_req_valid && $stable(
      prof_rdma_req_addr
  ));

  // test plan covers
  commit_busy :
  cover property (@(posedge clk) disable iff (!rst_n) busy_result);

  commit_meets_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) commit_end && cmd_refuse);

endmodule
