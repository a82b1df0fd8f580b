module cln_unpack_window_checker #(
    parameter int SLOTS   = 4,
    parameter int SLOT_W  = 2,
    parameter int ENTRY_W = 257
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fetch_alloc,
    input logic               win_free,
    input logic               fetch_wr_valid,
    input logic [ SLOT_W-1:0] fetch_wr_slot,
    input logic [ SLOT_W-1:0] alloc_ptr_q,
    input logic [ SLOT_W-1:0] read_ptr_q,
    input logic [   SLOT_W:0] free_count_q,
    input logic [  SLOTS-1:0] full_q,
    input logic               rd_fire,
    input logic               head_valid_q,
    input logic               head_pop,
    input logic [ENTRY_W-1:0] ram_rd_data,
    input logic               slot_release,
    input logic               job_start,
    input logic               win_clear,
    input logic               clearing_q,
    input logic [   SLOT_W:0] discard_q,
    input logic               discard_release,
    input logic               rd_active_q,
    input logic               ex_active_q,
    input logic               win_done
);

  logic [  SLOT_W:0] slots_used;
  logic [SLOT_W-1:0] write_offset;
  logic [ SLOTS-1:0] reserved;
  logic              live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else if (job_start) begin
      live_q <= 1'b1;
    end else if (win_done) begin
      live_q <= 1'b0;
    end
  end

  assign slots_used   = (SLOT_W + 1)'(SLOTS) - free_count_q;
  assign write_offset = fetch_wr_slot - read_ptr_q;

  generate
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      logic [SLOT_W-1:0] offset;

      assign offset = SLOT_W'(slot) - read_ptr_q;
      assign reserved[slot] = {1'b0, offset} < slots_used;
    end
  endgenerate

  // slot ring
  free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_q <= (SLOT_W + 1)'(SLOTS));

  pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      SLOT_W'(alloc_ptr_q - read_ptr_q) == SLOT_W'(slots_used));

  alloc_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_alloc |-> win_free);

  write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_wr_valid |-> (SLOT_W + 1)'(write_offset) < slots_used);

  full_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (full_q & ~reserved) == '0);

  // reader
  read_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> full_q[read_ptr_q]);

  release_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_release |-> full_q[read_ptr_q]);

  release_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) slot_release |-> live_q || discard_release);

  // clear
  discard_bound :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q <= slots_used);

  discard_only_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q != '0 |-> clearing_q);

  clear_stops_reader :
  assert property (@(posedge clk) disable iff (!rst_n) win_clear |=> !rd_active_q && !ex_active_q);

  no_read_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q != '0 |-> !rd_fire);

  no_start_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clearing_q |-> !job_start);

  // the extractor reads its beat from the ram's read data
  head_read_when_left :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !head_valid_q || head_pop);

  head_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |=> head_valid_q);

  head_held :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_q && !head_pop |=> $stable(
      ram_rd_data
  ));

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !rd_active_q && !ex_active_q);

endmodule
