module cln_rdma_pack #(
    parameter NUM_CLIENTS = 6,
    parameter DATA_W      = 256
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   pack_step_valid,
    input  wire [NUM_CLIENTS-1:0] pack_step_client,
    input  wire                   pack_step_read,
    input  wire                   pack_step_hold,
    input  wire                   pack_step_flush,
    input  wire                   pack_step_start,
    input  wire                   pack_step_out,
    input  wire [            4:0] pack_step_offset,
    input  wire [            5:0] pack_step_bytes,
    input  wire                   pack_step_last,
    input  wire [     DATA_W-1:0] pack_rd_data,
    input  wire                   pack_rd_error,
    output wire [NUM_CLIENTS-1:0] pack_credit_return,
    output wire [NUM_CLIENTS-1:0] rdma_rsp_valid,
    input  wire [NUM_CLIENTS-1:0] rdma_rsp_ready,
    output wire [     DATA_W-1:0] rdma_rsp_data,
    output wire [            5:0] rdma_rsp_bytes,
    output wire                   rdma_rsp_last,
    output wire                   rdma_rsp_error
);

  localparam BYTES = DATA_W / 8;
  localparam BEAT_W = DATA_W + 8;

  // rotate the read beat
  reg                   pack_valid_s1;
  reg [NUM_CLIENTS-1:0] pack_client_s1;
  reg                   pack_read_s1;
  reg                   pack_hold_s1;
  reg                   pack_flush_s1;
  reg                   pack_start_s1;
  reg                   pack_out_s1;
  reg [            4:0] pack_offset_s1;
  reg [            5:0] pack_bytes_s1;
  reg                   pack_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid_s1 <= 1'b0;
    end else begin
      pack_valid_s1 <= pack_step_valid;
    end
  end

  always @(posedge clk) begin
    if (pack_step_valid) begin
      pack_client_s1 <= pack_step_client;
      pack_read_s1   <= pack_step_read;
      pack_hold_s1   <= pack_step_hold;
      pack_flush_s1  <= pack_step_flush;
      pack_start_s1  <= pack_step_start;
      pack_out_s1    <= pack_step_out;
      pack_offset_s1 <= pack_step_offset;
      pack_bytes_s1  <= pack_step_bytes;
      pack_last_s1   <= pack_step_last;
    end
  end

  reg [DATA_W-1:0] pack_rot;
  reg [4:0] pack_source;

  always @(*) begin : rotate
    integer i;
    for (i = 0; i < BYTES; i = i + 1) begin
      pack_source = i[4:0] + pack_offset_s1;
      pack_rot[i*8+:8] = pack_rd_data[pack_source*8+:8];
    end
  end

  // a flush sends the held beat alone
  reg [BYTES-1:0] pack_keep;

  always @(*) begin
    if (pack_flush_s1) begin
      pack_keep = {BYTES{1'b1}};
    end else if (pack_hold_s1) begin
      pack_keep = {BYTES{1'b1}} >> pack_offset_s1;
    end else begin
      pack_keep = {BYTES{1'b0}};
    end
  end

  // merge with the held beat
  reg                   pack_valid_s2;
  reg [NUM_CLIENTS-1:0] pack_client_s2;
  reg                   pack_read_s2;
  reg                   pack_start_s2;
  reg                   pack_flush_s2;
  reg                   pack_out_s2;
  reg [            5:0] pack_bytes_s2;
  reg                   pack_last_s2;
  reg                   pack_error_s2;
  reg [      BYTES-1:0] pack_keep_s2;
  reg [     DATA_W-1:0] pack_rot_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid_s2 <= 1'b0;
    end else begin
      pack_valid_s2 <= pack_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (pack_valid_s1) begin
      pack_client_s2 <= pack_client_s1;
      pack_read_s2   <= pack_read_s1;
      pack_start_s2  <= pack_start_s1;
      pack_flush_s2  <= pack_flush_s1;
      pack_out_s2    <= pack_out_s1;
      pack_bytes_s2  <= pack_bytes_s1;
      pack_last_s2   <= pack_last_s1;
      pack_error_s2  <= pack_read_s1 & pack_rd_error;
      pack_keep_s2   <= pack_keep;
      pack_rot_s2    <= pack_rot;
    end
  end

  wire [NUM_CLIENTS-1:0] pack_sticky;
  wire [NUM_CLIENTS*DATA_W-1:0] pack_hold;
  reg [DATA_W-1:0] pack_held;
  reg [DATA_W-1:0] pack_merged;

  always @(*) begin : merge
    integer i;
    pack_held = {DATA_W{1'b0}};
    for (i = 0; i < NUM_CLIENTS; i = i + 1) begin
      if (pack_client_s2[i]) begin
        pack_held = pack_held | pack_hold[i*DATA_W+:DATA_W];
      end
    end
    for (i = 0; i < BYTES; i = i + 1) begin
      pack_merged[i*8+:8] = pack_keep_s2[i] ? pack_held[i*8+:8] : pack_rot_s2[i*8+:8];
    end
  end

  // a flush closes one request and may open the next with its read
  wire pack_sticky_sel = |(pack_sticky & pack_client_s2);
  wire pack_error = pack_flush_s2 ? pack_sticky_sel : pack_error_s2 | (~pack_start_s2 & pack_sticky_sel);
  wire pack_sticky_next = pack_flush_s2 ? pack_error_s2 : pack_error;

  // per-client staging
  wire [NUM_CLIENTS-1:0] pack_stage_valid;
  wire [NUM_CLIENTS*BEAT_W-1:0] pack_stage_data;
  wire [NUM_CLIENTS-1:0] pack_grant;

  genvar c;
  generate
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin : g_client
      reg  [DATA_W-1:0] hold_q;
      wire              mine = pack_valid_s2 & pack_client_s2[c];
      /* verilator lint_off UNUSEDSIGNAL */
      // credits in the sequencer keep this queue from overflowing
      wire              stage_ready;
      wire [       2:0] stage_count;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (mine && pack_read_s2) begin
          hold_q <= pack_rot_s2;
        end
      end

      reg sticky_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sticky_q <= 1'b0;
        end else if (mine) begin
          sticky_q <= pack_sticky_next;
        end
      end

      assign pack_hold[c*DATA_W+:DATA_W] = hold_q;
      assign pack_sticky[c] = sticky_q;

      cln_fifo #(
          .DATA_W(BEAT_W),
          .DEPTH (4)
      ) u_stage (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (mine & pack_out_s2),
          .in_ready (stage_ready),
          .in_data  ({pack_error, pack_last_s2, pack_bytes_s2, pack_merged}),
          .out_valid(pack_stage_valid[c]),
          .out_ready(pack_grant[c]),
          .out_data (pack_stage_data[c*BEAT_W+:BEAT_W]),
          .count    (stage_count)
      );
    end
  endgenerate

  // response bus, only offered to a client that is ready
  cln_rdma_arb #(
      .N(NUM_CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_request(pack_stage_valid & rdma_rsp_ready),
      .arb_advance(1'b1),
      .arb_grant  (pack_grant)
  );

  reg [BEAT_W-1:0] pack_beat;

  always @(*) begin : select
    integer i;
    pack_beat = {BEAT_W{1'b0}};
    for (i = 0; i < NUM_CLIENTS; i = i + 1) begin
      if (pack_grant[i]) begin
        pack_beat = pack_beat | pack_stage_data[i*BEAT_W+:BEAT_W];
      end
    end
  end

  assign rdma_rsp_valid = pack_grant;
  assign rdma_rsp_data = pack_beat[DATA_W-1:0];
  assign rdma_rsp_bytes = pack_beat[DATA_W+5:DATA_W];
  assign rdma_rsp_last = pack_beat[DATA_W+6];
  assign rdma_rsp_error = pack_beat[DATA_W+7];
  assign pack_credit_return = pack_grant;

endmodule
