module cln_rdma #(
    parameter NUM_CLIENTS  = 6,
    parameter DEEP_CLIENTS = 0,
    parameter ID_W         = 5,
    parameter ADDR_W       = 64,
    parameter LEN_W        = 20,
    parameter DATA_W       = 256
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [       NUM_CLIENTS-1:0] rdma_req_valid,
    output wire [       NUM_CLIENTS-1:0] rdma_req_ready,
    input  wire [NUM_CLIENTS*ADDR_W-1:0] rdma_req_addr,
    input  wire [ NUM_CLIENTS*LEN_W-1:0] rdma_req_len,
    output wire [       NUM_CLIENTS-1:0] rdma_rsp_valid,
    input  wire [       NUM_CLIENTS-1:0] rdma_rsp_ready,
    output wire [            DATA_W-1:0] rdma_rsp_data,
    output wire [                   5:0] rdma_rsp_bytes,
    output wire                          rdma_rsp_last,
    output wire                          rdma_rsp_error,
    output wire [              ID_W-1:0] m_axi_arid,
    output wire [            ADDR_W-1:0] m_axi_araddr,
    output wire [                   7:0] m_axi_arlen,
    output wire [                   2:0] m_axi_arsize,
    output wire [                   1:0] m_axi_arburst,
    output wire                          m_axi_arlock,
    output wire [                   3:0] m_axi_arcache,
    output wire [                   2:0] m_axi_arprot,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,
    input  wire [              ID_W-1:0] m_axi_rid,
    input  wire [            DATA_W-1:0] m_axi_rdata,
    input  wire [                   1:0] m_axi_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    // the beat count comes from the burst length
    input  wire                          m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready
);

  localparam SLOTS = 1 << ID_W;
  localparam RAM_ADDR_W = ID_W + 2;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [4:0] CLIENT_SLOTS = 5'd8;
  localparam [4:0] DEEP_SLOTS = 5'd16;
  localparam [NUM_CLIENTS-1:0] DEEP = DEEP_CLIENTS;

  // outputs stay quiet for a cycle after reset
  reg rdma_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdma_run_q <= 1'b0;
    end else begin
      rdma_run_q <= 1'b1;
    end
  end

  assign m_axi_rready = rdma_run_q;

  // burst issue
  wire                        rdma_alloc;
  wire    [  NUM_CLIENTS-1:0] rdma_alloc_client;
  wire    [              1:0] rdma_alloc_len;
  wire                        rdma_alloc_first;
  wire                        rdma_alloc_last;
  wire    [              4:0] rdma_alloc_offset;
  wire    [              5:0] rdma_alloc_tail;
  wire                        rdma_alloc_extra;
  wire    [NUM_CLIENTS*5-1:0] rdma_held;
  wire    [  NUM_CLIENTS-1:0] rdma_queue_ready;
  reg     [        SLOTS-1:0] rdma_free_q;
  reg     [         ID_W-1:0] rdma_free_slot;
  integer                     i;

  always @(*) begin
    rdma_free_slot = {ID_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (rdma_free_q[i]) begin
        rdma_free_slot = i[ID_W-1:0];
      end
    end
  end

  genvar c;
  generate
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin : g_client
      assign rdma_queue_ready[c] = rdma_held[c*5+:5] != (DEEP[c] ? DEEP_SLOTS : CLIENT_SLOTS);
    end
  endgenerate

  cln_rdma_issue #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .ID_W       (ID_W),
      .ADDR_W     (ADDR_W),
      .LEN_W      (LEN_W)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue_run         (rdma_run_q),
      .rdma_req_valid    (rdma_req_valid),
      .rdma_req_ready    (rdma_req_ready),
      .rdma_req_addr     (rdma_req_addr),
      .rdma_req_len      (rdma_req_len),
      .issue_slot_free   (|rdma_free_q),
      .issue_slot        (rdma_free_slot),
      .issue_queue_ready (rdma_queue_ready),
      .issue_alloc       (rdma_alloc),
      .issue_alloc_client(rdma_alloc_client),
      .issue_alloc_len   (rdma_alloc_len),
      .issue_alloc_first (rdma_alloc_first),
      .issue_alloc_last  (rdma_alloc_last),
      .issue_alloc_offset(rdma_alloc_offset),
      .issue_alloc_tail  (rdma_alloc_tail),
      .issue_alloc_extra (rdma_alloc_extra),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready)
  );

  // read data capture
  reg              rdma_r_valid_q;
  reg [  ID_W-1:0] rdma_r_id_q;
  reg [DATA_W-1:0] rdma_r_data_q;
  reg              rdma_r_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdma_r_valid_q <= 1'b0;
    end else begin
      rdma_r_valid_q <= m_axi_rvalid & m_axi_rready;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      rdma_r_id_q    <= m_axi_rid;
      rdma_r_data_q  <= m_axi_rdata;
      rdma_r_error_q <= m_axi_rresp != RESP_OKAY;
    end
  end

  // slot table
  wire                  rdma_release;
  wire [      ID_W-1:0] rdma_release_slot;
  reg  [   SLOTS*3-1:0] rdma_arrived_q;
  reg  [   SLOTS*4-1:0] rdma_error_q;
  wire [           1:0] rdma_r_beat = rdma_arrived_q[rdma_r_id_q*3+:2];
  wire [RAM_ADDR_W-1:0] rdma_wr_addr = {rdma_r_id_q, rdma_r_beat};

  generate
    for (c = 0; c < SLOTS; c = c + 1) begin : g_slot
      wire alloc = rdma_alloc && rdma_free_slot == c;
      wire fill = rdma_r_valid_q && rdma_r_id_q == c;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rdma_free_q[c] <= 1'b1;
        end else if (alloc) begin
          rdma_free_q[c] <= 1'b0;
        end else if (rdma_release && rdma_release_slot == c) begin
          rdma_free_q[c] <= 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rdma_arrived_q[c*3+:3] <= 3'd0;
        end else if (alloc) begin
          rdma_arrived_q[c*3+:3] <= 3'd0;
        end else if (fill) begin
          rdma_arrived_q[c*3+:3] <= rdma_arrived_q[c*3+:3] + 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rdma_r_valid_q) begin
      rdma_error_q[rdma_wr_addr] <= rdma_r_error_q;
    end
  end

  // reorder buffer
  wire                  rdma_rd_en;
  wire [RAM_ADDR_W-1:0] rdma_rd_addr;
  wire [    DATA_W-1:0] rdma_rd_data;
  reg  [RAM_ADDR_W-1:0] rdma_rd_addr_s1;

  cln_ram_1r1w #(
      .DATA_W(DATA_W),
      .DEPTH (SLOTS * 4),
      .ADDR_W(RAM_ADDR_W)
  ) u_rob (
      .clk    (clk),
      .wr_en  (rdma_r_valid_q),
      .wr_addr(rdma_wr_addr),
      .wr_data(rdma_r_data_q),
      .rd_en  (rdma_rd_en),
      .rd_addr(rdma_rd_addr),
      .rd_data(rdma_rd_data)
  );

  always @(posedge clk) begin
    if (rdma_rd_en) begin
      rdma_rd_addr_s1 <= rdma_rd_addr;
    end
  end

  // read sequencing
  wire                   rdma_step_valid;
  wire [NUM_CLIENTS-1:0] rdma_step_client;
  wire                   rdma_step_read;
  wire                   rdma_step_hold;
  wire                   rdma_step_flush;
  wire                   rdma_step_start;
  wire                   rdma_step_out;
  wire [            4:0] rdma_step_offset;
  wire [            5:0] rdma_step_bytes;
  wire                   rdma_step_last;
  wire [NUM_CLIENTS-1:0] rdma_credit_return;

  cln_rdma_seq #(
      .NUM_CLIENTS (NUM_CLIENTS),
      .DEEP_CLIENTS(DEEP_CLIENTS),
      .ID_W        (ID_W)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_push         (rdma_alloc),
      .seq_push_client  (rdma_alloc_client),
      .seq_push_slot    (rdma_free_slot),
      .seq_push_len     (rdma_alloc_len),
      .seq_push_first   (rdma_alloc_first),
      .seq_push_last    (rdma_alloc_last),
      .seq_push_offset  (rdma_alloc_offset),
      .seq_push_tail    (rdma_alloc_tail),
      .seq_push_extra   (rdma_alloc_extra),
      .seq_held         (rdma_held),
      .seq_arrived      (rdma_arrived_q),
      .seq_credit_return(rdma_credit_return),
      .seq_release      (rdma_release),
      .seq_release_slot (rdma_release_slot),
      .seq_rd_en        (rdma_rd_en),
      .seq_rd_addr      (rdma_rd_addr),
      .seq_step_valid   (rdma_step_valid),
      .seq_step_client  (rdma_step_client),
      .seq_step_read    (rdma_step_read),
      .seq_step_hold    (rdma_step_hold),
      .seq_step_flush   (rdma_step_flush),
      .seq_step_start   (rdma_step_start),
      .seq_step_out     (rdma_step_out),
      .seq_step_offset  (rdma_step_offset),
      .seq_step_bytes   (rdma_step_bytes),
      .seq_step_last    (rdma_step_last)
  );

  // byte extraction and delivery
  cln_rdma_pack #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .DATA_W     (DATA_W)
  ) u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .pack_step_valid   (rdma_step_valid),
      .pack_step_client  (rdma_step_client),
      .pack_step_read    (rdma_step_read),
      .pack_step_hold    (rdma_step_hold),
      .pack_step_flush   (rdma_step_flush),
      .pack_step_start   (rdma_step_start),
      .pack_step_out     (rdma_step_out),
      .pack_step_offset  (rdma_step_offset),
      .pack_step_bytes   (rdma_step_bytes),
      .pack_step_last    (rdma_step_last),
      .pack_rd_data      (rdma_rd_data),
      .pack_rd_error     (rdma_error_q[rdma_rd_addr_s1]),
      .pack_credit_return(rdma_credit_return),
      .rdma_rsp_valid    (rdma_rsp_valid),
      .rdma_rsp_ready    (rdma_rsp_ready),
      .rdma_rsp_data     (rdma_rsp_data),
      .rdma_rsp_bytes    (rdma_rsp_bytes),
      .rdma_rsp_last     (rdma_rsp_last),
      .rdma_rsp_error    (rdma_rsp_error)
  );

endmodule
