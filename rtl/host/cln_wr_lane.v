module cln_wr_lane (
    input wire clk,
    input wire rst_n,

    // cigar words of one engine
    input  wire        eng_cig_valid,
    output wire        wr_cig_ready,
    input  wire [ 4:0] eng_cig_tag,
    input  wire        eng_cig_first,
    input  wire [31:0] eng_cig_word,

    // result of the same engine
    input  wire       eng_res_valid,
    input  wire [4:0] eng_res_tag,
    output wire       lane_res_clear,

    // buffer lookup in the tag table, data in the cycle after the grant
    output wire        lane_rd_req,
    output wire [ 4:0] lane_rd_tag,
    input  wire        lane_rd_grant,
    // the byte offsets are zero for a cigar job, the dispatcher checks them
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] disp_tag_raddr,
    input  wire [31:0] disp_tag_rsize,
    /* verilator lint_on UNUSEDSIGNAL */

    // tags whose words are dropped
    input wire [31:0] lane_kill,

    // payload beat
    output wire         lane_out_valid,
    input  wire         lane_out_take,
    output wire [  4:0] lane_out_tag,
    output wire [ 63:0] lane_out_addr,
    output wire [255:0] lane_out_data,
    output wire [ 31:0] lane_out_strb
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_END = 3'd3;
  localparam [2:0] ST_TOP = 3'd4;
  localparam [2:0] ST_HIGH = 3'd5;
  localparam [2:0] ST_RUN = 3'd6;
  localparam WORDS = 8;

  reg [2:0] lane_state_q;
  reg [4:0] lane_tag_q;
  reg lane_taken_q;
  reg [63:2] lane_raddr_q;
  reg [29:0] lane_room_q;
  reg [30:0] lane_end_q;
  reg [29:0] lane_next_q;
  reg lane_cross_q;
  reg [31:0] lane_high_q;

  reg lane_hold_valid_q;
  reg [58:0] lane_hold_beat_q;
  reg [255:0] lane_hold_data_q;
  reg [7:0] lane_hold_strb_q;

  reg lane_out_valid_q;
  reg [4:0] lane_out_tag_q;
  reg [58:0] lane_out_beat_q;
  reg [255:0] lane_out_data_q;
  reg [7:0] lane_out_strb_q;

  // word intake
  wire lane_run = lane_state_q == ST_RUN;
  wire         lane_new_job = eng_cig_valid && eng_cig_first &&
      (lane_state_q == ST_IDLE || (lane_run && lane_taken_q));

  wire lane_killed = lane_kill[lane_tag_q];
  wire lane_room = lane_room_q != 30'd0 && !lane_killed;
  wire [2:0] lane_slot = lane_next_q[2:0];
  wire [58:0] lane_beat = {lane_high_q, lane_next_q[29:3]};
  wire lane_complete = lane_slot == 3'd0 || lane_room_q == 30'd1;

  // only a word that completes a beat needs the output register
  assign wr_cig_ready = lane_run && !(eng_cig_first && lane_taken_q) &&
      !(lane_out_valid_q && lane_room && lane_complete);

  wire lane_accept = eng_cig_valid && wr_cig_ready;
  wire lane_write = lane_accept && lane_room;

  // a beat leaves at its lowest word, at the end of the room, or when the job ends
  wire         lane_flush = lane_hold_valid_q && !lane_out_valid_q && !lane_accept && !lane_killed &&
      (lane_new_job || (eng_res_valid && eng_res_tag == lane_tag_q));

  reg [255:0] lane_merged;
  integer word;
  always @* begin
    lane_merged = lane_hold_data_q;
    for (word = 0; word < WORDS; word = word + 1) begin
      if (lane_slot == word[2:0]) begin
        lane_merged[32*word+:32] = eng_cig_word;
      end
    end
  end

  wire [7:0] lane_slot_bit = 8'd1 << lane_slot;

  // job setup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_state_q <= ST_IDLE;
      lane_tag_q   <= 5'd0;
      lane_taken_q <= 1'b0;
    end else begin
      case (lane_state_q)
        ST_LOOKUP: begin
          if (lane_rd_grant) begin
            lane_state_q <= ST_READ;
          end
        end
        ST_READ: lane_state_q <= ST_END;
        ST_END:  lane_state_q <= ST_TOP;
        ST_TOP:  lane_state_q <= ST_HIGH;
        ST_HIGH: lane_state_q <= ST_RUN;
        default: begin
          if (lane_new_job && !lane_hold_valid_q) begin
            lane_state_q <= ST_LOOKUP;
            lane_tag_q   <= eng_cig_tag;
            lane_taken_q <= 1'b0;
          end else if (lane_accept) begin
            lane_taken_q <= 1'b1;
          end
        end
      endcase
    end
  end

  // the top word address is formed over three cycles, the upper half only moves on a 4 GB crossing
  always @(posedge clk) begin
    case (lane_state_q)
      ST_READ: begin
        lane_raddr_q <= disp_tag_raddr[63:2];
        lane_room_q  <= disp_tag_rsize[31:2];
      end
      ST_END:  lane_end_q <= {1'b0, lane_raddr_q[31:2]} + {1'b0, lane_room_q};
      ST_TOP: begin
        lane_next_q  <= lane_end_q[29:0] - 30'd1;
        lane_cross_q <= lane_end_q[30] && lane_end_q[29:0] != 30'd0;
      end
      ST_HIGH: lane_high_q <= lane_raddr_q[63:32] + {31'd0, lane_cross_q};
      default: begin
        if (lane_write) begin
          lane_room_q <= lane_room_q - 30'd1;
          lane_next_q <= lane_next_q - 30'd1;
          if (lane_next_q == 30'd0) begin
            lane_high_q <= lane_raddr_q[63:32];
          end
        end
      end
    endcase
  end

  // beat assembly
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_hold_valid_q <= 1'b0;
      lane_hold_strb_q  <= 8'd0;
      lane_out_valid_q  <= 1'b0;
    end else begin
      if (lane_hold_valid_q && lane_killed) begin
        lane_hold_valid_q <= 1'b0;
        lane_hold_strb_q  <= 8'd0;
      end else if (lane_write) begin
        lane_hold_valid_q <= !lane_complete;
        lane_hold_strb_q  <= lane_complete ? 8'd0 : lane_hold_strb_q | lane_slot_bit;
      end else if (lane_flush) begin
        lane_hold_valid_q <= 1'b0;
        lane_hold_strb_q  <= 8'd0;
      end

      if (lane_write && lane_complete || lane_flush) begin
        lane_out_valid_q <= 1'b1;
      end else if (lane_out_take || lane_kill[lane_out_tag_q]) begin
        lane_out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lane_write) begin
      lane_hold_data_q <= lane_merged;
      lane_hold_beat_q <= lane_beat;
    end
    if (lane_write && lane_complete) begin
      lane_out_tag_q  <= lane_tag_q;
      lane_out_beat_q <= lane_beat;
      lane_out_data_q <= lane_merged;
      lane_out_strb_q <= lane_hold_strb_q | lane_slot_bit;
    end else if (lane_flush) begin
      lane_out_tag_q  <= lane_tag_q;
      lane_out_beat_q <= lane_hold_beat_q;
      lane_out_data_q <= lane_hold_data_q;
      lane_out_strb_q <= lane_hold_strb_q;
    end
  end

  // a result waits while a word of its job is still in the lane
  assign lane_res_clear = !(lane_hold_valid_q && lane_tag_q == eng_res_tag) &&
      !(lane_out_valid_q && lane_out_tag_q == eng_res_tag) &&
      !(eng_cig_valid && eng_cig_tag == eng_res_tag);

  assign lane_rd_req = lane_state_q == ST_LOOKUP;
  assign lane_rd_tag = lane_tag_q;

  assign lane_out_valid = lane_out_valid_q && !lane_kill[lane_out_tag_q];
  assign lane_out_tag = lane_out_tag_q;
  assign lane_out_addr = {lane_out_beat_q, 5'd0};
  assign lane_out_data = lane_out_data_q;
  assign lane_out_strb = {
    {4{lane_out_strb_q[7]}},
    {4{lane_out_strb_q[6]}},
    {4{lane_out_strb_q[5]}},
    {4{lane_out_strb_q[4]}},
    {4{lane_out_strb_q[3]}},
    {4{lane_out_strb_q[2]}},
    {4{lane_out_strb_q[1]}},
    {4{lane_out_strb_q[0]}}
  };

endmodule
