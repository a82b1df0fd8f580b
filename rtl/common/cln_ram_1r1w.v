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
  localparam BANKS = (DEPTH <= 128) ? 1 : (DEPTH + 127) / 128;
  localparam ADDR_FITS = (BANKS == 1) ? (ADDR_W <= MACRO_ADDR_W) : (ADDR_W == MACRO_ADDR_W + $clog2(
      BANKS
  ));
  localparam USE_MACRO = (DATA_W * DEPTH > 4096) && (BANKS <= 4) && ADDR_FITS;
`else
  localparam MACRO_ADDR_W = 6;
  localparam BANKS = 1;
  localparam USE_MACRO = 0;
`endif
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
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
      wire [       MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [       MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [              BANKS-1:0] macro_wr_en;
      wire [              BANKS-1:0] macro_rd_en;
      wire [      TILES*MACRO_W-1:0] macro_wr_data;
      wire [BANKS*TILES*MACRO_W-1:0] bank_rd_data;
      wire [      TILES*MACRO_W-1:0] macro_rd_data;

      // address and data padding
      if (ADDR_W < MACRO_ADDR_W) begin : g_addr_pad
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      end

      if (TILES * MACRO_W > TILED_W) begin : g_data_pad
        assign macro_wr_data = {{(TILES * MACRO_W - TILED_W) {1'b0}}, wr_data[TILED_W-1:0]};
      end else begin : g_data
        assign macro_wr_data = wr_data[TILED_W-1:0];
      end

      // depth banks, the read select is kept with the read data
      if (BANKS > 1) begin : g_banks
        wire [BANK_W-1:0] wr_bank = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        wire [BANK_W-1:0] rd_bank = rd_addr[ADDR_W-1:MACRO_ADDR_W];
        reg  [BANK_W-1:0] rd_bank_q;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_bank_q <= rd_bank;
          end
        end

        for (tile = 0; tile < BANKS; tile = tile + 1) begin : g_sel
          assign macro_wr_en[tile] = wr_en && (wr_bank == tile);
          assign macro_rd_en[tile] = rd_en && (rd_bank == tile);
        end
        assign macro_rd_data = bank_rd_data[TILES*MACRO_W*rd_bank_q+:TILES*MACRO_W];
      end else begin : g_one_bank
        assign macro_wr_en   = wr_en;
        assign macro_rd_en   = rd_en;
        assign macro_rd_data = bank_rd_data;
      end

      // register file tiles
      // the tiles must hold their read data while ren_in is low, as the behavioural array does
      for (tile = 0; tile < BANKS * TILES; tile = tile + 1) begin : g_tile
        if (MACRO_ADDR_W == 6) begin : g_64
          fakeregfile_64x64 u_regfile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en[tile/TILES]),
              .raddr_in (macro_rd_addr),
              .rdata_out(bank_rd_data[tile*MACRO_W+:MACRO_W]),
              .wen_in   (macro_wr_en[tile/TILES]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wr_data[(tile%TILES)*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_regfile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en[tile/TILES]),
              .raddr_in (macro_rd_addr),
              .rdata_out(bank_rd_data[tile*MACRO_W+:MACRO_W]),
              .wen_in   (macro_wr_en[tile/TILES]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wr_data[(tile%TILES)*MACRO_W+:MACRO_W]),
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
