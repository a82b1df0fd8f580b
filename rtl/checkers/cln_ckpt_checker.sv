module cln_ckpt_checker #(
    parameter int DATA_W = 6379,
    parameter int LATE_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              ckpt_save,
    input logic [       4:0] ckpt_save_idx,
    input logic [DATA_W-1:0] ckpt_save_data,
    input logic              ckpt_late,
    input logic [LATE_W-1:0] ckpt_late_data,
    input logic              ckpt_load,
    input logic [       4:0] ckpt_load_idx,
    input logic              ckpt_next_valid,
    input logic              ckpt_load_done,
    input logic [DATA_W-1:0] ckpt_data,
    input logic              ckpt_busy
);

  localparam int ENTRIES = 32;
  // eight beats, the read latency and the done register
  localparam int LOAD_CYCLES = 10;

  // every entry as last saved
  logic [DATA_W-1:0] saved[ENTRIES];
  logic [ENTRIES-1:0] saved_valid_q;
  logic [4:0] late_idx_q;
  logic [4:0] load_idx_q;
  logic load_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_valid_q <= '0;
      load_open_q   <= 1'b0;
    end else begin
      if (ckpt_save) begin
        saved[ckpt_save_idx] <= ckpt_save_data;
        saved_valid_q[ckpt_save_idx] <= 1'b1;
        late_idx_q <= ckpt_save_idx;
      end
      if (ckpt_late) begin
        saved[late_idx_q][DATA_W-1-:LATE_W] <= ckpt_late_data;
      end
      if (ckpt_load) begin
        load_idx_q  <= ckpt_load_idx;
        load_open_q <= 1'b1;
      end else if (ckpt_load_done) begin
        load_open_q <= 1'b0;
      end
    end
  end

  // requests
  save_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_save |-> !ckpt_busy);

  late_after_save :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_save |=> ckpt_late);

  load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_load |-> !ckpt_busy && !ckpt_save);

  load_of_saved :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_load |-> saved_valid_q[ckpt_load_idx]);

  // a read ahead never runs while a save can come
  no_save_while_named :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_next_valid |-> !ckpt_save);

  // answers
  load_answered :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_load |-> ##[1:LOAD_CYCLES] ckpt_load_done);

  done_for_load :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_load_done |-> load_open_q);

  load_data :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_load_done |-> ckpt_data == saved[load_idx_q]);

endmodule
