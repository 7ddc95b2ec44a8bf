// Protocol checker header intake of one direction

module blm_check_take
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  frame_beat_t                   frame_check_beat,
    input  logic                          frame_check_evict,
    input  logic                          report_room,
    input  logic        [    Lanes-1:0]   served,
    output logic                          check_frame_take,
    output logic        [    Lanes-1:0]   group_pending,
    output logic        [    Lanes-1:0][1:0] group_ttype,
    output tag_t        [    Lanes-1:0]   group_tag,
    output stamp_t                        group_stamp,
    output logic                          group_end,
    output lane_hdr_t   [    Lanes-1:0]   s1_lane_q,
    output lane_mark_t                    s1_mark_q
);

  localparam int unsigned RankW = $clog2(Lanes) + 1;
  localparam int unsigned SlotCountW = $clog2(FrameSlots) + 1;

  // The group waits in its own registers until every header of it is served
  logic        [ Lanes-1:0][31:0]           group_hdr_q;
  logic        [ Lanes-1:0]                 pending_q;
  lane_mark_t                               group_mark_q;
  logic                                     group_first_q;

  logic [FrameSlots-1:0]                  taken_q;
  logic                                   started_q;
  logic [FrameSlots-1:0]                  remaining;
  logic [FrameSlots-1:0][RankW-1:0]       rank;
  logic [     Lanes-1:0][FrameSlots-1:0]  select;
  logic [FrameSlots-1:0]                  load_slots;
  logic [SlotCountW-1:0]                  remaining_count;
  logic [     Lanes-1:0][31:0]            next_hdr;
  logic [     Lanes-1:0]                  next_valid;
  logic                                   group_done;
  logic                                   load;
  logic                                   last_group;
  logic                                   leave;
  logic [SlotCountW-1:0]                  unchecked;
  logic                                   evict_now;
  logic [$clog2(Lanes):0]                 abandoned;

  assign remaining = (frame_check_beat.valid && !clear) ?
      (frame_check_beat.hdr_valid & ~taken_q) : '0;

  // Rank every remaining header in slot order, saturating at the group size
  always_comb begin
    logic [RankW-1:0] count;
    count = '0;
    remaining_count = '0;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      rank[slot] = count;
      if (remaining[slot] && count < RankW'(Lanes)) count = count + 1'b1;
      remaining_count = remaining_count + SlotCountW'(remaining[slot]);
    end
  end

  // Pick the next four headers
  always_comb begin
    load_slots = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      next_hdr[lane] = '0;
      for (int slot = 0; slot < FrameSlots; slot++) begin
        select[lane][slot] = remaining[slot] && rank[slot] == RankW'(lane);
        next_hdr[lane] = next_hdr[lane] | ({32{select[lane][slot]}} & frame_check_beat.hdr[slot]);
      end
      next_valid[lane] = select[lane] != '0;
      load_slots = load_slots | select[lane];
    end
  end

  // The group registers take the next group once the one they hold is served. The beat is taken
  // with its last group, and a flit end waits for room in the report queue. An eviction ends the
  // group at once: what it still holds is unchecked, and the evicted beat's first group loads.
  assign evict_now = frame_check_beat.valid && frame_check_evict && !clear;
  assign abandoned = evict_now ? ($clog2(Lanes) + 1)'($countones(pending_q & ~served)) : '0;
  assign group_done = (pending_q & ~served) == '0 || evict_now;
  assign load = group_done && frame_check_beat.valid && !clear;
  assign last_group = remaining_count <= SlotCountW'(Lanes);
  assign check_frame_take = load && last_group && (!frame_check_beat.flit_end || report_room);
  assign leave = check_frame_take || (frame_check_beat.valid && frame_check_evict);
  assign unchecked = check_frame_take ? '0 : remaining_count - SlotCountW'($countones(next_valid));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      started_q <= 1'b0;
    end else if (clear || leave) begin
      taken_q <= '0;
      started_q <= 1'b0;
    end else if (load) begin
      taken_q <= taken_q | load_slots;
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      group_mark_q <= '0;
      group_first_q <= 1'b0;
    end else if (clear) begin
      pending_q <= '0;
      group_mark_q <= '0;
      group_first_q <= 1'b0;
    end else if (group_done) begin
      pending_q <= load ? next_valid : '0;
      group_first_q <= load && !started_q;
      group_mark_q <= '{
          valid: load,
          flit_end: load && frame_check_beat.flit_end && leave,
          gap: load && frame_check_beat.gap && !started_q,
          unchecked: evict_now ? 5'(unchecked) : '0,
          seq: wire_seq_t'(frame_check_beat.seq),
          stamp: frame_check_beat.ts[StampW-1:0]
      };
    end else begin
      pending_q <= pending_q & ~served;
      group_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) group_hdr_q <= next_hdr;
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      group_ttype[lane] = group_hdr_q[lane][31:30];
      group_tag[lane] = group_hdr_q[lane][23:16];
    end
  end

  assign group_pending = pending_q;
  assign group_stamp = group_mark_q.stamp;
  assign group_end = group_mark_q.flit_end;

  // Check stage registers. Marks leave with the group's last headers; a gap goes with its first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_lane_q <= '0;
      s1_mark_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        s1_lane_q[lane].valid <= served[lane] && pending_q[lane] && !clear;
        s1_lane_q[lane].hdr <= group_hdr_q[lane];
      end
      s1_mark_q.valid <= group_mark_q.valid && !clear;
      s1_mark_q.flit_end <= group_mark_q.flit_end && group_done && !clear;
      s1_mark_q.gap <= group_mark_q.gap && group_first_q && !clear;
      s1_mark_q.unchecked <= (group_done && !clear) ? group_mark_q.unchecked + 5'(abandoned) : '0;
      s1_mark_q.seq <= group_mark_q.seq;
      s1_mark_q.stamp <= group_mark_q.stamp;
    end
  end

endmodule
