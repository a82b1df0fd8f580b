module cln_map_sort_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        map_sort_start_valid,
    input logic        sort_start_ready,
    input logic [12:0] map_sort_count,
    input logic        map_sort_cancel,
    input logic        sort_done_valid,
    input logic        map_sort_done_ready,
    input logic        sort_done_sel,
    input logic        sort_rd_en,
    input logic        sort_rd_sel,
    input logic [11:0] sort_rd_addr,
    input logic [63:0] map_sort_rd_data,
    input logic        sort_wr_en,
    input logic        sort_wr_sel,
    input logic [11:0] sort_wr_addr,
    input logic [63:0] sort_wr_data,
    input logic [ 2:0] sort_state_q,
    input logic        pass_end_q,
    input logic        out_many_q,
    input logic [ 2:0] left_occ_q,
    input logic [ 2:0] right_occ_q,
    input logic        left_head_valid_q,
    input logic        right_head_valid_q,
    input logic [ 1:0] left_buf_count,
    input logic [ 1:0] right_buf_count,
    input logic        left_buf_push,
    input logic        left_buf_ready,
    input logic        right_buf_push,
    input logic        right_buf_ready,
    input logic        read_valid_s1,
    input logic        read_right_s1,
    input logic        left_take,
    input logic        right_take,
    input logic        left_run_q,
    input logic        right_run_q,
    input logic        left_desc_valid,
    input logic        right_desc_valid,
    input logic [ 1:0] pair_state_q,
    input logic        find_out_valid_q,
    input logic        merge_left_done_q,
    input logic        merge_right_done_q,
    input logic [63:0] find_todo_q,
    input logic        find_addr_valid_q,
    input logic [ 5:0] find_addr_q,
    input logic        mark_write_q,
    input logic [ 5:0] mark_addr_q
);

  localparam int WORDS = 4096;
  localparam int KEY_W = 49;
  localparam int PREFETCH = 4;
  // cycles from a cancel to its done handshake, in the drain of the prefetch buffers and run queues
  localparam int FLUSH_CYCLES = 6;
  localparam logic [2:0] SORT_SCAN = 3'd1;
  localparam logic [2:0] SORT_MERGE = 3'd2;
  localparam logic [2:0] SORT_DONE = 3'd3;

  // the job and its passes as the ports show them
  logic             start;
  logic             merge;
  logic [     12:0] count_q;
  logic             src_q;
  logic [     12:0] reads_q;
  logic [     12:0] writes_q;
  logic [WORDS-1:0] read_seen_q;
  logic             read_back_q;
  logic [     63:0] read_sum_q;
  logic [     63:0] write_sum_q;
  logic [KEY_W-1:0] prev_key_q;
  logic             first_q;
  logic             drop_q;
  logic [KEY_W-1:0] stream_key;
  logic             stream_valid;
  logic             cut;
  logic             cancelled_q;

  assign start = map_sort_start_valid && sort_start_ready;
  assign merge = sort_state_q == SORT_MERGE;
  assign cut = map_sort_cancel && (start || sort_state_q == SORT_SCAN || merge);
  // the keys of a pass in their order, the scanned reads or the writes
  assign stream_valid = merge ? sort_wr_en : read_back_q;
  assign stream_key = merge ? sort_wr_data[KEY_W-1:0] : map_sort_rd_data[KEY_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      src_q       <= 1'b0;
      reads_q     <= '0;
      writes_q    <= '0;
      read_seen_q <= '0;
      read_back_q <= 1'b0;
      read_sum_q  <= '0;
      write_sum_q <= '0;
      prev_key_q  <= '0;
      first_q     <= 1'b1;
      drop_q      <= 1'b0;
      cancelled_q <= 1'b0;
    end else begin
      read_back_q <= sort_rd_en;
      if (cut) cancelled_q <= 1'b1;
      else if (start) cancelled_q <= 1'b0;
      if (start || pass_end_q) begin
        reads_q     <= '0;
        writes_q    <= '0;
        read_seen_q <= '0;
        read_sum_q  <= '0;
        write_sum_q <= '0;
        first_q     <= 1'b1;
        drop_q      <= 1'b0;
      end else begin
        if (sort_rd_en) begin
          reads_q <= reads_q + 1'b1;
          read_seen_q[sort_rd_addr] <= 1'b1;
        end
        if (read_back_q) read_sum_q <= read_sum_q + map_sort_rd_data;
        if (sort_wr_en) begin
          writes_q <= writes_q + 1'b1;
          write_sum_q <= write_sum_q + sort_wr_data;
        end
        if (stream_valid) begin
          prev_key_q <= stream_key;
          first_q <= 1'b0;
          if (!first_q && stream_key < prev_key_q) drop_q <= 1'b1;
        end
      end
      if (start) begin
        count_q <= map_sort_count;
        src_q   <= 1'b0;
      end else if (pass_end_q && merge) begin
        src_q <= !src_q;
      end
    end
  end

  // start and done handshakes
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> map_sort_count <= 13'(WORDS));

  start_leaves_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !sort_start_ready);

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_start_ready |-> !sort_rd_en && !sort_wr_en && !sort_done_valid);

  done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_done_valid |-> sort_state_q == SORT_DONE && !sort_rd_en && !sort_wr_en);

  done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_done_valid && !map_sort_done_ready |=> sort_done_valid && $stable(
      sort_done_sel
  ));

  done_names_last_pass :
  assert property (@(posedge clk) disable iff (!rst_n) sort_done_valid && !cancelled_q |-> sort_done_sel == src_q);

  // a cancel ends every bank access at the cycle boundary and offers the done handshake soon after
  quiet_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancelled_q |-> !sort_wr_en && !sort_rd_en);

  cancel_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> ##[1:FLUSH_CYCLES] sort_done_valid);

  cancel_in_merge :
  cover property (@(posedge clk) disable iff (!rst_n) cut && merge && left_occ_q != 0 && right_occ_q != 0);

  // bank accesses
  read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sort_rd_en |-> 13'(sort_rd_addr) < count_q);

  write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sort_wr_en |-> 13'(sort_wr_addr) < count_q);

  read_source :
  assert property (@(posedge clk) disable iff (!rst_n) sort_rd_en |-> sort_rd_sel == src_q);

  write_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n) sort_wr_en |-> merge && sort_wr_sel != src_q);

  read_once :
  assert property (@(posedge clk) disable iff (!rst_n) sort_rd_en |-> !read_seen_q[sort_rd_addr]);

  write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) sort_wr_en |-> 13'(sort_wr_addr) == writes_q);

  // every pass reads and writes each word once, and writes the words it read
  pass_reads_all :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end_q |-> reads_q == count_q);

  pass_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end_q |-> writes_q == (merge ? count_q : 13'd0));

  pass_keeps_words :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end_q && merge |-> write_sum_q == read_sum_q);

  // the sort ends exactly when a pass leaves one run
  pass_runs_seen :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end_q |-> out_many_q == drop_q);

  // prefetch buffers
  occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) left_occ_q <= PREFETCH && right_occ_q <= PREFETCH);

  occupancy_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_occ_q == 3'(left_head_valid_q) + 3'(left_buf_count) + 3'(read_valid_s1 && !read_right_s1) &&
      right_occ_q == 3'(right_head_valid_q) + 3'(right_buf_count) + 3'(read_valid_s1 && read_right_s1));

  buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!left_buf_push || left_buf_ready) && (!right_buf_push || right_buf_ready));

  one_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(left_take && right_take) && (!left_take || left_head_valid_q) && (!right_take || right_head_valid_q));

  pass_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_end_q |-> left_occ_q == 0 && right_occ_q == 0 && !left_run_q && !right_run_q && !left_desc_valid &&
      !right_desc_valid && pair_state_q == 2'd0 && !find_out_valid_q && !merge_left_done_q && !merge_right_done_q);

  // a merge pass overwrites a mark word only after the finder has read its marks
  marks_read_before_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_write_q && merge |-> !find_todo_q[mark_addr_q] && !(find_addr_valid_q && find_addr_q == mark_addr_q));

  scan_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_state_q == SORT_SCAN |-> !left_run_q && !right_run_q && !left_take && !right_take);

endmodule
