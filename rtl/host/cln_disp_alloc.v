module cln_disp_alloc (
    input wire clk,
    input wire rst_n,

    // fetch decisions
    input  wire       disp_decide,
    input  wire [2:0] disp_sel,
    output reg  [4:0] disp_free_tag_q,
    output reg        disp_tag_free_q,

    // queue marks
    input  wire [ 7:0] regs_q_abort,
    input  wire [ 7:0] regs_q_reset,
    output reg  [31:0] disp_tag_busy_q,
    output reg  [31:0] disp_tag_abort_q,
    output reg  [31:0] disp_tag_squash_q,

    // first binding or map dispatch and its pin
    input wire       disp_pin_valid,
    input wire [4:0] disp_pin_tag,
    input wire [2:0] disp_pin_slot,
    input wire [7:0] prof_slot_copy,

    // map jobs and dropped descriptors
    input  wire        disp_map_go,
    input  wire [ 4:0] disp_map_tag,
    output reg  [31:0] disp_tag_map_q,
    output reg  [ 3:0] disp_map_count_q,
    input  wire        disp_drop,
    input  wire [ 4:0] disp_drop_tag,

    // tags whose reads are in flight
    input wire [31:0] wr_tag_reads,

    // release and unpin
    input  wire       wr_release_valid,
    input  wire [4:0] wr_release_tag,
    output wire [2:0] disp_rel_queue,
    output wire       disp_unpin_valid,
    output wire [2:0] disp_unpin_slot,
    output wire       disp_unpin_copy
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_TAGS = CLN_NUM_TAGS;
  localparam TAG_W = CLN_TAG_W;

  // tag state
  reg [3*NUM_TAGS-1:0] disp_tag_queue_q;
  reg [NUM_TAGS-1:0] disp_tag_pinned_q;
  reg [3*NUM_TAGS-1:0] disp_tag_slot_q;
  reg [NUM_TAGS-1:0] disp_tag_copy_q;
  reg [TAG_W-1:0] disp_free_tag;

  // a released tag whose reads are still in flight is not handed out, so a read marked with a tag always
  // belongs to the tag's current job
  wire [NUM_TAGS-1:0] disp_tag_taken = disp_tag_busy_q | wr_tag_reads;

  assign disp_rel_queue = disp_tag_queue_q[3*wr_release_tag+:3];

  // tag allocation, pins and release
  reg           disp_unpin_valid_q;
  reg     [2:0] disp_unpin_slot_q;
  reg           disp_unpin_copy_q;

  integer       candidate;
  always @* begin
    disp_free_tag = {TAG_W{1'b0}};
    for (candidate = NUM_TAGS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (!disp_tag_taken[candidate]) begin
        disp_free_tag = candidate[TAG_W-1:0];
      end
    end
  end

  wire disp_map_release = wr_release_valid && disp_tag_map_q[wr_release_tag];

  integer tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_tag_busy_q <= {NUM_TAGS{1'b0}};
      disp_tag_queue_q <= {3 * NUM_TAGS{1'b0}};
      disp_tag_abort_q <= {NUM_TAGS{1'b0}};
      disp_tag_squash_q <= {NUM_TAGS{1'b0}};
      disp_tag_pinned_q <= {NUM_TAGS{1'b0}};
      disp_tag_slot_q <= {3 * NUM_TAGS{1'b0}};
      disp_tag_copy_q <= {NUM_TAGS{1'b0}};
      disp_free_tag_q <= {TAG_W{1'b0}};
      disp_tag_free_q <= 1'b0;
      disp_unpin_valid_q <= 1'b0;
      disp_unpin_slot_q <= 3'd0;
      disp_unpin_copy_q <= 1'b0;
      disp_tag_map_q <= {NUM_TAGS{1'b0}};
      disp_map_count_q <= 4'd0;
    end else begin
      disp_free_tag_q <= disp_free_tag;
      disp_tag_free_q <= !(&disp_tag_taken);

      for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
        if (disp_decide && disp_free_tag_q == tag[TAG_W-1:0]) begin
          disp_tag_busy_q[tag] <= 1'b1;
          disp_tag_queue_q[3*tag+:3] <= disp_sel;
          disp_tag_abort_q[tag] <= regs_q_abort[disp_sel];
          disp_tag_squash_q[tag] <= regs_q_reset[disp_sel];
          disp_tag_pinned_q[tag] <= 1'b0;
          disp_tag_map_q[tag] <= 1'b0;
        end else begin
          if (wr_release_valid && wr_release_tag == tag[TAG_W-1:0]) begin
            disp_tag_busy_q[tag]   <= 1'b0;
            disp_tag_pinned_q[tag] <= 1'b0;
            disp_tag_map_q[tag]    <= 1'b0;
          end
          if (disp_drop && disp_drop_tag == tag[TAG_W-1:0]) begin
            disp_tag_busy_q[tag] <= 1'b0;
          end
          if (disp_map_go && disp_map_tag == tag[TAG_W-1:0]) begin
            disp_tag_map_q[tag] <= 1'b1;
          end
          if (disp_tag_busy_q[tag] && regs_q_abort[disp_tag_queue_q[3*tag+:3]]) begin
            disp_tag_abort_q[tag] <= 1'b1;
          end
          if (disp_tag_busy_q[tag] && regs_q_reset[disp_tag_queue_q[3*tag+:3]]) begin
            disp_tag_squash_q[tag] <= 1'b1;
          end
          if (disp_pin_valid && disp_pin_tag == tag[TAG_W-1:0]) begin
            disp_tag_pinned_q[tag] <= 1'b1;
            disp_tag_slot_q[3*tag+:3] <= disp_pin_slot;
            disp_tag_copy_q[tag] <= prof_slot_copy[disp_pin_slot];
          end
        end
      end

      if (disp_map_go && !disp_map_release) begin
        disp_map_count_q <= disp_map_count_q + 4'd1;
      end else if (disp_map_release && !disp_map_go) begin
        disp_map_count_q <= disp_map_count_q - 4'd1;
      end

      disp_unpin_valid_q <= wr_release_valid && disp_tag_pinned_q[wr_release_tag];
      if (wr_release_valid) begin
        disp_unpin_slot_q <= disp_tag_slot_q[3*wr_release_tag+:3];
        disp_unpin_copy_q <= disp_tag_copy_q[wr_release_tag];
      end
    end
  end

  assign disp_unpin_valid = disp_unpin_valid_q;
  assign disp_unpin_slot  = disp_unpin_slot_q;
  assign disp_unpin_copy  = disp_unpin_copy_q;

endmodule
