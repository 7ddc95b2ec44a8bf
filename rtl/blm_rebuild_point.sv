// Hold buffer decision pointer

module blm_rebuild_point
  import blm_pkg::*;
#(
    localparam int unsigned MapEntries = RebuildTags,
    localparam int unsigned TagW = $clog2(MapEntries),
    localparam int unsigned Reach = MapEntries - HoldSlots - HoldWindow,
    localparam int unsigned LateSpan = (SeqSpace / 2 < 64) ? SeqSpace / 2 : 64
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic [    TagW-1:0] rebuild_point_expect_tag,
    input  seq_t                rebuild_point_expect,
    input  logic                rebuild_point_seed,
    input  seq_t                rebuild_point_seed_seq,
    input  logic                rebuild_point_realign,
    input  seq_t                rebuild_point_place_target,
    input  logic                rebuild_point_ack_active,
    input  seq_t                rebuild_point_ack_next,
    input  seq_t                rebuild_point_ack_seq,
    input  logic                rebuild_point_copy_queued,
    input  logic                rebuild_point_deciding,
    input  logic                rebuild_point_ovf_active,
    input  seq_t                rebuild_point_ovf_first,
    input  seq_t                rebuild_point_ovf_seq,
    input  logic                rebuild_point_bind,
    input  logic                rebuild_point_claim,
    input  logic [    TagW-1:0] rebuild_point_look_tag,
    input  logic                rebuild_point_pass,
    input  logic                rebuild_point_jump,
    output seq_t                point_rebuild_point,
    output seq_t                point_rebuild_front,
    output logic                point_rebuild_declare,
    output logic                point_rebuild_declare_lost,
    output logic                point_rebuild_gap,
    output seq_t                point_rebuild_gap_first,
    output logic [         7:0] point_rebuild_gap_count,
    output logic                point_rebuild_look_set,
    output logic                point_rebuild_expect_claimed,
    output logic                point_rebuild_capped,
    output logic                point_rebuild_expect_overflow,
    output logic                point_rebuild_overflow_ahead,
    output logic [LateSpan-1:0] point_rebuild_unclaimed,
    output logic [MapEntries-1:0] point_rebuild_map,
    output seq_t point_rebuild_lead,
    output seq_t point_rebuild_to_lead,
    output seq_t point_rebuild_from_lag
);

  localparam int unsigned ScanW = HoldSlots + 1;
  localparam int unsigned OffsetW = $clog2(ScanW);
  localparam seq_t ReachSize = seq_t'(Reach);
  localparam seq_t WindowLast = seq_t'(HoldWindow - 1);
  localparam int unsigned SpanW = HoldWindow + 2;
  localparam int unsigned SpanCountW = $clog2(SpanW + 1);
  localparam int unsigned CountW = 8;

  if (Reach < 1 || MapEntries % LateSpan != 0) begin : g_bad_reach
    $error(
        "blm_rebuild_point: %0d tags leave no reach beyond %0d slots and the window",
        MapEntries,
        HoldSlots
    );
  end

  typedef logic [TagW-1:0] tag_t;

  function automatic logic ahead_or_equal(input seq_t distance);
    return !distance[SeqW-1];
  endfunction

  logic [MapEntries-1:0] map_q;
  logic [MapEntries-1:0] map_d;
  seq_t point_q;
  seq_t point_d;
  seq_t point_lead;
  seq_t point_distance;
  seq_t to_lead;
  seq_t from_lag;
  seq_t ack_distance;
  seq_t ovf_distance;
  seq_t ack_reach;
  seq_t ovf_reach;
  seq_t reach_place;
  seq_t point_place;
  seq_t ack_place;
  seq_t ovf_place;
  logic ack_wins;
  seq_t lead_distance;
  seq_t lead_place;
  seq_t start;
  seq_t start_q;
  logic ack_applies;
  logic ack_capped;
  logic ovf_capped;
  logic ovf_passes;
  seq_t ovf_from;
  logic ovf_range_q;
  logic ovf_range_ahead;
  seq_t ovf_from_q;
  seq_t ovf_to_q;
  logic [2*MapEntries-1:0] map_twice;
  logic [ScanW-1:0] scan;
  logic [OffsetW-1:0] offset;
  tag_t expect_tag;
  seq_t front_q;
  seq_t front_d;
  seq_t front_distance;
  seq_t front_lead;
  seq_t point_over_front;
  logic first_at_expect;
  seq_t ack_length;
  seq_t ovf_length;
  logic end_at_ovf;
  logic front_stale;
  logic front_behind_point;
  seq_t declared_distance;
  seq_t declare_first;
  seq_t ack_declare;
  seq_t ovf_declare;
  logic declare_lost;
  logic declare_ovf;
  logic declare;
  seq_t declare_end;
  seq_t declare_length;
  logic [SpanW-1:0] span_held;
  logic [SpanW-1:0] span_known;
  logic [SpanW-1:0] span_mask;
  logic [SpanW-1:0] span_inside;
  logic [SpanCountW-1:0] span_count;
  logic [SpanCountW-1:0] span_skip;
  seq_t gap_first;
  logic [SpanCountW:0] first_low;
  logic [SeqW-SpanCountW-1:0] first_high;
  logic [SeqW-SpanCountW-1:0] first_high_next;
  logic [SpanCountW:0] length_low;
  logic [SeqW-SpanCountW-1:0] length_high;
  logic [SeqW-SpanCountW-1:0] length_high_less;
  seq_t gap_length;
  logic [CountW-1:0] gap_count;

  assign expect_tag = rebuild_point_expect_tag;

  // Keep one bit per tag: set when a slot binds its position or a late replay claims an owed gap,
  // cleared when E passes the position
  always_comb begin
    map_d = map_q;
    if (rebuild_point_seed || rebuild_point_realign || rebuild_point_jump) begin
      map_d = '0;
    end
    if (rebuild_point_pass) begin
      map_d[expect_tag] = 1'b0;
    end
    if (rebuild_point_bind || rebuild_point_claim) begin
      map_d[rebuild_point_look_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '0;
    end else if (flush) begin
      map_q <= '0;
    end else begin
      map_q <= map_d;
    end
  end

  // Start from P, or from E after a jump, and pass the gaps owed to the far end's ack and to the
  // overflow target. An owed gap more than Reach positions beyond E waits for E, so that no bound
  // position lies a whole tag span from another. The ack waits while a copy of P is on its way.
  assign point_lead = seq_diff(point_q, rebuild_point_expect);
  assign point_distance = ahead_or_equal(point_lead) ? point_lead : '0;
  assign ack_distance = seq_diff(rebuild_point_ack_seq + 1'b1, rebuild_point_expect);
  assign ovf_distance = seq_diff(rebuild_point_ovf_seq - WindowLast, rebuild_point_expect);
  assign ack_applies = rebuild_point_ack_active && !rebuild_point_copy_queued;
  assign ack_capped = ack_distance > ReachSize;
  assign ovf_capped = ovf_distance > ReachSize;
  assign ack_reach = !ack_applies ? '0 : (ack_capped ? ReachSize : ack_distance);
  assign ovf_reach = !rebuild_point_ovf_active ? '0 : (ovf_capped ? ReachSize : ovf_distance);

  // Pick the farthest position itself rather than add its distance back to E, which keeps an
  // adder off the path to the overflow range
  assign reach_place = rebuild_point_expect + ReachSize;
  assign point_place = ahead_or_equal(point_lead) ? point_q : rebuild_point_expect;
  assign ack_place = !ack_applies ? rebuild_point_expect :
      (ack_capped ? reach_place : rebuild_point_ack_next);
  assign ovf_place = !rebuild_point_ovf_active ? rebuild_point_expect :
      (ovf_capped ? reach_place : rebuild_point_ovf_first);
  assign ack_wins = ack_reach > point_distance;
  assign lead_distance = ack_wins ? ack_reach : point_distance;
  assign lead_place = ack_wins ? ack_place : point_place;
  assign start = (ovf_reach > lead_distance) ? ovf_place : lead_place;

  // Register the start to keep the distances off the step over the map. P then follows a binding
  // or an ack two cycles later, well before the next decision of the direction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (flush) begin
      start_q <= '0;
    end else if (rebuild_point_seed) begin
      start_q <= rebuild_point_seed_seq;
    end else if (rebuild_point_realign) begin
      start_q <= rebuild_point_place_target;
    end else begin
      start_q <= start;
    end
  end

  // Note the positions that the overflow target passes before the ack does, so that their gaps
  // keep the reason of the decision that passed them. A range that continues the last one extends it.
  // The range is dropped once E reaches its end, because the modular test would otherwise claim
  // the same positions again a whole sequence space later.
  assign ovf_passes = rebuild_point_ovf_active && ovf_reach > point_distance && ovf_reach > ack_reach;
  assign ovf_from = lead_place;
  assign to_lead = seq_diff(ovf_to_q, rebuild_point_expect);
  assign from_lag = seq_diff(rebuild_point_expect, ovf_from_q);
  assign ovf_range_ahead = ovf_range_q && to_lead != '0 && ahead_or_equal(to_lead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_range_q <= 1'b0;
      ovf_from_q  <= '0;
      ovf_to_q    <= '0;
    end else if (flush || rebuild_point_seed || rebuild_point_realign) begin
      ovf_range_q <= 1'b0;
    end else if (ovf_passes) begin
      ovf_range_q <= 1'b1;
      ovf_to_q    <= start;
      if (!ovf_range_q || ovf_to_q != ovf_from) begin
        ovf_from_q <= ovf_from;
      end
    end else if (!ovf_range_ahead) begin
      ovf_range_q <= 1'b0;
    end
  end

  // Step over the bound positions from the start. At most HoldSlots of them follow it, so the
  // first free one lies within HoldSlots + 1 positions.
  assign map_twice = {map_q, map_q};
  assign scan = ScanW'(map_twice >> start_q[TagW-1:0]);

  always_comb begin
    offset = OffsetW'(ScanW - 1);
    for (int position = ScanW - 1; position >= 0; position--) begin
      if (!scan[position]) begin
        offset = OffsetW'(position);
      end
    end
  end

  always_comb begin
    if (rebuild_point_seed) begin
      point_d = rebuild_point_seed_seq;
    end else if (rebuild_point_realign) begin
      point_d = rebuild_point_place_target;
    end else begin
      point_d = start_q + seq_t'(offset);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_q <= '0;
    end else if (flush) begin
      point_q <= '0;
    end else begin
      point_q <= point_d;
    end
  end

  // Track the declared frontier, the first position that no decision has declared and P has not
  // passed. A decision declares the positions from the frontier up to its own end, including those
  // beyond the reach of the tags that P passes later.
  assign front_lead = seq_diff(front_q, rebuild_point_expect);
  assign front_stale = !ahead_or_equal(front_lead);
  assign front_distance = front_stale ? '0 : front_lead;

  // Compare P with the frontier directly rather than their distances from E, so the start of the
  // stretch is known early. Both distances lie below half the sequence space, so their difference
  // is the difference of the two positions.
  assign point_over_front = seq_diff(point_q, front_q);
  assign front_behind_point = ahead_or_equal(point_lead) && point_lead != '0 && (front_stale ||
      (point_over_front != '0 && ahead_or_equal(point_over_front)));
  assign first_at_expect = !front_behind_point && front_distance == '0;
  assign declared_distance = front_behind_point ? point_distance : front_distance;
  assign declare_first = front_behind_point ? point_q :
      (first_at_expect ? rebuild_point_expect : front_q);

  // Find what a decision adds beyond the frontier
  assign ack_declare = ack_applies ? ack_distance : '0;
  assign ovf_declare = rebuild_point_ovf_active ? ovf_distance : '0;
  assign declare_lost = ack_declare > declared_distance;
  assign declare_ovf = ovf_declare > declared_distance;
  // A flit decided in this cycle goes first, and the declaration follows a cycle later. This
  // happens only when an ack stops waiting because P passed the copy's position.
  assign declare = (declare_lost || declare_ovf) && !rebuild_point_seed && !rebuild_point_realign &&
      !rebuild_point_deciding;
  assign end_at_ovf = ovf_declare > ack_declare;
  assign declare_end = end_at_ovf ? rebuild_point_ovf_first : rebuild_point_ack_next;

  // Form the stretch's length from its two ends for each start and end at once, which keeps the
  // distances from E and their comparison off the count. The length is read only when the
  // decision declares.
  assign ack_length = front_behind_point ? seq_diff(rebuild_point_ack_next, point_q) :
      (first_at_expect ? ack_distance : seq_diff(rebuild_point_ack_next, front_q));
  assign ovf_length = front_behind_point ? seq_diff(rebuild_point_ovf_first, point_q) :
      (first_at_expect ? ovf_distance : seq_diff(rebuild_point_ovf_first, front_q));
  assign declare_length = end_at_ovf ? ovf_length : ack_length;

  // Read the held positions from the first position of the stretch. The held positions of a
  // declared stretch lie within the window and two more positions of P, because a flit bound
  // beyond the window moves P up to it before the next decision. Positions a whole tag span or
  // more beyond E alias other positions, and no flit is held there.
  always_comb begin
    for (int index = 0; index < SpanW; index++) begin
      span_known[index] = declared_distance < seq_t'(MapEntries - index);
      span_mask[index]  = declare_length > seq_t'(index);
    end
  end

  assign span_held = SpanW'(map_twice >> declare_first[TagW-1:0]) & span_known;
  assign span_inside = span_held & span_mask;

  // Count the held positions inside the stretch, and find the first free one
  always_comb begin
    span_count = '0;
    for (int index = 0; index < SpanW; index++) begin
      span_count = span_count + SpanCountW'(span_inside[index]);
    end
  end

  always_comb begin
    span_skip = SpanCountW'(SpanW);
    for (int index = SpanW - 1; index >= 0; index--) begin
      if (!span_held[index]) begin
        span_skip = SpanCountW'(index);
      end
    end
  end

  // Name the first declared position and count the declared ones, held flits left out. The skip
  // and the count touch the low bits alone, and the high bits are picked from copies formed
  // beside them, so no carry runs from the count through the whole width.
  assign first_low = {1'b0, declare_first[SpanCountW-1:0]} + {1'b0, span_skip};
  assign first_high = declare_first[SeqW-1:SpanCountW];
  assign first_high_next = first_high + 1'b1;
  assign gap_first = {first_low[SpanCountW] ? first_high_next : first_high,
                      first_low[SpanCountW-1:0]};
  assign length_low = {1'b0, declare_length[SpanCountW-1:0]} - {1'b0, span_count};
  assign length_high = declare_length[SeqW-1:SpanCountW];
  assign length_high_less = length_high - 1'b1;
  assign gap_length = {length_low[SpanCountW] ? length_high_less : length_high,
                       length_low[SpanCountW-1:0]};
  assign gap_count = (gap_length > seq_t'({CountW{1'b1}})) ? '1 : CountW'(gap_length);

  always_comb begin
    if (rebuild_point_seed) begin
      front_d = rebuild_point_seed_seq;
    end else if (rebuild_point_realign) begin
      front_d = rebuild_point_place_target;
    end else if (declare) begin
      front_d = declare_end;
    end else begin
      front_d = declare_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q <= '0;
    end else if (flush) begin
      front_q <= '0;
    end else begin
      front_q <= front_d;
    end
  end

  // Fold the claims onto the late history, which a jump of E fills with every other position
  always_comb begin
    for (int index = 0; index < LateSpan; index++) begin
      point_rebuild_unclaimed[index] = 1'b1;
      for (int fold = index; fold < MapEntries; fold += LateSpan) begin
        if (map_q[fold]) begin
          point_rebuild_unclaimed[index] = 1'b0;
        end
      end
    end
  end

  // Drive the outputs
  assign point_rebuild_point = point_q;
  assign point_rebuild_front = front_q;
  assign point_rebuild_declare = declare;
  assign point_rebuild_declare_lost = declare_lost;
  // A stretch longer than the span, or a free position inside it, leaves positions to declare
  assign point_rebuild_gap = declare && (declare_length > seq_t'(SpanW) ||
      (span_mask & ~span_held) != '0);
  assign point_rebuild_gap_first = gap_first;
  assign point_rebuild_gap_count = gap_count;
  assign point_rebuild_look_set = map_q[rebuild_point_look_tag];
  assign point_rebuild_map = map_q;
  assign point_rebuild_expect_claimed = map_q[expect_tag];
  assign point_rebuild_capped = (ack_applies && ack_capped) || (rebuild_point_ovf_active && ovf_capped);
  assign point_rebuild_overflow_ahead = ovf_range_ahead;
  assign point_rebuild_expect_overflow = ovf_range_q && from_lag < seq_diff(ovf_to_q, ovf_from_q);
  assign point_rebuild_lead = point_lead;
  assign point_rebuild_to_lead = to_lead;
  assign point_rebuild_from_lag = from_lag;

endmodule
