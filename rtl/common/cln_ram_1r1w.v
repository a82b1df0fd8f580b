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

  // macro selection
`ifdef CLN_ASAP7_MACROS
  localparam MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
  localparam USE_MACRO = (DATA_W * DEPTH > 4096) && (DEPTH <= 128) && (ADDR_W <= MACRO_ADDR_W);
`else
  localparam MACRO_ADDR_W = 6;
  localparam USE_MACRO = 0;
`endif
  localparam MACRO_W = 64;
  localparam TAIL_W = DATA_W % MACRO_W;
  // a narrow remainder stays in flops instead of taking a mostly empty macro
  localparam TAIL_IN_FLOPS = (TAIL_W != 0) && (TAIL_W * DEPTH <= 512);
  localparam TILED_W = TAIL_IN_FLOPS ? DATA_W - TAIL_W : DATA_W;
  localparam TILES = (TILED_W + MACRO_W - 1) / MACRO_W;

  reg [DATA_W-1:0] ram_array[0:DEPTH-1];

  genvar tile;
  generate
    if (USE_MACRO) begin : g_macro
      wire [ MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [ MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [TILES*MACRO_W-1:0] macro_wr_data;
      wire [TILES*MACRO_W-1:0] macro_rd_data;

      // address and data padding
      if (ADDR_W < MACRO_ADDR_W) begin : g_addr_pad
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr
        assign macro_wr_addr = wr_addr;
        assign macro_rd_addr = rd_addr;
      end

      if (TILES * MACRO_W > TILED_W) begin : g_data_pad
        assign macro_wr_data = {{(TILES * MACRO_W - TILED_W) {1'b0}}, wr_data[TILED_W-1:0]};
      end else begin : g_data
        assign macro_wr_data = wr_data[TILED_W-1:0];
      end

      // register file tiles
      // the tiles must hold their read data while ren_in is low, as the behavioural array does
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (MACRO_ADDR_W == 6) begin : g_64
          fakeregfile_64x64 u_regfile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rd_data[tile*MACRO_W+:MACRO_W]),
              .wen_in   (wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wr_data[tile*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_regfile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rd_data[tile*MACRO_W+:MACRO_W]),
              .wen_in   (wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wr_data[tile*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end

      // remainder in flops
      if (TAIL_IN_FLOPS) begin : g_tail
        reg [TAIL_W-1:0] tail_array[0:DEPTH-1];
        reg [TAIL_W-1:0] tail_rd_data;

        always @(posedge clk) begin
          if (wr_en) begin
            tail_array[wr_addr] <= wr_data[DATA_W-1:TILED_W];
          end
        end

        always @(posedge clk) begin
          if (rd_en) begin
            tail_rd_data <= tail_array[rd_addr];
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
    end
  endgenerate

endmodule
