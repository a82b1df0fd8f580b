module cln_map_route (
    input wire clk,
    input wire rst_n,

    // roles of the banks
    input wire [1:0] map_front_bank_q,
    input wire       map_front_bank_live_q,
    input wire [1:0] map_back_bank0_q,
    input wire [1:0] map_back_bank1_q,
    input wire       map_back_sorted_q,
    input wire       map_route_sort,
    input wire       map_route_chain,
    input wire       map_route_pick,

    // bank ports of the parts
    input  wire        look_anc_wr_en,
    input  wire [11:0] look_anc_wr_addr,
    input  wire [63:0] look_anc_wr_data,
    input  wire        sort_rd_en,
    input  wire        sort_rd_sel,
    input  wire [11:0] sort_rd_addr,
    output wire [63:0] map_sort_rd_data,
    input  wire        sort_wr_en,
    input  wire        sort_wr_sel,
    input  wire [11:0] sort_wr_addr,
    input  wire [63:0] sort_wr_data,
    input  wire        chain_rd_en,
    input  wire [11:0] chain_rd_addr,
    output wire [63:0] map_chain_rd_data,
    input  wire        chain_wr_en,
    input  wire [11:0] chain_wr_addr,
    input  wire [63:0] chain_wr_data,
    input  wire        pick_anc_rd_en,
    input  wire [11:0] pick_anc_rd_addr,
    output wire [63:0] map_pick_anc_rd_data,
    input  wire        pick_dp_rd_en,
    input  wire [11:0] pick_dp_rd_addr,
    output wire [63:0] map_pick_dp_rd_data,

    // physical banks
    output reg  [  2:0] map_bank_wr_en,
    output reg  [ 35:0] map_bank_wr_addr,
    output reg  [191:0] map_bank_wr_data,
    output reg  [  2:0] map_bank_rd_en,
    output reg  [ 35:0] map_bank_rd_addr,
    input  wire [191:0] map_bank_rd_data
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ANC_IDX_W = CLN_MAP_ANC_IDX_W;
  localparam WORD_W = CLN_MAP_WORD_W;
  localparam BANKS = CLN_MAP_BANKS;

  // the sort's read data follows the bank it named a cycle before
  reg map_sort_rd_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_sort_rd_sel_q <= 1'b0;
    end else if (sort_rd_en) begin
      map_sort_rd_sel_q <= sort_rd_sel;
    end
  end

  // the phase of the back context gates each part, so a part never reaches a bank outside its phase
  integer bank;

  wire [1:0] map_sorted_bank = map_back_sorted_q ? map_back_bank1_q : map_back_bank0_q;
  wire [1:0] map_dp_bank = map_back_sorted_q ? map_back_bank0_q : map_back_bank1_q;
  wire [1:0] map_sort_wr_bank = sort_wr_sel ? map_back_bank1_q : map_back_bank0_q;
  wire [1:0] map_sort_rd_bank = sort_rd_sel ? map_back_bank1_q : map_back_bank0_q;
  wire [1:0] map_sort_data_bank = map_sort_rd_sel_q ? map_back_bank1_q : map_back_bank0_q;
  wire map_look_writes = map_front_bank_live_q && look_anc_wr_en;
  wire map_sort_writes = map_route_sort && sort_wr_en;
  wire map_chain_writes = map_route_chain && chain_wr_en;
  wire map_sort_reads = map_route_sort && sort_rd_en;
  wire map_chain_reads = map_route_chain && chain_rd_en;
  wire map_pick_anc_reads = map_route_pick && pick_anc_rd_en;
  wire map_pick_dp_reads = map_route_pick && pick_dp_rd_en;

  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      map_bank_wr_en[bank] = 1'b0;
      map_bank_wr_addr[ANC_IDX_W*bank+:ANC_IDX_W] = look_anc_wr_addr;
      map_bank_wr_data[WORD_W*bank+:WORD_W] = look_anc_wr_data;
      map_bank_rd_en[bank] = 1'b0;
      map_bank_rd_addr[ANC_IDX_W*bank+:ANC_IDX_W] = pick_dp_rd_addr;
      if (map_look_writes && map_front_bank_q == bank[1:0]) begin
        map_bank_wr_en[bank] = 1'b1;
      end
      if (map_sort_writes && map_sort_wr_bank == bank[1:0]) begin
        map_bank_wr_en[bank] = 1'b1;
        map_bank_wr_addr[ANC_IDX_W*bank+:ANC_IDX_W] = sort_wr_addr;
        map_bank_wr_data[WORD_W*bank+:WORD_W] = sort_wr_data;
      end
      if (map_chain_writes && map_dp_bank == bank[1:0]) begin
        map_bank_wr_en[bank] = 1'b1;
        map_bank_wr_addr[ANC_IDX_W*bank+:ANC_IDX_W] = chain_wr_addr;
        map_bank_wr_data[WORD_W*bank+:WORD_W] = chain_wr_data;
      end
      if (map_pick_dp_reads && map_dp_bank == bank[1:0]) begin
        map_bank_rd_en[bank] = 1'b1;
      end
      if (map_sort_reads && map_sort_rd_bank == bank[1:0]) begin
        map_bank_rd_en[bank] = 1'b1;
        map_bank_rd_addr[ANC_IDX_W*bank+:ANC_IDX_W] = sort_rd_addr;
      end
      if (map_chain_reads && map_sorted_bank == bank[1:0]) begin
        map_bank_rd_en[bank] = 1'b1;
        map_bank_rd_addr[ANC_IDX_W*bank+:ANC_IDX_W] = chain_rd_addr;
      end
      if (map_pick_anc_reads && map_sorted_bank == bank[1:0]) begin
        map_bank_rd_en[bank] = 1'b1;
        map_bank_rd_addr[ANC_IDX_W*bank+:ANC_IDX_W] = pick_anc_rd_addr;
      end
    end
  end

  assign map_sort_rd_data = map_bank_rd_data[WORD_W*map_sort_data_bank+:WORD_W];
  assign map_chain_rd_data = map_bank_rd_data[WORD_W*map_sorted_bank+:WORD_W];
  assign map_pick_anc_rd_data = map_bank_rd_data[WORD_W*map_sorted_bank+:WORD_W];
  assign map_pick_dp_rd_data = map_bank_rd_data[WORD_W*map_dp_bank+:WORD_W];

endmodule
