module cln_map_seed_hash (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seed_start,
    input  wire [ 4:0] map_seed_k,
    input  wire [ 5:0] map_seed_w,
    input  wire        dec_valid,
    input  wire        dec_end,
    input  wire [ 2:0] dec_sym,
    output wire        hash_valid,
    output wire        hash_end,
    output wire        hash_kmer,
    output wire        hash_full,
    output wire [ 4:0] hash_span,
    output wire [55:0] hash_value,
    output wire        hash_strand
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HASH_W = CLN_MAP_HASH_W;
  localparam FIELDS = HASH_W / 2;
  localparam SYM_W = 3;
  localparam [SYM_W-1:0] SYM_N = 3'd4;
  localparam HASH_STEPS = 7;
  localparam IDX_W = 5;
  // control word of an item: valid, end, valid k-mer, full window, window span
  localparam CTL_W = 1 + 1 + 1 + 1 + IDX_W;
  localparam CTL_VALID = CTL_W - 1;
  localparam CTL_END = CTL_W - 2;
  localparam CTL_KMER = CTL_W - 3;
  localparam CTL_FULL = CTL_W - 4;
  localparam CTL_SPAN_LSB = 0;

  // job registers
  reg  [       4:0] seed_k_q;
  reg  [       5:0] seed_w_q;
  reg  [FIELDS-1:0] seed_field_mask_q;
  reg  [FIELDS-1:0] seed_top_q;
  reg  [HASH_W-1:0] seed_hash_mask_q;

  // masks of a k-mer of k fields
  wire [FIELDS-1:0] start_field_mask;
  wire [FIELDS-1:0] start_top;
  wire [HASH_W-1:0] start_hash_mask;

  genvar field;
  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_mask
      localparam [4:0] FIELD_NUM = field;
      assign start_field_mask[field] = FIELD_NUM < map_seed_k;
      assign start_top[field] = FIELD_NUM + 5'd1 == map_seed_k;
      assign start_hash_mask[2*field+:2] = {2{FIELD_NUM < map_seed_k}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_k_q <= 5'd0;
      seed_w_q <= 6'd0;
      seed_field_mask_q <= {FIELDS{1'b0}};
      seed_top_q <= {FIELDS{1'b0}};
      seed_hash_mask_q <= {HASH_W{1'b0}};
    end else if (seed_start) begin
      seed_k_q <= map_seed_k;
      seed_w_q <= map_seed_w;
      seed_field_mask_q <= start_field_mask;
      seed_top_q <= start_top;
      seed_hash_mask_q <= start_hash_mask;
    end
  end

  // rolling k-mers, segment runs and window spans
  reg [HASH_W-1:0] kmer_fwd_q;
  reg [HASH_W-1:0] kmer_rev_q;
  reg [4:0] kmer_run_q;
  reg [5:0] kmer_seg_q;
  reg [CTL_W-1:0] kmer_ctl_q;

  wire [1:0] kmer_base = dec_sym[1:0];
  wire kmer_break = dec_end || dec_sym == SYM_N;
  wire [4:0] kmer_run = kmer_break ? 5'd0 : (kmer_run_q == seed_k_q ? seed_k_q : kmer_run_q + 1'b1);
  wire kmer_valid = !kmer_break && kmer_run == seed_k_q;
  wire [5:0] kmer_seg = !kmer_valid ? 6'd0 : (kmer_seg_q == seed_w_q ? seed_w_q : kmer_seg_q + 1'b1);
  wire [IDX_W-1:0] kmer_span = kmer_seg[IDX_W-1:0] - 1'b1;
  wire [HASH_W-1:0] kmer_fwd;
  wire [HASH_W-1:0] kmer_rev;

  // forward fields move up and take the new base at field 0, reverse fields move down and take its
  // complement at field k - 1
  wire [HASH_W-1:0] kmer_fwd_moved = {kmer_fwd_q[HASH_W-3:0], kmer_base};
  wire [HASH_W-1:0] kmer_rev_moved = {2'd0, kmer_rev_q[HASH_W-1:2]};

  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_field
      assign kmer_fwd[2*field+:2] = seed_field_mask_q[field] ? kmer_fwd_moved[2*field+:2] : 2'd0;
      assign kmer_rev[2*field+:2] = seed_top_q[field] ? ~kmer_base : kmer_rev_moved[2*field+:2];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kmer_run_q <= 5'd0;
      kmer_seg_q <= 6'd0;
      kmer_ctl_q <= {CTL_W{1'b0}};
    end else begin
      if (seed_start) begin
        kmer_run_q <= 5'd0;
        kmer_seg_q <= 6'd0;
      end else if (dec_valid) begin
        kmer_run_q <= kmer_run;
        kmer_seg_q <= kmer_seg;
      end
      kmer_ctl_q <= {dec_valid, dec_end, kmer_valid, kmer_seg == seed_w_q, kmer_span};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kmer_fwd_q <= {HASH_W{1'b0}};
      kmer_rev_q <= {HASH_W{1'b0}};
    end else if (seed_start) begin
      kmer_fwd_q <= {HASH_W{1'b0}};
      kmer_rev_q <= {HASH_W{1'b0}};
    end else if (dec_valid) begin
      kmer_fwd_q <= kmer_fwd;
      kmer_rev_q <= kmer_rev;
    end
  end

  // canonical form, compare and select in separate stages
  reg [HASH_W-1:0] canon_fwd_q;
  reg [HASH_W-1:0] canon_rev_q;
  reg              canon_strand_q;
  reg [ CTL_W-1:0] canon_ctl_q;
  reg [HASH_W-1:0] canon_value_q;
  reg              canon_value_strand_q;
  reg [ CTL_W-1:0] canon_value_ctl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canon_ctl_q <= {CTL_W{1'b0}};
      canon_value_ctl_q <= {CTL_W{1'b0}};
    end else begin
      canon_ctl_q <= kmer_ctl_q;
      canon_value_ctl_q <= canon_ctl_q;
    end
  end

  always @(posedge clk) begin
    canon_fwd_q <= kmer_fwd_q;
    canon_rev_q <= kmer_rev_q;
    canon_strand_q <= kmer_rev_q < kmer_fwd_q;
    canon_value_q <= canon_strand_q ? canon_rev_q : canon_fwd_q;
    canon_value_strand_q <= canon_strand_q;
  end

  // hash, one add or xor per stage
  function automatic [HASH_W-1:0] hash_step;
    input integer step;
    input [HASH_W-1:0] value;
    input [HASH_W-1:0] mask;
    begin
      case (step)
        0: hash_step = (~value + (value << 21)) & mask;
        1: hash_step = value ^ (value >> 24);
        2: hash_step = (value + (value << 3) + (value << 8)) & mask;
        3: hash_step = value ^ (value >> 14);
        4: hash_step = (value + (value << 2) + (value << 4)) & mask;
        5: hash_step = value ^ (value >> 28);
        default: hash_step = (value + (value << 31)) & mask;
      endcase
    end
  endfunction

  reg [HASH_W-1:0] hash_value_q[0:HASH_STEPS-1];
  reg [HASH_STEPS-1:0] hash_strand_q;
  reg [CTL_W-1:0] hash_ctl_q[0:HASH_STEPS-1];

  genvar step;
  generate
    for (step = 0; step < HASH_STEPS; step = step + 1) begin : g_hash
      wire [HASH_W-1:0] value_in;
      wire              strand_in;
      wire [ CTL_W-1:0] ctl_in;

      if (step == 0) begin : g_first
        assign value_in  = canon_value_q;
        assign strand_in = canon_value_strand_q;
        assign ctl_in    = canon_value_ctl_q;
      end else begin : g_next
        assign value_in  = hash_value_q[step-1];
        assign strand_in = hash_strand_q[step-1];
        assign ctl_in    = hash_ctl_q[step-1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hash_ctl_q[step] <= {CTL_W{1'b0}};
        end else begin
          hash_ctl_q[step] <= ctl_in;
        end
      end

      always @(posedge clk) begin
        hash_value_q[step]  <= hash_step(step, value_in, seed_hash_mask_q);
        hash_strand_q[step] <= strand_in;
      end
    end
  endgenerate

  wire [CTL_W-1:0] hash_ctl = hash_ctl_q[HASH_STEPS-1];

  assign hash_valid  = hash_ctl[CTL_VALID];
  assign hash_end    = hash_ctl[CTL_END];
  assign hash_kmer   = hash_ctl[CTL_KMER];
  assign hash_full   = hash_ctl[CTL_FULL];
  assign hash_span   = hash_ctl[CTL_SPAN_LSB+:IDX_W];
  assign hash_value  = hash_value_q[HASH_STEPS-1];
  assign hash_strand = hash_strand_q[HASH_STEPS-1];

endmodule
