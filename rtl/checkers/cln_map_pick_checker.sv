module cln_map_pick_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        map_pick_start_valid,
    input logic        pick_start_ready,
    input logic [12:0] map_pick_count,
    input logic [ 2:0] map_pick_chains,
    input logic [15:0] map_pick_min_score,
    input logic [ 7:0] map_pick_min_anchors,
    input logic [15:0] map_pick_qlen,
    input logic [31:0] map_pick_reflen,
    input logic        map_pick_cancel,
    input logic        pick_anc_rd_en,
    input logic [11:0] pick_anc_rd_addr,
    input logic        pick_dp_rd_en,
    input logic [11:0] pick_dp_rd_addr,
    input logic [63:0] map_pick_dp_rd_data,
    input logic        pick_chain_valid,
    input logic        map_pick_chain_ready,
    input logic        pick_chain_strand,
    input logic [31:0] pick_chain_r0,
    input logic [15:0] pick_chain_q0,
    input logic [31:0] pick_chain_r1,
    input logic [15:0] pick_chain_q1,
    input logic [20:0] pick_chain_score,
    input logic [12:0] pick_chain_anchors,
    input logic [31:0] pick_chain_ws,
    input logic [15:0] pick_chain_tlen,
    input logic [15:0] pick_chain_qoff,
    input logic        pick_chain_clip_start,
    input logic        pick_chain_clip_end,
    input logic        pick_done_valid,
    input logic        map_pick_done_ready,
    input logic [ 2:0] pick_done_chains,
    input logic        used_write
);

  // job and its chains, as seen at the ports
  logic        busy_q;
  logic [12:0] count_q;
  logic [ 2:0] chains_q;
  logic [15:0] min_score_q;
  logic [ 7:0] min_anchors_q;
  logic [15:0] qlen_q;
  logic [31:0] reflen_q;
  logic [ 2:0] kept_q;
  logic        stopped_q;
  logic        dp_read_q;
  logic [11:0] dp_read_addr_q;

  wire         start = map_pick_start_valid && pick_start_ready;
  wire         done = pick_done_valid && map_pick_done_ready;
  wire         taken = pick_chain_valid && map_pick_chain_ready;
  wire         cancel = map_pick_cancel && (busy_q || start) && !done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      count_q       <= '0;
      chains_q      <= '0;
      min_score_q   <= '0;
      min_anchors_q <= '0;
      qlen_q        <= '0;
      reflen_q      <= '0;
      kept_q        <= '0;
      stopped_q     <= 1'b0;
    end else begin
      if (start) begin
        busy_q        <= 1'b1;
        count_q       <= map_pick_count;
        chains_q      <= map_pick_chains;
        min_score_q   <= map_pick_min_score;
        min_anchors_q <= map_pick_min_anchors;
        qlen_q        <= map_pick_qlen;
        reflen_q      <= map_pick_reflen;
        kept_q        <= '0;
      end else begin
        if (done) busy_q <= 1'b0;
        if (taken) kept_q <= kept_q + 1'b1;
      end
      if (cancel) stopped_q <= 1'b1;
      else if (start) stopped_q <= 1'b0;
    end
  end

  wire [196:0] chain_fields = {
    pick_chain_strand,
    pick_chain_r0,
    pick_chain_q0,
    pick_chain_r1,
    pick_chain_q1,
    pick_chain_score,
    pick_chain_anchors,
    pick_chain_ws,
    pick_chain_tlen,
    pick_chain_qoff,
    pick_chain_clip_start,
    pick_chain_clip_end
  };

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q);

  // handshakes
  chain_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_chain_valid && !map_pick_chain_ready && !map_pick_cancel |=> pick_chain_valid && $stable(
      chain_fields
  ));

  done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_done_valid && !map_pick_done_ready |=> pick_done_valid && $stable(
      pick_done_chains
  ));

  chain_or_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_chain_valid || pick_done_valid) |-> busy_q && !(pick_chain_valid && pick_done_valid));

  // cancel only within a job, then nothing but the done handshake, in the next cycle
  cancel_within_job :
  assert property (@(posedge clk) disable iff (!rst_n) map_pick_cancel |-> (busy_q || start) && !done);

  quiet_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      stopped_q |-> !pick_chain_valid && !pick_anc_rd_en && !pick_dp_rd_en && !used_write);

  done_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |=> pick_done_valid);

  // every predecessor lies within the 64 anchors before its anchor, which the end scan relies on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_read_q <= 1'b0;
      dp_read_addr_q <= '0;
    end else begin
      dp_read_q <= pick_dp_rd_en;
      if (pick_dp_rd_en) dp_read_addr_q <= pick_dp_rd_addr;
    end
  end

  wire [11:0] dp_read_gap = dp_read_addr_q - map_pick_dp_rd_data[31:20] - 12'd1;

  pred_within_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_read_q && map_pick_dp_rd_data[32] |-> dp_read_gap < 12'd64);

  // anchor indices below the count
  reads_below_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_anc_rd_en |-> busy_q && 13'(pick_anc_rd_addr) < count_q) and
      (pick_dp_rd_en |-> busy_q && 13'(pick_dp_rd_addr) < count_q));

  // at most R chains, each meeting both minimums
  at_most_r_chains :
  assert property (@(posedge clk) disable iff (!rst_n) pick_chain_valid |-> kept_q < chains_q);

  done_counts_chains :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_done_valid |-> pick_done_chains == kept_q && kept_q <= chains_q);

  chain_meets_minimums :
  assert property (@(posedge clk) disable iff (!rst_n) pick_chain_valid |-> $signed(
      pick_chain_score
  ) >= $signed(
      21'(signed'(min_score_q))
  ) && pick_chain_anchors >= 13'(min_anchors_q) && pick_chain_anchors != '0 &&
      pick_chain_anchors <= count_q);

  // the window lies on the reference, holds the chain and leaves a query
  window_on_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_chain_valid |-> pick_chain_tlen != '0 &&
      33'(pick_chain_ws) + 33'(pick_chain_tlen) <= 33'(reflen_q) && pick_chain_ws <= pick_chain_r0 &&
      pick_chain_r0 <= pick_chain_r1 && pick_chain_qoff < qlen_q);

  clip_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_chain_valid |-> (!pick_chain_clip_start || pick_chain_ws == '0) &&
      (pick_chain_clip_start || pick_chain_qoff == '0));

endmodule
