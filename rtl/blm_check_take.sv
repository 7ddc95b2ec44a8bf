// Protocol checker header intake of one direction

module blm_check_take
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    hold,
    input  frame_beat_t             frame_check_beat,
    input  logic                    frame_check_evict,
    input  order_t                  frame_check_bound,
    input  logic        [Lanes-1:0] served,
    input  logic                    head_done,
    input  logic                    head_applied,
    output logic                    check_frame_take,
    output logic        [      4:0] evict_unchecked,
    output group_t                  head,
    output logic                    head_present,
    output logic                    second_valid,
    output order_t                  second_ot,
    output order_t                  next_ot,
    output order_t                  rest_ot,
    output logic        [      1:0] next_index,
    output order_t                  last_ot,
    output logic                    last_live
);

  localparam int unsigned RankW = $clog2(Lanes) + 1;
  localparam int unsigned SlotCountW = $clog2(FrameSlots) + 1;
  localparam int unsigned Entries = 2;
  localparam int unsigned GroupIndexW = 2;
  localparam int unsigned GroupSteps = 3;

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

  group_t   [         Entries-1:0]            ring_q;
  logic                                       read_q;
  logic                                       write_q;
  logic     [                 1:0]            count_q;
  evicted_t                                   evicted_q;
  logic     [      SlotCountW-1:0]            merge_q;
  logic                                       merge_valid_q;
  logic     [      FrameSlots-1:0]            taken_q;
  logic                                       step_clk;
  logic     [     GroupIndexW-1:0]            group_index_q;
  order_t                                     last_ot_q;
  logic                                       last_clk;
  logic                                       last_live_q;

  logic     [      FrameSlots-1:0]            remaining;
  logic     [      FrameSlots-1:0][RankW-1:0] rank;
  logic     [      SlotCountW-1:0]            remaining_count;
  logic     [           Lanes-1:0][     31:0] next_hdr;
  logic     [           Lanes-1:0]            next_valid;
  logic     [      FrameSlots-1:0]            load_slots;
  logic                                       room;
  logic                                       shown;
  logic                                       gap_first;
  logic                                       load;
  logic                                       last_group;
  logic                                       evict_now;
  logic                                       leave;
  logic     [      SlotCountW-1:0]            unchecked;
  logic                                       record;
  group_t                                     loaded;
  group_t                                     ring_head;
  logic                                       pop_ring;
  logic                                       pop_evicted;
  order_t                                     next_base;
  order_t                                     next_after;
  logic     [     GroupIndexW-1:0]            group_offset;
  logic     [OrderW-1:GroupIndexW]            upper_less;
  logic     [       GroupIndexW:0]            base_low;
  logic     [       GroupIndexW:0]            after_low;
  logic     [       OrderCmpW-1:0]            last_above;
  logic     [       OrderCmpW-1:0]            raise_diff;
  logic                                       next_raised;
  order_t                                     record_ot;
  logic                                       last_passed;
  logic                                       last_above_bound;
  logic                                       bound_fresh_q;
  order_t                                     bound_base;

  function automatic count_t add_saturate(input count_t base, input logic [SlotCountW-1:0] amount);
    logic [CountW:0] total;
    total = (CountW + 1)'(base) + (CountW + 1)'(amount);
    return total[CountW] ? '1 : total[CountW-1:0];
  endfunction

  // Leave a beat with the framer while the checker settles after a flush, so it waits for the clear
  assign shown = frame_check_beat.valid && !clear && !hold;
  assign remaining = shown ? (frame_check_beat.hdr_valid & ~taken_q) : '0;
  assign remaining_count = SlotCountW'($countones(remaining));

  // A gap is applied on its own, ahead of the headers of its beat
  assign gap_first = frame_check_beat.gap && group_index_q == '0;

  // Time the next group of the beat, raised to the group before it while that one can still be
  // later. An eviction that loads a group puts its unchecked headers at the group after it.
  assign group_offset = GroupIndexW'(GroupSteps) - group_index_q;
  // Subtract the small offsets on bits 1:0 and pick the upper bits or their decrement, which keeps
  // a carry chain off the path from the framer
  assign upper_less = frame_check_beat.ot[OrderW-1:GroupIndexW] - 1'b1;
  assign base_low = {1'b0, frame_check_beat.ot[GroupIndexW-1:0]} - {1'b0, group_offset};
  assign after_low = {1'b0, frame_check_beat.ot[GroupIndexW-1:0]} - {1'b0, group_offset - 1'b1};
  assign next_base = {
    base_low[GroupIndexW] ? upper_less : frame_check_beat.ot[OrderW-1:GroupIndexW],
    base_low[GroupIndexW-1:0]
  };
  assign next_after = {
    after_low[GroupIndexW] ? upper_less : frame_check_beat.ot[OrderW-1:GroupIndexW],
    after_low[GroupIndexW-1:0]
  };
  assign last_above = last_ot_q[OrderCmpW-1:0] + OrderCmpW'(group_offset);
  assign raise_diff = frame_check_beat.ot[OrderCmpW-1:0] - last_above;
  assign next_raised = last_live_q && raise_diff[OrderCmpW-1];
  assign next_ot = next_raised ? last_ot_q : next_base;
  assign record_ot = next_raised ? last_ot_q :
      (room && group_index_q != GroupIndexW'(GroupSteps)) ? next_after : next_base;

  // The group before stops mattering once every later item lies three or more cycles above it,
  // so a direction idle for longer than the modular compare reaches never raises a fresh beat.
  // The compare is the one that bounds the groups behind the output below.
  assign last_passed = !frame_check_beat.valid && !last_above_bound;

  // Bound the groups behind the framer's output. The last group's time keeps the bound from
  // falling when the framer shows nothing.
  assign bound_base = frame_check_bound - order_t'(GroupSteps);
  assign last_above_bound = order_before(bound_base, last_ot_q);
  assign rest_ot = bound_fresh_q ? '0 : (last_live_q && last_above_bound) ? last_ot_q : bound_base;

  // Show the parts of the two bounds, so the order can compare with each part at once
  assign next_index = group_index_q;
  assign last_ot = last_ot_q;
  assign last_live = last_live_q;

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
  // A beat ends with this group when no remaining header ranks beyond the four it takes, which
  // the ranks give sooner than the count of remaining headers
  always_comb begin
    logic beyond;
    beyond = 1'b0;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      beyond = beyond || (remaining[slot] && rank[slot] == RankW'(Lanes));
    end
    last_group = gap_first ? (remaining == '0) : !beyond;
  end
  assign load = shown && room;
  assign check_frame_take = load && last_group;
  assign evict_now = shown && frame_check_evict;
  assign leave = check_frame_take || evict_now;

  // A load takes up to four headers, so the rest of an evicted beat follows from its count alone
  assign unchecked = (gap_first || !room) ? remaining_count :
      (remaining_count > SlotCountW'(Lanes)) ? remaining_count - SlotCountW'(Lanes) : '0;
  assign evict_unchecked = (evict_now && !check_frame_take) ? 5'(unchecked) : '0;

  // Unchecked headers always wait in the record behind the ring, at their own group order time
  assign record = evict_now && !check_frame_take &&
      (load || remaining != '0 || gap_first || frame_check_beat.flit_end);

  always_comb begin
    loaded = '0;
    loaded.valid = 1'b1;
    loaded.hdr_valid = next_valid;
    loaded.hdr = next_hdr;
    loaded.flit_end = frame_check_beat.flit_end && check_frame_take;
    loaded.cause = gap_first;
    loaded.seq = wire_seq_t'(frame_check_beat.seq);
    loaded.stamp = frame_check_beat.ts[StampW-1:0];
    loaded.ot = next_ot;
  end

  // Step through the beat behind a gate that opens only when the beat moves
  blm_clock_gate u_step_gate (
      .clk    (clk),
      .en     (clear || leave || load || !rst_n),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  always_ff @(posedge step_clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      group_index_q <= '0;
    end else if (clear || leave) begin
      taken_q <= '0;
      group_index_q <= '0;
    end else begin
      taken_q <= taken_q | load_slots;
      if (group_index_q != GroupIndexW'(GroupSteps)) group_index_q <= group_index_q + 1'b1;
    end
  end

  // Note the bound's value from reset or a flush, which is no time, so the watermark stays at 0
  // rather than 3 below it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_fresh_q <= 1'b1;
    end else if (clear) begin
      bound_fresh_q <= 1'b1;
    end else if (frame_check_bound != '0) begin
      bound_fresh_q <= 1'b0;
    end
  end

  // Keep the time of the last group or record. Reset counts as a group at time 0 until the bound
  // passes it, and a flush only keeps that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_live_q <= 1'b1;
    end else if (clear) begin
      last_live_q <= last_live_q && last_ot_q == '0;
    end else if (record || load) begin
      last_live_q <= 1'b1;
    end else if (last_passed) begin
      last_live_q <= 1'b0;
    end
  end

  // Load the time through a gate that opens only when it changes
  blm_clock_gate u_last_gate (
      .clk    (clk),
      .en     (clear || record || load || !rst_n),
      .test_en(1'b0),
      .gclk   (last_clk)
  );

  always_ff @(posedge last_clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ot_q <= '0;
    end else if (clear) begin
      last_ot_q <= '0;
    end else begin
      last_ot_q <= record ? record_ot : next_ot;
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
  // Only bits 15:0 of the second time are ever compared
  assign second_ot = order_t'(OrderCmpW'((count_q == 2'd2) ? ring_q[!read_q].ot : evicted_q.ot));

  // Write the ring at its write pointer and retire served headers at its read pointer. The ring
  // and the record are empty by the clear, because the checker applies or drops every group first.
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic               write;
    logic               entry_clk;
    group_t             stored_q;
    logic               valid_n_q;
    logic               credited_n_q;
    logic   [Lanes-1:0] hdr_valid_n_q;
    group_t             stored;

    assign write = load && write_q == 1'(entry);

    // Store the group through a clock gate rather than a hold multiplexer. The gate also opens
    // during reset so that the fields take their reset values without a reset edge.
    blm_clock_gate u_entry_gate (
        .clk    (clk),
        .en     (write || !rst_n),
        .test_en(1'b0),
        .gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q <= '0;
      end else begin
        stored_q <= loaded;
      end
    end

    // Keep the marks that change at the head inverted, on the free-running clock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_n_q <= 1'b1;
        credited_n_q <= 1'b1;
        hdr_valid_n_q <= '1;
      end else if (write) begin
        valid_n_q <= !loaded.valid;
        credited_n_q <= !loaded.credited;
        hdr_valid_n_q <= ~loaded.hdr_valid;
      end else if (read_q == 1'(entry) && count_q != '0) begin
        hdr_valid_n_q <= hdr_valid_n_q | served;
        if (head_applied) credited_n_q <= 1'b0;
      end
    end

    // Merge the marks into the stored group
    always_comb begin
      stored = stored_q;
      stored.valid = !valid_n_q;
      stored.credited = !credited_n_q;
      stored.hdr_valid = ~hdr_valid_n_q;
    end

    assign ring_q[entry] = stored;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      write_q <= 1'b0;
      count_q <= '0;
    end else begin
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
    end else begin
      merge_q <= '0;
      merge_valid_q <= 1'b0;

      // An eviction in the cycle that applies the record starts a record of its own
      if (record && (!evicted_q.valid || pop_evicted)) begin
        evicted_q <= '{
            valid: 1'b1,
            flit_end: frame_check_beat.flit_end,
            cause: unchecked != '0 || (gap_first && !load),
            unchecked: count_t'(unchecked),
            seq: wire_seq_t'(frame_check_beat.seq),
            stamp: frame_check_beat.ts[StampW-1:0],
            ot: record_ot
        };
      end else if (pop_evicted) begin
        evicted_q <= '0;
      end else begin
        if (merge_valid_q) evicted_q.unchecked <= add_saturate(evicted_q.unchecked, merge_q);
        if (record) begin
          evicted_q.flit_end <= evicted_q.flit_end || frame_check_beat.flit_end;
          evicted_q.cause <= evicted_q.cause || unchecked != '0 || gap_first;
          merge_q <= unchecked;
          merge_valid_q <= 1'b1;
        end
      end
    end
  end

endmodule
