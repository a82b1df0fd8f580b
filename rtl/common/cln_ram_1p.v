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

  // macro selection
`ifdef CLN_ASAP7_MACROS
  localparam MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 8;
  localparam USE_MACRO = (DATA_W * DEPTH > 4096) && (DEPTH <= 256) && (ADDR_W <= MACRO_ADDR_W);
`else
  localparam MACRO_ADDR_W = 6;
  localparam USE_MACRO = 0;
`endif
  localparam MACRO_W = 256;
  localparam TAIL_W = DATA_W % MACRO_W;
  // a narrow remainder stays in flops instead of taking a mostly empty macro
  localparam TAIL_IN_FLOPS = (TAIL_W != 0) && (TAIL_W * DEPTH <= 512);
  localparam TILED_W = TAIL_IN_FLOPS ? DATA_W - TAIL_W : DATA_W;
  localparam TILES = (TILED_W + MACRO_W - 1) / MACRO_W;

  reg [DATA_W-1:0] ram_array[0:DEPTH-1];

  genvar tile;
  generate
    if (USE_MACRO) begin : g_macro
      wire [ MACRO_ADDR_W-1:0] macro_addr;
      wire [TILES*MACRO_W-1:0] macro_wr_data;
      wire [TILES*MACRO_W-1:0] macro_rd_data;

      // address and data padding
      if (ADDR_W < MACRO_ADDR_W) begin : g_addr_pad
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr
        assign macro_addr = addr;
      end

      if (TILES * MACRO_W > TILED_W) begin : g_data_pad
        assign macro_wr_data = {{(TILES * MACRO_W - TILED_W) {1'b0}}, wr_data[TILED_W-1:0]};
      end else begin : g_data
        assign macro_wr_data = wr_data[TILED_W-1:0];
      end

      // ram tiles
      // the tiles must hold their read data through writes and idle cycles, as the behavioural
      // array does
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (MACRO_ADDR_W == 6) begin : g_64
          fakeram7_64x256 u_ram (
              .clk    (clk),
              .ce_in  (en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wr_data[tile*MACRO_W+:MACRO_W]),
              .rd_out (macro_rd_data[tile*MACRO_W+:MACRO_W])
          );
        end else begin : g_256
          fakeram7_256x256 u_ram (
              .clk    (clk),
              .ce_in  (en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wr_data[tile*MACRO_W+:MACRO_W]),
              .rd_out (macro_rd_data[tile*MACRO_W+:MACRO_W])
          );
        end
      end

      // remainder in flops
      if (TAIL_IN_FLOPS) begin : g_tail
        reg [TAIL_W-1:0] tail_array[0:DEPTH-1];
        reg [TAIL_W-1:0] tail_rd_data;

        always @(posedge clk) begin
          if (en && we) begin
            tail_array[addr] <= wr_data[DATA_W-1:TILED_W];
          end
        end

        always @(posedge clk) begin
          if (en && !we) begin
            tail_rd_data <= tail_array[addr];
          end
        end

        always @(*) begin
          rd_data = {tail_rd_data, macro_rd_data[TILED_W-1:0]};
        end
      end else begin : g_no_tail
        always @(*) begin
          rd_data = macro_rd_data[DATA_W-1:0];
        end
      end
    end else begin : g_array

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
    end
  endgenerate

endmodule
