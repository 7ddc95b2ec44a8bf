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
    input  beat_t                      crc_down_beat,
    input  track_flit_t                track_flit,
    input  ack_t                       track_ack,
    input  logic          [NumDir-1:0] track_rebuild_known,
    input  seq_t          [NumDir-1:0] track_rebuild_highest,
    input  logic                       check_rebuild_pause,
    output stream_t                    rebuild_host_stream,
    output rebuild_stat_t              rebuild_regs_stat,
    output event_t                     rebuild_event
);

  // Sizes
  localparam int unsigned SlotGroups = HoldSlots / HoldBanks;
  localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1;
  localparam int unsigned SlotW = GroupW + 3;
  localparam int unsigned MapEntries = 2 ** $clog2(HoldWindow + 1);
  localparam int unsigned TagW = $clog2(MapEntries);
  localparam int unsigned LateSpan = (SeqSpace / 2 < 64) ? SeqSpace / 2 : 64;
  localparam int unsigned LateW = $clog2(LateSpan);
  localparam int unsigned ParkDepth = 2;
  localparam int unsigned ParkW = $clog2(ParkDepth + 1);
  localparam int unsigned HeldW = $clog2(HoldSlots + 1);
  localparam int unsigned DropW = HeldW + 1;
  localparam int unsigned RunW = SeqW + 1;
  localparam int unsigned CountW = 8;

  localparam seq_t WindowSize = seq_t'(HoldWindow);
  localparam seq_t WindowLast = seq_t'(HoldWindow - 1);
  localparam seq_t MapSize = seq_t'(MapEntries);
  localparam seq_t LateFirst = seq_t'(SeqSpace - LateSpan);
  localparam seq_t LateSize = seq_t'(LateSpan);

  if (MapEntries > SeqSpace / 2) begin : g_bad_map
    $error("blm_stream_rebuild: %0d tags do not fit half the sequence space", MapEntries);
  end

  typedef logic [SlotW-1:0] slot_id_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [LateW-1:0] late_index_t;

  typedef enum logic [3:0] {
    ACT_NONE,
    ACT_FREE,
    ACT_SEED,
    ACT_REALIGN,
    ACT_BIND,
    ACT_PARK,
    ACT_DUPLICATE,
    ACT_LATE,
    ACT_DROP
  } action_e;

  function automatic logic ahead_or_equal(input seq_t distance);
    return !distance[SeqW-1];
  endfunction

  // Delivery pointer
  logic                          seeded_q;
  seq_t                          expect_q;
  seq_t                          expect_d;
  logic                          expect_en;
  tag_t                          expect_tag;

  // Slot table
  logic                          spare_valid;
  slot_id_t                      spare_slot;
  logic          [HoldSlots-1:0] port_match;
  slot_id_t                      port_slot;
  tag_t                          port_tag;
  logic                          port_busy;
  logic                          park_candidate;
  logic                          park_turn;
  logic                          park_turn_q;
  logic          [HoldSlots-1:0] slot_bound;
  tag_t          [HoldSlots-1:0] slot_tag;
  logic          [    HeldW-1:0] held_count_q;
  logic          [    HeldW-1:0] held_count;
  logic                          held_add_q;
  logic          [          1:0] held_sub_q;

  // Flit record pipeline: s0 registers it, s1 looks it up, s2 decides
  logic                          record_here;
  logic                          record_s1_q;
  logic                          record_s2_q;
  seq_t                          record_seq_q;
  seq_class_e                    record_class_q;
  logic                          record_seed_q;
  logic                          record_known_q;
  logic                          record_corrected_q;
  logic                          record_hit;
  logic                          record_hit_q;
  logic                          record_ahead_ovf_q;
  logic                          advance_s1_q;
  seq_t                          record_distance;
  logic          [          3:0] stay_flags;
  logic          [          3:0] step_flags;
  logic          [          3:0] stay_flags_q;
  logic          [          3:0] step_flags_q;
  logic          [          3:0] place_flags;
  ts_t                           record_ts;

  // Arrival
  logic                          beat_here;
  logic                          beat_first;
  logic                          beat_write;
  slot_id_t                      beat_slot;
  logic                          alloc;
  logic                          write_ok_q;
  slot_id_t                      write_slot_q;
  logic          [          1:0] queue_count_q;
  slot_id_t      [          1:0] queue_slot_q;
  logic          [          1:0] queue_has_slot_q;
  logic                          head_has_slot;
  slot_id_t                      head_slot;

  // Decision
  logic                          flit_here;
  seq_t                          flit_seq;
  logic                          flit_payload;
  logic                          flit_corrected;
  logic                          flit_behind;
  logic                          flit_late_zone;
  logic                          flit_in_map;
  logic                          flit_in_window;
  logic                          flit_late_hit;
  logic                          flit_ahead_ovf;
  logic          [    LateW-1:0] late_index;
  logic          [          1:0] late_gapped;
  late_index_t   [          1:0] late_look_index;
  action_e                       decide;
  logic                          flit_stores;
  logic                          flit_frees;
  logic                          flit_drops;
  logic                          flit_beyond;
  logic                          slots_spare;
  logic                          seed_now;
  logic                          realign_now;
  tag_t                          find_tag;
  logic                          find_hit;

  // Park queue
  logic          [    ParkW-1:0] park_count_q;
  seq_t          [ParkDepth-1:0] park_seq_q;
  slot_id_t      [ParkDepth-1:0] park_slot_q;
  seq_t                          park_distance;
  logic                          park_late_hit;
  action_e                       unpark;
  logic                          park_push;
  logic                          park_pop;
  logic                          park_frees;

  // Bind and late replay
  logic                          bind_en;
  slot_id_t                      bind_slot;
  logic                          late_en;
  logic                          flit_late;
  seq_t                          late_seq;
  ts_t                           late_ts;

  // Acknowledgement, NAK and overflow
  logic                          ack_here;
  seq_t                          ack_seq;
  seq_t                          nak_first;
  seq_t                          nak_end_q;
  logic          [    DropW-1:0] drop_add_q;
  logic                          ack_valid_q;
  seq_t                          ack_seq_q;
  seq_t                          ack_distance;
  logic                          ack_active;
  logic                          nak_valid_q;
  logic                          nak_goback_q;
  seq_t                          nak_seq_q;
  seq_t                          nak_distance;
  logic                          nak_covers;
  logic                          ovf_valid_q;
  seq_t                          ovf_seq_q;
  seq_t                          ovf_distance;
  logic                          ovf_active;
  logic                          ovf_update;

  // Gap scanner
  logic                          look_hit;
  logic                          park_blocks;
  gap_reason_e                   step_reason;
  logic                          scan_ready;
  logic                          scan_step;
  logic                          scan_jump;
  seq_t                          jump_target;
  logic                          jump_far;
  logic                          scan_active_q;
  seq_t                          scan_start_q;
  gap_reason_e                   scan_reason_q;
  seq_t                          run_length;
  logic                          run_full;
  logic                          run_end;
  logic                          emit_ok;
  logic                          emit_run;
  logic                          emit_realign;
  logic                          gap_emit;
  logic                          realign_pending_q;
  seq_t                          realign_seq_q;

  // Late replay history
  logic          [ LateSpan-1:0] late_gapped_q;
  logic          [ LateSpan-1:0] late_gapped_d;
  logic                          late_fill_q;
  logic                          late_mark_q;
  logic          [    LateW-1:0] late_mark_index_q;
  logic                          late_mark_gap_q;
  logic                          late_clear_q;
  logic          [    LateW-1:0] late_clear_index_q;
  logic                          late_wipe_q;

  // Release
  logic                          release_active_q;
  slot_id_t                      release_slot_q;
  beat_idx_t                     release_idx_q;
  seq_t                          release_seq_q;
  logic                          release_corrected_q;
  logic                          release_orphan_q;
  tag_t                          look_tag;
  logic                          look_valid_q;
  slot_id_t                      look_slot_q;
  logic                          look_stale_q;
  tag_t                          look_next_tag_q;
  logic                          look_corrected;
  logic                          release_paused;
  logic                          release_start_ok;
  logic                          release_read;
  slot_id_t                      release_read_slot;
  beat_idx_t                     release_read_idx;
  logic                          release_grant;
  logic                          release_start;
  logic                          release_done;
  logic                          release_advance;
  beat_data_t                    banks_data;

  // Outputs
  logic                          out_valid_q;
  stream_kind_e                  out_kind_q;
  beat_idx_t                     out_idx_q;
  seq_t                          out_seq_q;
  logic          [     RunW-1:0] out_count_q;
  gap_reason_e                   out_reason_q;
  logic                          out_corrected_q;
  logic                          gap_shown;
  logic          [   CountW-1:0] gap_count;
  ts_t                           stream_ts;
  logic          [    DropW-1:0] drop_owed_q;
  logic          [    DropW-1:0] drop_total;
  rebuild_stat_t                 stat_d;
  rebuild_stat_t                 stat_q;

  assign expect_tag = expect_q[TagW-1:0];

  //--------------------------------------------------------------------------------------------
  // Arrival
  //--------------------------------------------------------------------------------------------

  // Write beats into the slot taken at beat 0
  assign beat_here = crc_down_beat.valid && (crc_down_beat.dir == Dir);
  assign beat_first = beat_here && (crc_down_beat.idx == 2'd0);
  assign beat_slot = beat_first ? spare_slot : write_slot_q;
  assign beat_write = beat_here && (beat_first ? spare_valid : write_ok_q);
  assign alloc = beat_first && spare_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ok_q <= 1'b0;
    end else if (flush) begin
      write_ok_q <= 1'b0;
    end else if (beat_here) begin
      write_ok_q <= beat_first ? spare_valid : (write_ok_q && crc_down_beat.idx != 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      write_slot_q <= spare_slot;
    end
  end

  // Queue slots until their record arrives
  assign head_has_slot = (queue_count_q != '0) && queue_has_slot_q[0];
  assign head_slot = queue_slot_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_slot_q <= '0;
      queue_has_slot_q <= '0;
    end else if (flush) begin
      queue_count_q <= '0;
      queue_has_slot_q <= '0;
    end else begin
      unique case ({
        beat_first, flit_here
      })
        2'b10: begin
          queue_count_q <= queue_count_q + 1'b1;
          queue_slot_q[queue_count_q[0]] <= spare_slot;
          queue_has_slot_q[queue_count_q[0]] <= spare_valid;
        end
        2'b01: begin
          queue_count_q <= (queue_count_q != '0) ? queue_count_q - 1'b1 : '0;
          queue_slot_q[0] <= queue_slot_q[1];
          queue_has_slot_q[0] <= queue_has_slot_q[1];
        end
        2'b11: begin
          queue_slot_q[0] <= (queue_count_q == 2'd1) ? spare_slot : queue_slot_q[1];
          queue_has_slot_q[0] <= (queue_count_q == 2'd1) ? spare_valid : queue_has_slot_q[1];
          queue_slot_q[1] <= spare_slot;
          queue_has_slot_q[1] <= spare_valid;
        end
        default: begin
        end
      endcase
    end
  end

  //--------------------------------------------------------------------------------------------
  // Flit record pipeline
  //--------------------------------------------------------------------------------------------

  // Register the record. Records of one direction come at least four cycles apart, so the fields
  // hold still until the decision two cycles later.
  assign record_here = track_flit.valid && (track_flit.dir == Dir);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_s1_q <= 1'b0;
      record_s2_q <= 1'b0;
    end else if (flush) begin
      record_s1_q <= 1'b0;
      record_s2_q <= 1'b0;
    end else begin
      record_s1_q <= record_here;
      record_s2_q <= record_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (record_here) begin
      record_seq_q <= track_flit.hdr.seq[SeqW-1:0];
      record_class_q <= track_flit.seq_class;
      record_seed_q <= track_flit.seed;
      record_known_q <= track_rebuild_known[Dir];
      record_corrected_q <= track_flit.status == FLIT_CORRECTED;
    end
  end

  // Place the record against E and against E+1, because a release may advance E before the
  // decision. Nothing else moves E while a record holds the port.
  function automatic logic [3:0] place_of(input seq_t distance);
    return {
      !ahead_or_equal(distance), distance >= LateFirst, distance < MapSize, distance < WindowSize
    };
  endfunction

  assign record_distance = seq_diff(record_seq_q, expect_q);
  assign stay_flags = place_of(record_distance);
  assign step_flags = place_of(record_distance - 1'b1);

  // Drop a hit on the slot that a release frees in this cycle. A record one map span ahead of E
  // shares its tag, and E+1 would place it inside the map at the decision.
  assign record_hit = find_hit && !(release_advance && record_distance[TagW-1:0] == '0);

  always_ff @(posedge clk) begin
    if (record_s1_q) begin
      stay_flags_q <= stay_flags;
      step_flags_q <= step_flags;
      advance_s1_q <= release_advance;
      record_hit_q <= record_hit;
      record_ahead_ovf_q <= seq_diff(
          record_seq_q, ovf_seq_q
      ) != '0 && ahead_or_equal(
          seq_diff(record_seq_q, ovf_seq_q)
      );
    end
  end

  //--------------------------------------------------------------------------------------------
  // Decision at the flit record
  //--------------------------------------------------------------------------------------------

  assign flit_here = record_s2_q;
  assign flit_seq = record_seq_q;
  assign flit_payload = (record_class_q == SEQ_NEW) || (record_class_q == SEQ_REPEAT);
  assign flit_corrected = record_corrected_q;
  assign place_flags = advance_s1_q ? step_flags_q : stay_flags_q;
  assign flit_behind = place_flags[3];
  assign flit_late_zone = place_flags[2];
  assign flit_in_map = place_flags[1];
  assign flit_in_window = place_flags[0];
  assign flit_ahead_ovf = record_ahead_ovf_q;
  assign late_index = late_seq[LateW-1:0];
  // Look up the flit and the park head apart, so neither index waits for the choice between
  // them. Each lookup sees the update still pending from last cycle.
  assign late_look_index[0] = flit_seq[LateW-1:0];
  assign late_look_index[1] = park_seq_q[0][LateW-1:0];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      late_gapped[i] = late_gapped_q[late_look_index[i]];
      if (late_fill_q) begin
        late_gapped[i] = 1'b1;
      end else if (late_mark_q && late_mark_index_q == late_look_index[i]) begin
        late_gapped[i] = late_mark_gap_q;
      end
      if (late_clear_q && late_clear_index_q == late_look_index[i]) begin
        late_gapped[i] = 1'b0;
      end
      if (late_wipe_q) begin
        late_gapped[i] = 1'b0;
      end
    end
  end

  assign flit_late_hit = flit_late_zone && late_gapped[0];

  // Look the flit or the first parked flit up among the bound slots. A parked flit takes the port
  // every other cycle, and the release learns nothing about E in a cycle it lends the port.
  assign park_turn = !record_s1_q && !flit_here && (park_count_q != '0) && park_turn_q;
  assign park_candidate = park_turn && !gap_shown && (!ahead_or_equal(
      park_distance
  ) || park_distance < MapSize);
  assign port_busy = record_s1_q || flit_here || park_turn;
  assign find_tag = (record_s1_q || flit_here) ? flit_seq[TagW-1:0] : park_seq_q[0][TagW-1:0];
  assign port_tag = port_busy ? find_tag : look_tag;

  assign find_hit = |port_match;

  // Check for a NAK covering E
  assign nak_distance = seq_diff(expect_q, nak_seq_q);
  assign nak_covers = nak_valid_q && (nak_goback_q ? ahead_or_equal(
      nak_distance
  ) : (nak_distance == '0));

  // A flit beyond the window may only take a slot while the next beat 0 still finds one free
  assign slots_spare = (held_count + HeldW'(release_active_q)) <= HeldW'(HoldSlots - 3);

  // Sort the flit. While the state is unknown only a fresh copy may seed, so older copies are
  // dropped as duplicates.
  always_comb begin
    decide = ACT_NONE;
    if (flit_here) begin
      if (!flit_payload) begin
        decide = ACT_FREE;
      end else if (record_seed_q) begin
        decide = seeded_q ? ACT_REALIGN : ACT_SEED;
      end else if (!seeded_q || !record_known_q) begin
        decide = ACT_DUPLICATE;
      end else if (flit_behind) begin
        decide = flit_late_hit ? ACT_LATE : ACT_DUPLICATE;
      end else if (flit_in_map && record_hit_q) begin
        decide = ACT_DUPLICATE;
      end else if (flit_in_window) begin
        decide = ACT_BIND;
      end else if (nak_covers || !slots_spare) begin
        decide = ACT_DROP;
      end else if (flit_in_map) begin
        decide = ACT_BIND;
      end else if (park_count_q != ParkW'(ParkDepth)) begin
        decide = ACT_PARK;
      end else begin
        decide = ACT_DROP;
      end
    end
  end

  assign flit_stores = head_has_slot && (decide inside {ACT_SEED, ACT_REALIGN, ACT_BIND, ACT_PARK});
  assign flit_frees = head_has_slot && (decide inside {ACT_FREE, ACT_DUPLICATE, ACT_LATE, ACT_DROP});
  assign flit_drops = (decide == ACT_DROP) ||
      (!head_has_slot && (decide inside {ACT_SEED, ACT_REALIGN, ACT_BIND, ACT_PARK}));
  assign flit_beyond = !flit_in_window;
  // Take the seed straight from the record flops, because it gates the release start and the
  // bank grant in the same cycle.
  assign seed_now = flit_here && flit_payload && record_seed_q;
  assign realign_now = seed_now && seeded_q;

  // Raise the overflow target
  assign ovf_distance = seq_diff(ovf_seq_q, expect_q);
  assign ovf_active = ovf_valid_q && ahead_or_equal(ovf_distance) && (ovf_distance >= WindowSize);
  assign ovf_update = head_has_slot && (decide inside {ACT_BIND, ACT_PARK}) && flit_beyond &&
      (!ovf_active || flit_ahead_ovf);

  // Bind the head of the park queue once E has come within reach of the tags. A gap marker on the
  // stream holds the unpark for a cycle, so its event never meets a late replay.
  assign park_distance = seq_diff(park_seq_q[0], expect_q);
  assign park_late_hit = (park_distance >= LateFirst) && late_gapped[1];

  always_comb begin
    unpark = ACT_NONE;
    if (park_candidate) begin
      if (!ahead_or_equal(park_distance)) begin
        unpark = park_late_hit ? ACT_LATE : ACT_DUPLICATE;
      end else begin
        unpark = find_hit ? ACT_DUPLICATE : ACT_BIND;
      end
    end
  end

  assign park_push = head_has_slot && (decide == ACT_PARK);
  assign park_pop = unpark != ACT_NONE;
  assign park_frees = unpark inside {ACT_DUPLICATE, ACT_LATE};

  // Merge binds and late replays
  assign bind_en = (flit_stores && decide != ACT_PARK) || (unpark == ACT_BIND);
  assign bind_slot = flit_here ? head_slot : park_slot_q[0];
  assign flit_late = decide == ACT_LATE;
  assign late_en = flit_late || (unpark == ACT_LATE);
  assign late_seq = flit_here ? flit_seq : park_seq_q[0];
  assign late_ts = flit_here ? record_ts : now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_turn_q <= 1'b0;
    end else begin
      park_turn_q <= !park_turn_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_count_q <= '0;
    end else if (flush || realign_now) begin
      park_count_q <= '0;
    end else if (park_push) begin
      park_count_q <= park_count_q + 1'b1;
    end else if (park_pop) begin
      park_count_q <= park_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (park_push) begin
      park_seq_q[park_count_q]  <= flit_seq;
      park_slot_q[park_count_q] <= head_slot;
    end else if (park_pop) begin
      for (int i = 0; i + 1 < ParkDepth; i++) begin
        park_seq_q[i]  <= park_seq_q[i+1];
        park_slot_q[i] <= park_slot_q[i+1];
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Acknowledgements and NAKs of the far end
  //--------------------------------------------------------------------------------------------

  // Ignore an acknowledgement whose flit arrived while the sequence state was unknown, so a long
  // outage declares no lost gaps
  assign ack_here = track_ack.valid && (track_ack.dir == Dir) && track_rebuild_known[Dir];
  assign ack_seq = track_ack.ack;
  assign ack_distance = seq_diff(ack_seq_q, expect_q);
  assign ack_active = ack_valid_q && ahead_or_equal(ack_distance);

  // Track the far end's ack
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_seq_q   <= '0;
    end else if (flush || seed_now) begin
      ack_valid_q <= 1'b0;
    end else if (ack_here && seeded_q && ahead_or_equal(
            seq_diff(ack_seq, expect_q)
        ) && (!ack_active || ahead_or_equal(
            seq_diff(ack_seq, ack_seq_q)
        ))) begin
      ack_valid_q <= 1'b1;
      ack_seq_q   <= ack_seq;
    end else if (!ack_active) begin
      ack_valid_q <= 1'b0;
    end
  end

  // Track the pending NAK. A selective NAK for N retires once the ack reaches N. A go-back NAK
  // retires once the ack reaches the highest sequence seen when it arrived, because everything the
  // far receiver dropped beyond N comes again. A go-back NAK that finds nothing seen beyond N
  // retires at N like a selective one.
  assign nak_first = ack_seq + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_valid_q  <= 1'b0;
      nak_goback_q <= 1'b0;
      nak_seq_q    <= '0;
      nak_end_q    <= '0;
    end else if (flush || realign_now) begin
      nak_valid_q <= 1'b0;
    end else if (ack_here && track_ack.nak inside {NAK_SELECTIVE, NAK_GOBACK}) begin
      nak_valid_q <= 1'b1;
      nak_goback_q <= track_ack.nak == NAK_GOBACK;
      nak_seq_q <= nak_first;
      nak_end_q <= (track_ack.nak == NAK_GOBACK && ahead_or_equal(
          seq_diff(track_rebuild_highest[Dir], nak_first)
      )) ? track_rebuild_highest[Dir] : nak_first;
    end else if (ack_here && ahead_or_equal(seq_diff(ack_seq, nak_end_q))) begin
      nak_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_valid_q <= 1'b0;
      ovf_seq_q   <= '0;
    end else if (flush || seed_now) begin
      ovf_valid_q <= 1'b0;
    end else if (ovf_update) begin
      ovf_valid_q <= 1'b1;
      ovf_seq_q   <= flit_seq;
    end else if (!ovf_active) begin
      ovf_valid_q <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Gap scanner
  //--------------------------------------------------------------------------------------------

  // Step E over missing positions. A parked flit within reach of the tags holds the scan until it
  // is bound, so no run passes it.
  assign park_blocks = (park_count_q != '0) && (!ahead_or_equal(
      park_distance
  ) || park_distance < MapSize);
  assign step_reason = ack_active ? GAP_LOST : GAP_OVERFLOW;
  assign scan_ready = seeded_q && !release_active_q && !realign_pending_q && !look_hit &&
      (ack_active || ovf_active) && !park_blocks;
  assign run_length = seq_diff(realign_pending_q ? realign_seq_q : expect_q, scan_start_q);
  assign run_full = scan_active_q && run_length[SeqW-1];
  assign scan_step = scan_ready && !port_busy &&
      (!scan_active_q || (scan_reason_q == step_reason && !run_full));

  // Jump over an empty window
  assign jump_target = ack_active ? ack_seq_q + 1'b1 : ovf_seq_q - WindowLast;
  assign jump_far = ack_active ? (ack_distance >= LateSize - 1'b1) :
      (ovf_distance >= LateSize + WindowLast);
  assign scan_jump = scan_step && (slot_bound == '0) && (park_count_q == '0) && jump_far;

  // End the run and show its marker. The marker waits while a decision is due next cycle, because
  // its event would meet a late replay.
  assign run_end = scan_active_q && !scan_step && !port_busy &&
      (!scan_ready || scan_reason_q != step_reason || run_full);
  assign emit_ok = !record_s1_q;
  assign emit_run = run_end && emit_ok;
  assign emit_realign = realign_pending_q && !scan_active_q && !release_active_q && emit_ok;
  assign gap_emit = emit_run || emit_realign;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_start_q  <= '0;
      scan_reason_q <= GAP_NONE;
    end else if (flush) begin
      scan_active_q <= 1'b0;
    end else if (scan_step) begin
      scan_active_q <= 1'b1;
      scan_reason_q <= step_reason;
      if (!scan_active_q) begin
        scan_start_q <= expect_q;
      end
    end else if (emit_run) begin
      scan_active_q <= 1'b0;
    end
  end

  // Remember a realign until its marker is out. A flit being released is still delivered, so the
  // marker then names the position after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_pending_q <= 1'b0;
      realign_seq_q <= '0;
    end else if (flush) begin
      realign_pending_q <= 1'b0;
    end else if (realign_now) begin
      realign_pending_q <= 1'b1;
      if (!realign_pending_q) begin
        realign_seq_q <= release_active_q ? expect_q + 1'b1 : expect_q;
      end
    end else if (emit_realign) begin
      realign_pending_q <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Release
  //--------------------------------------------------------------------------------------------

  // Look up the next position to release
  assign look_tag = (release_active_q && !release_orphan_q) ? look_next_tag_q : expect_tag;
  assign look_hit = !port_busy && find_hit;


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_slot_q  <= '0;
      look_stale_q <= 1'b0;
    end else if (flush) begin
      look_valid_q <= 1'b0;
      look_stale_q <= 1'b0;
    end else begin
      look_valid_q <= look_hit;
      look_slot_q  <= port_slot;
      look_stale_q <= port_busy || scan_step || seed_now;
    end
  end

  // Pause for the checker unless a flit waits
  assign release_paused = check_rebuild_pause && !ovf_active && (park_count_q == '0);
  assign release_start_ok = !release_active_q && look_valid_q && !look_stale_q && seeded_q &&
      !scan_active_q && !realign_pending_q && !seed_now && !release_paused;

  assign release_read = release_active_q || release_start_ok;
  assign release_read_slot = release_active_q ? release_slot_q : look_slot_q;
  assign release_read_idx = release_active_q ? release_idx_q : 2'd0;
  assign release_start = release_start_ok && release_grant;
  assign release_done = release_active_q && release_grant && (release_idx_q == 2'd3);
  assign release_advance = release_done && !release_orphan_q && !realign_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_active_q <= 1'b0;
      look_next_tag_q <= '0;
      release_slot_q <= '0;
      release_idx_q <= '0;
      release_seq_q <= '0;
      release_corrected_q <= 1'b0;
      release_orphan_q <= 1'b0;
    end else if (flush) begin
      release_active_q <= 1'b0;
      release_orphan_q <= 1'b0;
    end else if (release_start) begin
      release_active_q <= 1'b1;
      look_next_tag_q <= expect_tag + 1'b1;
      release_slot_q <= look_slot_q;
      release_idx_q <= 2'd1;
      release_seq_q <= expect_q;
      release_corrected_q <= look_corrected;
      release_orphan_q <= 1'b0;
    end else if (release_active_q) begin
      if (release_grant) begin
        release_idx_q <= release_idx_q + 1'b1;
        release_active_q <= release_idx_q != 2'd3;
      end
      if (realign_now) begin
        release_orphan_q <= 1'b1;
      end
    end
  end

  blm_hold_banks u_banks (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .rebuild_banks_write      (beat_write),
      .rebuild_banks_write_slot (beat_slot),
      .rebuild_banks_write_idx  (crc_down_beat.idx),
      .rebuild_banks_write_data (crc_down_beat.data),
      .rebuild_banks_meta       (record_here),
      .rebuild_banks_meta_ts    (track_flit.ts),
      .rebuild_banks_meta_status(track_flit.status),
      .rebuild_banks_read       (release_read),
      .rebuild_banks_read_slot  (release_read_slot),
      .rebuild_banks_read_idx   (release_read_idx),
      .banks_rebuild_grant      (release_grant),
      .banks_rebuild_data       (banks_data),
      .banks_rebuild_meta_ts    (record_ts)
  );

  //--------------------------------------------------------------------------------------------
  // State updates
  //--------------------------------------------------------------------------------------------

  // Move E
  always_comb begin
    expect_en = 1'b1;
    expect_d  = expect_q;
    if (seed_now) begin
      expect_d = flit_seq;
    end else if (scan_jump) begin
      expect_d = jump_target;
    end else if (scan_step || release_advance) begin
      expect_d = expect_q + 1'b1;
    end else begin
      expect_en = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded_q <= 1'b0;
      expect_q <= '0;
    end else if (flush) begin
      seeded_q <= 1'b0;
      expect_q <= '0;
    end else begin
      if (seed_now) begin
        seeded_q <= 1'b1;
      end
      if (expect_en) begin
        expect_q <= expect_d;
      end
    end
  end

  // Slot table
  blm_hold_slots u_slots (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .flush                       (flush),
      .rebuild_slots_take          (alloc),
      .rebuild_slots_decide_slot   (bind_slot),
      .rebuild_slots_hold          (flit_stores),
      .rebuild_slots_bind          (bind_en),
      .rebuild_slots_free          (flit_frees || park_frees),
      .rebuild_slots_corrected     (flit_corrected),
      .rebuild_slots_tag           (port_tag),
      .rebuild_slots_release_slot  (release_slot_q),
      .rebuild_slots_releasing     (release_active_q),
      .rebuild_slots_released      (release_done),
      .rebuild_slots_realign       (realign_now),
      .rebuild_slots_head_busy     (head_has_slot),
      .rebuild_slots_next_slot     (queue_slot_q[1]),
      .rebuild_slots_next_busy     (queue_count_q == 2'd2 && queue_has_slot_q[1]),
      .rebuild_slots_look_slot     (look_slot_q),
      .slots_rebuild_spare_valid   (spare_valid),
      .slots_rebuild_spare_slot    (spare_slot),
      .slots_rebuild_match         (port_match),
      .slots_rebuild_match_slot    (port_slot),
      .slots_rebuild_look_corrected(look_corrected),
      .slots_rebuild_bound         (slot_bound),
      .slots_rebuild_tags          (slot_tag)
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
  // applies the pending update, so the history reads exactly as if written at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_fill_q        <= 1'b0;
      late_mark_q        <= 1'b0;
      late_mark_index_q  <= '0;
      late_mark_gap_q    <= 1'b0;
      late_clear_q       <= 1'b0;
      late_clear_index_q <= '0;
      late_wipe_q        <= 1'b0;
    end else if (flush) begin
      late_fill_q  <= 1'b0;
      late_mark_q  <= 1'b0;
      late_clear_q <= 1'b0;
      late_wipe_q  <= 1'b0;
    end else begin
      late_fill_q        <= scan_jump;
      late_mark_q        <= !scan_jump && (scan_step || release_advance);
      late_mark_index_q  <= expect_q[LateW-1:0];
      late_mark_gap_q    <= scan_step;
      late_clear_q       <= late_en;
      late_clear_index_q <= late_index;
      late_wipe_q        <= seed_now;
    end
  end

  // Apply the pending update
  always_comb begin
    late_gapped_d = late_gapped_q;
    if (late_fill_q) begin
      late_gapped_d = '1;
    end else if (late_mark_q) begin
      late_gapped_d[late_mark_index_q] = late_mark_gap_q;
    end
    if (late_clear_q) begin
      late_gapped_d[late_clear_index_q] = 1'b0;
    end
    if (late_wipe_q) begin
      late_gapped_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_gapped_q <= '0;
    end else if (flush) begin
      late_gapped_q <= '0;
    end else begin
      late_gapped_q <= late_gapped_d;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Outputs
  //--------------------------------------------------------------------------------------------

  // Register stream control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_kind_q <= STREAM_FLIT;
      out_idx_q <= '0;
      out_seq_q <= '0;
      out_count_q <= '0;
      out_reason_q <= GAP_NONE;
      out_corrected_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= release_grant || gap_emit;
      if (release_grant) begin
        out_kind_q <= STREAM_FLIT;
        out_idx_q <= release_read_idx;
        out_seq_q <= release_active_q ? release_seq_q : expect_q;
        out_count_q <= '0;
        out_reason_q <= GAP_NONE;
        out_corrected_q <= release_active_q ? release_corrected_q : look_corrected;
      end else if (gap_emit) begin
        out_kind_q <= STREAM_GAP;
        out_idx_q <= '0;
        out_seq_q <= emit_run ? scan_start_q : realign_seq_q;
        out_count_q <= emit_run ? RunW'(run_length) : '0;
        out_reason_q <= emit_run ? scan_reason_q : GAP_REALIGN;
        out_corrected_q <= 1'b0;
      end
    end
  end

  assign gap_shown = out_valid_q && (out_kind_q == STREAM_GAP);

  // Pick the stream timestamp
  always_comb begin
    stream_ts = '0;
    if (gap_shown) begin
      stream_ts = now;
    end else if (out_valid_q && out_idx_q == 2'd3) begin
      for (int b = 0; b < TsW / 8; b++) begin
        stream_ts[TsW-1-8*b-:8] = banks_data[8*(CrcFirst-3*BeatBytes+b)+:8];
      end
    end
  end

  assign rebuild_host_stream = '{
          valid: out_valid_q,
          kind: out_kind_q,
          idx: out_idx_q,
          seq: out_seq_q,
          count: out_count_q,
          reason: out_reason_q,
          status: out_corrected_q ? FLIT_CORRECTED : FLIT_CLEAN,
          ts: stream_ts,
          data: banks_data
      };

  // Report markers and late replays
  if (RunW > CountW) begin : g_count_saturate
    assign gap_count = (out_count_q > RunW'({CountW{1'b1}})) ? '1 : CountW'(out_count_q);
  end else begin : g_count_fits
    assign gap_count = CountW'(out_count_q);
  end

  always_comb begin
    rebuild_event = '0;
    if (flush) begin
      rebuild_event = '0;
    end else if (gap_shown) begin
      rebuild_event.valid = 1'b1;
      rebuild_event.dir = Dir;
      rebuild_event.seq = out_seq_q;
      rebuild_event.count = (gap_count == '0) ? CountW'(1) : gap_count;
      rebuild_event.ts = now;
      unique case (out_reason_q)
        GAP_LOST: rebuild_event.code = EV_GAP_LOST;
        GAP_OVERFLOW: rebuild_event.code = EV_GAP_OVERFLOW;
        default: rebuild_event.code = EV_GAP_REALIGN;
      endcase
    end else if (late_en) begin
      rebuild_event.valid = 1'b1;
      rebuild_event.code = EV_LATE_REPLAY;
      rebuild_event.dir = Dir;
      rebuild_event.seq = late_seq;
      rebuild_event.count = CountW'(1);
      rebuild_event.ts = late_ts;
    end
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
    stat_d.duplicate = (decide == ACT_DUPLICATE) || (unpark == ACT_DUPLICATE);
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

  // The configuration port keeps every unit on one interface, and the rebuilder uses none of it.
  // Only this direction's known flag and highest sequence are read.
  logic unused_inputs;
  assign unused_inputs = ^{cfg, track_flit.signature, track_flit.hdr, track_ack.ts, track_rebuild_known, track_rebuild_highest};

endmodule
