// Protocol checker header intake of one direction

module blm_check_take
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  frame_beat_t             frame_check_beat,
    input  logic                    frame_check_evict,
    input  logic        [Lanes-1:0] served,
    input  logic                    head_done,
    output logic                    check_frame_take,
    output logic        [      4:0] evict_unchecked,
    output group_t                  head,
    output logic                    second_valid,
    output order_t                  second_ot
);

  localparam int unsigned RankW = $clog2(Lanes) + 1;
  localparam int unsigned SlotCountW = $clog2(FrameSlots) + 1;
  localparam int unsigned DepthW = $clog2(GroupDepth + 1);

  group_t [GroupDepth-1:0]            queue_q;
  logic   [    DepthW-1:0]            count_q;
  logic   [FrameSlots-1:0]            taken_q;
  logic                               started_q;

  logic   [FrameSlots-1:0]            remaining;
  logic   [FrameSlots-1:0][RankW-1:0] rank;
  logic   [SlotCountW-1:0]            remaining_count;
  logic   [     Lanes-1:0][     31:0] next_hdr;
  logic   [     Lanes-1:0]            next_valid;
  logic   [FrameSlots-1:0]            load_slots;
  logic                               room;
  logic                               shown;
  logic                               gap_first;
  logic                               load;
  logic                               last_group;
  logic                               evict_now;
  logic                               leave;
  logic   [SlotCountW-1:0]            unchecked;
  group_t                             loaded;

  function automatic count_t add_saturate(input count_t base, input logic [SlotCountW-1:0] amount);
    logic [CountW:0] total;
    total = (CountW + 1)'(base) + (CountW + 1)'(amount);
    return total[CountW] ? '1 : total[CountW-1:0];
  endfunction

  assign shown = frame_check_beat.valid && !clear;
  assign remaining = shown ? (frame_check_beat.hdr_valid & ~taken_q) : '0;

  // A gap is applied on its own, ahead of the headers of its beat
  assign gap_first = frame_check_beat.gap && !started_q;

  // Rank the remaining headers in slot order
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
      logic [FrameSlots-1:0] select;
      next_hdr[lane] = '0;
      for (int slot = 0; slot < FrameSlots; slot++) begin
        select[slot]   = !gap_first && remaining[slot] && rank[slot] == RankW'(lane);
        next_hdr[lane] = next_hdr[lane] | ({32{select[slot]}} & frame_check_beat.hdr[slot]);
      end
      next_valid[lane] = select != '0;
      load_slots = load_slots | select;
    end
  end

  // Load a group while the queue holds at most one. The beat is taken with its last group, so the
  // take depends only on the held beat and the queue count.
  assign room = count_q < DepthW'(GroupDepth - 1);
  assign last_group = gap_first ? (remaining_count == '0) : (remaining_count <= SlotCountW'(Lanes));
  assign load = shown && room;
  assign check_frame_take = load && last_group;
  assign evict_now = shown && frame_check_evict;
  assign leave = check_frame_take || evict_now;
  // A load takes up to four headers, so the rest of an evicted beat follows from its count alone
  assign unchecked = (gap_first || !room) ? remaining_count :
      (remaining_count > SlotCountW'(Lanes)) ? remaining_count - SlotCountW'(Lanes) : '0;
  assign evict_unchecked = (evict_now && !check_frame_take) ? 5'(unchecked) : '0;

  // Mark the loaded group; an eviction leaves the rest of its beat unchecked
  always_comb begin
    loaded = '0;
    loaded.valid = 1'b1;
    loaded.hdr_valid = next_valid;
    loaded.hdr = next_hdr;
    loaded.flit_end = frame_check_beat.flit_end && leave;
    loaded.cause = gap_first || (evict_now && !check_frame_take && unchecked != '0);
    loaded.unchecked = (evict_now && !check_frame_take) ? add_saturate('0, unchecked) : '0;
    loaded.seq = wire_seq_t'(frame_check_beat.seq);
    loaded.stamp = frame_check_beat.ts[StampW-1:0];
    loaded.ot = frame_check_beat.ot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q   <= '0;
      started_q <= 1'b0;
    end else if (clear || leave) begin
      taken_q   <= '0;
      started_q <= 1'b0;
    end else if (load) begin
      taken_q   <= taken_q | load_slots;
      started_q <= 1'b1;
    end
  end

  // Pop the head once it is done, then append a loaded group or an eviction. The third entry only
  // ever holds an eviction that found the queue full, and later evictions merge into it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      count_q <= '0;
    end else if (clear) begin
      queue_q <= '0;
      count_q <= '0;
    end else begin
      group_t [GroupDepth-1:0] queue;
      logic [DepthW-1:0] count;
      queue = queue_q;
      count = count_q;

      // Retire the served headers of the head
      queue[0].hdr_valid = queue[0].hdr_valid & ~served;
      if (head_done && count != '0) begin
        for (int index = 0; index < GroupDepth - 1; index++) queue[index] = queue[index+1];
        queue[GroupDepth-1] = '0;
        count = count - 1'b1;
      end

      // Append
      if (load) begin
        if (count == '0) queue[0] = loaded;
        else queue[1] = loaded;
        count = count + 1'b1;
      end else if (evict_now && (unchecked != '0 || gap_first || frame_check_beat.flit_end)) begin
        group_t record;
        record = '{
            valid: 1'b1,
            hdr_valid: '0,
            hdr: '0,
            flit_end: frame_check_beat.flit_end,
            cause: unchecked != '0 || gap_first,
            unchecked: count_t'(unchecked),
            seq: wire_seq_t'(frame_check_beat.seq),
            stamp: frame_check_beat.ts[StampW-1:0],
            ot: frame_check_beat.ot
        };
        if (count_q == DepthW'(GroupDepth - 1)) begin
          if (head_done) queue[GroupDepth-2] = record;
          else queue[GroupDepth-1] = record;
          count = count + 1'b1;
        end else if (head_done) begin
          queue[GroupDepth-2].flit_end = queue_q[GroupDepth-1].flit_end || record.flit_end;
          queue[GroupDepth-2].cause = queue_q[GroupDepth-1].cause || record.cause;
          queue[GroupDepth-2].unchecked = add_saturate(queue_q[GroupDepth-1].unchecked, unchecked);
        end else begin
          queue[GroupDepth-1].flit_end = queue_q[GroupDepth-1].flit_end || record.flit_end;
          queue[GroupDepth-1].cause = queue_q[GroupDepth-1].cause || record.cause;
          queue[GroupDepth-1].unchecked = add_saturate(queue_q[GroupDepth-1].unchecked, unchecked);
        end
      end
      queue_q <= queue;
      count_q <= count;
    end
  end

  assign head = queue_q[0];
  assign second_valid = queue_q[1].valid;
  assign second_ot = queue_q[1].ot;

endmodule
