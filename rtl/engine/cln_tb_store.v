module cln_tb_store #(
    parameter NUM_CELLS = 64
) (
    input wire clk,
    input wire rst_n,

    // pointer rows
    input  wire                   tb_row_valid,
    input  wire                   tb_row_first,
    input  wire                   tb_row_move,
    input  wire                   tb_row_last,
    input  wire [8*NUM_CELLS-1:0] tb_row_ptr,
    input  wire                   tb_row_two,
    output reg                    tb_start_ok,
    output reg                    tb_row_stall,
    output reg                    tb_tile_ok,

    // group reads of the walker
    input  wire                    fetch_issue,
    input  wire [             7:0] fetch_addr,
    input  wire [             7:0] fetch_pend_addr_q,
    output wire [16*NUM_CELLS-1:0] fetch_rows_raw,
    output wire [             3:0] fetch_moves_raw,

    // results and walks
    input  wire        term_res_rows,
    input  wire        term_res_walk,
    input  wire        term_res_tiled,
    input  wire        term_res_two,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the tile of the result step is used here
    input  wire [16:0] term_res_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        res_take,
    input  wire        res_walk,
    input  wire        res_keep,
    input  wire        walk_run,
    input  wire        walk_done,
    input  wire        walk_abort,
    input  wire        walk_cut,
    input  wire        walk_reading,
    input  wire        walk_end_q,
    input  wire [ 8:0] need_word,
    input  wire        fetch_cross,
    output reg         next_end_q,
    output reg         result_end_q,

    // backward pass
    input  wire       walk_tiled_q,
    input  wire       bwd_open_q,
    input  wire       band_bwd_end,
    output reg  [7:0] wr_tile_q,
    output reg        wr_done_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = CLN_PTR_W * NUM_CELLS;
  localparam WORD_W = 2 * ROW_W;
  localparam TWO_IDX_W = $clog2(CLN_TILE_STEPS_TWO);
  localparam BANK_DEPTH = CLN_PTR_ROWS / 4;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam ROW_IDX_W = CLN_PTR_ROW_IDX_W;
  localparam WORD_IDX_W = ROW_IDX_W - 1;
  localparam [WORD_IDX_W-1:0] WORD_LAST = {WORD_IDX_W{1'b1}};

  // store ends
  reg [1:0] end_busy_q;
  reg [1:0] end_result_q;
  reg [1:0] end_tiled_q;

  // store writes
  reg store_end_q;
  reg [WORD_IDX_W:0] store_word_q;
  reg store_pair_q;
  reg [ROW_W-1:0] store_prev_q;
  reg [CLN_PTR_ROWS-1:0] store_move_q;
  reg wr_started_q;

  // row intake
  // Rows are counted in words, a two-piece row per word and a single-piece pair per word, so the model bit
  // stays out of the write address. A full count means a tile has filled every word, and the forward pass
  // of a tiled job then writes the next tile over it from the end's first word.
  wire row_end = tb_row_first ? next_end_q : store_end_q;
  wire row_restart = tb_row_first || store_word_q[WORD_IDX_W];
  wire [WORD_IDX_W-1:0] row_word_step = row_restart ? {WORD_IDX_W{1'b0}} : store_word_q[WORD_IDX_W-1:0];
  wire row_pair = !tb_row_first && store_pair_q;
  wire [WORD_IDX_W-1:0] row_word_idx = row_end ? ~row_word_step : row_word_step;
  wire row_half = row_end ^ row_pair;

  // a single-piece row keeps the low nibble of every cell
  reg [ROW_W-1:0] row_narrow;
  integer cell_index;
  always @(*) begin
    for (cell_index = 0; cell_index < NUM_CELLS; cell_index = cell_index + 1) begin
      row_narrow[CLN_PTR_W*cell_index+:CLN_PTR_W] = tb_row_ptr[CLN_PTR2_W*cell_index+:CLN_PTR_W];
    end
  end

  wire [ROW_W-1:0] row_other = row_pair ? store_prev_q : {ROW_W{1'b0}};
  wire [WORD_W-1:0] row_pack = row_half ? {row_narrow, row_other} : {row_other, row_narrow};
  wire [WORD_W-1:0] row_word = tb_row_two ? tb_row_ptr : row_pack;
  wire row_bank = row_word_idx[0];
  wire [BANK_ADDR_W-1:0] row_addr = row_word_idx[WORD_IDX_W-1:1];

  wire next_end_new = (tb_row_valid && tb_row_first) ? !next_end_q : next_end_q;
  wire store_end_new = tb_row_valid ? row_end : store_end_q;
  wire [WORD_IDX_W:0] store_word_new = tb_row_valid ?
      {1'b0, row_word_step} + {{WORD_IDX_W{1'b0}}, tb_row_two || row_pair} : store_word_q;
  wire store_pair_new = tb_row_valid ? !tb_row_two && !row_pair : store_pair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_end_q  <= 1'b0;
      store_word_q <= {(WORD_IDX_W + 1) {1'b0}};
      store_pair_q <= 1'b0;
    end else begin
      store_end_q  <= store_end_new;
      store_word_q <= store_word_new;
      store_pair_q <= store_pair_new;
    end
  end

  always @(posedge clk) begin
    if (tb_row_valid) begin
      store_prev_q <= row_narrow;
    end
  end

  // a two-piece row sets the move bits of both halves of its word
  integer move;
  always @(posedge clk) begin
    for (move = 0; move < CLN_PTR_ROWS; move = move + 1) begin
      if (tb_row_valid && (row_word_idx == move[ROW_IDX_W-1:1]) && (tb_row_two || (row_half == move[0]))) begin
        store_move_q[move] <= tb_row_move;
      end
    end
  end

  // one read of each bank returns the rows of one group
  wire [WORD_W-1:0] bank_rd_data[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      cln_ram_1r1w #(
          .DATA_W(WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (tb_row_valid && (row_bank == bank)),
          .wr_addr(row_addr),
          .wr_data(row_word),
          .rd_en  (fetch_issue),
          .rd_addr(fetch_addr),
          .rd_data(bank_rd_data[bank])
      );
    end
  endgenerate

  assign fetch_rows_raw  = {bank_rd_data[1], bank_rd_data[0]};
  assign fetch_moves_raw = store_move_q[{fetch_pend_addr_q, 2'b00}+:4];

  // an end is freed with its result unless the walk reads it, from a single pass or a kept tile
  wire res_free = res_take && term_res_rows && !(term_res_walk && (!term_res_tiled || res_keep));

  // ends of the store
  reg [1:0] end_busy_new;
  reg [1:0] end_result_new;
  reg [1:0] end_tiled_new;
  always @(*) begin
    end_busy_new   = end_busy_q;
    end_result_new = end_result_q;
    end_tiled_new  = end_tiled_q;
    if (walk_done || walk_abort || fetch_cross) begin
      end_busy_new[walk_end_q] = 1'b0;
    end
    if (res_take && term_res_rows) begin
      end_result_new[result_end_q] = 1'b1;
    end
    if (res_free) begin
      end_busy_new[result_end_q] = 1'b0;
    end
    if (res_keep) begin
      end_tiled_new[result_end_q] = 1'b1;
    end
    if (walk_cut && walk_run) begin
      end_busy_new[walk_end_q] = 1'b0;
    end
    if (tb_row_valid && tb_row_first) begin
      end_busy_new[next_end_q]   = 1'b1;
      end_result_new[next_end_q] = bwd_open_q;
      end_tiled_new[next_end_q]  = bwd_open_q;
    end
    // a backward pass frees the ends of its tiles once its walk and its recompute have both ended, and
    // leaves alone an end that the next job has already started to write
    if ((walk_tiled_q && (walk_done || walk_abort) && !bwd_open_q) || (band_bwd_end && !(walk_tiled_q && walk_run))) begin
      end_busy_new = end_busy_new & ~end_tiled_new;
    end
  end

  // a job at the other end must have handed over its result, so that a stalled start never blocks its walk
  wire start_ok_new = !end_busy_new[next_end_new] &&
      (!end_busy_new[!next_end_new] || end_result_new[!next_end_new]);

  function automatic collide;
    input reading;
    input reader_end;
    input [WORD_IDX_W-1:0] reader_word;
    input writer_end;
    input [ROW_IDX_W:0] writer_word;
    reg [ROW_IDX_W+1:0] sum;
    begin
      sum = {1'b0, writer_word} + {3'b000, reader_word};
      collide = reading && (reader_end != writer_end) && (sum >= {3'b000, WORD_LAST});
    end
  endfunction

  // two rows beyond the last received can still be written before a stall takes hold, and a job about
  // to start is kept out of its first two words, which its rows cannot pass before the stall holds
  wire [ROW_IDX_W:0] guard_base = {1'b0, store_word_new};
  wire [ROW_IDX_W:0] guard_word = guard_base + {{ROW_IDX_W{1'b0}}, 1'b1};
  wire [ROW_IDX_W:0] start_word = {{(ROW_IDX_W - 1) {1'b0}}, 2'd1};
  // inside a backward pass the rows in flight belong to the tile being written, and the next first row
  // comes only after that tile is complete, which already holds from the cycle its own first row arrives
  wire guard_near = !bwd_open_q || (wr_started_q && !wr_done_q);
  wire start_near = !bwd_open_q || (wr_done_q && !(tb_row_valid && tb_row_first));
  wire stall_new = collide(
      walk_reading && guard_near, walk_end_q, need_word, store_end_new, guard_word
  ) || collide(
      walk_reading && start_near, walk_end_q, need_word, next_end_new, start_word
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_end_q   <= 1'b0;
      result_end_q <= 1'b0;
      end_busy_q   <= 2'b00;
      end_result_q <= 2'b00;
      end_tiled_q  <= 2'b00;
      tb_start_ok  <= 1'b0;
      tb_row_stall <= 1'b0;
      tb_tile_ok   <= 1'b0;
    end else begin
      next_end_q <= next_end_new;
      // tiles move the next end without results, so the next single-pass result starts where rows go next
      if (band_bwd_end) begin
        result_end_q <= next_end_new;
      end else if (res_take && term_res_rows) begin
        result_end_q <= !result_end_q;
      end
      end_busy_q   <= end_busy_new;
      end_result_q <= end_result_new;
      end_tiled_q  <= end_tiled_new;
      tb_start_ok  <= start_ok_new;
      tb_row_stall <= stall_new;
      tb_tile_ok   <= !end_busy_new[next_end_new];
    end
  end

  // rows of the job after a backward pass do not belong to its tiles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_started_q <= 1'b0;
      wr_done_q <= 1'b0;
    end else begin
      if (res_walk) begin
        wr_started_q <= res_keep;
        wr_done_q <= res_keep;
      end
      if (tb_row_valid && tb_row_first && bwd_open_q) begin
        wr_started_q <= 1'b1;
        wr_done_q <= 1'b0;
      end else if (tb_row_valid && tb_row_last) begin
        wr_done_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (res_walk) begin
      wr_tile_q <= term_res_two ? term_res_step[16:TWO_IDX_W] : {1'b0, term_res_step[16:ROW_IDX_W]};
    end else if (tb_row_valid && tb_row_first && wr_started_q && bwd_open_q) begin
      wr_tile_q <= wr_tile_q - 1'b1;
    end
  end

endmodule
