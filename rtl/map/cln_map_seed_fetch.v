module cln_map_seed_fetch (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         map_seed_start_valid,
    output wire         seed_start_ready,
    input  wire [ 63:0] map_seed_addr,
    input  wire [ 15:0] map_seed_len,
    input  wire         map_seed_enc,
    input  wire [  1:0] map_seed_off,
    input  wire         map_seed_cancel,
    output reg          seed_rdma_req_valid,
    input  wire         rdma_req_ready,
    output reg  [ 63:0] seed_rdma_req_addr,
    output reg  [ 19:0] seed_rdma_req_len,
    input  wire         rdma_rsp_valid,
    output reg          seed_rdma_rsp_ready,
    input  wire [255:0] rdma_rsp_data,
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,
    output reg          seed_stop_q,
    output reg          seed_error_q,
    output reg          dec_valid_q,
    output reg          dec_end_q,
    output reg  [  2:0] dec_sym_q,
    input  wire         pick_valid,
    input  wire         out_push,
    input  wire         out_pop,
    input  wire         out_end_pop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POS_W = CLN_LEN_W;
  localparam SYM_W = 3;
  localparam [SYM_W-1:0] SYM_N = 3'd4;
  localparam BYTES_W = 17;
  localparam [BYTES_W-1:0] CHUNK_BYTES = 17'd128;
  localparam BEATS = 8;
  localparam BEAT_CNT_W = 4;
  localparam [BEAT_CNT_W-1:0] CHUNK_BEATS = 4'd4;
  localparam [BEAT_CNT_W-1:0] BEATS_FULL = BEATS;
  localparam FIELD_CNT_W = 8;
  localparam OUT_DEPTH = 32;
  localparam OCC_W = 6;
  localparam [OCC_W-1:0] OCC_FULL = OUT_DEPTH;

  localparam [1:0] TAIL_RUN = 2'd0;
  localparam [1:0] TAIL_BREAK = 2'd1;
  localparam [1:0] TAIL_END = 2'd2;

  // job registers
  reg        seed_busy_q;
  reg        seed_enc_q;
  reg  [1:0] seed_off_q;
  reg  [1:0] seed_tail_q;

  wire       seed_start = map_seed_start_valid && seed_start_ready;
  wire       seed_stop = seed_stop_q || map_seed_cancel;
  wire       rsp_take = rdma_rsp_valid && seed_rdma_rsp_ready;

  assign seed_start_ready = !seed_busy_q;

  wire [1:0] start_off = map_seed_enc ? {1'b0, map_seed_off[0]} : map_seed_off;
  wire [16:0] start_fields = {1'b0, map_seed_len} + {15'd0, start_off};
  wire [BYTES_W-1:0] start_bytes = map_seed_enc ? {1'b0, start_fields[16:1]} + {16'd0, start_fields[0]} :
      {2'd0, start_fields[16:2]} + {16'd0, |start_fields[1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_busy_q  <= 1'b0;
      seed_stop_q  <= 1'b0;
      seed_error_q <= 1'b0;
    end else if (seed_start) begin
      seed_busy_q  <= 1'b1;
      seed_stop_q  <= map_seed_cancel;
      seed_error_q <= 1'b0;
    end else begin
      if (out_end_pop) begin
        seed_busy_q <= 1'b0;
      end
      if (seed_busy_q && (map_seed_cancel || (rsp_take && rdma_rsp_error))) begin
        seed_stop_q <= 1'b1;
      end
      if (rsp_take && rdma_rsp_error) begin
        seed_error_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_enc_q <= 1'b0;
      seed_off_q <= 2'd0;
    end else if (seed_start) begin
      seed_enc_q <= map_seed_enc;
      seed_off_q <= start_off;
    end
  end

  // chunk requests, each reserving its beats in the beat buffer
  reg [56:0] fetch_line_q;
  reg [6:0] fetch_low_q;
  reg [BYTES_W-1:0] fetch_left_q;
  reg [BEAT_CNT_W-1:0] fetch_reserved_q;
  reg [2:0] fetch_open_q;

  wire beat_pop;
  wire fetch_final = fetch_left_q <= CHUNK_BYTES;
  wire [BEAT_CNT_W-1:0] fetch_beats = fetch_final ? fetch_left_q[8:5] + {3'd0, |fetch_left_q[4:0]} :
      CHUNK_BEATS;
  wire fetch_room = fetch_reserved_q <= BEATS_FULL - fetch_beats;
  wire                  fetch_issue = seed_busy_q && !seed_stop && fetch_left_q != {BYTES_W{1'b0}} &&
      fetch_room && (!seed_rdma_req_valid || rdma_req_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_left_q <= {BYTES_W{1'b0}};
      fetch_reserved_q <= {BEAT_CNT_W{1'b0}};
      fetch_open_q <= 3'd0;
      seed_rdma_req_valid <= 1'b0;
      seed_rdma_rsp_ready <= 1'b0;
    end else begin
      seed_rdma_rsp_ready <= 1'b1;
      if (seed_start) begin
        fetch_left_q <= start_bytes;
      end else if (fetch_issue) begin
        fetch_left_q <= fetch_final ? {BYTES_W{1'b0}} : fetch_left_q - CHUNK_BYTES;
      end
      fetch_reserved_q <= fetch_reserved_q + (fetch_issue ? fetch_beats : {BEAT_CNT_W{1'b0}}) -
          {{(BEAT_CNT_W - 1) {1'b0}}, beat_pop};
      fetch_open_q <= fetch_open_q + {2'd0, fetch_issue} - {2'd0, rsp_take && rdma_rsp_last};
      if (fetch_issue) begin
        seed_rdma_req_valid <= 1'b1;
      end else if (rdma_req_ready) begin
        seed_rdma_req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (seed_start) begin
      fetch_line_q <= map_seed_addr[63:7];
      fetch_low_q  <= map_seed_addr[6:0];
    end else if (fetch_issue) begin
      fetch_line_q <= fetch_line_q + 1'b1;
    end
    if (fetch_issue) begin
      seed_rdma_req_addr <= {fetch_line_q, fetch_low_q};
      seed_rdma_req_len  <= {3'd0, fetch_final ? fetch_left_q : CHUNK_BYTES};
    end
  end

  // beat buffer
  wire         beat_valid;
  wire [255:0] beat_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // the reservation counter bounds the occupancy, which the checker compares
  wire [  3:0] beat_count;
  wire         beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(256),
      .DEPTH (BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_take),
      .in_ready (beat_in_ready),
      .in_data  (rdma_rsp_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    (beat_count)
  );

  // symbol decode, one field of the head beat per cycle
  reg [255:0] dec_beat_q;
  reg [6:0] dec_index_q;
  reg [FIELD_CNT_W-1:0] dec_have_q;
  reg [POS_W-1:0] dec_left_q;
  reg dec_first_q;
  reg [OCC_W-1:0] out_held_q;

  wire [FIELD_CNT_W-1:0] beat_fields = (seed_enc_q ? 8'd64 : 8'd128) -
      (dec_first_q ? {6'd0, seed_off_q} : 8'd0);

  wire dec_drain = seed_stop || dec_left_q == {POS_W{1'b0}};
  wire dec_room = out_held_q != OCC_FULL;
  wire dec_emit = seed_busy_q && !dec_drain && dec_have_q != {FIELD_CNT_W{1'b0}} && dec_room;
  wire dec_beat_last = dec_have_q == {{(FIELD_CNT_W - 1) {1'b0}}, 1'b1};
  wire dec_load = seed_busy_q && !dec_drain && beat_valid &&
      (dec_have_q == {FIELD_CNT_W{1'b0}} || (dec_emit && dec_beat_last));

  assign beat_pop = beat_valid && (dec_load || (seed_busy_q && dec_drain));

  // the first symbol of a byte is in its high bits
  wire [7:0] dec_pair_lsb = {dec_index_q ^ 7'd3, 1'b0};
  wire [7:0] dec_nibble_lsb = {dec_index_q[5:0] ^ 6'd1, 2'b00};
  wire [1:0] dec_pair = dec_beat_q[dec_pair_lsb+:2];
  wire [3:0] dec_nibble = dec_beat_q[dec_nibble_lsb+:4];
  reg [SYM_W-1:0] dec_sym;

  always @(*) begin
    if (!seed_enc_q) begin
      dec_sym = {1'b0, dec_pair};
    end else begin
      case (dec_nibble)
        4'd1: dec_sym = 3'd0;
        4'd2: dec_sym = 3'd1;
        4'd4: dec_sym = 3'd2;
        4'd8: dec_sym = 3'd3;
        default: dec_sym = SYM_N;
      endcase
    end
  end

  // the read ends with a break item, which closes a short segment, and the end item
  wire tail_ready = seed_busy_q && dec_drain && fetch_open_q == 3'd0 && !seed_rdma_req_valid &&
      !beat_valid && dec_room;
  wire tail_emit = tail_ready && seed_tail_q != TAIL_END;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_have_q  <= {FIELD_CNT_W{1'b0}};
      dec_index_q <= 7'd0;
      dec_left_q  <= {POS_W{1'b0}};
      dec_first_q <= 1'b0;
      seed_tail_q <= TAIL_RUN;
      dec_valid_q <= 1'b0;
      dec_end_q   <= 1'b0;
      dec_sym_q   <= SYM_N;
    end else begin
      if (seed_start) begin
        dec_have_q  <= {FIELD_CNT_W{1'b0}};
        dec_left_q  <= map_seed_len;
        dec_first_q <= 1'b1;
        seed_tail_q <= TAIL_RUN;
      end else begin
        if (dec_load) begin
          dec_have_q  <= beat_fields;
          dec_first_q <= 1'b0;
        end else if (dec_emit || (seed_stop && seed_busy_q)) begin
          dec_have_q <= seed_stop ? {FIELD_CNT_W{1'b0}} : dec_have_q - 1'b1;
        end
        if (dec_load) begin
          dec_index_q <= dec_first_q ? {5'd0, seed_off_q} : 7'd0;
        end else if (dec_emit) begin
          dec_index_q <= dec_index_q + 1'b1;
        end
        if (dec_emit) begin
          dec_left_q <= dec_left_q - 1'b1;
        end
        if (tail_emit) begin
          seed_tail_q <= seed_tail_q + 1'b1;
        end
      end
      dec_valid_q <= dec_emit || tail_emit;
      dec_end_q   <= tail_emit && seed_tail_q == TAIL_BREAK;
      dec_sym_q   <= dec_emit ? dec_sym : SYM_N;
    end
  end

  always @(posedge clk) begin
    if (dec_load) begin
      dec_beat_q <= beat_data;
    end
  end

  // room in the output queue for every item in the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_held_q <= {OCC_W{1'b0}};
    end else begin
      out_held_q <= out_held_q + {{(OCC_W - 1) {1'b0}}, dec_emit || tail_emit} +
          {{(OCC_W - 1) {1'b0}}, out_push} - {{(OCC_W - 1) {1'b0}}, pick_valid} -
          {{(OCC_W - 1) {1'b0}}, out_pop};
    end
  end

endmodule
