// Hold buffer gap scanner

module blm_rebuild_scan
  import blm_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0,
    localparam int unsigned ParkDepth = 2,
    localparam int unsigned ParkW = $clog2(ParkDepth + 1),
    localparam int unsigned MapEntries = RebuildTags,
    localparam int unsigned LateSpan = (SeqSpace / 2 < 64) ? SeqSpace / 2 : 64,
    localparam int unsigned Lookahead = RebuildTags - HoldSlots - HoldWindow - 2,
    localparam int unsigned StepW = $clog2(Lookahead + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input ack_t track_ack,
    input logic [NumDir-1:0] track_rebuild_known,
    input seq_t [NumDir-1:0] track_rebuild_highest,
    input seq_t rebuild_scan_expect,
    input seq_t rebuild_scan_point,
    input logic rebuild_scan_seeded,
    input logic rebuild_scan_seed,
    input logic [NumDir-1:0] track_rebuild_place,
    input logic [NumDir-1:0] track_rebuild_far,
    input logic rebuild_scan_expect_queued,
    input logic rebuild_scan_expect_overflow,
    input logic rebuild_scan_overflow_ahead,
    input logic rebuild_scan_ovf_update,
    input seq_t rebuild_scan_flit_seq,
    input logic rebuild_scan_surplus_copy,
    input logic rebuild_scan_replay_ahead,
    input logic rebuild_scan_releasing,
    input logic rebuild_scan_look_hit,
    input logic [ParkW-1:0] rebuild_scan_park_count,
    input logic rebuild_scan_park_in_reach,
    input logic rebuild_scan_port_busy,
    input logic rebuild_scan_record_here,
    input logic rebuild_scan_record_s1,
    input logic rebuild_scan_go,
    input logic [HoldSlots-1:0] rebuild_scan_bound,
    input logic [MapEntries-1:0] rebuild_scan_map,
    input seq_t rebuild_scan_point_lead,
    input seq_t rebuild_scan_to_lead,
    input seq_t rebuild_scan_from_lag,
    output logic scan_rebuild_nak_covers,
    output seq_t scan_rebuild_ovf_seq,
    output seq_t scan_rebuild_ovf_first,
    output logic scan_rebuild_ovf_active,
    output logic scan_rebuild_ack_valid,
    output seq_t scan_rebuild_ack_seq,
    output seq_t scan_rebuild_ack_next,
    output logic scan_rebuild_ack_active,
    output logic scan_rebuild_ack_take,
    output logic scan_rebuild_nak_valid,
    output logic scan_rebuild_nak_goback,
    output seq_t scan_rebuild_nak_seq,
    output seq_t scan_rebuild_nak_end,
    output logic scan_rebuild_step,
    output logic [StepW-1:0] scan_rebuild_step_extra,
    output logic scan_rebuild_jump,
    output seq_t scan_rebuild_jump_target,
    output logic scan_rebuild_active,
    output seq_t scan_rebuild_start,
    output gap_reason_e scan_rebuild_reason,
    output seq_t scan_rebuild_run_length,
    output logic scan_rebuild_emit_run,
    output logic scan_rebuild_emit,
    output logic scan_rebuild_realign_pending,
    output seq_t scan_rebuild_realign_seq,
    output logic scan_rebuild_realign,
    output seq_t scan_rebuild_place_target
);

  localparam seq_t WindowSize = seq_t'(HoldWindow);
  localparam seq_t WindowLast = seq_t'(HoldWindow - 1);
  localparam seq_t LateSize = seq_t'(LateSpan);
  localparam seq_t TxWindow = seq_t'(SeqSpace / 4);
  localparam int unsigned TagW = $clog2(MapEntries);
  localparam seq_t RunLimit = seq_t'(SeqSpace / 2);

  typedef logic [StepW-1:0] step_t;

  // Limit a count of positions to the lookahead, and a count below zero to none
  function automatic step_t clip_room(input seq_t count);
    if (count[SeqW-1]) return '0;
    if (count > seq_t'(Lookahead)) return StepW'(Lookahead);
    return StepW'(count);
  endfunction

  function automatic logic ahead_or_equal(input seq_t distance);
    return !distance[SeqW-1];
  endfunction

  logic ack_here;
  seq_t ack_seq;
  seq_t nak_first;
  seq_t nak_end_q;
  logic ack_valid_q;
  seq_t ack_seq_q;
  seq_t ack_distance;
  logic ack_active;
  logic nak_valid_q;
  logic nak_goback_q;
  seq_t nak_seq_q;
  logic nak_unanswered_q;
  seq_t nak_distance;
  logic nak_covers;
  logic ovf_valid_q;
  seq_t ovf_seq_q;
  seq_t ovf_distance;
  logic ovf_active;
  logic park_blocks;
  gap_reason_e step_reason;
  logic scan_able;
  logic scan_ready;
  logic scan_step;
  logic scan_jump;
  seq_t jump_target;
  logic jump_far;
  seq_t ack_next;
  seq_t ovf_first;
  logic scan_active_q;
  seq_t scan_start_q;
  gap_reason_e scan_reason_q;
  seq_t run_length;
  logic run_full;
  logic run_end;
  logic emit_ok;
  logic emit_run;
  logic emit_realign;
  logic gap_emit;
  logic realign_pending_q;
  seq_t realign_seq_q;
  logic place_here;
  seq_t place_target;
  seq_t place_behind;
  logic realign;
  logic copy_waits;
  logic ack_take;
  logic [2*MapEntries-1:0] map_twice;
  logic [Lookahead-1:0] map_ahead;
  step_t map_room;
  step_t point_room;
  step_t to_room;
  step_t from_room;
  step_t ack_room;
  step_t reason_room;
  logic run_near_full;
  step_t step_extra;

  // Ignore an acknowledgement whose flit arrived while the sequence state was unknown, so a long
  // outage declares no lost gaps
  assign ack_here = track_ack.valid && (track_ack.dir == Dir) && track_rebuild_known[Dir];
  assign ack_seq = track_ack.ack;
  assign ack_distance = seq_diff(ack_seq_q, rebuild_scan_expect);
  assign ack_active = ack_valid_q && ahead_or_equal(ack_distance);

  // Place E from the ack that places a lost state. E stays when the far end is at most a
  // transmitter window behind it and the outage was not long.
  assign place_here = track_ack.valid && (track_ack.dir == Dir) && track_rebuild_place[Dir] &&
      rebuild_scan_seeded;
  assign place_target = track_ack.ack + 1'b1;
  assign place_behind = seq_diff(rebuild_scan_expect, place_target);
  assign realign = place_here && (track_rebuild_far[Dir] || place_behind > TxWindow);

  // Track the far end's ack. The rebuilder takes the arrival time of an ack taken while none is
  // active from the same condition.
  assign ack_take = !flush && !rebuild_scan_seed && !realign && ack_here && rebuild_scan_seeded &&
      ahead_or_equal(seq_diff(ack_seq, rebuild_scan_expect)) &&
      (!ack_active || ahead_or_equal(seq_diff(ack_seq, ack_seq_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_seq_q   <= '0;
    end else if (flush || rebuild_scan_seed || realign) begin
      ack_valid_q <= 1'b0;
    end else if (ack_take) begin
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
    end else if (flush || realign) begin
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

  // End the NAK's cover once the far receiver may have taken P or the train. It then accepts the
  // later first copies and never resends them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_unanswered_q <= 1'b0;
    end else if (flush || realign) begin
      nak_unanswered_q <= 1'b0;
    end else if (ack_here && track_ack.nak inside {NAK_SELECTIVE, NAK_GOBACK}) begin
      nak_unanswered_q <= 1'b1;
    end else if (rebuild_scan_surplus_copy || (nak_goback_q && rebuild_scan_replay_ahead)) begin
      nak_unanswered_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_valid_q <= 1'b0;
      ovf_seq_q   <= '0;
    end else if (flush || rebuild_scan_seed || realign) begin
      ovf_valid_q <= 1'b0;
    end else if (rebuild_scan_ovf_update) begin
      ovf_valid_q <= 1'b1;
      ovf_seq_q   <= rebuild_scan_flit_seq;
    end else if (!ovf_active) begin
      ovf_valid_q <= 1'b0;
    end
  end

  // Check for a NAK covering P
  assign nak_distance = seq_diff(rebuild_scan_point, nak_seq_q);
  assign nak_covers = nak_valid_q && nak_unanswered_q && (nak_goback_q ? ahead_or_equal(
      nak_distance
  ) : (nak_distance == '0));

  // Keep an overflow target only while it lies beyond the window
  assign ovf_distance = seq_diff(ovf_seq_q, rebuild_scan_expect);
  assign ovf_active = ovf_valid_q && ahead_or_equal(ovf_distance) && (ovf_distance >= WindowSize);

  // Step E over missing positions. A parked flit within reach of the tags holds the scan until it
  // is bound, so no run passes it, and a lost gap waits for a copy of E between beat 0 and its
  // decision.
  assign park_blocks = (rebuild_scan_park_count != '0) && rebuild_scan_park_in_reach;
  assign copy_waits = ack_active && rebuild_scan_expect_queued;
  assign step_reason = (ack_active && !rebuild_scan_expect_overflow) ? GAP_LOST : GAP_OVERFLOW;
  assign scan_able = rebuild_scan_seeded && !rebuild_scan_releasing && !realign_pending_q && !rebuild_scan_look_hit &&
      (ack_active || ovf_active) && !realign;
  assign scan_ready = scan_able && !park_blocks && !copy_waits;
  assign run_length = seq_diff(
      realign_pending_q ? realign_seq_q : rebuild_scan_expect, scan_start_q
  );
  assign run_full = scan_active_q && run_length[SeqW-1];
  // A step also waits out a record that arrives in its cycle, because the decision pointer takes
  // two cycles to follow E and that record is decided two cycles later
  assign scan_step = scan_ready && !rebuild_scan_port_busy && !rebuild_scan_record_here &&
      (!scan_active_q || (scan_reason_q == step_reason && !run_full));

  // Pass the whole run in one step, up to the next position that is bound or claimed, P, the end of
  // the step's reason or the run's length limit. Every position behind P is held or owed, so a copy
  // of one of them is a late replay and never holds the step. With E at P the step takes one
  // position as before. Each limit is the number of positions after E that the step may pass.
  assign map_twice = {rebuild_scan_map, rebuild_scan_map};
  assign map_ahead = Lookahead'(map_twice >> rebuild_scan_expect[TagW-1:0] >> 1);

  always_comb begin
    map_room = StepW'(Lookahead);
    for (int position = Lookahead - 1; position >= 0; position--) begin
      if (map_ahead[position]) begin
        map_room = StepW'(position);
      end
    end
  end

  // Count the positions before P, before the end of the overflow range or before its start, and up
  // to the ack, from the one after E. The distance from the range's start back to E, inverted,
  // is the distance from E to it less one.
  assign point_room = clip_room(rebuild_scan_point_lead - 1'b1);
  assign to_room = clip_room(rebuild_scan_to_lead - 1'b1);
  assign from_room = clip_room(~rebuild_scan_from_lag);
  assign ack_room = clip_room(ack_distance);

  always_comb begin
    if (rebuild_scan_expect_overflow) begin
      reason_room = to_room;
    end else if (ack_active && rebuild_scan_overflow_ahead && from_room < ack_room) begin
      reason_room = from_room;
    end else if (ack_active) begin
      reason_room = ack_room;
    end else begin
      reason_room = StepW'(Lookahead);
    end
  end

  // Take single steps near the run's length limit
  assign run_near_full = scan_active_q && (run_length >= RunLimit - seq_t'(Lookahead + 1));

  always_comb begin
    step_extra = map_room;
    if (point_room < step_extra) step_extra = point_room;
    if (reason_room < step_extra) step_extra = reason_room;
    if (run_near_full) step_extra = '0;
  end

  // Jump over an empty window. A jump to the ack waits until no overflow gap lies ahead, since all
  // its positions take one reason.
  assign ack_next = ack_seq_q + 1'b1;
  assign ovf_first = ovf_seq_q - WindowLast;
  assign jump_target = ack_active ? ack_next : ovf_first;
  assign jump_far = ack_active ? (ack_distance >= LateSize - 1'b1) :
      (ovf_distance >= LateSize + WindowLast);
  assign scan_jump = scan_step && (rebuild_scan_bound == '0) && (rebuild_scan_park_count == '0) && jump_far &&
      !(ack_active && rebuild_scan_overflow_ahead);

  // End the run and show its marker. The marker waits while a decision is due next cycle, because
  // its event would meet a late replay, and while the framer is not ready. A run stays open while
  // the scan waits for a parked flit or a copy of E, so a wait never splits a run.
  assign run_end = scan_active_q && !scan_step && !rebuild_scan_port_busy &&
      (!scan_able || scan_reason_q != step_reason || run_full);
  assign emit_ok = !rebuild_scan_record_s1 && rebuild_scan_go;
  assign emit_run = run_end && emit_ok;
  assign emit_realign = realign_pending_q && !scan_active_q && !rebuild_scan_releasing && emit_ok;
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
        scan_start_q <= rebuild_scan_expect;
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
    end else if (realign) begin
      realign_pending_q <= 1'b1;
      if (!realign_pending_q) begin
        realign_seq_q <= rebuild_scan_releasing ? rebuild_scan_expect + 1'b1 : rebuild_scan_expect;
      end
    end else if (emit_realign) begin
      realign_pending_q <= 1'b0;
    end
  end

  // Only this direction's known flag and highest sequence are read
  logic unused_inputs;
  assign unused_inputs = ^{track_ack.ts, track_rebuild_known, track_rebuild_highest,
                           track_rebuild_place, track_rebuild_far};

  // Drive the outputs
  assign scan_rebuild_nak_covers = nak_covers;
  assign scan_rebuild_ovf_seq = ovf_seq_q;
  assign scan_rebuild_ovf_first = ovf_first;
  assign scan_rebuild_ovf_active = ovf_active;
  assign scan_rebuild_ack_valid = ack_valid_q;
  assign scan_rebuild_ack_seq = ack_seq_q;
  assign scan_rebuild_ack_next = ack_next;
  assign scan_rebuild_ack_active = ack_active;
  assign scan_rebuild_ack_take = ack_take;
  assign scan_rebuild_nak_valid = nak_valid_q;
  assign scan_rebuild_nak_goback = nak_goback_q;
  assign scan_rebuild_nak_seq = nak_seq_q;
  assign scan_rebuild_nak_end = nak_end_q;
  assign scan_rebuild_step = scan_step;
  assign scan_rebuild_step_extra = step_extra;
  assign scan_rebuild_jump = scan_jump;
  assign scan_rebuild_jump_target = jump_target;
  assign scan_rebuild_active = scan_active_q;
  assign scan_rebuild_start = scan_start_q;
  assign scan_rebuild_reason = scan_reason_q;
  assign scan_rebuild_run_length = run_length;
  assign scan_rebuild_emit_run = emit_run;
  assign scan_rebuild_emit = gap_emit;
  assign scan_rebuild_realign_pending = realign_pending_q;
  assign scan_rebuild_realign_seq = realign_seq_q;
  assign scan_rebuild_realign = realign;
  assign scan_rebuild_place_target = place_target;

endmodule
