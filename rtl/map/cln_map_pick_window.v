module cln_map_pick_window (
    input wire clk,
    input wire rst_n,

    // a kept chain
    input wire        pick_win_start,
    input wire        pick_win_cancel,
    input wire [31:0] pick_win_r0,
    input wire [15:0] pick_win_q0,
    input wire [31:0] pick_win_r1,
    input wire [15:0] pick_win_q1,
    input wire [15:0] pick_win_qlen,
    input wire [15:0] pick_win_margin,
    input wire [31:0] pick_win_reflen,

    // six cycles later
    output reg        win_valid_q,
    output reg [31:0] win_ws_q,
    output reg [15:0] win_tlen_q,
    output reg [15:0] win_qoff_q,
    output reg        win_clip_start_q,
    output reg        win_clip_end_q
);

  localparam POS_W = 16;
  localparam REF_W = 32;
  // signed reference positions, room for r + 2 * 65,535 and for r - 2 * 65,535
  localparam WIDE_W = REF_W + 2;
  localparam [REF_W:0] WINDOW_SPAN = 33'd65534;

  reg [4:0] win_stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_stage_q <= 5'd0;
      win_valid_q <= 1'b0;
    end else begin
      win_stage_q <= pick_win_cancel ? 5'd0 : {win_stage_q[3:0], pick_win_start};
      win_valid_q <= win_stage_q[4] && !pick_win_cancel;
    end
  end

  // w1 query terms
  reg [REF_W-1:0] win_w1_r0_q;
  reg [REF_W-1:0] win_w1_r1_q;
  reg [POS_W:0] win_w1_qm_q;
  reg signed [POS_W+1:0] win_w1_tail_q;
  reg signed [REF_W:0] win_w1_qr_q;
  reg [POS_W-1:0] win_w1_margin_q;
  reg [REF_W-1:0] win_w1_ref_last_q;

  always @(posedge clk) begin
    win_w1_r0_q <= pick_win_r0;
    win_w1_r1_q <= pick_win_r1;
    win_w1_qm_q <= {1'b0, pick_win_q0} + {1'b0, pick_win_margin};
    win_w1_tail_q <= $signed({2'b00, pick_win_qlen}) - $signed({2'b00, pick_win_q1}) - 18'sd1;
    win_w1_qr_q <= $signed({17'd0, pick_win_q0}) - $signed({1'b0, pick_win_r0});
    win_w1_margin_q <= pick_win_margin;
    win_w1_ref_last_q <= pick_win_reflen - 1'b1;
  end

  // w2 unclipped start and end terms
  reg signed [WIDE_W-1:0] win_w2_ws0_q;
  reg signed [POS_W+2:0] win_w2_em_q;
  reg [REF_W-1:0] win_w2_r1_q;
  reg signed [REF_W:0] win_w2_qr_q;
  reg [REF_W-1:0] win_w2_ref_last_q;

  always @(posedge clk) begin
    win_w2_ws0_q <= $signed(
        {2'b00, win_w1_r0_q}
    ) - $signed(
        {{(WIDE_W - POS_W - 1) {1'b0}}, win_w1_qm_q}
    );
    win_w2_em_q <= win_w1_tail_q + $signed({3'b000, win_w1_margin_q});
    win_w2_r1_q <= win_w1_r1_q;
    win_w2_qr_q <= win_w1_qr_q;
    win_w2_ref_last_q <= win_w1_ref_last_q;
  end

  // w3 start clip
  wire win_w2_clip = win_w2_ws0_q < 0;

  reg [REF_W-1:0] win_w3_ws_q;
  reg [POS_W-1:0] win_w3_qoff_q;
  reg win_w3_clip_q;
  reg signed [WIDE_W-1:0] win_w3_we0_q;
  reg [REF_W-1:0] win_w3_ref_last_q;

  always @(posedge clk) begin
    win_w3_ws_q <= win_w2_clip ? {REF_W{1'b0}} : win_w2_ws0_q[REF_W-1:0];
    win_w3_qoff_q <= win_w2_clip && win_w2_qr_q > 0 ? win_w2_qr_q[POS_W-1:0] : {POS_W{1'b0}};
    win_w3_clip_q <= win_w2_clip;
    win_w3_we0_q <= $signed(
        {2'b00, win_w2_r1_q}
    ) + $signed(
        {{(WIDE_W - POS_W - 3) {win_w2_em_q[POS_W+2]}}, win_w2_em_q}
    );
    win_w3_ref_last_q <= win_w2_ref_last_q;
  end

  // w4 end against the reference end
  reg [REF_W-1:0] win_w4_ws_q;
  reg [POS_W-1:0] win_w4_qoff_q;
  reg win_w4_clip_q;
  reg signed [WIDE_W-1:0] win_w4_we0_q;
  reg [REF_W:0] win_w4_limit_q;
  reg signed [WIDE_W-1:0] win_w4_cap_q;

  wire signed [WIDE_W-1:0] win_w3_ref_last = $signed({2'b00, win_w3_ref_last_q});

  always @(posedge clk) begin
    win_w4_ws_q <= win_w3_ws_q;
    win_w4_qoff_q <= win_w3_qoff_q;
    win_w4_clip_q <= win_w3_clip_q;
    win_w4_we0_q <= win_w3_we0_q;
    win_w4_limit_q <= {1'b0, win_w3_ws_q} + WINDOW_SPAN;
    win_w4_cap_q <= win_w3_we0_q < win_w3_ref_last ? win_w3_we0_q : win_w3_ref_last;
  end

  // w5 end against the longest target
  wire signed [WIDE_W-1:0] win_w4_limit = $signed({1'b0, win_w4_limit_q});

  reg [REF_W-1:0] win_w5_ws_q;
  reg [POS_W-1:0] win_w5_qoff_q;
  reg win_w5_clip_q;
  reg signed [WIDE_W-1:0] win_w5_we0_q;
  reg signed [WIDE_W-1:0] win_w5_we_q;

  always @(posedge clk) begin
    win_w5_ws_q   <= win_w4_ws_q;
    win_w5_qoff_q <= win_w4_qoff_q;
    win_w5_clip_q <= win_w4_clip_q;
    win_w5_we0_q  <= win_w4_we0_q;
    win_w5_we_q   <= win_w4_cap_q < win_w4_limit ? win_w4_cap_q : win_w4_limit;
  end

  // w6 target length, taken modulo 2^16 because we - ws is at most 65,534
  wire [POS_W-1:0] win_w5_len = win_w5_we_q[POS_W-1:0] - win_w5_ws_q[POS_W-1:0] + 1'b1;

  // held while the chain is offered
  always @(posedge clk) begin
    if (win_stage_q[4]) begin
      win_ws_q <= win_w5_ws_q;
      win_tlen_q <= win_w5_len;
      win_qoff_q <= win_w5_qoff_q;
      win_clip_start_q <= win_w5_clip_q;
      win_clip_end_q <= win_w5_we_q < win_w5_we0_q;
    end
  end

endmodule
