module cln_ckpt_formal #(
    parameter int DATA_W = 6379,
    parameter int LATE_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       4:0] watch_idx,
    input logic [       9:0] watch_lane,
    input logic              ckpt_save,
    input logic [       4:0] ckpt_save_idx,
    input logic [DATA_W-1:0] ckpt_save_data,
    input logic              ckpt_late,
    input logic [LATE_W-1:0] ckpt_late_data,
    input logic              ckpt_load,
    input logic [       4:0] ckpt_load_idx,
    input logic              ckpt_next_valid,
    input logic [       4:0] ckpt_next_idx
);

  localparam int ENTRIES = 32;
  localparam int BEATS = 8;
  localparam int BEAT_W = (DATA_W + BEATS - 1) / BEATS;
  localparam int STAGE_W = BEATS * BEAT_W;
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_LATE = 2'd1;
  localparam [1:0] SEQ_WRITE = 2'd2;
  localparam [1:0] SEQ_READ = 2'd3;
  // a request keeps the store busy for at most this many cycles
  localparam int BUSY_CYCLES = 9;

  logic              ckpt_load_done;
  logic [DATA_W-1:0] ckpt_data;
  logic              ckpt_busy;

  cln_ckpt #(
      .DATA_W(DATA_W),
      .LATE_W(LATE_W)
  ) u_ckpt (
      .clk            (clk),
      .rst_n          (rst_n),
      .ckpt_save      (ckpt_save),
      .ckpt_save_idx  (ckpt_save_idx),
      .ckpt_save_data (ckpt_save_data),
      .ckpt_late      (ckpt_late),
      .ckpt_late_data (ckpt_late_data),
      .ckpt_load      (ckpt_load),
      .ckpt_load_idx  (ckpt_load_idx),
      .ckpt_next_valid(ckpt_next_valid),
      .ckpt_next_idx  (ckpt_next_idx),
      .ckpt_load_done (ckpt_load_done),
      .ckpt_data      (ckpt_data),
      .ckpt_busy      (ckpt_busy)
  );

  // one reset at the start, one watched entry and one watched bit of every beat
  // the store moves whole beats and never looks at the data, so a free bit position stands for all of them
  logic       init_q = 1'b1;
  logic [4:0] watch_q;
  logic [9:0] lane_q;

  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    watch_q <= watch_idx;
    lane_q  <= watch_lane;
  end

  always_comb begin
    assume (32'(watch_lane) < BEAT_W);
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n && watch_idx == watch_q && watch_lane == lane_q);
    end
  end

  // saved entries, the open load and the time since the last request
  logic               request;
  logic [ENTRIES-1:0] saved_q;
  logic               late_due_q;
  logic [        4:0] late_idx_q;
  logic               load_open_q;
  logic [        4:0] load_idx_q;
  logic [        3:0] quiet_q;
  logic               settled_q;

  assign request = ckpt_save || ckpt_load || ckpt_next_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_q     <= '0;
      late_due_q  <= 1'b0;
      load_open_q <= 1'b0;
      quiet_q     <= 4'd15;
      settled_q   <= 1'b1;
    end else begin
      if (ckpt_save) saved_q[ckpt_save_idx] <= 1'b1;
      late_due_q <= ckpt_save;
      if (ckpt_load) begin
        load_open_q <= 1'b1;
      end else if (ckpt_load_done) begin
        load_open_q <= 1'b0;
      end
      quiet_q   <= request ? 4'd0 : (quiet_q == 4'd15 ? quiet_q : quiet_q + 1'b1);
      settled_q <= !request && !ckpt_busy;
    end
  end

  always_ff @(posedge clk) begin
    if (ckpt_save) late_idx_q <= ckpt_save_idx;
    if (ckpt_load) load_idx_q <= ckpt_load_idx;
  end

  // the watched lane of every beat, padded to whole beats as the store writes them
  function automatic logic [BEATS-1:0] lane_bits(input logic [STAGE_W-1:0] word, input logic [9:0] lane);
    logic [BEATS-1:0] bits;
    for (int part = 0; part < BEATS; part++) begin
      bits[part] = word[BEAT_W*part+:BEAT_W] >> lane;
    end
    return bits;
  endfunction

  logic [STAGE_W-1:0] late_mask;
  logic [STAGE_W-1:0] late_word;

  assign late_mask = STAGE_W'({LATE_W{1'b1}}) << (DATA_W - LATE_W);
  assign late_word = STAGE_W'(ckpt_late_data) << (DATA_W - LATE_W);

  // the watched entry as last saved, with its late field
  logic [BEATS-1:0] entry_q;

  always_ff @(posedge clk) begin
    if (ckpt_save && ckpt_save_idx == watch_idx) begin
      entry_q <= lane_bits(STAGE_W'(ckpt_save_data), watch_lane);
    end else if (late_due_q && late_idx_q == watch_q) begin
      entry_q <= (entry_q & ~lane_bits(late_mask, lane_q)) | lane_bits(late_word, lane_q);
    end
  end

  // the ram keeps what was last written at each address, and a read returns it in the next cycle
  logic [BEATS-1:0] ram_q;
  logic             read_q;
  logic [      4:0] read_idx_q;
  logic [      2:0] read_beat_q;
  logic [BEATS-1:0] stage_lane;

  assign stage_lane = lane_bits(u_ckpt.stage_q, lane_q);

  always_ff @(posedge clk) begin
    read_q      <= u_ckpt.seq_read;
    read_idx_q  <= u_ckpt.seq_idx_q;
    read_beat_q <= u_ckpt.seq_beat_q;
    if (u_ckpt.seq_write && u_ckpt.seq_idx_q == watch_q) ram_q[u_ckpt.seq_beat_q] <= stage_lane[0];
  end

  always_comb begin
    if (read_q && read_idx_q == watch_q) assume (1'(u_ckpt.ram_rd_data >> lane_q) == ram_q[read_beat_q]);
  end

  // requests of the band
  always_comb begin
    if (rst_n) begin
      if (ckpt_save) assume (!ckpt_busy && !load_open_q);
      if (late_due_q) assume (ckpt_late);
      if (ckpt_load) assume (!ckpt_busy && !ckpt_save && !load_open_q && saved_q[ckpt_load_idx]);
    end
  end

  // answers and busy time
  always_comb begin
    if (rst_n) begin
      if (ckpt_load_done) begin
        assert (load_open_q);
        if (load_idx_q == watch_q) assert (lane_bits(STAGE_W'(ckpt_data), lane_q) == entry_q);
      end
      if (ckpt_busy) assert (32'(quiet_q) < BUSY_CYCLES && !settled_q);
    end
  end

  // sequencer state
  logic [1:0] state;
  logic [2:0] beat;
  logic       on_watch;

  assign state = u_ckpt.seq_state_q;
  assign beat = u_ckpt.seq_beat_q;
  assign on_watch = saved_q[watch_q] && u_ckpt.seq_idx_q == watch_q;

  always_comb begin
    if (rst_n) begin
      assert (state != SEQ_LATE || beat == 3'd0);
      assert (late_due_q == (state == SEQ_LATE));
      if (state == SEQ_LATE) assert (late_idx_q == u_ckpt.seq_idx_q && quiet_q == 4'd0);
      if (state == SEQ_WRITE) assert (32'(quiet_q) <= 32'(beat) + 1);
      if (state == SEQ_READ) assert (32'(quiet_q) <= 32'(beat));
      assert (u_ckpt.seq_rd_pend_q == (u_ckpt.seq_rd_last_q || (state == SEQ_READ && beat != 3'd0)));
      assert (read_q == u_ckpt.seq_rd_pend_q);
      if (read_q) begin
        assert (read_idx_q == u_ckpt.seq_idx_q);
        assert (read_beat_q == (u_ckpt.seq_rd_last_q ? 3'd7 : beat - 1'b1));
      end
      if (u_ckpt.seq_rd_last_q) assert (state == SEQ_IDLE && !u_ckpt.stage_held_q);
      if (ckpt_busy) assert (!u_ckpt.stage_held_q);
      if (settled_q) assert (!ckpt_busy);

      // open load
      assert (load_open_q == ((state == SEQ_READ || u_ckpt.seq_rd_last_q) && u_ckpt.seq_rd_load_q) ||
              ckpt_load_done);
      if ((state == SEQ_READ || u_ckpt.seq_rd_last_q) && u_ckpt.seq_rd_load_q) begin
        assert (u_ckpt.seq_idx_q == load_idx_q && !ckpt_load_done);
      end
      if (load_open_q) assert (saved_q[load_idx_q]);

      // watched entry in the ram and the staging register
      if (saved_q[watch_q] && 32'(lane_q) >= DATA_W - BEAT_W * (BEATS - 1)) assert (!entry_q[BEATS-1]);
      if (u_ckpt.stage_held_q && u_ckpt.stage_idx_q == watch_q && saved_q[watch_q]) assert (stage_lane == entry_q);
      if (saved_q[watch_q] && !(on_watch && (state == SEQ_LATE || state == SEQ_WRITE))) assert (ram_q == entry_q);
      if (on_watch && state == SEQ_LATE) assert (stage_lane == entry_q);
      if (on_watch && state == SEQ_WRITE) begin
        for (int shift = 0; shift < BEATS; shift++) begin
          if (beat == 3'(shift)) begin
            for (int part = 0; part < BEATS; part++) begin
              assert (stage_lane[part] == entry_q[(part+shift)%BEATS]);
              if (part < shift) assert (ram_q[part] == entry_q[part]);
            end
          end
        end
      end
      if (on_watch && read_q) begin
        for (int taken = 0; taken < BEATS; taken++) begin
          if (read_beat_q == 3'(taken)) begin
            for (int part = 0; part < taken; part++) begin
              assert (stage_lane[BEATS-taken+part] == entry_q[part]);
            end
          end
        end
      end
    end
  end

  // reachable cases, a load read from the ram, one answered by the staging register after a write and one
  // answered in the last cycle of a read ahead
  logic hit_q;
  logic hit_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q      <= 1'b0;
      hit_read_q <= 1'b0;
    end else begin
      hit_q      <= ckpt_load && u_ckpt.load_hit;
      hit_read_q <= ckpt_load && u_ckpt.load_hit && u_ckpt.seq_rd_last_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (ckpt_load_done && load_idx_q == watch_q && !hit_q);
      cover (ckpt_load_done && load_idx_q == watch_q && hit_q && !hit_read_q);
      cover (ckpt_load_done && load_idx_q == watch_q && hit_read_q);
    end
  end

endmodule
