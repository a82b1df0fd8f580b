module cln_wr_lane_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        eng_cig_valid,
    input logic        wr_cig_ready,
    input logic        eng_cig_first,
    input logic [ 4:0] eng_cig_tag,
    input logic [ 2:0] lane_state_q,
    input logic        lane_taken_q,
    input logic [ 4:0] lane_tag_q,
    input logic        lane_rd_grant,
    input logic [63:0] disp_tag_raddr,
    input logic [31:0] disp_tag_rsize,
    input logic        lane_write,
    input logic [31:0] lane_high_q,
    input logic [29:0] lane_next_q,
    input logic        lane_out_valid_q,
    input logic [ 7:0] lane_out_strb_q,
    input logic        lane_hold_valid_q,
    input logic [ 7:0] lane_hold_strb_q
);

  // buffer of the current job as the tag table returned it, and the words taken so far
  logic        read_q;
  logic [63:0] base_q;
  logic [29:0] room_q;
  logic [31:0] taken_q;
  logic [63:0] word_addr;
  logic [63:0] want_addr;

  assign word_addr = {lane_high_q, lane_next_q, 2'b00};
  assign want_addr = base_q + 64'({room_q, 2'b00}) - 64'd4 - 64'({taken_q, 2'b00});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      base_q  <= '0;
      room_q  <= '0;
      taken_q <= '0;
    end else begin
      read_q <= lane_rd_grant;
      if (read_q) begin
        base_q  <= disp_tag_raddr;
        room_q  <= disp_tag_rsize[31:2];
        taken_q <= '0;
      end else if (eng_cig_valid && wr_cig_ready) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  // word n goes to base + 4 (W - 1 - n), and words past the room are dropped
  word_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_write |-> taken_q < 32'(room_q) && word_addr == want_addr);

  word_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_write |-> word_addr >= base_q && word_addr < base_q + 64'({room_q, 2'b00}));

  first_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cig_valid && wr_cig_ready |-> eng_cig_first == (taken_q == 0));

  // lane states against the word stream
  localparam logic [2:0] LANE_IDLE = 3'd0;
  localparam logic [2:0] LANE_RUN = 3'd6;

  logic       word_wait_q;
  logic       word_first_q;
  logic [4:0] word_tag_q;
  logic [4:0] taken_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_wait_q  <= 1'b0;
      word_first_q <= 1'b0;
      word_tag_q   <= '0;
      taken_tag_q  <= '0;
    end else begin
      word_wait_q  <= eng_cig_valid && !wr_cig_ready;
      word_first_q <= eng_cig_first;
      word_tag_q   <= eng_cig_tag;
      if (eng_cig_valid && wr_cig_ready) taken_tag_q <= eng_cig_tag;
    end
  end

  state_known :
  assert property (@(posedge clk) disable iff (!rst_n) lane_state_q <= LANE_RUN);

  idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_state_q == LANE_IDLE |-> !lane_hold_valid_q && !lane_out_valid_q);

  hold_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_hold_valid_q |-> lane_state_q == LANE_RUN && lane_taken_q);

  taken_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_state_q != LANE_IDLE && lane_state_q != LANE_RUN |-> !lane_taken_q);

  lookup_for_waiting_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_state_q != LANE_IDLE && !(lane_state_q == LANE_RUN && lane_taken_q) |->
      word_wait_q && word_first_q && word_tag_q == lane_tag_q);

  run_on_taken_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_state_q == LANE_RUN && lane_taken_q |-> taken_tag_q == lane_tag_q);

  // beats carry at least one word
  beat_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!lane_out_valid_q || lane_out_strb_q != 0) && (!lane_hold_valid_q || lane_hold_strb_q != 0));

endmodule
