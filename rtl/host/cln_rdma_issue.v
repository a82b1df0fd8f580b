module cln_rdma_issue #(
    parameter NUM_CLIENTS = 6,
    parameter ID_W        = 5,
    parameter ADDR_W      = 64,
    parameter LEN_W       = 20
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          issue_run,
    input  wire [       NUM_CLIENTS-1:0] rdma_req_valid,
    output wire [       NUM_CLIENTS-1:0] rdma_req_ready,
    input  wire [NUM_CLIENTS*ADDR_W-1:0] rdma_req_addr,
    input  wire [ NUM_CLIENTS*LEN_W-1:0] rdma_req_len,
    input  wire                          issue_slot_free,
    input  wire [              ID_W-1:0] issue_slot,
    input  wire [       NUM_CLIENTS-1:0] issue_queue_ready,
    output wire                          issue_alloc,
    output wire [       NUM_CLIENTS-1:0] issue_alloc_client,
    output wire [                   1:0] issue_alloc_len,
    output wire                          issue_alloc_first,
    output wire                          issue_alloc_last,
    output wire [                   4:0] issue_alloc_offset,
    output wire [                   5:0] issue_alloc_tail,
    output wire                          issue_alloc_extra,
    output wire [              ID_W-1:0] m_axi_arid,
    output wire [            ADDR_W-1:0] m_axi_araddr,
    output wire [                   7:0] m_axi_arlen,
    output wire [                   2:0] m_axi_arsize,
    output wire [                   1:0] m_axi_arburst,
    output wire                          m_axi_arlock,
    output wire [                   3:0] m_axi_arcache,
    output wire [                   2:0] m_axi_arprot,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready
);

  // the line address is kept in two parts so that a burst step adds only 25 bits
  localparam LINE_LSB = 7;
  localparam SPLIT = 32;
  localparam LINE_W = SPLIT - LINE_LSB;
  localparam HIGH_W = ADDR_W - SPLIT;
  localparam LEFT_W = LEN_W - 4;
  localparam REQ_W = ADDR_W + LEN_W;
  localparam AR_W = ID_W + ADDR_W - 5 + 2;

  wire [NUM_CLIENTS-1:0] issue_grant;
  wire [NUM_CLIENTS-1:0] issue_active;
  wire [NUM_CLIENTS-1:0] issue_last_burst;
  wire [NUM_CLIENTS*(ADDR_W-5)-1:0] issue_beat_addr;
  wire [NUM_CLIENTS*2-1:0] issue_len;
  wire [NUM_CLIENTS-1:0] issue_first;
  wire [NUM_CLIENTS*5-1:0] issue_offset;
  wire [NUM_CLIENTS*6-1:0] issue_tail;
  wire [NUM_CLIENTS-1:0] issue_extra;
  wire issue_ar_ready;

  genvar c;
  generate
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin : g_client
      wire             req_ready;
      wire             head_valid;
      wire [REQ_W-1:0] head;
      /* verilator lint_off UNUSEDSIGNAL */
      // occupancy is not used
      wire [      1:0] req_count;
      /* verilator lint_on UNUSEDSIGNAL */
      wire             load;

      cln_fifo #(
          .DATA_W(REQ_W),
          .DEPTH (2)
      ) u_req_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (rdma_req_valid[c] & issue_run),
          .in_ready (req_ready),
          .in_data  ({rdma_req_len[c*LEN_W+:LEN_W], rdma_req_addr[c*ADDR_W+:ADDR_W]}),
          .out_valid(head_valid),
          .out_ready(load),
          .out_data (head),
          .count    (req_count)
      );
      assign rdma_req_ready[c] = req_ready & issue_run;

      // request decode
      wire [ADDR_W-1:0] head_addr = head[ADDR_W-1:0];
      wire [ LEN_W-1:0] head_len = head[REQ_W-1:ADDR_W];
      /* verilator lint_off UNUSEDSIGNAL */
      // only the beat index of the last byte is kept
      wire [   LEN_W:0] head_end = {1'b0, head_len} + {{(LEN_W - 4) {1'b0}}, head_addr[4:0]} - 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [       5:0] head_tail = head_len[4:0] == 5'd0 ? 6'd32 : {1'b0, head_len[4:0]};
      wire [       6:0] head_span = {2'b00, head_addr[4:0]} + {1'b0, head_tail};

      // burst splitter, left_q counts the beats still to issue minus one
      reg               active_q;
      reg               first_q;
      reg  [       1:0] beat_q;
      reg  [LEFT_W-1:0] left_q;
      reg  [LINE_W-1:0] line_q;
      reg  [HIGH_W-1:0] high_q;
      reg  [HIGH_W-1:0] high_next_q;
      reg  [       4:0] offset_q;
      reg  [       5:0] tail_q;
      reg               extra_q;

      wire              last_burst = left_q[LEFT_W-1:2] == 0 && left_q[1:0] <= ~beat_q;
      wire [  LINE_W:0] line_next = {1'b0, line_q} + 1'b1;
      wire [       2:0] chunk = 3'd4 - {1'b0, beat_q};

      assign load = head_valid & (~active_q | (issue_grant[c] & last_burst));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q <= 1'b0;
          first_q  <= 1'b0;
          beat_q   <= 2'd0;
          left_q   <= {LEFT_W{1'b0}};
        end else if (load) begin
          active_q <= 1'b1;
          first_q  <= 1'b1;
          beat_q   <= head_addr[6:5];
          left_q   <= head_end[LEN_W:5];
        end else if (issue_grant[c]) begin
          active_q <= ~last_burst;
          first_q  <= 1'b0;
          beat_q   <= 2'd0;
          left_q   <= left_q - {{(LEFT_W - 3) {1'b0}}, chunk};
        end
      end

      always @(posedge clk) begin
        if (load) begin
          line_q      <= head_addr[SPLIT-1:LINE_LSB];
          high_q      <= head_addr[ADDR_W-1:SPLIT];
          high_next_q <= head_addr[ADDR_W-1:SPLIT] + 1'b1;
          offset_q    <= head_addr[4:0];
          tail_q      <= head_tail;
          extra_q     <= head_span > 7'd32;
        end else if (issue_grant[c]) begin
          line_q <= line_next[LINE_W-1:0];
          // the lower part wraps at most once per request
          if (line_next[LINE_W]) begin
            high_q <= high_next_q;
          end
        end
      end

      assign issue_active[c] = active_q;
      assign issue_last_burst[c] = last_burst;
      assign issue_beat_addr[c*(ADDR_W-5)+:ADDR_W-5] = {high_q, line_q, beat_q};
      assign issue_len[c*2+:2] = last_burst ? left_q[1:0] : ~beat_q;
      assign issue_first[c] = first_q;
      assign issue_offset[c*5+:5] = offset_q;
      assign issue_tail[c*6+:6] = tail_q;
      assign issue_extra[c] = extra_q;
    end
  endgenerate

  // one burst per cycle
  wire issue_go = issue_slot_free & issue_ar_ready & issue_run;

  cln_rdma_arb #(
      .N(NUM_CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_request(issue_active & issue_queue_ready & {NUM_CLIENTS{issue_go}}),
      .arb_advance(1'b1),
      .arb_grant  (issue_grant)
  );

  reg     [ADDR_W-6:0] issue_sel_addr;
  reg     [       1:0] issue_sel_len;
  reg                  issue_sel_last;
  reg                  issue_sel_first;
  reg     [       4:0] issue_sel_offset;
  reg     [       5:0] issue_sel_tail;
  reg                  issue_sel_extra;
  integer              i;

  always @(*) begin
    issue_sel_addr   = {(ADDR_W - 5) {1'b0}};
    issue_sel_len    = 2'd0;
    issue_sel_last   = 1'b0;
    issue_sel_first  = 1'b0;
    issue_sel_offset = 5'd0;
    issue_sel_tail   = 6'd0;
    issue_sel_extra  = 1'b0;
    for (i = 0; i < NUM_CLIENTS; i = i + 1) begin
      if (issue_grant[i]) begin
        issue_sel_addr   = issue_sel_addr | issue_beat_addr[i*(ADDR_W-5)+:ADDR_W-5];
        issue_sel_len    = issue_sel_len | issue_len[i*2+:2];
        issue_sel_last   = issue_sel_last | issue_last_burst[i];
        issue_sel_first  = issue_sel_first | issue_first[i];
        issue_sel_offset = issue_sel_offset | issue_offset[i*5+:5];
        issue_sel_tail   = issue_sel_tail | issue_tail[i*6+:6];
        issue_sel_extra  = issue_sel_extra | issue_extra[i];
      end
    end
  end

  assign issue_alloc = |issue_grant;
  assign issue_alloc_client = issue_grant;
  assign issue_alloc_len = issue_sel_len;
  assign issue_alloc_first = issue_sel_first;
  assign issue_alloc_last = issue_sel_last;
  assign issue_alloc_offset = issue_sel_offset;
  assign issue_alloc_tail = issue_sel_tail;
  assign issue_alloc_extra = issue_sel_extra;

  // address channel queue
  wire [AR_W-1:0] issue_ar_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is not used
  wire [     1:0] issue_ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(AR_W),
      .DEPTH (2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_alloc),
      .in_ready (issue_ar_ready),
      .in_data  ({issue_slot, issue_sel_addr, issue_sel_len}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (issue_ar_head),
      .count    (issue_ar_count)
  );

  assign m_axi_arid = issue_ar_head[AR_W-1:AR_W-ID_W];
  assign m_axi_araddr = {issue_ar_head[AR_W-ID_W-1:2], 5'd0};
  assign m_axi_arlen = {6'd0, issue_ar_head[1:0]};
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

endmodule
