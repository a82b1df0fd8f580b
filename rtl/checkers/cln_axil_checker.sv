module cln_axil_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        top_rst_n
);

  logic [3:0] aw_count;
  logic [3:0] w_count;
  logic [3:0] b_count;
  logic [3:0] ar_count;
  logic [3:0] r_count;

  always_ff @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
    end else begin
      aw_count <= aw_count + 4'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + 4'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + 4'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + 4'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + 4'(s_axil_rvalid && s_axil_rready);
    end
  end

  // the first reset cycle only starts the asynchronous reset, flops settle by the second
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !top_rst_n;
  end

  // nothing moves while the block is in reset
  reset_quiet :
  assert property (@(posedge clk) !top_rst_n && reset_held |-> !s_axil_awready &&
      !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // slave side
  b_after_request :
  assert property (@(posedge clk) disable iff (!top_rst_n)
      s_axil_bvalid |-> b_count != aw_count && b_count != w_count);

  r_after_request :
  assert property (@(posedge clk) disable iff (!top_rst_n) s_axil_rvalid |-> r_count != ar_count);

  b_held :
  assert property (@(posedge clk) disable iff (!top_rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (!top_rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // master side, as AXI requires of the host
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

endmodule
