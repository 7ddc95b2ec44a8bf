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
    output logic                    head_present,
    output logic                    second_valid,
    output order_t                  second_ot
);

  localparam int unsigned RankW = $clog2(Lanes) + 1;
  localparam int unsigned SlotCountW = $clog2(FrameSlots) + 1;
  localparam int unsigned Entries = 2;

  // Evicted headers that found the ring full, applied after it
  typedef struct packed {
    logic      valid;
    logic      flit_end;
    logic      cause;
    count_t    unchecked;
    wire_seq_t seq;
    stamp_t    stamp;
    order_t    ot;
  } evicted_t;

  group_t   [   Entries-1:0]            ring_q;
  logic                                 read_q;
  logic                                 write_q;
  logic     [           1:0]            count_q;
  evicted_t                             evicted_q;
  logic     [SlotCountW-1:0]            merge_q;
  logic                                 merge_valid_q;
  logic     [FrameSlots-1:0]            taken_q;
  logic                                 started_q;

  logic     [FrameSlots-1:0]            remaining;
  logic     [FrameSlots-1:0][RankW-1:0] rank;
  logic     [SlotCountW-1:0]            remaining_count;
  logic     [     Lanes-1:0][     31:0] next_hdr;
  logic     [     Lanes-1:0]            next_valid;
  logic     [FrameSlots-1:0]            load_slots;
  logic                                 room;
  logic                                 shown;
  logic                                 gap_first;
  logic                                 load;
  logic                                 last_group;
  logic                                 evict_now;
  logic                                 leave;
  logic     [SlotCountW-1:0]            unchecked;
  logic                                 record;
  group_t                               loaded;
  group_t                               ring_head;
  logic                                 pop_ring;
  logic                                 pop_evicted;

  function automatic count_t add_saturate(input count_t base, input logic [SlotCountW-1:0] amount);
    logic [CountW:0] total;
    total = (CountW + 1)'(base) + (CountW + 1)'(amount);
    return total[CountW] ? '1 : total[CountW-1:0];
  endfunction

  assign shown = frame_check_beat.valid && !clear;
  assign remaining = shown ? (frame_check_beat.hdr_valid & ~taken_q) : '0;
  assign remaining_count = SlotCountW'($countones(remaining));

  // A gap is applied on its own, ahead of the headers of its beat
  assign gap_first = frame_check_beat.gap && !started_q;

  // Rank every remaining header by the headers below it, each count formed on its own so the
  // ranks do not ripple across the beat
  always_comb begin
    for (int slot = 0; slot < FrameSlots; slot++) begin
      logic [SlotCountW-1:0] below;
      below = SlotCountW'($countones(remaining & ((FrameSlots'(1) << slot) - 1'b1)));
      rank[slot] = (below > SlotCountW'(Lanes)) ? RankW'(Lanes) : RankW'(below);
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

  // Load a group while the ring holds at most one and no eviction waits. The beat is taken with
  // its last group, so the take depends only on the held beat and the ring's count.
  assign room = count_q < 2'(Entries) && !evicted_q.valid;
  assign last_group = gap_first ? (remaining_count == '0) : (remaining_count <= SlotCountW'(Lanes));
  assign load = shown && room;
  assign check_frame_take = load && last_group;
  assign evict_now = shown && frame_check_evict;
  assign leave = check_frame_take || evict_now;

  // A load takes up to four headers, so the rest of an evicted beat follows from its count alone
  assign unchecked = (gap_first || !room) ? remaining_count :
      (remaining_count > SlotCountW'(Lanes)) ? remaining_count - SlotCountW'(Lanes) : '0;
  assign evict_unchecked = (evict_now && !check_frame_take) ? 5'(unchecked) : '0;
  assign record = evict_now && !load && (remaining != '0 || gap_first || frame_check_beat.flit_end);

  // Mark the loaded group; an eviction leaves the rest of its beat unchecked
  always_comb begin
    loaded = '0;
    loaded.valid = 1'b1;
    loaded.hdr_valid = next_valid;
    loaded.hdr = next_hdr;
    loaded.flit_end = frame_check_beat.flit_end && leave;
    loaded.cause = gap_first || (evict_now && !last_group);
    loaded.unchecked = (evict_now && !check_frame_take) ? count_t'(unchecked) : '0;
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

  // Show the ring's oldest group, then the eviction record
  assign ring_head = ring_q[read_q];
  assign pop_ring = head_done && count_q != '0;
  assign pop_evicted = head_done && count_q == '0 && evicted_q.valid && !merge_valid_q;

  always_comb begin
    head = ring_head;
    if (count_q == '0) begin
      head = '0;
      head.valid = evicted_q.valid && !merge_valid_q;
      head.flit_end = evicted_q.flit_end;
      head.cause = evicted_q.cause;
      head.unchecked = evicted_q.unchecked;
      head.seq = evicted_q.seq;
      head.stamp = evicted_q.stamp;
      head.ot = evicted_q.ot;
    end
  end

  // An eviction record waiting for its addition still bounds the direction's order times
  assign head_present = count_q != '0 || evicted_q.valid;
  assign second_valid = (count_q == 2'd2) || (count_q == 2'd1 && evicted_q.valid);
  assign second_ot = (count_q == 2'd2) ? ring_q[!read_q].ot : evicted_q.ot;

  // Write the ring at its write pointer and retire served headers at its read pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q  <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
      count_q <= '0;
    end else if (clear) begin
      ring_q  <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
      count_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (load && write_q == 1'(entry)) begin
          ring_q[entry] <= loaded;
        end else if (read_q == 1'(entry) && count_q != '0) begin
          ring_q[entry].hdr_valid <= ring_q[entry].hdr_valid & ~served;
        end
      end
      if (load) write_q <= !write_q;
      if (pop_ring) read_q <= !read_q;
      count_q <= count_q + 2'(load) - 2'(pop_ring);
    end
  end

  // Hold evicted headers that found no room. Later evictions add to them a cycle later, and the
  // record waits until the addition is made.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evicted_q <= '0;
      merge_q <= '0;
      merge_valid_q <= 1'b0;
    end else if (clear) begin
      evicted_q <= '0;
      merge_q <= '0;
      merge_valid_q <= 1'b0;
    end else begin
      merge_q <= '0;
      merge_valid_q <= 1'b0;

      // An eviction in the cycle that applies the record starts a record of its own
      if (record && (!evicted_q.valid || pop_evicted)) begin
        evicted_q <= '{
            valid: 1'b1,
            flit_end: frame_check_beat.flit_end,
            cause: remaining != '0 || gap_first,
            unchecked: count_t'(unchecked),
            seq: wire_seq_t'(frame_check_beat.seq),
            stamp: frame_check_beat.ts[StampW-1:0],
            ot: frame_check_beat.ot
        };
      end else if (pop_evicted) begin
        evicted_q <= '0;
      end else begin
        if (merge_valid_q) evicted_q.unchecked <= add_saturate(evicted_q.unchecked, merge_q);
        if (record) begin
          evicted_q.flit_end <= evicted_q.flit_end || frame_check_beat.flit_end;
          evicted_q.cause <= evicted_q.cause || remaining != '0 || gap_first;
          merge_q <= unchecked;
          merge_valid_q <= 1'b1;
        end
      end
    end
  end

endmodule
