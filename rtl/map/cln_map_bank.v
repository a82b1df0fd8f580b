module cln_map_bank (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wr_en,
    input  wire [11:0] wr_addr,
    input  wire [63:0] wr_data,
    input  wire        rd_en,
    input  wire [11:0] rd_addr,
    output wire [63:0] rd_data
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // tiles of 128 words, each the size of one register file macro
  localparam WORD_W = CLN_MAP_WORD_W;
  localparam ADDR_W = CLN_MAP_ANC_IDX_W;
  localparam TILE_ADDR_W = 7;
  localparam TILES = CLN_MAP_ANCHORS >> TILE_ADDR_W;
  localparam SEL_W = ADDR_W - TILE_ADDR_W;

  wire [WORD_W*TILES-1:0] bank_tile_data;
  wire [       SEL_W-1:0] bank_wr_tile = wr_addr[ADDR_W-1:TILE_ADDR_W];
  wire [       SEL_W-1:0] bank_rd_tile = rd_addr[ADDR_W-1:TILE_ADDR_W];
  reg  [       SEL_W-1:0] bank_rd_tile_q;

  // the read select moves only with a read, so the data holds between reads as a single RAM's does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rd_tile_q <= {SEL_W{1'b0}};
    end else if (rd_en) begin
      bank_rd_tile_q <= bank_rd_tile;
    end
  end

  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      cln_ram_1r1w #(
          .DATA_W(WORD_W),
          .DEPTH (1 << TILE_ADDR_W),
          .ADDR_W(TILE_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en && bank_wr_tile == tile),
          .wr_addr(wr_addr[TILE_ADDR_W-1:0]),
          .wr_data(wr_data),
          .rd_en  (rd_en && bank_rd_tile == tile),
          .rd_addr(rd_addr[TILE_ADDR_W-1:0]),
          .rd_data(bank_tile_data[WORD_W*tile+:WORD_W])
      );
    end
  endgenerate

  assign rd_data = bank_tile_data[WORD_W*bank_rd_tile_q+:WORD_W];

endmodule
