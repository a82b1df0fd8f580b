module cln_ram_1r1w #(
    parameter DATA_W = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [DATA_W-1:0] rd_data
);

  reg [DATA_W-1:0] ram_array[0:DEPTH-1];

  // behavioural array
  always @(posedge clk) begin
    if (wr_en) begin
      ram_array[wr_addr] <= wr_data;
    end
  end

  // read port
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= ram_array[rd_addr];
    end
  end

endmodule
