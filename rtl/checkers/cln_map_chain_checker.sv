module cln_map_chain_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        map_chain_start_valid,
    input logic        chain_start_ready,
    input logic [12:0] map_chain_count,
    input logic [ 4:0] map_chain_k,
    input logic        map_chain_cancel,
    input logic        chain_rd_en,
    input logic [11:0] chain_rd_addr,
    input logic [63:0] map_chain_rd_data,
    input logic        chain_wr_en,
    input logic [11:0] chain_wr_addr,
    input logic [63:0] chain_wr_data,
    input logic        chain_done_valid,
    input logic        map_chain_done_ready,
    input logic        chain_fin_valid
);

  // job and its writes, as seen at the ports
  logic        busy_q;
  logic [12:0] count_q;
  logic [ 4:0] k_q;
  logic [12:0] writes_q;
  logic        cancelled_q;

  wire         start = map_chain_start_valid && chain_start_ready;
  wire         done = chain_done_valid && map_chain_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      count_q     <= '0;
      k_q         <= '0;
      writes_q    <= '0;
      cancelled_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q      <= 1'b1;
        count_q     <= map_chain_count;
        k_q         <= map_chain_k;
        writes_q    <= '0;
        cancelled_q <= map_chain_cancel;
      end else begin
        if (done) busy_q <= 1'b0;
        if (chain_wr_en) writes_q <= writes_q + 1'b1;
        if (map_chain_cancel && busy_q) cancelled_q <= 1'b1;
      end
    end
  end

  // anchors arrive in index order, so their sort keys never fall within a job
  logic        read_q;
  logic        keyed_q;
  logic [48:0] key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      keyed_q <= 1'b0;
      key_q   <= '0;
    end else begin
      read_q <= chain_rd_en;
      if (start) begin
        keyed_q <= 1'b0;
      end else if (read_q) begin
        keyed_q <= 1'b1;
        key_q   <= map_chain_rd_data[48:0];
      end
    end
  end

  anchors_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q && keyed_q |-> map_chain_rd_data[48:0] >= key_q && map_chain_rd_data[63:49] == '0);

  wire [19:0] wr_f = chain_wr_data[19:0];
  wire [11:0] wr_pred = chain_wr_data[31:20];
  wire wr_pred_valid = chain_wr_data[32];

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q);

  done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_done_valid && !map_chain_done_ready |=> chain_done_valid);

  done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) chain_done_valid |-> busy_q);

  // anchor indices below the count
  read_below_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_rd_en |-> busy_q && 13'(chain_rd_addr) < count_q);

  // every word 0 to count - 1 written once, in order, before the done
  write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_wr_en |-> busy_q && !chain_done_valid && writes_q < count_q &&
      13'(chain_wr_addr) == writes_q);

  done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_done_valid |-> (writes_q == count_q || cancelled_q) && !chain_wr_en);

  // a cancel comes between the start handshake and the done handshake
  cancel_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_chain_cancel |-> start || busy_q && !done);

  // after a cancel, no read, no f and no dp word until the next start, and the done in the next cycle
  no_read_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancelled_q |-> !chain_rd_en);

  no_end_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancelled_q |-> !chain_fin_valid);

  no_write_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancelled_q |-> !chain_wr_en);

  done_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancelled_q && busy_q |-> chain_done_valid);

  // f between k and 4,096 k, the predecessor among the 64 anchors before
  f_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_wr_en |-> wr_f >= 20'(k_q) && wr_f < 20'h20000 && chain_wr_data[63:33] == '0);

  pred_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_wr_en && wr_pred_valid |-> wr_pred < chain_wr_addr && chain_wr_addr - wr_pred <= 12'd64 &&
      wr_f > 20'(k_q));

  no_pred_at_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_wr_en && !wr_pred_valid |-> wr_f == 20'(k_q) && wr_pred == '0);

endmodule
