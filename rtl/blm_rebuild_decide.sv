// Hold buffer decision and park queue

module blm_rebuild_decide
  import blm_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0,
    localparam int unsigned SlotGroups = HoldSlots / HoldBanks,
    localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1,
    localparam int unsigned SlotW = GroupW + 3,
    localparam int unsigned MapEntries = RebuildTags,
    localparam int unsigned Reach = MapEntries - HoldSlots - HoldWindow,
    localparam int unsigned ParkDepth = 2,
    localparam int unsigned ParkW = $clog2(ParkDepth + 1),
    localparam int unsigned LateSpan = (SeqSpace / 2 < 64) ? SeqSpace / 2 : 64,
    localparam int unsigned LateW = $clog2(LateSpan)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input ts_t now,
    input track_flit_t track_flit,
    input logic [NumDir-1:0] track_rebuild_known,
    input seq_t rebuild_decide_expect,
    input seq_t rebuild_decide_point,
    input seq_t rebuild_decide_front,
    input logic rebuild_decide_look_set,
    input logic rebuild_decide_seeded,
    input logic rebuild_decide_realign,
    input seq_t rebuild_decide_ovf_seq,
    input logic rebuild_decide_ovf_active,
    input logic [1:0] rebuild_decide_late_gapped,
    input logic rebuild_decide_nak_covers,
    input logic rebuild_decide_head_has_slot,
    input logic [SlotW-1:0] rebuild_decide_head_slot,
    input logic rebuild_decide_declare,
    input ts_t rebuild_decide_record_ts,
    output logic decide_rebuild_record_here,
    output logic decide_rebuild_record_s1,
    output logic decide_rebuild_record_s2,
    output logic decide_rebuild_flit_here,
    output seq_t decide_rebuild_flit_seq,
    output logic decide_rebuild_flit_behind,
    output logic decide_rebuild_flit_late_zone,
    output logic decide_rebuild_flit_in_map,
    output logic decide_rebuild_flit_in_window,
    output logic decide_rebuild_stores,
    output logic decide_rebuild_frees,
    output logic decide_rebuild_drops,
    output logic decide_rebuild_duplicate,
    output logic decide_rebuild_seed,
    output logic decide_rebuild_ovf_update,
    output logic decide_rebuild_port_busy,
    output logic decide_rebuild_park_candidate,
    output logic decide_rebuild_park_in_reach,
    output logic [ParkW-1:0] decide_rebuild_park_count,
    output logic [1:0][LateW-1:0] decide_rebuild_late_look,
    output logic [ParkDepth-1:0][SlotW-1:0] decide_rebuild_park_slot,
    output logic decide_rebuild_park_push,
    output logic decide_rebuild_park_frees,
    output logic decide_rebuild_bind,
    output logic [SlotW-1:0] decide_rebuild_bind_slot,
    output logic decide_rebuild_late,
    output logic decide_rebuild_late_behind,
    output logic decide_rebuild_claim,
    output seq_t decide_rebuild_late_seq,
    output ts_t decide_rebuild_late_ts
);

  localparam seq_t WindowSize = seq_t'(HoldWindow);
  localparam seq_t ReachSize = seq_t'(Reach + HoldWindow);
  localparam seq_t LateFirst = seq_t'(SeqSpace - LateSpan);

  typedef logic [SlotW-1:0] slot_id_t;

  typedef enum logic [3:0] {
    ACT_NONE,
    ACT_FREE,
    ACT_SEED,
    ACT_BIND,
    ACT_PARK,
    ACT_DUPLICATE,
    ACT_LATE,
    ACT_DROP
  } action_e;

  function automatic logic ahead_or_equal(input seq_t distance);
    return !distance[SeqW-1];
  endfunction

  logic park_candidate;
  logic park_turn;
  logic park_turn_q;
  logic record_here;
  logic record_s1_q;
  logic record_s2_q;
  seq_t record_seq_q;
  seq_class_e record_class_q;
  logic record_seed_q;
  logic record_known_q;
  logic record_replay_q;
  logic record_ahead_ovf_q;
  seq_t point_distance;
  seq_t expect_distance;
  logic flit_here;
  seq_t flit_seq;
  logic flit_payload;
  logic flit_behind;
  logic flit_late_zone;
  logic flit_in_map;
  logic flit_in_window;
  logic flit_owed;
  logic flit_owed_ahead;
  logic flit_held;
  logic flit_late_hit;
  logic flit_ahead_ovf;
  action_e decide;
  logic flit_stores;
  logic flit_frees;
  logic flit_drops;
  logic flit_beyond;
  logic seed_now;
  logic park_reach_q;
  logic port_busy;
  logic [ParkW-1:0] park_count_q;
  seq_t [ParkDepth-1:0] park_seq_q;
  slot_id_t [ParkDepth-1:0] park_slot_q;
  seq_t park_distance;
  seq_t park_point_distance;
  logic park_owed;
  logic park_behind;
  logic park_owed_ahead;
  logic park_late_hit;
  action_e unpark;
  logic park_push;
  logic park_pop;
  logic park_frees;
  logic bind_en;
  slot_id_t bind_slot;
  logic late_en;
  logic flit_late;
  logic late_behind;
  logic claim;
  seq_t late_seq;
  ts_t late_ts;
  logic ovf_update;
  logic park_in_reach;
  logic [1:0][LateW-1:0] late_look_index;
  logic duplicate;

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
      record_replay_q <= track_flit.hdr.replay;
    end
  end

  always_ff @(posedge clk) begin
    if (record_s1_q) begin
      record_ahead_ovf_q <= seq_diff(record_seq_q, rebuild_decide_ovf_seq) != '0 &&
          ahead_or_equal(seq_diff(record_seq_q, rebuild_decide_ovf_seq));
    end
  end

  //--------------------------------------------------------------------------------------------
  // Decision at the flit record
  //--------------------------------------------------------------------------------------------

  assign flit_here = record_s2_q;
  assign flit_seq = record_seq_q;
  assign flit_payload = (record_class_q == SEQ_NEW) || (record_class_q == SEQ_REPEAT);
  assign flit_ahead_ovf = record_ahead_ovf_q;

  // Place the flit against P. A flit behind P but not behind E lies on an owed gap unless its
  // position is bound. The tags reach from E to E+Reach+HoldWindow-1 and always cover the window.
  assign point_distance = seq_diff(flit_seq, rebuild_decide_point);
  assign expect_distance = seq_diff(flit_seq, rebuild_decide_expect);
  assign flit_behind = !ahead_or_equal(point_distance);
  assign flit_late_zone = point_distance >= LateFirst;
  assign flit_in_window = point_distance < WindowSize;
  assign flit_in_map = ahead_or_equal(expect_distance) && expect_distance < ReachSize;
  assign flit_owed = ahead_or_equal(expect_distance);
  assign flit_held = (flit_in_window || flit_in_map) && rebuild_decide_look_set;

  // A flit at or ahead of P but behind the declared frontier lies on a gap that P has not passed
  assign flit_owed_ahead = !ahead_or_equal(seq_diff(flit_seq, rebuild_decide_front));

  // Look up the flit and the park head apart, so neither index waits for the choice between them
  assign late_look_index[0] = flit_seq[LateW-1:0];
  assign late_look_index[1] = park_seq_q[0][LateW-1:0];
  assign flit_late_hit = flit_owed ? !rebuild_decide_look_set :
      (flit_late_zone && rebuild_decide_late_gapped[0]);

  // Look the flit or the first parked flit up among the bound slots. A parked flit takes the port
  // every other cycle once it was within reach of the tags a cycle ago, and the release learns
  // nothing about E in a cycle it lends the port. A parked flit out of reach lends nothing, so it
  // never holds back the release of a bound flit at E. The reach flag is cleared while the queue
  // head changes, because it would describe the old head.
  assign park_turn = !record_s1_q && !flit_here && (park_count_q != '0) && park_turn_q &&
      park_reach_q;
  assign park_in_reach = !ahead_or_equal(park_distance) || park_distance < ReachSize;
  assign park_candidate = park_turn && !rebuild_decide_declare && park_in_reach &&
      !rebuild_decide_realign;
  assign port_busy = record_s1_q || flit_here || park_turn;

  // Sort the flit. While the state is unknown only a fresh copy may seed, so older copies are
  // dropped as duplicates.
  always_comb begin
    decide = ACT_NONE;
    if (flit_here) begin
      if (!flit_payload) begin
        decide = ACT_FREE;
      end else if (!rebuild_decide_seeded) begin
        decide = record_seed_q ? ACT_SEED : ACT_DUPLICATE;
      end else if (!record_known_q) begin
        decide = ACT_DUPLICATE;
      end else if (flit_behind) begin
        decide = flit_late_hit ? ACT_LATE : ACT_DUPLICATE;
      end else if (flit_held) begin
        decide = ACT_DUPLICATE;
      end else if (flit_owed_ahead) begin
        decide = ACT_LATE;
      end else if (flit_in_window) begin
        decide = ACT_BIND;
      end else if (rebuild_decide_nak_covers && !record_replay_q) begin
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

  assign flit_stores = rebuild_decide_head_has_slot && (decide inside {ACT_SEED, ACT_BIND, ACT_PARK});
  assign flit_frees = rebuild_decide_head_has_slot && (decide inside {ACT_FREE, ACT_DUPLICATE, ACT_LATE, ACT_DROP});
  assign flit_drops = (decide == ACT_DROP) ||
      (!rebuild_decide_head_has_slot && (decide inside {ACT_SEED, ACT_BIND, ACT_PARK}));
  assign flit_beyond = !flit_in_window;
  // Take the seed straight from the record flops, because it gates the release start and the
  // bank grant in the same cycle.
  assign seed_now = flit_here && flit_payload && record_seed_q && !rebuild_decide_seeded;

  // Raise the overflow target
  assign ovf_update = rebuild_decide_head_has_slot && (decide inside {ACT_BIND, ACT_PARK}) && flit_beyond &&
      (!rebuild_decide_ovf_active || flit_ahead_ovf);

  // Bind the head of the park queue once E has come within reach of the tags. A declaration holds
  // the unpark for a cycle, so its gap event never meets a late replay and the declaration never
  // misses a flit bound in its own cycle.
  assign park_distance = seq_diff(park_seq_q[0], rebuild_decide_expect);
  assign park_point_distance = seq_diff(park_seq_q[0], rebuild_decide_point);
  assign park_owed = ahead_or_equal(park_distance);
  assign park_behind = !ahead_or_equal(park_point_distance);
  assign park_owed_ahead = !ahead_or_equal(seq_diff(park_seq_q[0], rebuild_decide_front));
  assign park_late_hit = park_owed ? !rebuild_decide_look_set :
      ((park_point_distance >= LateFirst) && rebuild_decide_late_gapped[1]);

  always_comb begin
    unpark = ACT_NONE;
    if (park_candidate) begin
      if (park_behind) begin
        unpark = park_late_hit ? ACT_LATE : ACT_DUPLICATE;
      end else if (rebuild_decide_look_set) begin
        unpark = ACT_DUPLICATE;
      end else begin
        unpark = park_owed_ahead ? ACT_LATE : ACT_BIND;
      end
    end
  end

  assign park_push = rebuild_decide_head_has_slot && (decide == ACT_PARK);
  assign park_pop = unpark != ACT_NONE;
  assign park_frees = unpark inside {ACT_DUPLICATE, ACT_LATE};

  // Merge binds and late replays
  assign bind_en = (flit_stores && decide != ACT_PARK) || (unpark == ACT_BIND);
  // Point the slot table at the queue head during a realign too, so that it keeps the slot of a
  // flit still arriving. A realign never meets an unpark.
  assign bind_slot = (flit_here || rebuild_decide_realign) ? rebuild_decide_head_slot : park_slot_q[0];
  assign flit_late = decide == ACT_LATE;
  assign late_en = flit_late || (unpark == ACT_LATE);

  // Record a late copy only behind P. A copy ahead of P is not recorded, because a claim there
  // would let P pass owed positions beyond the reach of the tags.
  assign late_behind = (flit_late && flit_behind) || (unpark == ACT_LATE && park_behind);
  assign claim = (flit_late && flit_behind && flit_owed) || (unpark == ACT_LATE && park_behind && park_owed);
  assign late_seq = flit_here ? flit_seq : park_seq_q[0];
  assign late_ts = flit_here ? rebuild_decide_record_ts : now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_turn_q  <= 1'b0;
      park_reach_q <= 1'b0;
    end else begin
      park_turn_q  <= !park_turn_q;
      park_reach_q <= park_in_reach && (park_count_q != '0) && !park_push && !park_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_count_q <= '0;
    end else if (flush || rebuild_decide_realign) begin
      park_count_q <= '0;
    end else if (park_push) begin
      park_count_q <= park_count_q + 1'b1;
    end else if (park_pop) begin
      park_count_q <= park_count_q - 1'b1;
    end
  end

  // Load each queue entry through a clock gate. A push and a pop never meet, because a flit is
  // decided and a parked flit leaves the queue in different cycles.
  for (genvar entry = 0; entry < ParkDepth; entry++) begin : g_park
    logic entry_push;
    logic entry_clk;
    seq_t entry_seq_q;
    slot_id_t entry_slot_q;

    assign entry_push = park_push && park_count_q == ParkW'(entry);

    blm_clock_gate u_park_gate (
        .clk    (clk),
        .en     (entry_push || (park_pop && entry + 1 < ParkDepth)),
        .test_en(1'b0),
        .gclk   (entry_clk)
    );

    if (entry + 1 < ParkDepth) begin : g_shift
      always_ff @(posedge entry_clk) begin
        entry_seq_q  <= entry_push ? flit_seq : park_seq_q[entry+1];
        entry_slot_q <= entry_push ? rebuild_decide_head_slot : park_slot_q[entry+1];
      end
    end else begin : g_last
      always_ff @(posedge entry_clk) begin
        entry_seq_q  <= flit_seq;
        entry_slot_q <= rebuild_decide_head_slot;
      end
    end

    assign park_seq_q[entry]  = entry_seq_q;
    assign park_slot_q[entry] = entry_slot_q;
  end

  assign duplicate = (decide == ACT_DUPLICATE) || (unpark == ACT_DUPLICATE);

  // Only the record's class, seed, sequence and direction are read
  logic unused_record;
  assign unused_record = ^{
    track_flit.signature, track_flit.hdr, track_flit.ts, track_flit.unsent, track_flit.status
  };

  // Drive the outputs
  assign decide_rebuild_record_here = record_here;
  assign decide_rebuild_record_s1 = record_s1_q;
  assign decide_rebuild_record_s2 = record_s2_q;
  assign decide_rebuild_flit_here = flit_here;
  assign decide_rebuild_flit_seq = flit_seq;
  assign decide_rebuild_flit_behind = flit_behind;
  assign decide_rebuild_flit_late_zone = flit_late_zone;
  assign decide_rebuild_flit_in_map = flit_in_map;
  assign decide_rebuild_flit_in_window = flit_in_window;
  assign decide_rebuild_stores = flit_stores;
  assign decide_rebuild_frees = flit_frees;
  assign decide_rebuild_drops = flit_drops;
  assign decide_rebuild_duplicate = duplicate;
  assign decide_rebuild_seed = seed_now;
  assign decide_rebuild_ovf_update = ovf_update;
  assign decide_rebuild_port_busy = port_busy;
  assign decide_rebuild_park_candidate = park_candidate;
  assign decide_rebuild_park_in_reach = park_in_reach;
  assign decide_rebuild_park_count = park_count_q;
  assign decide_rebuild_late_look = late_look_index;
  assign decide_rebuild_park_slot = park_slot_q;
  assign decide_rebuild_park_push = park_push;
  assign decide_rebuild_park_frees = park_frees;
  assign decide_rebuild_bind = bind_en;
  assign decide_rebuild_bind_slot = bind_slot;
  assign decide_rebuild_late = late_en;
  assign decide_rebuild_late_behind = late_behind;
  assign decide_rebuild_claim = claim;
  assign decide_rebuild_late_seq = late_seq;
  assign decide_rebuild_late_ts = late_ts;

endmodule
