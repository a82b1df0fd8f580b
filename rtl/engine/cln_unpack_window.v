module cln_unpack_window #(
    parameter SLOTS       = 4,
    parameter SLOT_W      = 2,
    parameter CHUNK_BEATS = 8,
    parameter BEAT_SEL_W  = 3,
    parameter BEAT_BYTES  = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    output wire                  win_free,
    output wire [    SLOT_W-1:0] win_alloc_slot,
    input  wire                  fetch_alloc,
    input  wire                  fetch_wr_valid,
    input  wire [    SLOT_W-1:0] fetch_wr_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // a window of one beat per slot addresses its beats by the slot alone
    input  wire [BEAT_SEL_W-1:0] fetch_wr_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // a window whose reads fill only the low bytes of a beat keeps those bytes alone
    input  wire [         255:0] fetch_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  fetch_wr_error,
    input  wire                  fetch_wr_last,
    input  wire                  win_clear,
    input  wire                  job_start,
    input  wire [          11:0] job_first_beat,
    input  wire [          11:0] job_last_beat,
    input  wire [           6:0] job_first_field,
    input  wire [          15:0] job_count,
    input  wire [           1:0] job_width,
    input  wire                  job_reverse,
    input  wire                  job_complement,
    input  wire                  job_drop,
    input  wire [           8:0] job_issued,
    input  wire                  sym_credit,
    output wire                  win_sym_want,
    output reg                   win_sym_valid,
    output reg  [           4:0] win_sym_data,
    output reg                   win_sym_error,
    output wire                  win_done,
    output wire                  win_clear_done
);

  // the shared definitions are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // a slot of one beat is addressed by the slot alone
  localparam ONE_BEAT = CHUNK_BEATS == 1;
  localparam WIN_ADDR_W = ONE_BEAT ? SLOT_W : SLOT_W + BEAT_SEL_W;
  localparam BEAT_W = CLN_AXI_DATA_W;
  localparam KEEP_W = 8 * BEAT_BYTES;
  localparam ENTRY_W = KEEP_W + 1;
  localparam LAST_W = 12;
  localparam POS_W = 7;
  localparam CHUNK_W = 9;
  localparam COUNT_W = 16;
  localparam [SLOT_W:0] SLOTS_ALL = SLOTS;
  localparam [31:0] BEAT_TOP_INT = CHUNK_BEATS - 1;
  localparam [BEAT_SEL_W-1:0] BEAT_TOP = BEAT_TOP_INT[BEAT_SEL_W-1:0];
  localparam [1:0] WIDTH_TWO = 2'd0;
  localparam [1:0] WIDTH_FOUR = 2'd1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // slot ring
  reg  [SLOT_W-1:0] alloc_ptr_q;
  reg  [SLOT_W-1:0] read_ptr_q;
  reg  [  SLOT_W:0] free_count_q;
  reg  [ SLOTS-1:0] full_q;
  reg  [  SLOT_W:0] discard_q;
  wire              slot_release;

  assign win_free       = free_count_q != {(SLOT_W + 1) {1'b0}};
  assign win_alloc_slot = alloc_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= {SLOT_W{1'b0}};
      read_ptr_q   <= {SLOT_W{1'b0}};
      free_count_q <= SLOTS_ALL;
      full_q       <= {SLOTS{1'b0}};
    end else begin
      if (fetch_alloc) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (slot_release) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (fetch_alloc && !slot_release) begin
        free_count_q <= free_count_q - 1'b1;
      end else if (slot_release && !fetch_alloc) begin
        free_count_q <= free_count_q + 1'b1;
      end
      if (fetch_wr_valid && fetch_wr_last) begin
        full_q[fetch_wr_slot] <= 1'b1;
      end
      if (slot_release) begin
        full_q[read_ptr_q] <= 1'b0;
      end
    end
  end

  // a clear discards every slot taken so far, including the chunks still in flight
  wire [SLOT_W:0] used_next = SLOTS_ALL - free_count_q + {{SLOT_W{1'b0}}, fetch_alloc} -
      {{SLOT_W{1'b0}}, slot_release};
  wire discard_release = discard_q != {(SLOT_W + 1) {1'b0}} && full_q[read_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= {(SLOT_W + 1) {1'b0}};
    end else if (win_clear) begin
      discard_q <= used_next;
    end else if (discard_release) begin
      discard_q <= discard_q - 1'b1;
    end
  end

  // job parameters
  reg [CHUNK_W-1:0] last_chunk_q;
  reg [BEAT_SEL_W-1:0] last_sel_q;
  reg [1:0] width_q;
  reg reverse_q;
  reg complement_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // short chunks leave the top bits clear
  wire [LAST_W-1:0] job_first_chunk = job_first_beat >> BEAT_SEL_W;
  wire [LAST_W-1:0] job_last_chunk = job_last_beat >> BEAT_SEL_W;
  wire [LAST_W-1:0] job_chunks = job_reverse ? job_first_chunk : job_last_chunk - job_first_chunk;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (job_start) begin
      last_chunk_q <= job_chunks[CHUNK_W-1:0];
      last_sel_q <= job_last_beat[BEAT_SEL_W-1:0];
      width_q <= job_width;
      reverse_q <= job_reverse;
      complement_q <= job_complement;
    end
  end

  // beat reader
  reg rd_active_q;
  reg head_valid_q;
  reg [CHUNK_W-1:0] rd_chunk_q;
  reg [BEAT_SEL_W-1:0] rd_beat_q;
  wire head_pop;

  wire last_chunk = rd_chunk_q == last_chunk_q;
  wire [BEAT_SEL_W-1:0] chunk_top = last_chunk ? last_sel_q : BEAT_TOP;
  wire chunk_end = reverse_q ? rd_beat_q == {BEAT_SEL_W{1'b0}} : rd_beat_q == chunk_top;
  // the ram holds its read data as the extractor's beat, so the next beat is read as that one is left
  wire rd_room = !head_valid_q || head_pop;
  wire discarding = discard_q != {(SLOT_W + 1) {1'b0}};
  wire rd_fire = rd_active_q && !job_drop && !discarding && full_q[read_ptr_q] && rd_room;
  wire drop_release = job_drop && !job_start && !discarding && rd_chunk_q != job_issued &&
      full_q[read_ptr_q];

  assign slot_release = (rd_fire && chunk_end) || drop_release || discard_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_chunk_q  <= {CHUNK_W{1'b0}};
      rd_beat_q   <= {BEAT_SEL_W{1'b0}};
    end else begin
      if (job_start) begin
        rd_active_q <= 1'b1;
        rd_chunk_q  <= {CHUNK_W{1'b0}};
        rd_beat_q   <= job_first_beat[BEAT_SEL_W-1:0];
      end else if (win_clear) begin
        rd_active_q <= 1'b0;
      end else if (job_drop) begin
        rd_active_q <= 1'b0;
        if (drop_release) begin
          rd_chunk_q <= rd_chunk_q + 1'b1;
        end
      end else if (rd_fire) begin
        if (chunk_end) begin
          rd_chunk_q <= rd_chunk_q + 1'b1;
          rd_beat_q  <= reverse_q ? BEAT_TOP : {BEAT_SEL_W{1'b0}};
          if (last_chunk) begin
            rd_active_q <= 1'b0;
          end
        end else begin
          rd_beat_q <= reverse_q ? rd_beat_q - 1'b1 : rd_beat_q + 1'b1;
        end
      end
    end
  end

  // window ram
  wire [   ENTRY_W-1:0] ram_rd_data;
  wire [WIN_ADDR_W-1:0] ram_wr_addr;
  wire [WIN_ADDR_W-1:0] ram_rd_addr;

  generate
    if (ONE_BEAT) begin : g_one_beat
      assign ram_wr_addr = fetch_wr_slot;
      assign ram_rd_addr = read_ptr_q;
    end else begin : g_beats
      assign ram_wr_addr = {fetch_wr_slot, fetch_wr_beat};
      assign ram_rd_addr = {read_ptr_q, rd_beat_q};
    end
  endgenerate

  cln_ram_1r1w #(
      .DATA_W(ENTRY_W),
      .DEPTH (SLOTS * CHUNK_BEATS),
      .ADDR_W(WIN_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (fetch_wr_valid),
      .wr_addr(ram_wr_addr),
      .wr_data({fetch_wr_error, fetch_wr_data[KEEP_W-1:0]}),
      .rd_en  (rd_fire),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // beat held for the extractor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (rd_fire) begin
      head_valid_q <= 1'b1;
    end else if (head_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  // symbol extraction
  reg ex_active_q;
  reg clearing_q;
  reg [POS_W-1:0] ex_pos_q;
  reg [COUNT_W-1:0] ex_left_q;

  wire [BEAT_W-1:0] head_data;
  wire head_error = ram_rd_data[KEEP_W];

  generate
    if (KEEP_W < BEAT_W) begin : g_part_beat
      assign head_data = {{(BEAT_W - KEEP_W) {1'b0}}, ram_rd_data[KEEP_W-1:0]};
    end else begin : g_full_beat
      assign head_data = ram_rd_data[BEAT_W-1:0];
    end
  endgenerate

  assign win_sym_want = ex_active_q && !job_drop && !win_clear && head_valid_q;
  wire ex_fire = win_sym_want && sym_credit;
  wire ex_last = ex_left_q == COUNT_ONE;
  wire                ex_edge_up = (width_q == WIDTH_TWO) ? &ex_pos_q[6:0] :
                                   (width_q == WIDTH_FOUR) ? &ex_pos_q[5:0] : &ex_pos_q[4:0];
  wire                ex_edge_down = (width_q == WIDTH_TWO) ? ~|ex_pos_q[6:0] :
                                     (width_q == WIDTH_FOUR) ? ~|ex_pos_q[5:0] : ~|ex_pos_q[4:0];
  wire ex_edge = reverse_q ? ex_edge_down : ex_edge_up;

  assign head_pop = (ex_fire && (ex_edge || ex_last)) || ((job_drop || clearing_q) && head_valid_q);

  wire [4:0] byte_sel = (width_q == WIDTH_TWO) ? ex_pos_q[6:2] :
                        (width_q == WIDTH_FOUR) ? ex_pos_q[5:1] : ex_pos_q[4:0];
  wire [7:0] sel_byte = head_data[8*byte_sel+:8];
  reg [1:0] code_two;
  reg [4:0] code_four;
  reg [4:0] ex_sym;

  always @(*) begin
    case (ex_pos_q[1:0])
      2'd0: code_two = sel_byte[7:6];
      2'd1: code_two = sel_byte[5:4];
      2'd2: code_two = sel_byte[3:2];
      default: code_two = sel_byte[1:0];
    endcase
    case (ex_pos_q[0] ? sel_byte[3:0] : sel_byte[7:4])
      4'h1: code_four = CLN_SYM_A;
      4'h2: code_four = CLN_SYM_C;
      4'h4: code_four = CLN_SYM_G;
      4'h8: code_four = CLN_SYM_T;
      default: code_four = CLN_SYM_N;
    endcase
    if (width_q == WIDTH_TWO) begin
      ex_sym = {3'b000, code_two};
    end else if (width_q == WIDTH_FOUR) begin
      ex_sym = code_four;
    end else begin
      ex_sym = sel_byte[4:0];
    end
    if (complement_q && ex_sym != CLN_SYM_N) begin
      ex_sym = {3'b000, ~ex_sym[1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_active_q <= 1'b0;
      ex_pos_q    <= {POS_W{1'b0}};
      ex_left_q   <= {COUNT_W{1'b0}};
    end else if (job_start) begin
      ex_active_q <= 1'b1;
      ex_pos_q    <= job_first_field;
      ex_left_q   <= job_count;
    end else if (win_clear || job_drop) begin
      ex_active_q <= 1'b0;
    end else if (ex_fire) begin
      ex_pos_q  <= reverse_q ? ex_pos_q - 1'b1 : ex_pos_q + 1'b1;
      ex_left_q <= ex_left_q - 1'b1;
      if (ex_last) begin
        ex_active_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_sym_valid <= 1'b0;
    end else begin
      win_sym_valid <= ex_fire;
    end
  end

  always @(posedge clk) begin
    if (ex_fire) begin
      win_sym_data  <= ex_sym;
      win_sym_error <= head_error;
    end
  end

  assign win_done = !rd_active_q && !ex_active_q && !head_valid_q && rd_chunk_q == job_issued;

  // clear until the discards are done and the held beat is dropped
  assign win_clear_done = !clearing_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q <= 1'b0;
    end else if (win_clear) begin
      clearing_q <= 1'b1;
    end else if (!discarding && !head_valid_q) begin
      clearing_q <= 1'b0;
    end
  end

endmodule
