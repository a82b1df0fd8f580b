module cln_fifo_checker #(
    parameter int DATA_W = 32,
    parameter int DEPTH  = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [         DATA_W-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [  $clog2(DEPTH)-1:0] fifo_wr_ptr,
    input logic [  $clog2(DEPTH)-1:0] fifo_rd_ptr
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  logic               fifo_push;
  logic               fifo_pop;
  logic               out_stall;
  logic [COUNT_W-1:0] count_next;
  int                 ptr_distance;

  assign fifo_push = in_valid && in_ready;
  assign fifo_pop = out_valid && out_ready;
  assign out_stall = out_valid && !out_ready;
  assign count_next = count + COUNT_W'(fifo_push) - COUNT_W'(fifo_pop);

  // the pointers wrap at DEPTH, which need not be a power of two
  assign ptr_distance = fifo_wr_ptr >= fifo_rd_ptr ? int'(fifo_wr_ptr) - int'(fifo_rd_ptr) :
      int'(fifo_wr_ptr) + DEPTH - int'(fifo_rd_ptr);

  // occupancy
  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_FULL);

  count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(count_next));

  pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == ptr_distance || (count == COUNT_FULL && fifo_wr_ptr == fifo_rd_ptr));

  pointers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(fifo_wr_ptr) < DEPTH && int'(fifo_rd_ptr) < DEPTH);

  // handshake
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_FULL |-> !in_ready);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == 0 |-> !out_valid);

  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid);

  out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_data));

endmodule
