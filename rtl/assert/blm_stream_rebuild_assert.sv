// Stream rebuilder checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_stream_rebuild_assert
  import blm_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0,
    localparam int unsigned SlotGroups = HoldSlots / HoldBanks,
    localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1,
    localparam int unsigned SlotW = GroupW + 3,
    localparam int unsigned MapEntries = RebuildTags,
    localparam int unsigned TagW = $clog2(MapEntries),
    localparam int unsigned ParkDepth = 2,
    localparam int unsigned ParkW = $clog2(ParkDepth + 1),
    localparam int unsigned HeldW = $clog2(HoldSlots + 1),
    localparam int unsigned Reach = MapEntries - HoldSlots - HoldWindow,
    localparam int unsigned LateSpan = (SeqSpace / 2 < 64) ? SeqSpace / 2 : 64,
    localparam int unsigned LateW = $clog2(LateSpan),
    localparam int unsigned StepW = $clog2(MapEntries - HoldSlots - HoldWindow - 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   flush,
    input beat_t                                  crc_down_beat,
    input stream_t                                rebuild_host_stream,
    input event_t                                 rebuild_event,
    input logic                                   beat_here,
    input logic                                   beat_first,
    input logic                                   beat_write,
    input logic        [    SlotW-1:0]            beat_slot,
    input logic                                   alloc,
    input logic                                   spare_valid,
    input logic        [    SlotW-1:0]            spare_slot,
    input logic        [          1:0]            queue_count_q,
    input logic        [          1:0]            queue_has_slot_q,
    input logic                                   flit_here,
    input logic                                   flit_stores,
    input logic                                   flit_frees,
    input logic        [    SlotW-1:0]            head_slot,
    input logic                                   seed_now,
    input logic                                   realign_now,
    input logic                                   park_push,
    input logic                                   park_frees,
    input logic        [    ParkW-1:0]            park_count_q,
    input logic        [ParkDepth-1:0][SlotW-1:0] park_slot_q,
    input logic                                   bind_en,
    input logic        [    SlotW-1:0]            bind_slot,
    input logic                                   late_en,
    input logic        [          1:0][LateW-1:0] late_look_index,
    input logic        [          1:0]            late_gapped,
    input logic        [ LateSpan-1:0]            late_gapped_q,
    input logic                                   late_mark_q,
    input logic                                   park_candidate,
    input logic                                   gap_emit,
    input logic                                   release_go,
    input logic                                   scan_step,
    input logic        [    StepW-1:0]            step_extra,
    input logic                                   scan_jump,
    input seq_t                                   jump_target,
    input logic                                   look_hit,
    input logic                                   seeded_q,
    input seq_t                                   expect_q,
    input seq_t                                   flit_seq,
    input logic        [HoldSlots-1:0]            slot_bound,
    input logic        [HoldSlots-1:0][ TagW-1:0] slot_tag,
    input logic                                   release_active_q,
    input logic                                   release_orphan_q,
    input logic        [    SlotW-1:0]            release_slot_q,
    input logic                                   release_start,
    input logic        [    SlotW-1:0]            release_start_slot,
    input seq_t                                   release_start_seq,
    input logic                                   release_done,
    input logic                                   release_advance,
    input logic                                   release_grant,
    input logic        [    HeldW-1:0]            held_count,
    input logic                                   record_here,
    input logic                                   record_s1_q,
    input logic                                   record_s2_q,
    input seq_t                                   point_q,
    input logic                                   point_look_set,
    input seq_t                                   late_seq,
    input logic                                   flit_behind,
    input logic                                   flit_late_zone,
    input logic                                   flit_in_map,
    input logic                                   flit_in_window,
    input ack_t                                   track_ack,
    input logic        [   NumDir-1:0]            track_rebuild_known,
    input track_flit_t                            track_flit,
    input ts_t                                    record_ts,
    input logic                                   ack_valid_q,
    input logic                                   scan_ack_valid_q,
    input logic                                   nak_valid_q,
    input logic                                   nak_goback_q,
    input seq_t                                   nak_seq_q,
    input seq_t                                   nak_end_q,
    input logic                                   nak_covers,
    input logic                                   surplus_copy,
    input logic                                   replay_ahead,
    input ts_t                                    now,
    input ts_t                                    rebuild_frame_bound,
    input seq_t                                   place_target,
    input logic                                   expect_queued,
    input gap_reason_e                            scan_reason_q,
    input logic                                   ack_active,
    input seq_t                                   ack_seq_q,
    input logic                                   ovf_active,
    input seq_t                                   ovf_seq_q,
    input logic                                   point_queued,
    input logic                                   declare,
    input logic                                   realign_event_q,
    input seq_t                                   realign_seq_q,
    input logic                                   emit_run,
    input logic                                   realign_pending_q
);

  typedef enum logic [1:0] {
    SHADOW_FREE,
    SHADOW_ARRIVING,
    SHADOW_HELD,
    SHADOW_RELEASING
  } shadow_e;

  // Follow every slot from the unit's own transfer signals
  shadow_e   shadow_q           [SlotGroups*8];
  int        shadow_free;
  int        busy_most_q;
  int        shadow_held;
  int        queued_slots;
  logic      tags_unique;
  logic      step_clear;
  logic      bound_owned;
  beat_idx_t stream_last_idx_q;
  order_t    bound_most_q;
  order_t    bound_most;
  logic      stream_seen_q;
  logic      decide_hit;
  ts_t       stream_ot_q;
  ts_t       beat_base;
  ts_t       decide_lag;
  ts_t       ack_lag;
  ts_t       decide_lag_most_q;
  ts_t       decide_lag_least_q;
  ts_t       ack_lag_most_q;
  int        drain_flits_q;
  logic      beat3_shown_q;
  int        flits_shown_q;
  int        flits_adjacent_q;

  function automatic int slot_number(input logic [SlotW-1:0] slot);
    return int'(slot);
  endfunction

  function automatic int slot_of_index(input int index);
    return (index / HoldBanks) * 8 + index % HoldBanks;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (shadow_q[i]) shadow_q[i] <= SHADOW_FREE;
    end else if (flush) begin
      foreach (shadow_q[i]) shadow_q[i] <= SHADOW_FREE;
    end else begin
      if (realign_now) begin
        foreach (shadow_q[i]) begin
          if (shadow_q[i] == SHADOW_HELD) begin
            shadow_q[i] <= SHADOW_FREE;
          end
        end
      end
      if (alloc) shadow_q[slot_number(spare_slot)] <= SHADOW_ARRIVING;
      if (flit_stores) shadow_q[slot_number(head_slot)] <= SHADOW_HELD;
      if (flit_frees) shadow_q[slot_number(head_slot)] <= SHADOW_FREE;
      if (park_frees) shadow_q[slot_number(park_slot_q[0])] <= SHADOW_FREE;
      if (release_done) shadow_q[slot_number(release_slot_q)] <= SHADOW_FREE;
      if (release_start) shadow_q[slot_number(release_start_slot)] <= SHADOW_RELEASING;
    end
  end

  always_comb begin
    shadow_free = 0;
    shadow_held = 0;
    for (int index = 0; index < HoldSlots; index++) begin
      if (shadow_q[slot_of_index(index)] == SHADOW_FREE) shadow_free++;
      if (shadow_q[slot_of_index(index)] == SHADOW_HELD) shadow_held++;
    end
    queued_slots = 0;
    for (int i = 0; i < 2; i++) begin
      if (i < int'(queue_count_q) && queue_has_slot_q[i]) queued_slots++;
    end
  end

  // Look the decided position up among the bound slots
  always_comb begin
    decide_hit = 1'b0;
    for (int i = 0; i < HoldSlots; i++) begin
      if (slot_bound[i] && slot_tag[i] == late_seq[TagW-1:0]) begin
        decide_hit = 1'b1;
      end
    end
  end

  // No two bound slots name one position, and every bound slot is held or releasing
  always_comb begin
    tags_unique = 1'b1;
    bound_owned = 1'b1;
    for (int i = 0; i < HoldSlots; i++) begin
      if (slot_bound[i]) begin
        if (shadow_q[slot_of_index(
                i
            )] == SHADOW_FREE || shadow_q[slot_of_index(
                i
            )] == SHADOW_ARRIVING) begin
          bound_owned = 1'b0;
        end
        for (int j = i + 1; j < HoldSlots; j++) begin
          if (slot_bound[j] && slot_tag[j] == slot_tag[i]) tags_unique = 1'b0;
        end
      end
    end
  end

  // Order times and the bound are 32 bits wide, zero-extended on the ports, and compared here in
  // modular order as the checker compares them
  function automatic logic ot_at_least(input ts_t later, input ts_t earlier);
    order_t ahead;
    ahead = later[OrderW-1:0] - earlier[OrderW-1:0];
    return !ahead[OrderW-1];
  endfunction

  // Keep the highest bound since the last flush and the order time of the last item shown
  assign bound_most = ot_at_least(
      rebuild_frame_bound, TsW'(bound_most_q)
  ) ? rebuild_frame_bound[OrderW-1:0] : bound_most_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_most_q  <= '0;
      stream_seen_q <= 1'b0;
      stream_ot_q   <= '0;
    end else if (flush) begin
      bound_most_q  <= '0;
      stream_seen_q <= 1'b0;
    end else begin
      bound_most_q <= bound_most;
      if (rebuild_host_stream.valid) begin
        stream_seen_q <= 1'b1;
        stream_ot_q   <= rebuild_host_stream.ot;
      end
    end
  end

  assign beat_base = (rebuild_host_stream.ts >= 6) ?
      rebuild_host_stream.ts - 6 + 2 * TsW'(rebuild_host_stream.idx) : '0;

  // Measure the age of each decision and of each routed ack, and the pace of back-to-back releases
  assign decide_lag = now - record_ts;
  assign ack_lag = now - track_ack.ts;

  // Keep the most slots busy at once, for the margin of the room rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_most_q <= 0;
    end else if (HoldSlots - shadow_free > busy_most_q) begin
      busy_most_q <= HoldSlots - shadow_free;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_lag_most_q <= '0;
      decide_lag_least_q <= '1;
      ack_lag_most_q <= '0;
      drain_flits_q <= 0;
      beat3_shown_q <= 1'b0;
      flits_shown_q <= 0;
      flits_adjacent_q <= 0;
    end else begin
      if (record_s2_q && decide_lag > decide_lag_most_q) decide_lag_most_q <= decide_lag;
      if (record_s2_q && decide_lag < decide_lag_least_q) decide_lag_least_q <= decide_lag;
      if (track_ack.valid && track_ack.dir == Dir && ack_lag > ack_lag_most_q) begin
        ack_lag_most_q <= ack_lag;
      end
      if (release_start && release_done) begin
        drain_flits_q <= drain_flits_q + 1;
      end
      beat3_shown_q <= rebuild_host_stream.valid && rebuild_host_stream.kind == STREAM_FLIT &&
          rebuild_host_stream.idx == 2'd3;
      if (rebuild_host_stream.valid && rebuild_host_stream.kind == STREAM_FLIT &&
          rebuild_host_stream.idx == 2'd0) begin
        flits_shown_q <= flits_shown_q + 1;
        if (beat3_shown_q) flits_adjacent_q <= flits_adjacent_q + 1;
      end
    end
  end

`ifndef SYNTHESIS
  final begin
    $display(
        "blm_stream_rebuild_assert: direction %0d: decisions %0d to %0d cycles after arrival, acks at most %0d, %0d flits started at the end of the flit before, %0d of %0d flits shown with beat 0 right after beat 3 of the flit before, at most %0d of %0d slots busy",
        Dir, decide_lag_least_q, decide_lag_most_q, ack_lag_most_q, drain_flits_q,
        flits_adjacent_q, flits_shown_q, busy_most_q, HoldSlots);
  end
`endif

  // Follow the declared frontier from the registered ack, which waits for a copy of P, and the
  // registered overflow target. Both are seen one cycle after the decision, and a flit decided in
  // that cycle puts the declaration off by one more. The held positions come from the slot table.
  localparam int unsigned CountLimit = 255;

  seq_t declared_end_q;
  seq_t declare_from;
  seq_t declare_to;
  logic ack_declares;
  logic ovf_declares;
  logic declare_due;
  logic [MapEntries-1:0] held_tags;
  int gap_positions;
  seq_t gap_first_expected;

  always_comb begin
    declare_from = ahead_or_equal(seq_diff(declared_end_q, expect_q)) ? declared_end_q : expect_q;
    declare_to = declare_from;
    ack_declares = ack_active && !point_queued &&
        seq_diff(ack_seq_q + 1'b1, expect_q) > seq_diff(declare_from, expect_q);
    ovf_declares = ovf_active &&
        seq_diff(ovf_seq_q - seq_t'(HoldWindow - 1), expect_q) > seq_diff(declare_from, expect_q);
    if (ack_declares) begin
      declare_to = ack_seq_q + 1'b1;
    end
    if (ovf_declares && seq_diff(ovf_seq_q - seq_t'(HoldWindow - 1), expect_q) > seq_diff(declare_to, expect_q)) begin
      declare_to = ovf_seq_q - seq_t'(HoldWindow - 1);
    end
    declare_due = seeded_q && (ack_declares || ovf_declares) && !seed_now && !realign_now && !flit_here;
  end

  always_comb begin
    held_tags = '0;
    for (int i = 0; i < HoldSlots; i++) begin
      if (slot_bound[i]) held_tags[slot_tag[i]] = 1'b1;
    end
    gap_positions = 0;
    gap_first_expected = declare_from;
    if (declare_due) begin
      for (seq_t position = declare_from; position != declare_to; position++) begin
        if (!held_tags[position[TagW-1:0]] || seq_diff(position, expect_q) >= seq_t'(MapEntries)) begin
          if (gap_positions == 0) gap_first_expected = position;
          gap_positions++;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      declared_end_q <= '0;
    end else if (flush || seed_now) begin
      declared_end_q <= flit_seq;
    end else if (realign_now) begin
      declared_end_q <= place_target;
    end else begin
      declared_end_q <= declare_due ? declare_to : declare_from;
    end
  end

  // Remember the last beat index, which a flush or reset may cut short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_last_idx_q <= 2'd3;
    end else if (flush) begin
      stream_last_idx_q <= 2'd3;
    end else if (rebuild_host_stream.valid) begin
      stream_last_idx_q <= rebuild_host_stream.kind == STREAM_GAP ? 2'd3 : rebuild_host_stream.idx;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slot ownership
  a_alloc_free :
  assert property (alloc |-> shadow_q[slot_number(spare_slot)] == SHADOW_FREE);
  a_write_arriving :
  assert property (beat_write && !beat_first |-> shadow_q[slot_number(
      beat_slot
  )] == SHADOW_ARRIVING);
  a_decide_arriving :
  assert property ((flit_stores || flit_frees) |-> shadow_q[slot_number(
      head_slot
  )] == SHADOW_ARRIVING);
  a_start_held :
  assert property (release_start |-> shadow_q[slot_number(release_start_slot)] == SHADOW_HELD);
  a_done_releasing :
  assert property (release_done |-> shadow_q[slot_number(release_slot_q)] == SHADOW_RELEASING);
  a_park_free_held :
  assert property (park_frees |-> shadow_q[slot_number(park_slot_q[0])] == SHADOW_HELD);
  a_unpark_held :
  assert property (bind_en && !flit_here |-> shadow_q[slot_number(bind_slot)] == SHADOW_HELD);
  a_slot_total :
  assert property (!flush |-> shadow_free + shadow_held + queued_slots + int'(release_active_q) ==
                   HoldSlots);
  a_held_count :
  assert property (!flush |-> int'(held_count) == shadow_held);
  a_spare_exists :
  assert property ($past(rst_n) && $past(shadow_free) > 1 |-> spare_valid);
  a_tags_unique :
  assert property (tags_unique);
  a_bound_owned :
  assert property (bound_owned);
  a_bind_new_position :
  assert property (bind_en && !seed_now |-> !decide_hit);

  // Sizing: a slot is always free at beat 0 and the queues never overflow. Busy slots stay within
  // the window, the flit being decided and one arrival, which leaves a slot free in every build.
  a_slot_at_beat0 :
  assert property (beat_first |-> spare_valid);
  a_busy_bound :
  assert property (HoldSlots - shadow_free <= HoldWindow + 2);
  c_busy_bound :
  cover property (HoldSlots - shadow_free == HoldWindow + 2);
  a_queue_room :
  assert property (beat_first && !flit_here |-> queue_count_q < 2'd2);
  a_queue_record :
  assert property (flit_here |-> queue_count_q != '0);
  a_park_room :
  assert property (park_push |-> park_count_q < ParkW'(ParkDepth));

  // Beats of one flit arrive in order on consecutive cycles
  a_beat_order :
  assert property ($past(
      rst_n
  ) && beat_here && crc_down_beat.idx != 2'd0 |-> $past(
      beat_here && !flush
  ) && $past(
      crc_down_beat.idx
  ) == crc_down_beat.idx - 2'd1);

  // E moves only by a seed, a placement, a scan step or a finished release, and a step never passes a bound slot
  a_expect_moves :
  assert property ($past(
      rst_n
  ) && seeded_q && !$past(
      flush
  ) && $past(
      seeded_q
  ) && expect_q != $past(
      expect_q
  ) |-> ($past(
      seed_now
  ) && expect_q == $past(
      flit_seq
  )) || ($past(
      realign_now
  ) && expect_q == $past(
      place_target
  )) || ($past(
      scan_jump
  ) && expect_q == $past(
      jump_target
  )) || ($past(
      scan_step && !scan_jump
  ) && expect_q == $past(
      expect_q
  ) + seq_t'($past(
      step_extra
  )) + 1'b1) || ($past(
      release_advance
  ) && expect_q == $past(
      expect_q
  ) + 1'b1));
  a_step_unbound :
  assert property (scan_step |-> !look_hit && !release_active_q);

  // A step of more than one position passes only positions behind P that no slot holds
  always_comb begin
    step_clear = 1'b1;
    for (int i = 0; i < HoldSlots; i++) begin
      if (slot_bound[i] && TagW'(slot_tag[i] - expect_q[TagW-1:0]) <= TagW'(step_extra)) begin
        step_clear = 1'b0;
      end
    end
  end

  a_step_behind_point :
  assert property (scan_step && !scan_jump && step_extra != '0 |->
                   seq_t'(step_extra) < seq_diff(point_q, expect_q) && step_clear);
  c_step_run :
  cover property (scan_step && !scan_jump && step_extra > StepW'(1));

  // A release reads the slot bound to E and ends by unbinding it
  a_start_bound :
  assert property (release_start |-> slot_bound[slot_index(
      release_start_slot
  )] && slot_tag[slot_index(
      release_start_slot
  )] == release_start_seq[TagW-1:0]);
  a_start_next :
  assert property (release_start && release_active_q |-> release_done &&
                   release_start_seq == expect_q + 1'b1);
  a_done_bound :
  assert property (release_advance |-> slot_bound[slot_index(
      release_slot_q
  )] && slot_tag[slot_index(
      release_slot_q
  )] == expect_q[TagW-1:0]);

  // Records come far enough apart to hold their fields until the decision
  a_record_spacing :
  assert property (record_here |-> !record_s1_q && !record_s2_q);

  // The decision sees the record placed against the current P, and the map agrees with the slots
  // ahead of P
  a_place_current :
  assert property (record_s2_q |-> flit_behind == !ahead_or_equal(
      seq_diff(flit_seq, point_q)
  ) && flit_late_zone == (seq_diff(
      flit_seq, point_q
  ) >= seq_t'(SeqSpace - LateSpan)) && flit_in_window == (seq_diff(
      flit_seq, point_q
  ) < seq_t'(HoldWindow)) && flit_in_map == (ahead_or_equal(
      seq_diff(flit_seq, expect_q)
  ) && seq_diff(
      flit_seq, expect_q
  ) < seq_t'(Reach + HoldWindow)));
  a_hit_current :
  assert property (record_s2_q && !flit_behind && (flit_in_map || flit_in_window) |->
                   point_look_set == decide_hit);

  // At every decision P is not behind E, and runs no further ahead than the tags allow
  a_point_reach :
  assert property (record_s2_q && seeded_q |-> ahead_or_equal(
      seq_diff(point_q, expect_q)
  ) && seq_diff(
      point_q, expect_q
  ) <= seq_t'(Reach + HoldSlots));

  // An acknowledgement from an unknown state never sets a gap target
  a_ack_ignored_unknown :
  assert property (track_ack.valid && track_ack.dir == Dir && !track_rebuild_known[Dir] &&
                   !ack_valid_q && !flush |=> !ack_valid_q);

  // The decision reads its own flit's arrival time from the banks
  a_record_ts :
  assert property ($past(rst_n, 2) && record_s2_q |-> record_ts == $past(track_flit.ts, 2));

  // A go-back NAK never retires before its own sequence
  a_nak_end :
  assert property (nak_valid_q |-> ahead_or_equal(
      seq_diff(nak_end_q, nak_seq_q)
  ) && (nak_goback_q || nak_end_q == nak_seq_q));

  // A flit that ends a NAK's cover is decided without it, unless a new NAK follows it
  a_cover_end :
  assert property ((surplus_copy || (nak_goback_q && replay_ahead)) && !flush ##1
                   !flush && !(track_ack.valid && track_ack.dir == Dir && track_ack.nak != NAK_NONE) |=>
                   flit_here && !nak_covers);

  // The history lookup sees the pending update
  a_late_bypass_flit :
  assert property ($past(
      rst_n
  ) && $past(
      !flush && flit_here
  ) |-> late_gapped_q[$past(
      late_look_index[0]
  )] == $past(
      late_gapped[0]
  ));
  a_late_bypass_park :
  assert property ($past(
      rst_n
  ) && $past(
      !flush && park_candidate
  ) |-> late_gapped_q[$past(
      late_look_index[1]
  )] == $past(
      late_gapped[1]
  ));

  // One stream item and one event per cycle, and stream order within a flit
  // Read a beat or show a marker only with the framer's ready, or when room must be made
  a_stream_needs_go :
  assert property (rebuild_host_stream.valid |-> $past(release_go));

  a_gap_alone :
  assert property (gap_emit |-> !release_active_q && !release_grant);
  a_event_alone :
  assert property (!(late_en && (declare || realign_event_q)));
  a_declare_alone :
  assert property (declare |-> !bind_en && !realign_event_q);
  a_stream_beat_order :
  assert property (rebuild_host_stream.valid && rebuild_host_stream.kind == STREAM_FLIT |->
                   rebuild_host_stream.idx == stream_last_idx_q + 2'd1);
  a_stream_gap_between :
  assert property (rebuild_host_stream.valid && rebuild_host_stream.kind == STREAM_GAP |->
                   stream_last_idx_q == 2'd3);
  a_event_code :
  assert property (rebuild_event.valid |-> rebuild_event.code inside
                   {EV_GAP_LOST, EV_GAP_OVERFLOW, EV_GAP_REALIGN, EV_LATE_REPLAY});

  // Each decision that declares positions issues one gap event two cycles after it, naming the
  // first declared position and the number declared, held flits left out. A realign issues one
  // event two cycles after it, and a late replay one cycle after its decision.
  a_declare_frontier :
  assert property (declare && !flush |-> declare_due);
  a_declare_one_reason :
  assert property (declare_due |-> !(ack_declares && ovf_declares));
  a_gap_event :
  assert property ($past(rst_n) && $past(declare_due && gap_positions != 0 && !flush) && !flush |->
                   rebuild_event.valid &&
                   rebuild_event.code == $past(ack_declares ? EV_GAP_LOST : EV_GAP_OVERFLOW) &&
                   rebuild_event.seq == $past(gap_first_expected) &&
                   int'(rebuild_event.count) == $past((gap_positions > CountLimit) ? CountLimit : gap_positions) &&
                   rebuild_event.ts == now - TsW'(2));
  a_gap_event_due :
  assert property (rebuild_event.valid && rebuild_event.code inside {EV_GAP_LOST, EV_GAP_OVERFLOW} |->
                   $past(declare_due && gap_positions != 0));
  a_realign_event :
  assert property ($past(rst_n, 2) && $past(realign_now && !flush, 2) && !$past(flush) && !flush |->
                   rebuild_event.valid && rebuild_event.code == EV_GAP_REALIGN &&
                   rebuild_event.seq == $past(realign_seq_q) && rebuild_event.count == 8'd1 &&
                   rebuild_event.ts == now - TsW'(2));
  a_realign_event_due :
  assert property (rebuild_event.valid && rebuild_event.code == EV_GAP_REALIGN |-> $past(realign_now, 2));
  a_late_event :
  assert property ($past(rst_n) && $past(late_en && !flush) && !flush |-> rebuild_event.valid &&
                   rebuild_event.code == EV_LATE_REPLAY && rebuild_event.seq == $past(late_seq));
  a_late_event_due :
  assert property (rebuild_event.valid && rebuild_event.code == EV_LATE_REPLAY |-> $past(late_en));

  // Order times never fall within the stream, start at the item's base time, and never fall below
  // a bound given in the same cycle or before. The bound never falls and passes the last item.
  a_ot_rises :
  assert property (rebuild_host_stream.valid && stream_seen_q |-> ot_at_least(rebuild_host_stream.ot, stream_ot_q));
  a_ot_base :
  assert property (rebuild_host_stream.valid && rebuild_host_stream.kind == STREAM_FLIT |->
                   ot_at_least(rebuild_host_stream.ot, beat_base));
  a_ot_above_bound :
  assert property (rebuild_host_stream.valid |-> ot_at_least(rebuild_host_stream.ot, TsW'(bound_most)));
  a_ot_width :
  assert property (rebuild_host_stream.ot[TsW-1:OrderW] == '0 && rebuild_frame_bound[TsW-1:OrderW] == '0);
  a_bound_rises :
  assert property ($past(
      rst_n
  ) && !$past(
      flush
  ) |-> ot_at_least(rebuild_frame_bound, $past(rebuild_frame_bound)));
  a_bound_passes_item :
  assert property ($past(
      rst_n
  ) && $past(
      rebuild_host_stream.valid
  ) && !$past(
      flush
  ) |-> ot_at_least(rebuild_frame_bound, $past(rebuild_host_stream.ot)));

  // Every flit is decided, and every routed ack arrives, early enough for the bound's lag
  a_decide_lag :
  assert property (record_s2_q |-> decide_lag <= TsW'(OrderLag - 7));
  a_ack_lag :
  assert property (track_ack.valid && track_ack.dir == Dir |-> ack_lag <= TsW'(OrderLag - 7));

  // The ack kept here is the scanner's own
  a_ack_follows_scan :
  assert property (ack_valid_q == scan_ack_valid_q);

  // Interesting cases
  // A lost gap never steps over a copy of E on its way to the decision
  a_copy_waits :
  assert property (scan_step && expect_queued && !flush |=> scan_reason_q != GAP_LOST);
  c_copy_waits :
  cover property (ack_valid_q && expect_queued && !release_active_q && !look_hit);

  c_bound_hold :
  cover property (now >= TsW'(OrderLag) && rebuild_frame_bound < now - TsW'(OrderLag));
  c_back_to_back :
  cover property (release_start && release_done);
  c_park :
  cover property (park_push);
  c_realign_releasing :
  cover property (realign_now && release_active_q);
  c_late :
  cover property (late_en);
  c_late_ahead :
  cover property (late_en && !flit_behind && flit_here);
  c_gap_held_inside :
  cover property (declare_due && gap_positions != 0 && gap_positions < int'(seq_diff(declare_to, declare_from)));
  c_declare_put_off :
  cover property (seeded_q && (ack_declares || ovf_declares) && flit_here && !seed_now && !realign_now);
  c_read_waits :
  cover property (release_active_q && !release_grant);
  c_orphan :
  cover property (release_done && release_orphan_q);
  c_jump :
  cover property (scan_jump);
  c_goback_range :
  cover property (nak_valid_q && nak_goback_q && nak_end_q != nak_seq_q);
  c_cover_end_selective :
  cover property (nak_covers && !nak_goback_q && surplus_copy);
  c_cover_end_goback_copy :
  cover property (nak_covers && nak_goback_q && surplus_copy);
  c_cover_end_goback_replay :
  cover property (nak_covers && nak_goback_q && replay_ahead);
  c_unknown_copy :
  cover property (record_s2_q && seeded_q && !$past(track_rebuild_known[Dir], 2));
  c_unknown_ack :
  cover property (track_ack.valid && track_ack.dir == Dir && !track_rebuild_known[Dir] && seeded_q);

  function automatic logic ahead_or_equal(input seq_t distance);
    return !distance[SeqW-1];
  endfunction

  function automatic int slot_index(input logic [SlotW-1:0] slot);
    return int'(slot[SlotW-1:3]) * HoldBanks + int'(slot[2:0]);
  endfunction

endmodule

bind blm_stream_rebuild blm_stream_rebuild_assert #(.Dir(Dir)) u_stream_rebuild_assert (.*);
