module cln_fifo #(
    parameter DATA_W = 32,
    parameter DEPTH  = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [         DATA_W-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [         DATA_W-1:0] out_data,
    output reg  [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_LAST = DEPTH - 1;
  localparam [31:0] DEPTH_FULL = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH_LAST[PTR_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH_FULL[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg  [DATA_W-1:0] fifo_array  [0:DEPTH-1];
  reg  [ PTR_W-1:0] fifo_wr_ptr;
  reg  [ PTR_W-1:0] fifo_rd_ptr;

  wire              fifo_push;
  wire              fifo_pop;

  assign in_ready  = count != COUNT_FULL;
  assign out_valid = count != {COUNT_W{1'b0}};
  assign out_data  = fifo_array[fifo_rd_ptr];
  assign fifo_push = in_valid && in_ready;
  assign fifo_pop  = out_valid && out_ready;

  // storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_array[fifo_wr_ptr] <= in_data;
    end
  end

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
    end
  end

  // occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
    end else if (fifo_push && !fifo_pop) begin
      count <= count + COUNT_ONE;
    end else if (fifo_pop && !fifo_push) begin
      count <= count - COUNT_ONE;
    end
  end

endmodule
