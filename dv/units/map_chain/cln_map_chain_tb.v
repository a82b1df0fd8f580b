module cln_map_chain_tb (
    input wire clk,
    input wire rst_n,

    // bank loads
    input wire        tb_anc_wr_en,
    input wire [11:0] tb_anc_wr_addr,
    input wire [63:0] tb_anc_wr_data,
    input wire        tb_dp_wr_en,
    input wire [11:0] tb_dp_wr_addr,
    input wire [63:0] tb_dp_wr_data,

    // chainer
    input  wire        map_chain_start_valid,
    output wire        chain_start_ready,
    input  wire [12:0] map_chain_count,
    input  wire [ 4:0] map_chain_k,
    input  wire [15:0] map_chain_maxdist,
    input  wire [15:0] map_chain_maxgap,
    input  wire [ 7:0] map_chain_wlin,
    input  wire [ 7:0] map_chain_wlog,
    input  wire        map_chain_cancel,
    output wire        chain_wr_en,
    output wire [11:0] chain_wr_addr,
    output wire [63:0] chain_wr_data,
    output wire        chain_done_valid,
    input  wire        map_chain_done_ready,

    // picker
    input  wire        map_pick_start_valid,
    output wire        pick_start_ready,
    input  wire [12:0] map_pick_count,
    input  wire [ 2:0] map_pick_chains,
    input  wire [15:0] map_pick_min_score,
    input  wire [ 7:0] map_pick_min_anchors,
    input  wire [15:0] map_pick_qlen,
    input  wire [15:0] map_pick_margin,
    input  wire [31:0] map_pick_reflen,
    output wire        pick_chain_valid,
    input  wire        map_pick_chain_ready,
    output wire        pick_chain_strand,
    output wire [31:0] pick_chain_r0,
    output wire [15:0] pick_chain_q0,
    output wire [31:0] pick_chain_r1,
    output wire [15:0] pick_chain_q1,
    output wire [20:0] pick_chain_score,
    output wire [12:0] pick_chain_anchors,
    output wire [31:0] pick_chain_ws,
    output wire [15:0] pick_chain_tlen,
    output wire [15:0] pick_chain_qoff,
    output wire        pick_chain_clip_start,
    output wire        pick_chain_clip_end,
    output wire        pick_done_valid,
    input  wire        map_pick_done_ready,
    output wire [ 2:0] pick_done_chains
);

  wire        chain_rd_en;
  wire [11:0] chain_rd_addr;
  wire        pick_anc_rd_en;
  wire [11:0] pick_anc_rd_addr;
  wire        pick_dp_rd_en;
  wire [11:0] pick_dp_rd_addr;
  wire [63:0] anc_rd_data;
  wire [63:0] dp_rd_data;

  // anchor bank, read by one part at a time
  cln_ram_1r1w #(
      .DATA_W(64),
      .DEPTH (4096),
      .ADDR_W(12)
  ) u_anc_bank (
      .clk    (clk),
      .wr_en  (tb_anc_wr_en),
      .wr_addr(tb_anc_wr_addr),
      .wr_data(tb_anc_wr_data),
      .rd_en  (chain_rd_en || pick_anc_rd_en),
      .rd_addr(chain_rd_en ? chain_rd_addr : pick_anc_rd_addr),
      .rd_data(anc_rd_data)
  );

  // dp bank
  cln_ram_1r1w #(
      .DATA_W(64),
      .DEPTH (4096),
      .ADDR_W(12)
  ) u_dp_bank (
      .clk    (clk),
      .wr_en  (chain_wr_en || tb_dp_wr_en),
      .wr_addr(chain_wr_en ? chain_wr_addr : tb_dp_wr_addr),
      .wr_data(chain_wr_en ? chain_wr_data : tb_dp_wr_data),
      .rd_en  (pick_dp_rd_en),
      .rd_addr(pick_dp_rd_addr),
      .rd_data(dp_rd_data)
  );

  cln_map_chain u_chain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .map_chain_start_valid(map_chain_start_valid),
      .chain_start_ready    (chain_start_ready),
      .map_chain_count      (map_chain_count),
      .map_chain_k          (map_chain_k),
      .map_chain_maxdist    (map_chain_maxdist),
      .map_chain_maxgap     (map_chain_maxgap),
      .map_chain_wlin       (map_chain_wlin),
      .map_chain_wlog       (map_chain_wlog),
      .map_chain_cancel     (map_chain_cancel),
      .chain_rd_en          (chain_rd_en),
      .chain_rd_addr        (chain_rd_addr),
      .map_chain_rd_data    (anc_rd_data),
      .chain_wr_en          (chain_wr_en),
      .chain_wr_addr        (chain_wr_addr),
      .chain_wr_data        (chain_wr_data),
      .chain_done_valid     (chain_done_valid),
      .map_chain_done_ready (map_chain_done_ready)
  );

  cln_map_pick u_pick (
      .clk                  (clk),
      .rst_n                (rst_n),
      .map_pick_start_valid (map_pick_start_valid),
      .pick_start_ready     (pick_start_ready),
      .map_pick_count       (map_pick_count),
      .map_pick_chains      (map_pick_chains),
      .map_pick_min_score   (map_pick_min_score),
      .map_pick_min_anchors (map_pick_min_anchors),
      .map_pick_qlen        (map_pick_qlen),
      .map_pick_margin      (map_pick_margin),
      .map_pick_reflen      (map_pick_reflen),
      .map_pick_cancel      (1'b0),
      .pick_anc_rd_en       (pick_anc_rd_en),
      .pick_anc_rd_addr     (pick_anc_rd_addr),
      .map_pick_anc_rd_data (anc_rd_data),
      .pick_dp_rd_en        (pick_dp_rd_en),
      .pick_dp_rd_addr      (pick_dp_rd_addr),
      .map_pick_dp_rd_data  (dp_rd_data),
      .pick_chain_valid     (pick_chain_valid),
      .map_pick_chain_ready (map_pick_chain_ready),
      .pick_chain_strand    (pick_chain_strand),
      .pick_chain_r0        (pick_chain_r0),
      .pick_chain_q0        (pick_chain_q0),
      .pick_chain_r1        (pick_chain_r1),
      .pick_chain_q1        (pick_chain_q1),
      .pick_chain_score     (pick_chain_score),
      .pick_chain_anchors   (pick_chain_anchors),
      .pick_chain_ws        (pick_chain_ws),
      .pick_chain_tlen      (pick_chain_tlen),
      .pick_chain_qoff      (pick_chain_qoff),
      .pick_chain_clip_start(pick_chain_clip_start),
      .pick_chain_clip_end  (pick_chain_clip_end),
      .pick_done_valid      (pick_done_valid),
      .map_pick_done_ready  (map_pick_done_ready),
      .pick_done_chains     (pick_done_chains)
  );

endmodule
