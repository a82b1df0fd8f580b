module cln_ckpt #(
    parameter DATA_W = 6379,
    parameter LATE_W = 7
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              ckpt_save,
    input  wire [       4:0] ckpt_save_idx,
    input  wire [DATA_W-1:0] ckpt_save_data,
    input  wire              ckpt_late,
    input  wire [LATE_W-1:0] ckpt_late_data,
    input  wire              ckpt_load,
    input  wire [       4:0] ckpt_load_idx,
    input  wire              ckpt_next_valid,
    input  wire [       4:0] ckpt_next_idx,
    output reg               ckpt_load_done,
    output wire [DATA_W-1:0] ckpt_data,
    output wire              ckpt_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEATS = CLN_CKPT_BEATS;
  localparam BEAT_W = (DATA_W + BEATS - 1) / BEATS;
  localparam STAGE_W = BEATS * BEAT_W;
  localparam BEAT_IDX_W = $clog2(BEATS);
  localparam DEPTH = CLN_CKPT_ENTRIES * BEATS;
  localparam ADDR_W = $clog2(DEPTH);

  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_LATE = 2'd1;
  localparam [1:0] SEQ_WRITE = 2'd2;
  localparam [1:0] SEQ_READ = 2'd3;

  reg [1:0] seq_state_q;
  reg [BEAT_IDX_W-1:0] seq_beat_q;
  reg [4:0] seq_idx_q;
  reg seq_rd_pend_q;
  reg seq_rd_last_q;
  reg seq_rd_load_q;
  reg [STAGE_W-1:0] stage_q;
  reg stage_held_q;
  reg [4:0] stage_idx_q;

  wire seq_write = seq_state_q == SEQ_WRITE;
  wire seq_read = seq_state_q == SEQ_READ;
  wire seq_last = seq_beat_q == {BEAT_IDX_W{1'b1}};
  wire seq_idle = seq_state_q == SEQ_IDLE;

  // the staging register keeps the last entry it wrote or read, so a load of that entry needs no read
  wire stage_held = stage_held_q || seq_rd_last_q;
  wire [4:0] stage_idx = seq_rd_last_q ? seq_idx_q : stage_idx_q;
  wire load_hit = seq_idle && !ckpt_save && ckpt_load && stage_held && (stage_idx == ckpt_load_idx);
  wire load_read = seq_idle && !ckpt_save && ckpt_load && !load_hit;
  // the band names the entry it will load next while it cannot save, and that entry is read ahead
  wire next_read = seq_idle && !ckpt_save && !ckpt_load && ckpt_next_valid &&
      !(stage_held && (stage_idx == ckpt_next_idx));
  wire [BEAT_W-1:0] ram_rd_data;

  cln_ram_1p #(
      .DATA_W(BEAT_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .en     (seq_write || seq_read),
      .we     (seq_write),
      .addr   ({seq_idx_q, seq_beat_q}),
      .wr_data(stage_q[BEAT_W-1:0]),
      .rd_data(ram_rd_data)
  );

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
      seq_beat_q <= {BEAT_IDX_W{1'b0}};
      seq_rd_pend_q <= 1'b0;
      seq_rd_last_q <= 1'b0;
      seq_rd_load_q <= 1'b0;
      ckpt_load_done <= 1'b0;
      stage_held_q <= 1'b0;
    end else begin
      seq_rd_pend_q  <= seq_read;
      seq_rd_last_q  <= seq_read && seq_last;
      ckpt_load_done <= (seq_rd_last_q && seq_rd_load_q) || load_hit;
      case (seq_state_q)
        SEQ_IDLE: begin
          seq_beat_q <= {BEAT_IDX_W{1'b0}};
          if (ckpt_save) begin
            seq_state_q <= SEQ_LATE;
          end else if (load_read || next_read) begin
            seq_state_q   <= SEQ_READ;
            seq_rd_load_q <= load_read;
          end
        end
        SEQ_LATE: begin
          if (ckpt_late) begin
            seq_state_q <= SEQ_WRITE;
          end
        end
        default: begin
          seq_beat_q <= seq_beat_q + 1'b1;
          if (seq_last) begin
            seq_state_q <= SEQ_IDLE;
          end
        end
      endcase

      // a write rotates the register once round, so it ends holding the entry it wrote
      if (seq_idle && (ckpt_save || load_read || next_read)) begin
        stage_held_q <= 1'b0;
      end else if ((seq_write && seq_last) || seq_rd_last_q) begin
        stage_held_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_idle) begin
      seq_idx_q <= ckpt_save ? ckpt_save_idx : (ckpt_load ? ckpt_load_idx : ckpt_next_idx);
    end
    if ((seq_write && seq_last) || seq_rd_last_q) begin
      stage_idx_q <= seq_idx_q;
    end
  end

  // staging register, written whole and drained or filled one beat at a time
  always @(posedge clk) begin
    if ((seq_state_q == SEQ_IDLE) && ckpt_save) begin
      stage_q <= {{(STAGE_W - DATA_W) {1'b0}}, ckpt_save_data};
    end else if (ckpt_late && (seq_state_q == SEQ_LATE)) begin
      stage_q[DATA_W-1-:LATE_W] <= ckpt_late_data;
    end else if (seq_write) begin
      stage_q <= {stage_q[BEAT_W-1:0], stage_q[STAGE_W-1:BEAT_W]};
    end else if (seq_rd_pend_q) begin
      stage_q <= {ram_rd_data, stage_q[STAGE_W-1:BEAT_W]};
    end
  end

  assign ckpt_data = stage_q[DATA_W-1:0];
  assign ckpt_busy = seq_state_q != SEQ_IDLE;

endmodule
