module cln_map_host_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        disp_map_valid,
    input logic        map_ready,
    input logic [ 4:0] disp_map_tag,
    input logic [63:0] disp_map_raddr,
    input logic [31:0] disp_map_rsize,
    input logic        map_ext_valid,
    input logic        disp_ext_ready,
    input logic [ 4:0] map_ext_tag,
    input logic [63:0] map_ext_raddr,
    input logic [31:0] map_ext_rsize,
    input logic [31:0] disp_tag_map,
    input logic        wr_issue,
    input logic [ 1:0] wr_issue_kind,
    input logic [ 4:0] wr_issue_tag,
    input logic [63:0] wr_issue_addr,
    input logic [31:0] wr_issue_strb,
    input logic        wr_ext_done_valid,
    input logic [ 4:0] wr_ext_done_tag,
    input logic        map_cpl_valid,
    input logic        wr_map_cpl_ready,
    input logic [ 4:0] map_cpl_tag,
    input logic        wr_release_valid,
    input logic [ 4:0] wr_release_tag
);

  localparam int TAGS = 32;
  localparam logic [1:0] KIND_ENTRY = 2'd0;
  localparam logic [1:0] KIND_PAYLOAD = 2'd1;
  localparam logic [1:0] KIND_CHAIN = 2'd2;
  localparam logic [1:0] KIND_RECORD = 2'd3;

  // buffer of each map job and the share of its current extension
  logic [64:0] buf_lo_q   [TAGS];
  logic [64:0] buf_hi_q   [TAGS];
  logic [64:0] share_lo_q [TAGS];
  logic [64:0] share_hi_q [TAGS];
  logic [TAGS-1:0] ext_open_q;
  logic [TAGS-1:0] cpl_seen_q;

  logic map_go;
  logic ext_bind;
  logic cpl_take;

  assign map_go   = disp_map_valid && map_ready;
  assign ext_bind = map_ext_valid && disp_ext_ready;
  assign cpl_take = map_cpl_valid && wr_map_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_open_q <= '0;
      cpl_seen_q <= '0;
    end else begin
      if (ext_bind) ext_open_q[map_ext_tag] <= 1'b1;
      if (wr_ext_done_valid) ext_open_q[wr_ext_done_tag] <= 1'b0;
      if (cpl_take) cpl_seen_q[map_cpl_tag] <= 1'b1;
      if (wr_release_valid) cpl_seen_q[wr_release_tag] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (map_go) begin
      buf_lo_q[disp_map_tag] <= {1'b0, disp_map_raddr};
      buf_hi_q[disp_map_tag] <= {1'b0, disp_map_raddr} + {33'd0, disp_map_rsize};
    end
    if (ext_bind) begin
      share_lo_q[map_ext_tag] <= {1'b0, map_ext_raddr};
      share_hi_q[map_ext_tag] <= {1'b0, map_ext_raddr} + {33'd0, map_ext_rsize};
    end
  end

  logic [64:0] ext_lo;
  logic [64:0] ext_hi;
  logic [64:0] beat_lo;
  logic [64:0] beat_hi;
  logic [ 5:0] strb_first;
  logic [ 5:0] strb_last;

  assign ext_lo = {1'b0, map_ext_raddr};
  assign ext_hi = {1'b0, map_ext_raddr} + {33'd0, map_ext_rsize};

  // the bytes that a beat writes, from its lowest to its highest strobe
  always_comb begin
    strb_first = 6'd32;
    strb_last  = 6'd0;
    for (int lane = 31; lane >= 0; lane--) begin
      if (wr_issue_strb[lane]) strb_first = 6'(lane);
    end
    for (int lane = 0; lane < 32; lane++) begin
      if (wr_issue_strb[lane]) strb_last = 6'(lane + 1);
    end
    beat_lo = {1'b0, wr_issue_addr} + 65'(strb_first);
    beat_hi = {1'b0, wr_issue_addr} + 65'(strb_last);
  end

  // an extension runs under a live map tag, one at a time, with its share inside the map job's buffer
  ext_under_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      ext_bind |-> disp_tag_map[map_ext_tag] && !ext_open_q[map_ext_tag]);

  share_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ext_bind |-> ext_lo >= buf_lo_q[map_ext_tag] && ext_hi <= buf_hi_q[map_ext_tag]);

  // the map completion comes after the last extension has ended
  cpl_after_extensions :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take |-> disp_tag_map[map_cpl_tag] && !ext_open_q[map_cpl_tag]);

  // one map completion per map job, taken before its tag is released
  map_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> !cpl_seen_q[map_cpl_tag]);

  map_release_after_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_release_valid && disp_tag_map[wr_release_tag] |-> cpl_seen_q[wr_release_tag]);

  // an extension writes a record and never a completion entry, and the map job's one entry follows its
  // map completion
  entry_after_map_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue && wr_issue_kind == KIND_ENTRY && disp_tag_map[wr_issue_tag] |-> cpl_seen_q[wr_issue_tag]);

  record_before_map_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue && (wr_issue_kind == KIND_CHAIN || wr_issue_kind == KIND_RECORD) |->
      !cpl_seen_q[wr_issue_tag]);

  ext_done_before_map_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_ext_done_valid |-> disp_tag_map[wr_ext_done_tag] && !cpl_seen_q[wr_ext_done_tag]);

  // no write of a map job leaves its buffer, and no CIGAR word leaves the chain's share
  record_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue && (wr_issue_kind == KIND_CHAIN || wr_issue_kind == KIND_RECORD) |->
      disp_tag_map[wr_issue_tag] && beat_lo >= buf_lo_q[wr_issue_tag] &&
      {1'b0, wr_issue_addr} + 65'd32 <= buf_hi_q[wr_issue_tag]);

  payload_in_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue && wr_issue_kind == KIND_PAYLOAD && disp_tag_map[wr_issue_tag] |->
      beat_lo >= share_lo_q[wr_issue_tag] && beat_hi <= share_hi_q[wr_issue_tag]);

  // test plan covers
  record_written :
  cover property (@(posedge clk) disable iff (!rst_n) wr_issue && wr_issue_kind == KIND_RECORD);

  map_payload_written :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_issue && wr_issue_kind == KIND_PAYLOAD && disp_tag_map[wr_issue_tag]);

endmodule
