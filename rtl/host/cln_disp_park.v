module cln_disp_park #(
    parameter NUM_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    // park requests and hand-backs
    input  wire [  NUM_ENGINES-1:0] regs_eng_park,
    output wire [  NUM_ENGINES-1:0] disp_park,
    input  wire [  NUM_ENGINES-1:0] eng_handback_valid,
    input  wire [5*NUM_ENGINES-1:0] eng_handback_tag,
    input  wire                     disp_ret_load,
    input  wire                     disp_stop_take,
    input  wire [              4:0] disp_stop_tag,
    output reg  [             31:0] disp_tag_back_q,
    output reg  [              4:0] disp_back_tag,

    // kill
    input  wire [31:0] disp_tag_busy_q,
    input  wire [31:0] disp_tag_abort_q,
    input  wire [31:0] disp_tag_squash_q,
    output wire [31:0] disp_tag_kill
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_TAGS = CLN_NUM_TAGS;
  localparam TAG_W = CLN_TAG_W;

  // parked engines hand back the jobs they have not started
  assign disp_park = regs_eng_park;

  // a job of an aborted or reset queue completes from its mark and is never read out for binding
  wire [NUM_TAGS-1:0] disp_back_live = disp_tag_back_q & ~(disp_tag_abort_q | disp_tag_squash_q);

  integer back;
  always @* begin
    disp_back_tag = {TAG_W{1'b0}};
    for (back = NUM_TAGS - 1; back >= 0; back = back - 1) begin
      if (disp_back_live[back]) begin
        disp_back_tag = back[TAG_W-1:0];
      end
    end
  end

  integer tag;
  integer source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_tag_back_q <= {NUM_TAGS{1'b0}};
    end else begin
      // hand-backs of every engine are taken in the cycle they are offered
      for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
        if ((disp_ret_load && disp_back_tag == tag[TAG_W-1:0]) ||
            (disp_stop_take && disp_stop_tag == tag[TAG_W-1:0])) begin
          disp_tag_back_q[tag] <= 1'b0;
        end
        for (source = 0; source < NUM_ENGINES; source = source + 1) begin
          if (eng_handback_valid[source] && eng_handback_tag[5*source+:5] == tag[TAG_W-1:0]) begin
            disp_tag_back_q[tag] <= 1'b1;
          end
        end
      end
    end
  end

  // engines stop the jobs of aborted and reset queues wherever they hold them
  reg [NUM_TAGS-1:0] disp_tag_kill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_tag_kill_q <= {NUM_TAGS{1'b0}};
    end else begin
      disp_tag_kill_q <= disp_tag_busy_q & (disp_tag_abort_q | disp_tag_squash_q);
    end
  end

  assign disp_tag_kill = disp_tag_kill_q;

endmodule
