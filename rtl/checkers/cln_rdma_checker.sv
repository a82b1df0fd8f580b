module cln_rdma_checker #(
    parameter NUM_CLIENTS  = 6,
    parameter DEEP_CLIENTS = 0,
    parameter ID_W         = 5,
    parameter ADDR_W       = 64,
    parameter LEN_W        = 20,
    parameter DATA_W       = 256
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [       NUM_CLIENTS-1:0] rdma_req_valid,
    input logic [       NUM_CLIENTS-1:0] rdma_req_ready,
    input logic [NUM_CLIENTS*ADDR_W-1:0] rdma_req_addr,
    input logic [ NUM_CLIENTS*LEN_W-1:0] rdma_req_len,
    input logic [       NUM_CLIENTS-1:0] rdma_rsp_valid,
    input logic [       NUM_CLIENTS-1:0] rdma_rsp_ready,
    input logic [            DATA_W-1:0] rdma_rsp_data,
    input logic [                   5:0] rdma_rsp_bytes,
    input logic                          rdma_rsp_last,
    input logic                          rdma_rsp_error,
    input logic [              ID_W-1:0] m_axi_arid,
    input logic [            ADDR_W-1:0] m_axi_araddr,
    input logic [                   7:0] m_axi_arlen,
    input logic [                   2:0] m_axi_arsize,
    input logic [                   1:0] m_axi_arburst,
    input logic                          m_axi_arlock,
    input logic [                   3:0] m_axi_arcache,
    input logic [                   2:0] m_axi_arprot,
    input logic                          m_axi_arvalid,
    input logic                          m_axi_arready,
    input logic [              ID_W-1:0] m_axi_rid,
    input logic                          m_axi_rlast,
    input logic                          m_axi_rvalid,
    input logic                          m_axi_rready,
    input logic [     NUM_CLIENTS*5-1:0] rdma_held
);

  localparam SLOTS = 1 << ID_W;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // quiet in reset
  /* verilator lint_off SYNCASYNCNET */
  // checked from the second edge in reset because flops hold power-up values before the first
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !m_axi_arvalid && !m_axi_rready && rdma_req_ready == '0
      && rdma_rsp_valid == '0);
  /* verilator lint_on SYNCASYNCNET */

  // address channel
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                  m_axi_arlock, m_axi_arcache, m_axi_arprot}
  ));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && !m_axi_arlock
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_araddr[4:0] == 5'd0
      && m_axi_arlen <= 8'd3 && {1'b0, m_axi_araddr[6:5]} + m_axi_arlen[2:0] <= 3'd3);

  // bursts in flight
  logic [SLOTS-1:0] open_q;
  logic [      2:0] left_q [SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (r_fire) begin
        left_q[m_axi_rid] <= left_q[m_axi_rid] - 3'd1;
        if (left_q[m_axi_rid] == 3'd1) begin
          open_q[m_axi_rid] <= 1'b0;
        end
      end
      if (ar_fire) begin
        open_q[m_axi_arid] <= 1'b1;
        left_q[m_axi_arid] <= m_axi_arlen[2:0] + 3'd1;
      end
    end
  end

  a_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !open_q[m_axi_arid]);

  a_r_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> open_q[m_axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> m_axi_rlast == (left_q[m_axi_rid] == 3'd1));

  a_rready_steady :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready |=> m_axi_rready);

  localparam logic [NUM_CLIENTS-1:0] DEEP = DEEP_CLIENTS;

  // buffer slots held by clients
  logic [7:0] held_total;

  always_comb begin
    held_total = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      held_total += 8'(rdma_held[c*5+:5]);
    end
  end

  a_held_total :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= 8'(SLOTS));

  // responses
  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rdma_rsp_valid));

  a_rsp_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    |rdma_rsp_valid |-> rdma_rsp_bytes != 6'd0 && rdma_rsp_bytes <= 6'd32
      && (rdma_rsp_last || rdma_rsp_bytes == 6'd32));

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    a_held_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      rdma_held[c*5+:5] <= (DEEP[c] ? 5'd16 : 5'd8));

    a_rsp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rdma_rsp_valid[c] && !rdma_rsp_ready[c] |=> rdma_rsp_valid[c]
        && $stable(
        {rdma_rsp_data, rdma_rsp_bytes, rdma_rsp_last, rdma_rsp_error}
    ));

    // a beat is only offered to a client that is ready
    a_rsp_offer :
    assert property (@(posedge clk) disable iff (!rst_n) rdma_rsp_valid[c] |-> rdma_rsp_ready[c]);

    // client side
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rdma_req_valid[c] && !rdma_req_ready[c] |=> rdma_req_valid[c]
        && $stable(
        {rdma_req_addr[c*ADDR_W+:ADDR_W], rdma_req_len[c*LEN_W+:LEN_W]}
    ));

    a_req_len :
    assert property (@(posedge clk) disable iff (!rst_n)
      rdma_req_valid[c] |-> rdma_req_len[c*LEN_W+:LEN_W] != '0);
  end

endmodule
