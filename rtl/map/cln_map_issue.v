module cln_map_issue (
    input wire clk,
    input wire rst_n,

    // oldest entry ready for an extension
    input  wire       map_issue_request,
    input  wire [2:0] map_issue_pick_entry,
    input  wire [1:0] map_issue_pick_chain,
    output wire       map_issue_busy,
    output reg  [2:0] map_issue_entry_q,
    output reg  [1:0] map_issue_chain_q,

    // fields of the entry being issued, and its chain's window
    input wire [63:0] map_entry_qaddr,
    input wire [15:0] map_entry_qlen,
    input wire        map_entry_qenc,
    input wire [ 1:0] map_entry_qoff,
    input wire [63:0] map_entry_ref_addr,
    input wire        map_entry_ref_enc,
    input wire [63:0] map_entry_raddr,
    input wire [ 2:0] map_entry_chains,
    input wire [29:0] map_entry_words,
    input wire [ 4:0] map_entry_tag,
    input wire        map_entry_cigar,
    input wire [ 2:0] map_entry_slot,
    input wire        map_entry_copy,
    input wire        map_entry_killed,
    input wire [64:0] map_win_rd_data,

    // extension job and its record address
    output wire        map_ext_valid,
    input  wire        disp_ext_ready,
    output wire [ 4:0] map_ext_tag,
    output wire        map_ext_cigar,
    output wire [ 2:0] map_ext_slot,
    output wire        map_ext_copy,
    output wire [63:0] map_ext_qaddr,
    output wire [ 1:0] map_ext_qoff,
    output wire        map_ext_qenc,
    output wire        map_ext_qrc,
    output wire [15:0] map_ext_qlen,
    output wire [63:0] map_ext_taddr,
    output wire [ 1:0] map_ext_toff,
    output wire        map_ext_tenc,
    output wire [15:0] map_ext_tlen,
    output wire [63:0] map_ext_raddr,
    output wire [31:0] map_ext_rsize,
    output reg  [63:0] map_issue_rec_addr_q
);

  // the shared include declares more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = CLN_MAP_JOB_W;
  localparam TAG_W = CLN_TAG_W;
  localparam WORDS_W = 30;

  // window word of a chain
  localparam WIN_WS_LSB = 0;
  localparam WIN_TLEN_LSB = 32;
  localparam WIN_QOFF_LSB = 48;
  localparam WIN_MINUS = 64;

  // issue steps
  localparam [2:0] ISSUE_IDLE = 3'd0;
  localparam [2:0] ISSUE_LOAD = 3'd1;
  localparam [2:0] ISSUE_FIELDS = 3'd2;
  localparam [2:0] ISSUE_LOW = 3'd3;
  localparam [2:0] ISSUE_HIGH = 3'd4;
  localparam [2:0] ISSUE_SHARE = 3'd5;
  localparam [2:0] ISSUE_OFFER = 3'd6;

  // issue state
  reg  [        2:0] map_issue_step_q;
  reg  [       63:0] map_issue_qaddr_q;
  reg  [       15:0] map_issue_qlen_q;
  reg                map_issue_qenc_q;
  reg  [        1:0] map_issue_qoff_q;
  reg  [       63:0] map_issue_ref_addr_q;
  reg                map_issue_ref_enc_q;
  reg  [       63:0] map_issue_raddr_q;
  reg  [        2:0] map_issue_chains_q;
  reg  [WORDS_W-1:0] map_issue_words_q;
  reg  [       31:0] map_issue_ws_q;
  reg  [       15:0] map_issue_tlen_q;
  reg  [       15:0] map_issue_skip_q;
  reg                map_issue_minus_q;
  reg  [       15:0] map_issue_qstep_q;
  reg  [       30:0] map_issue_tstep_q;
  reg  [WORDS_W-1:0] map_issue_share_words_q;
  reg  [       32:0] map_issue_qlow_q;
  reg  [       32:0] map_issue_tlow_q;
  reg  [       32:0] map_issue_rec_low_q;
  reg  [       31:0] map_issue_share_off_q;
  reg  [       32:0] map_issue_share_low_q;

  reg                map_ext_valid_q;
  reg  [  TAG_W-1:0] map_ext_tag_q;
  reg                map_ext_cigar_q;
  reg  [        2:0] map_ext_slot_q;
  reg                map_ext_copy_q;
  reg  [       63:0] map_ext_qaddr_q;
  reg  [        1:0] map_ext_qoff_q;
  reg                map_ext_qenc_q;
  reg                map_ext_qrc_q;
  reg  [       15:0] map_ext_qlen_q;
  reg  [       63:0] map_ext_taddr_q;
  reg  [        1:0] map_ext_toff_q;
  reg                map_ext_tenc_q;
  reg  [       15:0] map_ext_tlen_q;
  reg  [       63:0] map_ext_raddr_q;
  reg  [       31:0] map_ext_rsize_q;


  // a job killed before its offer drops the extension
  wire               map_issue_drop = map_issue_step_q == ISSUE_SHARE && map_entry_killed;

  assign map_issue_busy = map_issue_step_q != ISSUE_IDLE;

  wire [16:0] map_issue_qfield = {15'd0, map_issue_qoff_q} + {1'b0, map_issue_skip_q};
  // the share words of the chains before this one stay below 2^30 because they fit the buffer
  wire [WORDS_W-1:0] map_issue_cwords = (map_issue_chain_q[0] ? map_issue_words_q : {WORDS_W{1'b0}}) +
      (map_issue_chain_q[1] ? {map_issue_words_q[WORDS_W-2:0], 1'b0} : {WORDS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_issue_step_q <= ISSUE_IDLE;
      map_issue_entry_q <= {ENTRY_W{1'b0}};
      map_issue_chain_q <= 2'd0;
      map_issue_qaddr_q <= 64'd0;
      map_issue_qlen_q <= 16'd0;
      map_issue_qenc_q <= 1'b0;
      map_issue_qoff_q <= 2'd0;
      map_issue_ref_addr_q <= 64'd0;
      map_issue_ref_enc_q <= 1'b0;
      map_issue_raddr_q <= 64'd0;
      map_issue_chains_q <= 3'd0;
      map_issue_words_q <= {WORDS_W{1'b0}};
      map_issue_ws_q <= 32'd0;
      map_issue_tlen_q <= 16'd0;
      map_issue_skip_q <= 16'd0;
      map_issue_minus_q <= 1'b0;
      map_issue_qstep_q <= 16'd0;
      map_issue_tstep_q <= 31'd0;
      map_issue_share_words_q <= {WORDS_W{1'b0}};
      map_issue_qlow_q <= 33'd0;
      map_issue_tlow_q <= 33'd0;
      map_issue_rec_low_q <= 33'd0;
      map_issue_share_off_q <= 32'd0;
      map_issue_share_low_q <= 33'd0;
      map_issue_rec_addr_q <= 64'd0;
      map_ext_valid_q <= 1'b0;
      map_ext_tag_q <= {TAG_W{1'b0}};
      map_ext_cigar_q <= 1'b0;
      map_ext_slot_q <= 3'd0;
      map_ext_copy_q <= 1'b0;
      map_ext_qaddr_q <= 64'd0;
      map_ext_qoff_q <= 2'd0;
      map_ext_qenc_q <= 1'b0;
      map_ext_qrc_q <= 1'b0;
      map_ext_qlen_q <= 16'd0;
      map_ext_taddr_q <= 64'd0;
      map_ext_toff_q <= 2'd0;
      map_ext_tenc_q <= 1'b0;
      map_ext_tlen_q <= 16'd0;
      map_ext_raddr_q <= 64'd0;
      map_ext_rsize_q <= 32'd0;
    end else begin
      case (map_issue_step_q)
        ISSUE_IDLE: begin
          if (map_issue_request) begin
            map_issue_step_q  <= ISSUE_LOAD;
            map_issue_entry_q <= map_issue_pick_entry;
            map_issue_chain_q <= map_issue_pick_chain;
          end
        end

        // entry fields and the chain's window
        ISSUE_LOAD: begin
          map_issue_step_q <= ISSUE_FIELDS;
          map_issue_qaddr_q <= map_entry_qaddr;
          map_issue_qlen_q <= map_entry_qlen;
          map_issue_qenc_q <= map_entry_qenc;
          map_issue_qoff_q <= map_entry_qoff;
          map_issue_ref_addr_q <= map_entry_ref_addr;
          map_issue_ref_enc_q <= map_entry_ref_enc;
          map_issue_raddr_q <= map_entry_raddr;
          map_issue_chains_q <= map_entry_chains;
          map_issue_words_q <= map_entry_words;
          map_issue_ws_q <= map_win_rd_data[WIN_WS_LSB+:32];
          map_issue_tlen_q <= map_win_rd_data[WIN_TLEN_LSB+:16];
          map_issue_skip_q <= map_win_rd_data[WIN_QOFF_LSB+:16];
          map_issue_minus_q <= map_win_rd_data[WIN_MINUS];
          map_ext_tag_q <= map_entry_tag;
          map_ext_cigar_q <= map_entry_cigar;
          map_ext_slot_q <= map_entry_slot;
          map_ext_copy_q <= map_entry_copy;
        end

        // symbol offsets, and the words of the shares before this one
        ISSUE_FIELDS: begin
          map_issue_step_q <= ISSUE_LOW;
          map_issue_qstep_q <= map_issue_qenc_q ? map_issue_qfield[16:1] : {1'b0, map_issue_qfield[16:2]};
          map_issue_tstep_q <= map_issue_ref_enc_q ? map_issue_ws_q[31:1] : {1'b0, map_issue_ws_q[31:2]};
          map_issue_share_words_q <= map_issue_cwords;
          map_ext_qenc_q <= map_issue_qenc_q;
          map_ext_qrc_q <= map_issue_minus_q;
          map_ext_qlen_q <= map_issue_qlen_q - map_issue_skip_q;
          map_ext_tenc_q <= map_issue_ref_enc_q;
          map_ext_tlen_q <= map_issue_tlen_q;
          map_ext_toff_q <= map_issue_ref_enc_q ? {1'b0, map_issue_ws_q[0]} : map_issue_ws_q[1:0];
          if (map_issue_minus_q) begin
            map_ext_qoff_q <= map_issue_qoff_q;
          end else begin
            map_ext_qoff_q <= map_issue_qenc_q ? {1'b0, map_issue_qfield[0]} : map_issue_qfield[1:0];
          end
        end

        // low halves of the addresses
        ISSUE_LOW: begin
          map_issue_step_q <= ISSUE_HIGH;
          map_issue_qlow_q <= {1'b0, map_issue_qaddr_q[31:0]} +
              (map_issue_minus_q ? 33'd0 : {17'd0, map_issue_qstep_q});
          map_issue_tlow_q <= {1'b0, map_issue_ref_addr_q[31:0]} + {2'd0, map_issue_tstep_q};
          map_issue_rec_low_q <= {1'b0, map_issue_raddr_q[31:0]} + {25'd0, map_issue_chain_q, 6'd0};
          map_issue_share_off_q <= {23'd0, map_issue_chains_q, 6'd0} + {map_issue_share_words_q, 2'd0};
          map_ext_rsize_q <= {map_issue_words_q, 2'd0};
        end

        // high halves
        ISSUE_HIGH: begin
          map_issue_step_q <= ISSUE_SHARE;
          map_ext_qaddr_q <= {
            map_issue_qaddr_q[63:32] + {31'd0, map_issue_qlow_q[32]}, map_issue_qlow_q[31:0]
          };
          map_ext_taddr_q <= {
            map_issue_ref_addr_q[63:32] + {31'd0, map_issue_tlow_q[32]}, map_issue_tlow_q[31:0]
          };
          map_issue_rec_addr_q <= {
            map_issue_raddr_q[63:32] + {31'd0, map_issue_rec_low_q[32]}, map_issue_rec_low_q[31:0]
          };
          map_issue_share_low_q <= {1'b0, map_issue_raddr_q[31:0]} + {1'b0, map_issue_share_off_q};
        end

        ISSUE_SHARE: begin
          map_ext_raddr_q <= {
            map_issue_raddr_q[63:32] + {31'd0, map_issue_share_low_q[32]},
            map_issue_share_low_q[31:0]
          };
          if (map_issue_drop) begin
            map_issue_step_q <= ISSUE_IDLE;
          end else begin
            map_issue_step_q <= ISSUE_OFFER;
            map_ext_valid_q  <= 1'b1;
          end
        end

        // an offer of a killed job is withdrawn, so the job completes without waiting for an engine
        ISSUE_OFFER: begin
          if (disp_ext_ready || map_entry_killed) begin
            map_issue_step_q <= ISSUE_IDLE;
            map_ext_valid_q  <= 1'b0;
          end
        end

        default: begin
          map_issue_step_q <= ISSUE_IDLE;
        end
      endcase
    end
  end

  assign map_ext_valid = map_ext_valid_q;
  assign map_ext_tag   = map_ext_tag_q;
  assign map_ext_cigar = map_ext_cigar_q;
  assign map_ext_slot  = map_ext_slot_q;
  assign map_ext_copy  = map_ext_copy_q;
  assign map_ext_qaddr = map_ext_qaddr_q;
  assign map_ext_qoff  = map_ext_qoff_q;
  assign map_ext_qenc  = map_ext_qenc_q;
  assign map_ext_qrc   = map_ext_qrc_q;
  assign map_ext_qlen  = map_ext_qlen_q;
  assign map_ext_taddr = map_ext_taddr_q;
  assign map_ext_toff  = map_ext_toff_q;
  assign map_ext_tenc  = map_ext_tenc_q;
  assign map_ext_tlen  = map_ext_tlen_q;
  assign map_ext_raddr = map_ext_raddr_q;
  assign map_ext_rsize = map_ext_rsize_q;

endmodule
