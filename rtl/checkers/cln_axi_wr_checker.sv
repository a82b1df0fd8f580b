module cln_axi_wr_checker (
    input logic         clk,
    input logic         top_rst_n,
    input logic [  4:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awlock,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready
);

  localparam int DEPTH = 64;

  logic [ 7:0] length_q  [DEPTH];
  logic [ 5:0] aw_ptr;
  logic [ 5:0] w_ptr;
  logic [ 6:0] aw_open;
  logic [ 6:0] w_open;
  logic [ 8:0] beat;
  logic [12:0] burst_end;
  logic        aw_take;
  logic        w_take;
  logic        b_take;

  assign aw_take   = m_axi_awvalid && m_axi_awready;
  assign w_take    = m_axi_wvalid && m_axi_wready;
  assign b_take    = m_axi_bvalid && m_axi_bready;
  assign burst_end = {1'b0, m_axi_awaddr[11:0]} + 13'({m_axi_awlen, 5'd0}) + 13'd32;

  // burst lengths in address order, and the beat count of the current data burst
  always_ff @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      aw_ptr  <= '0;
      w_ptr   <= '0;
      aw_open <= '0;
      w_open  <= '0;
      beat    <= '0;
    end else begin
      if (aw_take) begin
        length_q[aw_ptr] <= m_axi_awlen;
        aw_ptr <= aw_ptr + 1'b1;
      end
      if (w_take) begin
        beat <= m_axi_wlast ? '0 : beat + 1'b1;
        if (m_axi_wlast) begin
          w_ptr <= w_ptr + 1'b1;
        end
      end
      aw_open <= aw_open + 7'(aw_take) - 7'(b_take);
      w_open  <= w_open + 7'(w_take && m_axi_wlast) - 7'(b_take);
    end
  end

  // the first reset cycle only starts the asynchronous reset, flops settle by the second
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !top_rst_n;
  end

  // quiet in reset
  reset_quiet :
  assert property (@(posedge clk) !top_rst_n && reset_held |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // address channel
  aw_held :
  assert property (@(posedge clk) disable iff (!top_rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));

  aw_fixed_fields :
  assert property (@(posedge clk) disable iff (!top_rst_n) m_axi_awvalid |-> m_axi_awid == 0 &&
      m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && !m_axi_awlock && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'd0);

  aw_aligned :
  assert property (@(posedge clk) disable iff (!top_rst_n)
      m_axi_awvalid |-> m_axi_awaddr[4:0] == 0);

  aw_within_4k :
  assert property (@(posedge clk) disable iff (!top_rst_n) m_axi_awvalid |-> burst_end <= 13'd4096);

  aw_tracked :
  assert property (@(posedge clk) disable iff (!top_rst_n) aw_open < DEPTH);

  // data channel
  w_held :
  assert property (@(posedge clk) disable iff (!top_rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  w_last_beat :
  assert property (@(posedge clk) disable iff (!top_rst_n)
      w_take && w_ptr != aw_ptr |-> m_axi_wlast == (beat == {1'b0, length_q[w_ptr]}));

  // responses, checked against the interconnect
  b_after_write :
  assert property (@(posedge clk) disable iff (!top_rst_n)
      m_axi_bvalid |-> aw_open != 0 && w_open != 0);

  b_held :
  assert property (@(posedge clk) disable iff (!top_rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ));

endmodule
