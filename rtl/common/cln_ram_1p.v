module cln_ram_1p #(
    parameter DATA_W = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wr_data,
    output reg  [DATA_W-1:0] rd_data
);

  reg [DATA_W-1:0] ram_array[0:DEPTH-1];

  // behavioural array
  always @(posedge clk) begin
    if (en && we) begin
      ram_array[addr] <= wr_data;
    end
  end

  // read port, holds during writes
  always @(posedge clk) begin
    if (en && !we) begin
      rd_data <= ram_array[addr];
    end
  end

endmodule
