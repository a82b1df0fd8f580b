module cln_rdma_seq #(
    parameter NUM_CLIENTS  = 6,
    parameter DEEP_CLIENTS = 0,
    parameter ID_W         = 5
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     seq_push,
    input  wire [  NUM_CLIENTS-1:0] seq_push_client,
    input  wire [         ID_W-1:0] seq_push_slot,
    input  wire [              1:0] seq_push_len,
    input  wire                     seq_push_first,
    input  wire                     seq_push_last,
    input  wire [              4:0] seq_push_offset,
    input  wire [              5:0] seq_push_tail,
    input  wire                     seq_push_extra,
    output wire [NUM_CLIENTS*5-1:0] seq_held,
    input  wire [  (1<<ID_W)*3-1:0] seq_arrived,
    input  wire [  NUM_CLIENTS-1:0] seq_credit_return,
    output wire                     seq_release,
    output wire [         ID_W-1:0] seq_release_slot,
    output wire                     seq_rd_en,
    output wire [         ID_W+1:0] seq_rd_addr,
    output wire                     seq_step_valid,
    output wire [  NUM_CLIENTS-1:0] seq_step_client,
    output wire                     seq_step_read,
    output wire                     seq_step_hold,
    output wire                     seq_step_flush,
    output wire                     seq_step_start,
    output wire                     seq_step_out,
    output wire [              4:0] seq_step_offset,
    output wire [              5:0] seq_step_bytes,
    output wire                     seq_step_last
);

  // queue entry: slot, len, first, last, offset, tail, extra
  localparam META_W = ID_W + 2 + 1 + 1 + 5 + 6 + 1;
  localparam CREDITS = 4;
  localparam [NUM_CLIENTS-1:0] DEEP = DEEP_CLIENTS;

  wire [NUM_CLIENTS-1:0] seq_grant;
  wire [NUM_CLIENTS-1:0] seq_ready;
  wire [NUM_CLIENTS*ID_W-1:0] seq_slot;
  wire [NUM_CLIENTS*2-1:0] seq_beat;
  wire [NUM_CLIENTS-1:0] seq_read;
  wire [NUM_CLIENTS-1:0] seq_hold;
  wire [NUM_CLIENTS-1:0] seq_flush;
  wire [NUM_CLIENTS-1:0] seq_start;
  wire [NUM_CLIENTS-1:0] seq_out;
  wire [NUM_CLIENTS*5-1:0] seq_offset;
  wire [NUM_CLIENTS*6-1:0] seq_bytes;
  wire [NUM_CLIENTS-1:0] seq_last;
  wire [NUM_CLIENTS-1:0] seq_pop;

  genvar c;
  generate
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin : g_client
      wire head_valid;
      wire [META_W-1:0] head;
      /* verilator lint_off UNUSEDSIGNAL */
      // the occupancy gates the push in the issue stage
      wire queue_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      wire [META_W-1:0] push_data = {
        seq_push_slot,
        seq_push_len,
        seq_push_first,
        seq_push_last,
        seq_push_offset,
        seq_push_tail,
        seq_push_extra
      };

      // bucket and position reads keep up to 16 bursts in flight
      if (DEEP[c]) begin : g_deep
        cln_fifo #(
            .DATA_W(META_W),
            .DEPTH (16)
        ) u_queue (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (seq_push & seq_push_client[c]),
            .in_ready (queue_ready),
            .in_data  (push_data),
            .out_valid(head_valid),
            .out_ready(seq_grant[c] & seq_pop[c]),
            .out_data (head),
            .count    (seq_held[c*5+:5])
        );
      end else begin : g_shallow
        wire [3:0] held;

        cln_fifo #(
            .DATA_W(META_W),
            .DEPTH (8)
        ) u_queue (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (seq_push & seq_push_client[c]),
            .in_ready (queue_ready),
            .in_data  (push_data),
            .out_valid(head_valid),
            .out_ready(seq_grant[c] & seq_pop[c]),
            .out_data (head),
            .count    (held)
        );

        assign seq_held[c*5+:5] = {1'b0, held};
      end

      wire [ID_W-1:0] slot = head[META_W-1-:ID_W];
      wire [1:0] len = head[15:14];
      wire first = head[13];
      wire last = head[12];
      wire [4:0] offset = head[11:7];
      wire [5:0] tail = head[6:1];
      wire extra = head[0];

      reg [1:0] beat_q;
      reg flush_q;
      reg [5:0] flush_tail_q;
      reg [2:0] credit_q;

      // step decode
      wire [2:0] arrived = seq_arrived[slot*3+:3];
      wire has_data = head_valid & arrived > {1'b0, beat_q};
      wire start = first & beat_q == 2'd0;
      wire final_beat = last & beat_q == len;
      wire aligned = offset == 5'd0;
      wire prime = ~aligned & start & ~final_beat;
      wire need_flush = ~aligned & ~extra & ~start & final_beat;
      wire burst_end = beat_q == len;

      // a pending flush takes the prime read of the next request along
      wire reading = ~flush_q | (has_data & prime);

      assign seq_ready[c] = (flush_q | has_data) & credit_q != CREDITS;
      assign seq_slot[c*ID_W+:ID_W] = slot;
      assign seq_beat[c*2+:2] = beat_q;
      assign seq_read[c] = reading;
      assign seq_hold[c] = ~aligned & ~start;
      assign seq_flush[c] = flush_q;
      assign seq_start[c] = start;
      assign seq_out[c] = flush_q | ~prime;
      assign seq_offset[c*5+:5] = offset;
      assign seq_bytes[c*6+:6] = flush_q ? flush_tail_q : final_beat & ~need_flush ? tail : 6'd32;
      assign seq_last[c] = flush_q | (final_beat & ~need_flush);
      assign seq_pop[c] = reading & burst_end;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beat_q  <= 2'd0;
          flush_q <= 1'b0;
        end else if (seq_grant[c]) begin
          flush_q <= reading & need_flush;
          if (reading) begin
            beat_q <= burst_end ? 2'd0 : beat_q + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (seq_grant[c] && reading && need_flush) begin
          flush_tail_q <= tail;
        end
      end

      // output credits
      wire credit_take = seq_grant[c] & seq_out[c];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q <= 3'd0;
        end else if (credit_take != seq_credit_return[c]) begin
          credit_q <= credit_take ? credit_q + 1'b1 : credit_q - 1'b1;
        end
      end
    end
  endgenerate

  cln_rdma_arb #(
      .N(NUM_CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_request(seq_ready),
      .arb_advance(1'b1),
      .arb_grant  (seq_grant)
  );

  reg     [ID_W-1:0] seq_sel_slot;
  reg     [     1:0] seq_sel_beat;
  reg                seq_sel_read;
  reg                seq_sel_hold;
  reg                seq_sel_flush;
  reg                seq_sel_start;
  reg                seq_sel_out;
  reg     [     4:0] seq_sel_offset;
  reg     [     5:0] seq_sel_bytes;
  reg                seq_sel_last;
  reg                seq_sel_pop;
  integer            i;

  always @(*) begin
    seq_sel_slot   = {ID_W{1'b0}};
    seq_sel_beat   = 2'd0;
    seq_sel_read   = 1'b0;
    seq_sel_hold   = 1'b0;
    seq_sel_flush  = 1'b0;
    seq_sel_start  = 1'b0;
    seq_sel_out    = 1'b0;
    seq_sel_offset = 5'd0;
    seq_sel_bytes  = 6'd0;
    seq_sel_last   = 1'b0;
    seq_sel_pop    = 1'b0;
    for (i = 0; i < NUM_CLIENTS; i = i + 1) begin
      if (seq_grant[i]) begin
        seq_sel_slot   = seq_sel_slot | seq_slot[i*ID_W+:ID_W];
        seq_sel_beat   = seq_sel_beat | seq_beat[i*2+:2];
        seq_sel_read   = seq_sel_read | seq_read[i];
        seq_sel_hold   = seq_sel_hold | seq_hold[i];
        seq_sel_flush  = seq_sel_flush | seq_flush[i];
        seq_sel_start  = seq_sel_start | seq_start[i];
        seq_sel_out    = seq_sel_out | seq_out[i];
        seq_sel_offset = seq_sel_offset | seq_offset[i*5+:5];
        seq_sel_bytes  = seq_sel_bytes | seq_bytes[i*6+:6];
        seq_sel_last   = seq_sel_last | seq_last[i];
        seq_sel_pop    = seq_sel_pop | seq_pop[i];
      end
    end
  end

  assign seq_step_valid = |seq_grant;
  assign seq_step_client = seq_grant;
  assign seq_step_read = seq_sel_read;
  assign seq_step_hold = seq_sel_hold;
  assign seq_step_flush = seq_sel_flush;
  assign seq_step_start = seq_sel_start;
  assign seq_step_out = seq_sel_out;
  assign seq_step_offset = seq_sel_offset;
  assign seq_step_bytes = seq_sel_bytes;
  assign seq_step_last = seq_sel_last;

  assign seq_rd_en = seq_step_valid & seq_sel_read;
  assign seq_rd_addr = {seq_sel_slot, seq_sel_beat};
  assign seq_release = seq_step_valid & seq_sel_pop;
  assign seq_release_slot = seq_sel_slot;

endmodule
