// Stream rebuilder

module blm_stream_rebuild
  import blm_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  cfg_link_t                  cfg,
    input  ts_t                        now,
    input  ts_t                        now_before,
    input  beat_t                      crc_down_beat,
    input  track_flit_t                track_flit,
    input  ack_t                       track_ack,
    input  logic          [NumDir-1:0] track_rebuild_known,
    input  seq_t          [NumDir-1:0] track_rebuild_highest,
    input  logic          [NumDir-1:0] track_rebuild_place,
    input  logic          [NumDir-1:0] track_rebuild_far,
    input  logic          [       1:0] track_rebuild_extra,
    input  logic                       frame_rebuild_ready,
    output stream_t                    rebuild_host_stream,
    output rebuild_stat_t              rebuild_regs_stat,
    output event_t                     rebuild_event,
    output ts_t                        rebuild_frame_bound
);

  // Sizes
  localparam int unsigned SlotGroups = HoldSlots / HoldBanks;
  localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1;
  localparam int unsigned SlotW = GroupW + 3;
  localparam int unsigned MapEntries = RebuildTags;
  localparam int unsigned TagW = $clog2(MapEntries);
  localparam int unsigned LateSpan = (SeqSpace / 2 < 64) ? SeqSpace / 2 : 64;
  localparam int unsigned LateW = $clog2(LateSpan);
  localparam int unsigned Lookahead = RebuildTags - HoldSlots - HoldWindow - 2;
  localparam int unsigned StepW = $clog2(Lookahead + 1);
  localparam int unsigned ParkDepth = 2;
  localparam int unsigned ParkW = $clog2(ParkDepth + 1);
  localparam int unsigned HeldW = $clog2(HoldSlots + 1);
  localparam int unsigned DropW = HeldW + 1;
  localparam int unsigned CountW = 8;
  localparam int unsigned FloorHalfW = OrderW / 2;
  localparam logic [FloorHalfW-1:0] FloorLowBeforeWrap = {{(FloorHalfW - 1) {1'b1}}, 1'b0};

  if (MapEntries > SeqSpace / 2) begin : g_bad_map
    $error("blm_stream_rebuild: %0d tags do not fit half the sequence space", MapEntries);
  end
  if (Lookahead + 1 >= LateSpan) begin : g_bad_step
    $error("blm_stream_rebuild: a step of %0d positions does not fit the late history", Lookahead + 1);
  end

  typedef logic [SlotW-1:0] slot_id_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [LateW-1:0] late_index_t;

  logic beat_here;
  logic beat_first;
  logic beat_write;
  slot_id_t beat_slot;
  logic alloc;
  logic [1:0] queue_count_q;
  slot_id_t next_slot;
  logic [1:0] queue_has_slot_q;
  logic head_has_slot;
  slot_id_t head_slot;
  logic record_here;
  logic record_s1_q;
  logic record_s2_q;
  logic flit_here;
  seq_t flit_seq;
  logic surplus_copy;
  seq_t replay_distance;
  logic replay_ahead;
  logic flit_behind;
  logic flit_late_zone;
  logic flit_in_map;
  logic flit_in_window;
  logic flit_stores;
  logic flit_frees;
  logic flit_drops;
  logic seed_now;
  logic realign_now;
  seq_t place_target;
  logic expect_queued;
  logic point_queued;
  seq_t point_q;
  logic point_look_set;
  logic expect_claimed;
  logic point_capped;
  logic expect_overflow;
  logic overflow_ahead;
  logic [LateSpan-1:0] late_unclaimed;
  logic claim_en;
  logic ovf_update;
  logic port_busy;
  logic park_candidate;
  logic [ParkW-1:0] park_count_q;
  slot_id_t [ParkDepth-1:0] park_slot_q;
  logic park_push;
  logic park_frees;
  logic bind_en;
  slot_id_t bind_slot;
  logic late_en;
  logic late_behind;
  seq_t late_seq;
  ts_t late_ts;
  logic nak_covers;
  seq_t ovf_seq_q;
  logic ovf_active;
  logic scan_ack_valid_q;
  logic nak_valid_q;
  logic nak_goback_q;
  seq_t nak_seq_q;
  seq_t nak_end_q;
  logic scan_step;
  logic [StepW-1:0] scan_step_extra;
  logic [StepW-1:0] step_extra;
  logic [MapEntries-1:0] point_map;
  seq_t point_lead;
  seq_t to_lead;
  seq_t from_lag;
  seq_t ack_next;
  seq_t ovf_first;
  logic scan_jump;
  seq_t jump_target;
  logic scan_active_q;
  seq_t scan_start_q;
  gap_reason_e scan_reason_q;
  seq_t run_length;
  logic emit_run;
  logic gap_emit;
  logic realign_pending_q;
  seq_t realign_seq_q;
  tag_t look_tag;
  logic look_hit;
  logic release_waiting;
  logic release_active_q;
  slot_id_t release_slot_q;
  logic release_orphan_q;
  logic release_start;
  slot_id_t release_start_slot;
  seq_t release_start_seq;
  logic release_done;
  logic release_advance;
  logic release_grant;
  ts_t record_ts;
  logic spare_valid;
  slot_id_t spare_slot;
  logic [HoldSlots-1:0] port_match;
  slot_id_t port_slot;
  logic [HoldSlots-1:0] slot_bound;
  tag_t [HoldSlots-1:0] slot_tag;
  logic seeded_q;
  seq_t expect_q;
  // Give the decision pointer's distances a copy of E of their own, because E reaches nearly every
  // distance of the rebuilder and its load set the path to the gap event. The map still clears
  // the tag of E itself. The keep attribute stops synthesis from joining the equal copies again.
  (* keep *) seq_t expect_point_q;
  seq_t expect_d;
  logic expect_en;
  logic find_hit;
  logic [HeldW-1:0] held_count_q;
  logic [HeldW-1:0] held_count;
  logic [1:0] queued_slots;
  logic [HeldW-1:0] busy_count;
  seq_t held_span;
  logic hold_room_low;
  logic release_go;
  logic held_add_q;
  logic [1:0] held_sub_q;
  late_index_t late_index;
  logic [1:0] late_gapped;
  late_index_t [1:0] late_look_index;
  late_index_t late_read_index;
  logic late_read;
  logic [LateSpan-1:0] late_gapped_q;
  logic [LateSpan-1:0] late_gapped_d;
  logic late_mark_q;
  logic [LateW-1:0] late_mark_index_q;
  logic late_mark_gap_q;
  logic [StepW-1:0] late_pass_q;
  logic [LateW-1:0] late_read_offset;
  logic [LateW-1:0] late_pass_first;
  logic [LateW-1:0] late_pass_end;
  logic late_pass_wrap;
  logic [LateSpan-1:0] late_pass_mask;
  logic late_clear_q;
  logic [LateW-1:0] late_clear_index_q;
  logic late_wipe_q;
  logic [DropW-1:0] drop_owed_q;
  logic [DropW-1:0] drop_add_q;
  logic [DropW-1:0] drop_total;
  rebuild_stat_t stat_d;
  rebuild_stat_t stat_q;
  logic ack_taken;
  logic ack_active;
  logic ack_valid_q;
  seq_t ack_seq_q;
  order_t ack_base_q;
  order_t ovf_base_q;
  order_t realign_base_q;
  order_t gap_time;
  logic run_open_q;
  order_t release_ot;
  logic order_idle;
  logic order_floor_run;
  logic order_floor_carry_q;
  order_t order_floor_q;
  order_t bound_ahead;
  logic ot_above;
  logic floor_take;
  order_t bound_q;
  logic park_in_reach;
  logic duplicate;
  seq_t front_q;
  logic declare;
  logic declare_lost;
  logic gap_due;
  seq_t gap_first;
  logic [CountW-1:0] gap_count;
  logic realign_event_q;
  event_t event_d;
  event_t event_q;
  logic event_valid_q;

  // Arrival and slot queue
  blm_rebuild_arrival #(
      .Dir(Dir)
  ) u_arrival (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .flush                         (flush),
      .crc_down_beat                 (crc_down_beat),
      .rebuild_arrival_spare_valid   (spare_valid),
      .rebuild_arrival_spare_slot    (spare_slot),
      .rebuild_arrival_decided       (flit_here),
      .rebuild_arrival_expect        (expect_q),
      .rebuild_arrival_point         (point_q),
      .arrival_rebuild_beat_here     (beat_here),
      .arrival_rebuild_beat_first    (beat_first),
      .arrival_rebuild_write         (beat_write),
      .arrival_rebuild_write_slot    (beat_slot),
      .arrival_rebuild_take          (alloc),
      .arrival_rebuild_queue_count   (queue_count_q),
      .arrival_rebuild_next_slot     (next_slot),
      .arrival_rebuild_queue_has_slot(queue_has_slot_q),
      .arrival_rebuild_head_has_slot (head_has_slot),
      .arrival_rebuild_head_slot     (head_slot),
      .arrival_rebuild_expect_queued (expect_queued),
      .arrival_rebuild_point_queued  (point_queued)
  );

  // Decision and park queue
  blm_rebuild_decide #(
      .Dir(Dir)
  ) u_decide (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .flush                        (flush),
      .now                          (now),
      .track_flit                   (track_flit),
      .track_rebuild_known          (track_rebuild_known),
      .rebuild_decide_expect        (expect_q),
      .rebuild_decide_point         (point_q),
      .rebuild_decide_front         (front_q),
      .rebuild_decide_look_set      (point_look_set),
      .rebuild_decide_seeded        (seeded_q),
      .rebuild_decide_realign       (realign_now),
      .rebuild_decide_ovf_seq       (ovf_seq_q),
      .rebuild_decide_ovf_active    (ovf_active),
      .rebuild_decide_late_gapped   (late_gapped),
      .rebuild_decide_nak_covers    (nak_covers),
      .rebuild_decide_head_has_slot (head_has_slot),
      .rebuild_decide_head_slot     (head_slot),
      .rebuild_decide_declare       (declare),
      .rebuild_decide_record_ts     (record_ts),
      .decide_rebuild_record_here   (record_here),
      .decide_rebuild_record_s1     (record_s1_q),
      .decide_rebuild_record_s2     (record_s2_q),
      .decide_rebuild_flit_here     (flit_here),
      .decide_rebuild_flit_seq      (flit_seq),
      .decide_rebuild_flit_behind   (flit_behind),
      .decide_rebuild_flit_late_zone(flit_late_zone),
      .decide_rebuild_flit_in_map   (flit_in_map),
      .decide_rebuild_flit_in_window(flit_in_window),
      .decide_rebuild_stores        (flit_stores),
      .decide_rebuild_frees         (flit_frees),
      .decide_rebuild_drops         (flit_drops),
      .decide_rebuild_duplicate     (duplicate),
      .decide_rebuild_seed          (seed_now),
      .decide_rebuild_ovf_update    (ovf_update),
      .decide_rebuild_port_busy     (port_busy),
      .decide_rebuild_park_candidate(park_candidate),
      .decide_rebuild_park_in_reach (park_in_reach),
      .decide_rebuild_park_count    (park_count_q),
      .decide_rebuild_late_look     (late_look_index),
      .decide_rebuild_park_slot     (park_slot_q),
      .decide_rebuild_park_push     (park_push),
      .decide_rebuild_park_frees    (park_frees),
      .decide_rebuild_bind          (bind_en),
      .decide_rebuild_bind_slot     (bind_slot),
      .decide_rebuild_late          (late_en),
      .decide_rebuild_late_behind   (late_behind),
      .decide_rebuild_claim         (claim_en),
      .decide_rebuild_late_seq      (late_seq),
      .decide_rebuild_late_ts       (late_ts)
  );

  // Far end acknowledgements and gap scanner
  blm_rebuild_scan #(
      .Dir(Dir)
  ) u_scan (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .flush                       (flush),
      .track_ack                   (track_ack),
      .track_rebuild_known         (track_rebuild_known),
      .track_rebuild_highest       (track_rebuild_highest),
      .rebuild_scan_expect         (expect_q),
      .rebuild_scan_point          (point_q),
      .rebuild_scan_seeded         (seeded_q),
      .rebuild_scan_seed           (seed_now),
      .track_rebuild_place         (track_rebuild_place),
      .track_rebuild_far           (track_rebuild_far),
      .rebuild_scan_expect_queued  (expect_queued),
      .rebuild_scan_expect_overflow(expect_overflow),
      .rebuild_scan_overflow_ahead (overflow_ahead),
      .rebuild_scan_ovf_update     (ovf_update),
      .rebuild_scan_flit_seq       (flit_seq),
      .rebuild_scan_surplus_copy   (surplus_copy),
      .rebuild_scan_replay_ahead   (replay_ahead),
      .rebuild_scan_releasing      (release_active_q),
      .rebuild_scan_look_hit       (look_hit),
      .rebuild_scan_park_count     (park_count_q),
      .rebuild_scan_park_in_reach  (park_in_reach),
      .rebuild_scan_port_busy      (port_busy),
      .rebuild_scan_record_here    (record_here),
      .rebuild_scan_record_s1      (record_s1_q),
      .rebuild_scan_go             (release_go),
      .rebuild_scan_bound          (slot_bound),
      .rebuild_scan_map            (point_map),
      .rebuild_scan_point_lead     (point_lead),
      .rebuild_scan_to_lead        (to_lead),
      .rebuild_scan_from_lag       (from_lag),
      .scan_rebuild_nak_covers     (nak_covers),
      .scan_rebuild_ovf_seq        (ovf_seq_q),
      .scan_rebuild_ovf_first      (ovf_first),
      .scan_rebuild_ovf_active     (ovf_active),
      .scan_rebuild_ack_valid      (scan_ack_valid_q),
      .scan_rebuild_ack_seq        (ack_seq_q),
      .scan_rebuild_ack_next       (ack_next),
      .scan_rebuild_ack_active     (ack_active),
      .scan_rebuild_ack_take       (ack_taken),
      .scan_rebuild_nak_valid      (nak_valid_q),
      .scan_rebuild_nak_goback     (nak_goback_q),
      .scan_rebuild_nak_seq        (nak_seq_q),
      .scan_rebuild_nak_end        (nak_end_q),
      .scan_rebuild_step           (scan_step),
      .scan_rebuild_step_extra     (scan_step_extra),
      .scan_rebuild_jump           (scan_jump),
      .scan_rebuild_jump_target    (jump_target),
      .scan_rebuild_active         (scan_active_q),
      .scan_rebuild_start          (scan_start_q),
      .scan_rebuild_reason         (scan_reason_q),
      .scan_rebuild_run_length     (run_length),
      .scan_rebuild_emit_run       (emit_run),
      .scan_rebuild_emit           (gap_emit),
      .scan_rebuild_realign_pending(realign_pending_q),
      .scan_rebuild_realign_seq    (realign_seq_q),
      .scan_rebuild_realign        (realign_now),
      .scan_rebuild_place_target   (place_target)
  );

  // Decision pointer
  blm_rebuild_point u_point (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .flush                        (flush),
      .rebuild_point_expect_tag     (expect_q[TagW-1:0]),
      .rebuild_point_expect         (expect_point_q),
      .rebuild_point_seed           (seed_now),
      .rebuild_point_seed_seq       (flit_seq),
      .rebuild_point_realign        (realign_now),
      .rebuild_point_place_target   (place_target),
      .rebuild_point_ack_active     (ack_active),
      .rebuild_point_ack_next       (ack_next),
      .rebuild_point_ack_seq        (ack_seq_q),
      .rebuild_point_copy_queued    (point_queued),
      .rebuild_point_deciding       (flit_here),
      .rebuild_point_ovf_active     (ovf_active),
      .rebuild_point_ovf_first      (ovf_first),
      .rebuild_point_ovf_seq        (ovf_seq_q),
      .rebuild_point_bind           (bind_en),
      .rebuild_point_claim          (claim_en),
      .rebuild_point_look_tag       (late_seq[TagW-1:0]),
      .rebuild_point_pass           ((scan_step && !scan_jump) || release_advance),
      .rebuild_point_jump           (scan_jump),
      .point_rebuild_point          (point_q),
      .point_rebuild_front          (front_q),
      .point_rebuild_declare        (declare),
      .point_rebuild_declare_lost   (declare_lost),
      .point_rebuild_gap            (gap_due),
      .point_rebuild_gap_first      (gap_first),
      .point_rebuild_gap_count      (gap_count),
      .point_rebuild_look_set       (point_look_set),
      .point_rebuild_expect_claimed (expect_claimed),
      .point_rebuild_capped         (point_capped),
      .point_rebuild_expect_overflow(expect_overflow),
      .point_rebuild_overflow_ahead (overflow_ahead),
      .point_rebuild_unclaimed      (late_unclaimed),
      .point_rebuild_map            (point_map),
      .point_rebuild_lead           (point_lead),
      .point_rebuild_to_lead        (to_lead),
      .point_rebuild_from_lag       (from_lag)
  );

  assign step_extra = scan_step_extra;

  // Release without the framer's ready once three or fewer hold slots or window positions are
  // left, or while a flit beyond the window or a gap beyond the tags' reach waits, so the ready
  // never costs a flit. Busy slots are the held ones, those of flits before their decision and the
  // one being released.
  assign queued_slots = 2'(queue_count_q != '0 && queue_has_slot_q[0]) +
      2'(queue_count_q == 2'd2 && queue_has_slot_q[1]);
  assign busy_count = held_count + HeldW'(queued_slots) + HeldW'(release_active_q);
  assign held_span = track_rebuild_highest[Dir] - expect_q;
  assign hold_room_low = (busy_count >= HeldW'(HoldSlots - 3)) ||
      (!held_span[SeqW-1] && held_span >= seq_t'(HoldWindow - 3));
  assign release_go = frame_rebuild_ready || hold_room_low || ovf_active || point_capped ||
      (park_count_q != '0);

  // Release and stream output
  blm_rebuild_release u_release (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .flush                          (flush),
      .now                            (now),
      .crc_down_beat                  (crc_down_beat),
      .track_flit                     (track_flit),
      .rebuild_release_go             (release_go),
      .rebuild_release_port_busy      (port_busy),
      .rebuild_release_find_hit       (find_hit),
      .rebuild_release_port_slot      (port_slot),
      .rebuild_release_expect         (expect_q),
      .rebuild_release_seeded         (seeded_q),
      .rebuild_release_scan_active    (scan_active_q),
      .rebuild_release_realign_pending(realign_pending_q),
      .rebuild_release_seed           (seed_now),
      .rebuild_release_realign        (realign_now),
      .rebuild_release_scan_step      (scan_step),
      .rebuild_release_write          (beat_write),
      .rebuild_release_write_slot     (beat_slot),
      .rebuild_release_record_here    (record_here),
      .rebuild_release_gap_emit       (gap_emit),
      .rebuild_release_emit_run       (emit_run),
      .rebuild_release_run_start      (scan_start_q),
      .rebuild_release_run_length     (run_length),
      .rebuild_release_run_reason     (scan_reason_q),
      .rebuild_release_realign_seq    (realign_seq_q),
      .rebuild_release_gap_time       (gap_time),
      .rebuild_release_run_open       (run_open_q),
      .rebuild_release_floor_take     (floor_take),
      .rebuild_release_floor          (order_floor_q),
      .rebuild_release_expect_move    (expect_en),
      .rebuild_release_bind           (bind_en),
      .release_rebuild_look_tag       (look_tag),
      .release_rebuild_look_hit       (look_hit),
      .release_rebuild_waiting        (release_waiting),
      .release_rebuild_active         (release_active_q),
      .release_rebuild_slot           (release_slot_q),
      .release_rebuild_orphan         (release_orphan_q),
      .release_rebuild_start          (release_start),
      .release_rebuild_start_slot     (release_start_slot),
      .release_rebuild_start_seq      (release_start_seq),
      .release_rebuild_done           (release_done),
      .release_rebuild_advance        (release_advance),
      .release_rebuild_grant          (release_grant),
      .release_rebuild_record_ts      (record_ts),
      .rebuild_host_stream            (rebuild_host_stream),
      .release_rebuild_ot             (release_ot)
  );

  // Look up the release's position. The decision takes the port in its cycles, and the release
  // then learns nothing.
  assign find_hit = |port_match;

  // Look up the late history for the flit or for the first parked flit. The lookup sees the
  // update still pending from last cycle.
  assign late_index = late_seq[LateW-1:0];

  // The flit and the parked flit are never decided in one cycle, so one read serves both, as the
  // decision pointer's map does.
  assign late_read_index = flit_here ? late_look_index[0] : late_look_index[1];

  assign late_read_offset = late_read_index - late_mark_index_q;

  always_comb begin
    late_read = late_gapped_q[late_read_index];
    if (late_mark_q && late_read_offset != '0 && late_read_offset <= LateW'(late_pass_q)) begin
      late_read = 1'b1;
    end
    if (late_mark_q && late_mark_index_q == late_read_index) begin
      late_read = late_mark_gap_q;
    end
    if (late_clear_q && late_clear_index_q == late_read_index) begin
      late_read = 1'b0;
    end
    if (late_wipe_q) begin
      late_read = 1'b0;
    end
  end

  assign late_gapped = {2{late_read}};

  // Move E
  always_comb begin
    expect_en = 1'b1;
    expect_d  = expect_q;
    if (seed_now) begin
      expect_d = flit_seq;
    end else if (realign_now) begin
      expect_d = place_target;
    end else if (scan_jump) begin
      expect_d = jump_target;
    end else if (scan_step) begin
      expect_d = expect_q + seq_t'(step_extra) + 1'b1;
    end else if (release_advance) begin
      expect_d = expect_q + 1'b1;
    end else begin
      expect_en = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded_q <= 1'b0;
      expect_q <= '0;
      expect_point_q <= '0;
    end else if (flush) begin
      seeded_q <= 1'b0;
      expect_q <= '0;
      expect_point_q <= '0;
    end else begin
      if (seed_now) begin
        seeded_q <= 1'b1;
      end
      if (expect_en) begin
        expect_q <= expect_d;
        expect_point_q <= expect_d;
      end
    end
  end

  // Slot table
  blm_hold_slots u_slots (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .flush                     (flush),
      .rebuild_slots_take        (alloc),
      .rebuild_slots_decide_slot (bind_slot),
      .rebuild_slots_hold        (flit_stores),
      .rebuild_slots_bind        (bind_en),
      .rebuild_slots_free        (flit_frees || park_frees),
      .rebuild_slots_tag         (look_tag),
      .rebuild_slots_hold_tag    (flit_seq[TagW-1:0]),
      .rebuild_slots_release_slot(release_slot_q),
      .rebuild_slots_releasing   (release_active_q),
      .rebuild_slots_released    (release_done),
      .rebuild_slots_realign     (realign_now),
      .rebuild_slots_head_busy   (head_has_slot),
      .rebuild_slots_next_slot   (next_slot),
      .rebuild_slots_next_busy   (queue_count_q == 2'd2 && queue_has_slot_q[1]),
      .slots_rebuild_spare_valid (spare_valid),
      .slots_rebuild_spare_slot  (spare_slot),
      .slots_rebuild_match       (port_match),
      .slots_rebuild_match_slot  (port_slot),
      .slots_rebuild_bound       (slot_bound),
      .slots_rebuild_tags        (slot_tag)
  );

  // Count held slots, taking each cycle's changes a cycle late to keep them off the decision path
  assign held_count = held_count_q + HeldW'(held_add_q) - HeldW'(held_sub_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
      held_add_q   <= 1'b0;
      held_sub_q   <= '0;
    end else if (flush) begin
      held_count_q <= '0;
      held_add_q   <= 1'b0;
      held_sub_q   <= '0;
    end else begin
      held_count_q <= realign_now ? '0 : held_count;
      held_add_q   <= flit_stores;
      held_sub_q   <= 2'(release_start) + 2'(park_frees);
    end
  end

  // Record gapped positions behind E. Each cycle's update is registered and written into the
  // history a cycle later to keep the 64-way write off the decision path. The lookup above
  // applies the pending update, so the history reads exactly as if written at once. A gap whose
  // late replay came while it was still owed is recorded as passed, so only its first copy is late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_mark_q        <= 1'b0;
      late_mark_index_q  <= '0;
      late_mark_gap_q    <= 1'b0;
      late_pass_q        <= '0;
      late_clear_q       <= 1'b0;
      late_clear_index_q <= '0;
      late_wipe_q        <= 1'b0;
    end else if (flush) begin
      late_mark_q  <= 1'b0;
      late_pass_q  <= '0;
      late_clear_q <= 1'b0;
      late_wipe_q  <= 1'b0;
    end else begin
      late_mark_q        <= !scan_jump && (scan_step || release_advance);
      late_mark_index_q  <= expect_q[LateW-1:0];
      late_mark_gap_q    <= scan_step && !expect_claimed;
      late_pass_q        <= (scan_step && !scan_jump) ? step_extra : '0;
      late_clear_q       <= late_behind;
      late_clear_index_q <= late_index;
      late_wipe_q        <= seed_now || realign_now;
    end
  end

  // Mark the positions that a step passed after E as gapped, since none of them is bound or
  // claimed. The range is the difference of two thermometer codes, inverted when it wraps.
  assign late_pass_first = late_mark_index_q + 1'b1;
  assign {late_pass_wrap, late_pass_end} = {1'b0, late_pass_first} + (LateW + 1)'(late_pass_q);

  always_comb begin
    for (int index = 0; index < LateSpan; index++) begin
      late_pass_mask[index] = ((index < int'(late_pass_first)) != (index < int'(late_pass_end))) ^
          late_pass_wrap;
    end
  end

  // Apply the pending update
  always_comb begin
    late_gapped_d = late_gapped_q;
    if (late_mark_q) begin
      late_gapped_d = late_gapped_d | late_pass_mask;
      late_gapped_d[late_mark_index_q] = late_mark_gap_q;
    end
    if (late_clear_q) begin
      late_gapped_d[late_clear_index_q] = 1'b0;
    end
    if (late_wipe_q) begin
      late_gapped_d = '0;
    end
  end

  // Fill the history at a jump of E in its own cycle, in which no decision reads it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_gapped_q <= '0;
    end else if (flush) begin
      late_gapped_q <= '0;
    end else if (scan_jump) begin
      late_gapped_q <= late_unclaimed;
    end else begin
      late_gapped_q <= late_gapped_d;
    end
  end

  // Stage a realign for its event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_event_q <= 1'b0;
    end else begin
      realign_event_q <= realign_now && !flush;
    end
  end

  // Report gaps and late replays from a register, a cycle after the declaration or decision. A
  // declaration comes one cycle after its decision, so its event takes the previous cycle's time.
  // A late replay never meets a gap or realign event, because a declaration holds the unpark and
  // flit decisions lie at least four cycles apart.
  always_comb begin
    event_d.valid = realign_event_q || gap_due || late_en;
    event_d.dir   = Dir;
    if (realign_event_q) begin
      event_d.code = EV_GAP_REALIGN;
      event_d.seq = realign_seq_q;
      event_d.count = CountW'(1);
      event_d.ts = now_before;
    end else if (gap_due) begin
      event_d.code = declare_lost ? EV_GAP_LOST : EV_GAP_OVERFLOW;
      event_d.seq = gap_first;
      event_d.count = gap_count;
      event_d.ts = now_before;
    end else begin
      event_d.code = EV_LATE_REPLAY;
      event_d.seq = late_seq;
      event_d.count = CountW'(1);
      event_d.ts = late_ts;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= event_d.valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (event_d.valid) begin
      event_q <= event_d;
    end
  end

  always_comb begin
    rebuild_event = event_q;
    rebuild_event.valid = event_valid_q && !flush;
  end

  // Count window drops one a cycle, with held flits discarded at a realign among them
  assign drop_total = drop_owed_q + drop_add_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_add_q  <= '0;
      drop_owed_q <= '0;
    end else if (flush) begin
      drop_add_q  <= '0;
      drop_owed_q <= '0;
    end else begin
      drop_add_q <= DropW'(flit_drops) + (realign_now ? DropW'(held_count) : '0);
      if (drop_total != '0) begin
        drop_owed_q <= drop_total - 1'b1;
      end
    end
  end

  always_comb begin
    stat_d = '0;
    stat_d.delivered = release_done;
    stat_d.duplicate = duplicate;
    stat_d.window_drop = drop_total != '0;
    stat_d.gap = gap_emit;
    stat_d.late_replay = late_en;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else if (flush) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat_d;
    end
  end

  assign rebuild_regs_stat = stat_q;

  // Flag the flits that end a NAK's cover. A new first copy shows how many bad flits since the
  // highest were not new, one for the replay of a selective NAK and two for a go-back train.
  assign surplus_copy = track_flit.valid && (track_flit.dir == Dir) &&
      (track_flit.seq_class == SEQ_NEW) && !track_flit.hdr.replay &&
      (nak_goback_q ? track_rebuild_extra[1] : track_rebuild_extra[0]);
  assign replay_distance = seq_diff(track_flit.hdr.seq[SeqW-1:0], nak_seq_q);
  assign replay_ahead = track_flit.valid && (track_flit.dir == Dir) &&
      (track_flit.seq_class inside {SEQ_NEW, SEQ_REPEAT}) && track_flit.hdr.replay && seeded_q &&
      (replay_distance != '0) && !replay_distance[SeqW-1];

  // Follow the far end's ack in the scanner, and keep the arrival time of the ack that first passed
  // E. Gaps that later acks add before E reaches it take that earlier time, which never orders a
  // gap after the transactions of a flit that acknowledges it.
  assign ack_valid_q = scan_ack_valid_q;

  logic ack_base_clk;

  blm_clock_gate u_ack_base_gate (
      .clk    (clk),
      .en     ((ack_taken && !ack_active) || !rst_n),
      .test_en(1'b0),
      .gclk   (ack_base_clk)
  );

  always_ff @(posedge ack_base_clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_base_q <= '0;
    end else begin
      ack_base_q <= track_ack.ts[OrderW-1:0];
    end
  end

  // Keep the times that decide overflow and realign markers, each from the first decision while
  // its target is pending. A run takes its time in the cycle after its first step, since nothing
  // else is shown before its marker and the marker is shown two cycles after that step at the
  // earliest.
  logic ovf_base_clk;
  logic realign_base_clk;

  blm_clock_gate u_ovf_base_gate (
      .clk    (clk),
      .en     ((ovf_update && !ovf_active) || !rst_n),
      .test_en(1'b0),
      .gclk   (ovf_base_clk)
  );

  blm_clock_gate u_realign_base_gate (
      .clk    (clk),
      .en     ((realign_now && !realign_pending_q) || !rst_n),
      .test_en(1'b0),
      .gclk   (realign_base_clk)
  );

  always_ff @(posedge ovf_base_clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_base_q <= '0;
    end else begin
      ovf_base_q <= record_ts[OrderW-1:0];
    end
  end

  always_ff @(posedge realign_base_clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_base_q <= '0;
    end else begin
      realign_base_q <= track_ack.ts[OrderW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q <= 1'b0;
    end else begin
      run_open_q <= scan_step && !scan_active_q && !flush;
    end
  end

  always_comb begin
    if (realign_pending_q) begin
      gap_time = realign_base_q;
    end else if (scan_reason_q == GAP_LOST) begin
      gap_time = ack_base_q;
    end else begin
      gap_time = ovf_base_q;
    end
  end

  // Bound the order time of every item still to come. With nothing releasable or pending, any
  // later item is decided from a flit that arrived at most OrderLag - 7 cycles ago, so the bound
  // follows now minus OrderLag. Otherwise it keeps its value until the stream passes it.
  assign order_idle = !release_waiting && !release_active_q && !scan_active_q && !realign_pending_q &&
      !ack_valid_q && !ovf_active && (park_count_q == '0);

  // The last order time follows the floor while the rebuilder is idle (see the release), so the
  // bound is the floor when the last order time falls below it and the rebuilder is idle, and
  // otherwise the last order time, which the bound never passes. Order times are 32 bits, compared
  // in modular order. The two compared here lie within a few hundred cycles of each other.
  assign bound_ahead = release_ot - order_floor_q;
  assign ot_above = !bound_ahead[OrderW-1] && (bound_ahead != '0);
  assign floor_take = order_idle && !ot_above;

  // Count now minus OrderLag in a counter of its own that starts once now reaches the lag. The upper
  // half steps on a carry flagged one cycle early, so no full-width adder sits in one cycle. The
  // count equals now minus OrderLag because now steps once every cycle from reset.
  assign order_floor_run = now >= TsW'(OrderLag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_floor_q <= '0;
      order_floor_carry_q <= 1'b0;
    end else if (order_floor_run) begin
      order_floor_q[FloorHalfW-1:0] <= order_floor_q[FloorHalfW-1:0] + FloorHalfW'(1);
      order_floor_carry_q <= order_floor_q[FloorHalfW-1:0] == FloorLowBeforeWrap;
      if (order_floor_carry_q) begin
        order_floor_q[OrderW-1:FloorHalfW] <= order_floor_q[OrderW-1:FloorHalfW] + (OrderW - FloorHalfW)'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
    end else if (flush) begin
      bound_q <= '0;
    end else begin
      bound_q <= floor_take ? order_floor_q : release_ot;
    end
  end

  // The protocol checker still reads the bound under the name of the mark it replaces
  assign rebuild_frame_bound = TsW'(bound_q);

  // The configuration port keeps every unit on one interface, and the rebuilder uses none of it
  logic unused_inputs;
  assign unused_inputs = ^cfg;

endmodule
