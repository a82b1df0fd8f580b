module cln_map_sort (
    input wire clk,
    input wire rst_n,

    // job start and end
    input  wire        map_sort_start_valid,
    output wire        sort_start_ready,
    input  wire [12:0] map_sort_count,
    input  wire        map_sort_cancel,
    output reg         sort_done_valid,
    input  wire        map_sort_done_ready,
    output reg         sort_done_sel,

    // logical banks 0 and 1
    output wire        sort_rd_en,
    output wire        sort_rd_sel,
    output wire [11:0] sort_rd_addr,
    input  wire [63:0] map_sort_rd_data,
    output wire        sort_wr_en,
    output wire        sort_wr_sel,
    output wire [11:0] sort_wr_addr,
    output wire [63:0] sort_wr_data
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = CLN_MAP_ANC_IDX_W;
  localparam CNT_W = CLN_MAP_ANC_CNT_W;
  localparam WORD_W = CLN_MAP_WORD_W;
  localparam KEY_W = CLN_MAP_SORT_KEY_W;

  // run start marks, one bit per anchor in words of 64
  localparam MARK_W = 64;
  localparam BIT_W = 6;
  localparam MARK_ADDR_W = IDX_W - BIT_W;
  localparam MARK_WORDS = CLN_MAP_ANCHORS / MARK_W;
  // the mark bank is declared at twice its words, because the wrapper keeps 4,096 bits or fewer in flops and
  // the register file macro of 128 words takes about a tenth of their area
  localparam MARK_DEPTH = 2 * MARK_WORDS;
  localparam MARK_RAM_ADDR_W = MARK_ADDR_W + 1;

  // words of one run that are in flight or buffered, the head register included
  localparam PREFETCH = 4;
  localparam OCC_W = 3;
  localparam [OCC_W-1:0] OCC_FULL = PREFETCH;
  localparam BUF_DEPTH = PREFETCH - 1;
  localparam ENTRY_W = WORD_W + 2;
  localparam DESC_DEPTH = 4;
  localparam LEFT_DESC_W = 2 * IDX_W + 1;
  localparam RIGHT_DESC_W = 2 * IDX_W;

  localparam [2:0] SORT_IDLE = 3'd0;
  localparam [2:0] SORT_SCAN = 3'd1;
  localparam [2:0] SORT_MERGE = 3'd2;
  localparam [2:0] SORT_DONE = 3'd3;
  localparam [2:0] SORT_FLUSH = 3'd4;

  localparam [1:0] PAIR_NONE = 2'd0;
  localparam [1:0] PAIR_LEFT = 2'd1;
  localparam [1:0] PAIR_BOTH = 2'd2;

  // lowest set bit, the bytes are encoded side by side
  function automatic [2:0] lowest8;
    input [7:0] bits;
    integer b;
    begin
      lowest8 = 3'd0;
      for (b = 7; b >= 0; b = b - 1) begin
        if (bits[b]) begin
          lowest8 = b[2:0];
        end
      end
    end
  endfunction

  function automatic [BIT_W-1:0] lowest64;
    input [MARK_W-1:0] bits;
    reg [7:0] byte_any;
    reg [23:0] byte_low;
    reg [2:0] byte_sel;
    integer b;
    begin
      for (b = 0; b < 8; b = b + 1) begin
        byte_any[b] = |bits[8*b+:8];
        byte_low[3*b+:3] = lowest8(bits[8*b+:8]);
      end
      byte_sel = lowest8(byte_any);
      lowest64 = {byte_sel, byte_low[3*byte_sel+:3]};
    end
  endfunction

  // at most one bit set, without a 64-bit carry chain
  function automatic single8;
    input [7:0] bits;
    begin
      single8 = (bits & (bits - 8'd1)) == 8'd0;
    end
  endfunction

  function automatic single64;
    input [MARK_W-1:0] bits;
    reg [7:0] byte_any;
    reg many;
    integer b;
    begin
      many = 1'b0;
      for (b = 0; b < 8; b = b + 1) begin
        byte_any[b] = |bits[8*b+:8];
        many = many || !single8(bits[8*b+:8]);
      end
      single64 = !many && single8(byte_any);
    end
  endfunction

  // job and passes
  reg  [      2:0] sort_state_q;
  reg  [CNT_W-1:0] sort_count_q;
  reg  [IDX_W-1:0] sort_final_q;
  reg              sort_src_q;
  reg              pass_end_q;
  reg              out_many_q;

  wire             sort_start = map_sort_start_valid && sort_start_ready;
  wire             scan_run = sort_state_q == SORT_SCAN;
  wire             merge_run = sort_state_q == SORT_MERGE;
  wire             pass_clear = sort_start || pass_end_q;
  wire             sort_flush = sort_state_q == SORT_FLUSH;
  wire             flush_empty;

  // a cancel lets the current cycle finish, then drops the words in flight without a read or write
  wire             sort_cut = map_sort_cancel && (sort_start || scan_run || merge_run);

  assign sort_start_ready = sort_state_q == SORT_IDLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_state_q    <= SORT_IDLE;
      sort_count_q    <= {CNT_W{1'b0}};
      sort_final_q    <= {IDX_W{1'b0}};
      sort_src_q      <= 1'b0;
      sort_done_valid <= 1'b0;
      sort_done_sel   <= 1'b0;
    end else begin
      case (sort_state_q)
        SORT_IDLE: begin
          if (map_sort_start_valid) begin
            sort_count_q <= map_sort_count;
            sort_final_q <= map_sort_count[IDX_W-1:0] - 1'b1;
            sort_src_q   <= 1'b0;
            if (map_sort_count < 2) begin
              sort_state_q    <= SORT_DONE;
              sort_done_valid <= 1'b1;
              sort_done_sel   <= 1'b0;
            end else if (map_sort_cancel) begin
              sort_state_q <= SORT_FLUSH;
            end else begin
              sort_state_q <= SORT_SCAN;
            end
          end
        end
        SORT_SCAN, SORT_MERGE: begin
          // a pass whose output holds one run ends the sort
          if (map_sort_cancel) begin
            sort_state_q <= SORT_FLUSH;
          end else if (pass_end_q) begin
            if (out_many_q) begin
              sort_state_q <= SORT_MERGE;
              sort_src_q   <= merge_run && !sort_src_q;
            end else begin
              sort_state_q    <= SORT_DONE;
              sort_done_valid <= 1'b1;
              sort_done_sel   <= merge_run && !sort_src_q;
            end
          end
        end
        SORT_FLUSH: begin
          if (flush_empty) begin
            sort_state_q    <= SORT_DONE;
            sort_done_valid <= 1'b1;
            sort_done_sel   <= sort_src_q;
          end
        end
        default: begin
          if (map_sort_done_ready) begin
            sort_state_q    <= SORT_IDLE;
            sort_done_valid <= 1'b0;
          end
        end
      endcase
    end
  end

  // scan of bank 0
  reg  [CNT_W-1:0] scan_addr_q;
  wire             scan_read = scan_run && (scan_addr_q != sort_count_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_addr_q <= {CNT_W{1'b0}};
    end else if (pass_clear) begin
      scan_addr_q <= {CNT_W{1'b0}};
    end else if (scan_read) begin
      scan_addr_q <= scan_addr_q + 1'b1;
    end
  end

  // run start finder over the marks of the previous pass
  // words without a mark are skipped through a summary bit per word, so that the end of a long run is found
  // within a few cycles
  reg [MARK_WORDS-1:0] find_todo_q;
  reg find_addr_valid_q;
  reg [MARK_ADDR_W-1:0] find_addr_q;
  reg find_next_q;
  reg [MARK_ADDR_W-1:0] find_next_word_q;
  reg [MARK_W-1:0] find_bits_q;
  reg [MARK_ADDR_W-1:0] find_bits_word_q;
  reg find_end_q;
  reg find_out_valid_q;
  reg [IDX_W-1:0] find_out_pos_q;
  reg find_out_end_q;

  wire [MARK_W-1:0] mark_rd_data;
  wire [MARK_WORDS-1:0] mark_summary;
  wire pair_take;

  wire find_any = |find_bits_q;
  wire find_one = single64(find_bits_q);
  wire find_out_free = !find_out_valid_q || pair_take;
  wire find_emit = find_out_free && find_any;
  wire find_load = find_next_q && (!find_any || (find_emit && find_one));
  wire find_read = merge_run && find_addr_valid_q && (!find_next_q || find_load);
  wire find_refill = (!find_addr_valid_q || find_read) && (find_todo_q != {MARK_WORDS{1'b0}});
  wire find_finish = merge_run && !find_any && !find_next_q && !find_addr_valid_q &&
      (find_todo_q == {MARK_WORDS{1'b0}}) && !find_end_q && find_out_free;

  // word 0 always holds the start of the first run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_todo_q       <= {MARK_WORDS{1'b0}};
      find_addr_valid_q <= 1'b0;
      find_addr_q       <= {MARK_ADDR_W{1'b0}};
      find_next_q       <= 1'b0;
      find_next_word_q  <= {MARK_ADDR_W{1'b0}};
      find_bits_q       <= {MARK_W{1'b0}};
      find_bits_word_q  <= {MARK_ADDR_W{1'b0}};
      find_end_q        <= 1'b0;
      find_out_valid_q  <= 1'b0;
      find_out_pos_q    <= {IDX_W{1'b0}};
      find_out_end_q    <= 1'b0;
    end else if (sort_cut) begin
      find_todo_q       <= {MARK_WORDS{1'b0}};
      find_addr_valid_q <= 1'b0;
      find_next_q       <= 1'b0;
      find_bits_q       <= {MARK_W{1'b0}};
      find_end_q        <= 1'b1;
      find_out_valid_q  <= 1'b0;
    end else if (pass_clear) begin
      find_todo_q       <= {mark_summary[MARK_WORDS-1:1], 1'b0};
      find_addr_valid_q <= 1'b1;
      find_addr_q       <= {MARK_ADDR_W{1'b0}};
      find_next_q       <= 1'b0;
      find_bits_q       <= {MARK_W{1'b0}};
      find_end_q        <= 1'b0;
      find_out_valid_q  <= 1'b0;
    end else begin
      if (find_refill) begin
        find_addr_valid_q <= 1'b1;
        find_addr_q       <= lowest64(find_todo_q);
        find_todo_q       <= find_todo_q & (find_todo_q - 1'b1);
      end else if (find_read) begin
        find_addr_valid_q <= 1'b0;
      end
      // the mark bank holds its read data until the next read, so the word waiting there needs no register
      if (find_read) begin
        find_next_word_q <= find_addr_q;
      end
      find_next_q <= find_read || (find_next_q && !find_load);

      if (find_load) begin
        find_bits_q      <= mark_rd_data;
        find_bits_word_q <= find_next_word_q;
      end else if (find_emit) begin
        find_bits_q <= find_bits_q & (find_bits_q - 1'b1);
      end

      if (find_emit) begin
        find_out_valid_q <= 1'b1;
        find_out_pos_q   <= {find_bits_word_q, lowest64(find_bits_q)};
        find_out_end_q   <= 1'b0;
      end else if (find_finish) begin
        find_out_valid_q <= 1'b1;
        find_out_pos_q   <= sort_count_q[IDX_W-1:0];
        find_out_end_q   <= 1'b1;
        find_end_q       <= 1'b1;
      end else if (pair_take) begin
        find_out_valid_q <= 1'b0;
      end
    end
  end

  // pairs of runs, a left run without a right one is copied on its own
  reg  [      1:0] pair_state_q;
  reg  [IDX_W-1:0] pair_left_q;
  reg  [IDX_W-1:0] pair_right_q;

  wire             left_desc_ready;
  wire             right_desc_ready;
  wire [IDX_W-1:0] pair_last = find_out_pos_q - 1'b1;
  wire             left_desc_push = pair_take && (pair_state_q == PAIR_LEFT);
  wire             right_desc_push = pair_take && (pair_state_q == PAIR_BOTH);

  assign pair_take = find_out_valid_q &&
      ((pair_state_q == PAIR_NONE) || ((pair_state_q == PAIR_LEFT) && left_desc_ready) ||
       ((pair_state_q == PAIR_BOTH) && right_desc_ready));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_state_q <= PAIR_NONE;
      pair_left_q  <= {IDX_W{1'b0}};
      pair_right_q <= {IDX_W{1'b0}};
    end else if (sort_cut || pass_clear) begin
      pair_state_q <= PAIR_NONE;
    end else if (pair_take) begin
      if (find_out_end_q) begin
        pair_state_q <= PAIR_NONE;
      end else if (pair_state_q == PAIR_BOTH) begin
        pair_state_q <= PAIR_LEFT;
        pair_left_q  <= find_out_pos_q;
      end else if (pair_state_q == PAIR_LEFT) begin
        pair_state_q <= PAIR_BOTH;
        pair_right_q <= find_out_pos_q;
      end else begin
        pair_state_q <= PAIR_LEFT;
        pair_left_q  <= find_out_pos_q;
      end
    end
  end

  // run queues of the two read streams
  wire                            left_desc_valid;
  wire [         LEFT_DESC_W-1:0] left_desc;
  wire                            left_desc_pop;
  wire                            right_desc_valid;
  wire [        RIGHT_DESC_W-1:0] right_desc;
  wire                            right_desc_pop;

  /* verilator lint_off UNUSEDSIGNAL */
  // the pair builder reads the space of each queue from its ready
  wire [$clog2(DESC_DEPTH+1)-1:0] left_desc_count;
  wire [$clog2(DESC_DEPTH+1)-1:0] right_desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cln_fifo #(
      .DATA_W(LEFT_DESC_W),
      .DEPTH (DESC_DEPTH)
  ) u_left_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (left_desc_push),
      .in_ready (left_desc_ready),
      .in_data  ({pair_left_q, pair_last, find_out_end_q}),
      .out_valid(left_desc_valid),
      .out_ready(left_desc_pop),
      .out_data (left_desc),
      .count    (left_desc_count)
  );

  cln_fifo #(
      .DATA_W(RIGHT_DESC_W),
      .DEPTH (DESC_DEPTH)
  ) u_right_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (right_desc_push),
      .in_ready (right_desc_ready),
      .in_data  ({pair_right_q, pair_last}),
      .out_valid(right_desc_valid),
      .out_ready(right_desc_pop),
      .out_data (right_desc),
      .count    (right_desc_count)
  );

  // read cursors
  reg              left_run_q;
  reg  [IDX_W-1:0] left_addr_q;
  reg  [IDX_W-1:0] left_last_q;
  reg              left_solo_q;
  reg  [OCC_W-1:0] left_occ_q;
  reg              right_run_q;
  reg  [IDX_W-1:0] right_addr_q;
  reg  [IDX_W-1:0] right_last_q;
  reg  [OCC_W-1:0] right_occ_q;

  wire             left_take;
  wire             right_take;
  wire             left_pull;
  wire             right_pull;

  wire             left_at_last = left_addr_q == left_last_q;
  wire             right_at_last = right_addr_q == right_last_q;
  wire             left_can = left_run_q && (left_occ_q != OCC_FULL);
  wire             right_can = right_run_q && (right_occ_q != OCC_FULL);
  wire             left_issue = left_can && (!right_can || (left_occ_q <= right_occ_q));
  wire             right_issue = right_can && !left_issue;

  assign left_desc_pop  = left_desc_valid && (!left_run_q || (left_issue && left_at_last));
  assign right_desc_pop = right_desc_valid && (!right_run_q || (right_issue && right_at_last));

  // queued runs of a cancelled job are popped and dropped
  wire left_load = left_desc_pop && !sort_cut && !sort_flush;
  wire right_load = right_desc_pop && !sort_cut && !sort_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_run_q   <= 1'b0;
      left_addr_q  <= {IDX_W{1'b0}};
      left_last_q  <= {IDX_W{1'b0}};
      left_solo_q  <= 1'b0;
      right_run_q  <= 1'b0;
      right_addr_q <= {IDX_W{1'b0}};
      right_last_q <= {IDX_W{1'b0}};
    end else begin
      if (sort_cut) begin
        left_run_q <= 1'b0;
      end else if (left_load) begin
        left_run_q  <= 1'b1;
        left_addr_q <= left_desc[LEFT_DESC_W-1-:IDX_W];
        left_last_q <= left_desc[IDX_W:1];
        left_solo_q <= left_desc[0];
      end else if (left_issue) begin
        left_run_q  <= !left_at_last;
        left_addr_q <= left_addr_q + 1'b1;
      end

      if (sort_cut) begin
        right_run_q <= 1'b0;
      end else if (right_load) begin
        right_run_q  <= 1'b1;
        right_addr_q <= right_desc[RIGHT_DESC_W-1-:IDX_W];
        right_last_q <= right_desc[IDX_W-1:0];
      end else if (right_issue) begin
        right_run_q  <= !right_at_last;
        right_addr_q <= right_addr_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_occ_q  <= {OCC_W{1'b0}};
      right_occ_q <= {OCC_W{1'b0}};
    end else begin
      left_occ_q  <= left_occ_q + {{(OCC_W - 1) {1'b0}}, left_issue} - {{(OCC_W - 1) {1'b0}}, left_pull};
      right_occ_q <= right_occ_q + {{(OCC_W - 1) {1'b0}}, right_issue} - {{(OCC_W - 1) {1'b0}}, right_pull};
    end
  end

  // read port
  assign sort_rd_en = scan_read || left_issue || right_issue;
  assign sort_rd_sel = sort_src_q;
  assign sort_rd_addr = scan_run ? scan_addr_q[IDX_W-1:0] : (left_issue ? left_addr_q : right_addr_q);

  reg read_valid_s1;
  reg read_right_s1;
  reg read_last_s1;
  reg read_solo_s1;
  reg read_scan_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_right_s1 <= 1'b0;
      read_last_s1  <= 1'b0;
      read_solo_s1  <= 1'b0;
      read_scan_s1  <= 1'b0;
    end else begin
      read_valid_s1 <= left_issue || right_issue;
      read_right_s1 <= right_issue;
      read_last_s1  <= left_issue ? left_at_last : right_at_last;
      read_solo_s1  <= left_issue && left_solo_q;
      read_scan_s1  <= scan_read;
    end
  end

  // prefetch buffers, a head register in front of a small fifo per stream
  wire [ENTRY_W-1:0] read_entry = {read_last_s1, read_solo_s1, map_sort_rd_data};
  wire left_arrive = read_valid_s1 && !read_right_s1;
  wire right_arrive = read_valid_s1 && read_right_s1;

  reg left_head_valid_q;
  reg [ENTRY_W-1:0] left_head_q;
  reg right_head_valid_q;
  reg [ENTRY_W-1:0] right_head_q;

  wire left_buf_valid;
  wire [ENTRY_W-1:0] left_buf;
  wire right_buf_valid;
  wire [ENTRY_W-1:0] right_buf;

  /* verilator lint_off UNUSEDSIGNAL */
  // the occupancy counters keep the buffers from filling
  wire left_buf_ready;
  wire right_buf_ready;
  wire [$clog2(BUF_DEPTH+1)-1:0] left_buf_count;
  wire [$clog2(BUF_DEPTH+1)-1:0] right_buf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire left_refill = !left_head_valid_q || left_pull;
  wire right_refill = !right_head_valid_q || right_pull;
  wire left_buf_push = left_arrive && (left_buf_valid || !left_refill);
  wire right_buf_push = right_arrive && (right_buf_valid || !right_refill);
  wire left_buf_pop = left_refill && left_buf_valid;
  wire right_buf_pop = right_refill && right_buf_valid;

  cln_fifo #(
      .DATA_W(ENTRY_W),
      .DEPTH (BUF_DEPTH)
  ) u_left_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (left_buf_push),
      .in_ready (left_buf_ready),
      .in_data  (read_entry),
      .out_valid(left_buf_valid),
      .out_ready(left_buf_pop),
      .out_data (left_buf),
      .count    (left_buf_count)
  );

  cln_fifo #(
      .DATA_W(ENTRY_W),
      .DEPTH (BUF_DEPTH)
  ) u_right_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (right_buf_push),
      .in_ready (right_buf_ready),
      .in_data  (read_entry),
      .out_valid(right_buf_valid),
      .out_ready(right_buf_pop),
      .out_data (right_buf),
      .count    (right_buf_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_head_valid_q  <= 1'b0;
      right_head_valid_q <= 1'b0;
    end else begin
      if (left_refill) begin
        left_head_valid_q <= left_buf_valid || left_arrive;
      end
      if (right_refill) begin
        right_head_valid_q <= right_buf_valid || right_arrive;
      end
    end
  end

  always @(posedge clk) begin
    if (left_refill) begin
      left_head_q <= left_buf_valid ? left_buf : read_entry;
    end
    if (right_refill) begin
      right_head_q <= right_buf_valid ? right_buf : read_entry;
    end
  end

  // merge of the two heads, ties to the left run
  reg merge_left_done_q;
  reg merge_right_done_q;

  wire [WORD_W-1:0] left_word = left_head_q[WORD_W-1:0];
  wire [WORD_W-1:0] right_word = right_head_q[WORD_W-1:0];
  wire left_last = left_head_q[ENTRY_W-1];
  wire left_solo = left_head_q[ENTRY_W-2];
  wire right_last = right_head_q[ENTRY_W-1];
  wire left_first = left_word[KEY_W-1:0] <= right_word[KEY_W-1:0];
  wire left_only = left_solo || merge_right_done_q;

  assign left_take = left_head_valid_q && !sort_flush && !merge_left_done_q &&
      (left_only || (right_head_valid_q && left_first));
  assign right_take = right_head_valid_q && !sort_flush && !merge_right_done_q &&
      (merge_left_done_q || (left_head_valid_q && !left_solo && !left_first));

  // the heads of a cancelled job are dropped one word per cycle
  assign left_pull = left_take || (sort_flush && left_head_valid_q);
  assign right_pull = right_take || (sort_flush && right_head_valid_q);
  assign flush_empty = left_occ_q == {OCC_W{1'b0}} && right_occ_q == {OCC_W{1'b0}} && !left_desc_valid &&
      !right_desc_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_left_done_q  <= 1'b0;
      merge_right_done_q <= 1'b0;
    end else if (sort_cut) begin
      merge_left_done_q  <= 1'b0;
      merge_right_done_q <= 1'b0;
    end else if (left_take && left_last) begin
      merge_left_done_q  <= !left_only;
      merge_right_done_q <= 1'b0;
    end else if (right_take && right_last) begin
      merge_left_done_q  <= 1'b0;
      merge_right_done_q <= !merge_left_done_q;
    end
  end

  // output stage, merged words or the scanned words
  reg              out_valid_q;
  reg [WORD_W-1:0] out_word_q;
  reg [ IDX_W-1:0] out_pos_q;
  reg [ KEY_W-1:0] out_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= (read_scan_s1 && scan_run) || left_take || right_take;
    end
  end

  always @(posedge clk) begin
    if (read_scan_s1) begin
      out_word_q <= map_sort_rd_data;
    end else if (left_take) begin
      out_word_q <= left_word;
    end else if (right_take) begin
      out_word_q <= right_word;
    end
    if (out_valid_q) begin
      out_prev_q <= out_word_q[KEY_W-1:0];
    end
  end

  assign sort_wr_en   = out_valid_q && merge_run;
  assign sort_wr_sel  = !sort_src_q;
  assign sort_wr_addr = out_pos_q;
  assign sort_wr_data = out_word_q;

  // run starts of the output, marked for the next pass
  reg [MARK_W-1:0] mark_bits_q;
  reg mark_write_q;
  reg [MARK_ADDR_W-1:0] mark_addr_q;

  wire out_start = (out_pos_q == {IDX_W{1'b0}}) || (out_word_q[KEY_W-1:0] < out_prev_q);
  wire out_final = out_pos_q == sort_final_q;
  wire [BIT_W-1:0] out_bit = out_pos_q[BIT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos_q    <= {IDX_W{1'b0}};
      out_many_q   <= 1'b0;
      pass_end_q   <= 1'b0;
      mark_write_q <= 1'b0;
      mark_addr_q  <= {MARK_ADDR_W{1'b0}};
      mark_bits_q  <= {MARK_W{1'b0}};
    end else begin
      pass_end_q   <= out_valid_q && out_final && !sort_cut && !sort_flush;
      mark_write_q <= out_valid_q && ((out_bit == {BIT_W{1'b1}}) || out_final);
      mark_addr_q  <= out_pos_q[IDX_W-1:BIT_W];
      if (pass_clear) begin
        out_pos_q  <= {IDX_W{1'b0}};
        out_many_q <= 1'b0;
      end else if (out_valid_q) begin
        out_pos_q <= out_pos_q + 1'b1;
        if (out_start && (out_pos_q != {IDX_W{1'b0}})) begin
          out_many_q <= 1'b1;
        end
      end
      if (out_valid_q) begin
        if (out_bit == {BIT_W{1'b0}}) begin
          mark_bits_q <= {{(MARK_W - 1) {1'b0}}, out_start};
        end else begin
          mark_bits_q[out_bit] <= out_start;
        end
      end
    end
  end

  // words that hold a mark, with the word written in this cycle
  reg [MARK_WORDS-1:0] mark_words_q;

  assign mark_summary = mark_words_q | ({{(MARK_WORDS - 1) {1'b0}}, mark_write_q && (mark_bits_q != {MARK_W{1'b0}})} <<
      mark_addr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_words_q <= {MARK_WORDS{1'b0}};
    end else if (pass_clear) begin
      mark_words_q <= {MARK_WORDS{1'b0}};
    end else begin
      mark_words_q <= mark_summary;
    end
  end

  cln_ram_1r1w #(
      .DATA_W(MARK_W),
      .DEPTH (MARK_DEPTH),
      .ADDR_W(MARK_RAM_ADDR_W)
  ) u_marks (
      .clk    (clk),
      .wr_en  (mark_write_q),
      .wr_addr({1'b0, mark_addr_q}),
      .wr_data(mark_bits_q),
      .rd_en  (find_read),
      .rd_addr({1'b0, find_addr_q}),
      .rd_data(mark_rd_data)
  );

endmodule
