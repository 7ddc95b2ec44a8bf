// Stream rebuilder input stimulus

module blm_stream_rebuild_stim
  import blm_pkg::*;
#(
    parameter bit RateLimit = 1'b0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             flush,
    input  blm_fv_pkg::choice_t              choose,
    output logic                             beat_valid,
    output dir_t                             beat_dir,
    output beat_idx_t                        beat_idx,
    output logic                             beat_good_payload,
    output seq_t                             beat_seq,
    output track_flit_t                      track_flit,
    output ack_t                             track_ack,
    output logic                [NumDir-1:0] track_rebuild_known,
    output seq_t                [NumDir-1:0] track_rebuild_highest,
    output logic                [NumDir-1:0] track_rebuild_place,
    output logic                [NumDir-1:0] track_rebuild_far,
    output logic                [       1:0] track_rebuild_extra
);

  // Flit record chosen at beat 0
  typedef struct packed {
    logic         valid;
    dir_t         dir;
    seq_class_e   seq_class;
    logic         seed;
    flit_status_e status;
    seq_t         seq;
    seq_t         ack;
    nak_kind_e    nak;
  } record_t;

  localparam int unsigned TrackDelay = 3;

  logic                       active_q;
  beat_idx_t                  idx_q;
  record_t                    arriving_q;
  record_t                    chosen;
  record_t                    current;
  record_t   [TrackDelay-1:0] delay_q;
  record_t                    emit;
  logic                       emit_good;
  logic                       may_start;
  logic                       emit_new;
  logic      [    NumDir-1:0] known_q;
  logic      [    NumDir-1:0] lost_q;
  logic                       emit_place;
  seq_t      [    NumDir-1:0] highest_q;

  function automatic logic good_payload(input record_t record);
    return record.seq_class inside {SEQ_NEW, SEQ_REPEAT};
  endfunction

  // Build a record the tracker could send
  always_comb begin
    chosen = '0;
    chosen.valid = 1'b1;
    chosen.dir = choose.dir;
    chosen.seq = choose.seq;
    chosen.ack = choose.ack;
    chosen.nak = (choose.nak == NAK_RSVD) ? NAK_NONE : nak_kind_e'(choose.nak);
    unique case (choose.kind)
      3'd0: chosen.seq_class = SEQ_BAD;
      3'd1: chosen.seq_class = SEQ_IDLE;
      3'd2, 3'd5, 3'd6: chosen.seq_class = SEQ_NEW;
      3'd3, 3'd7: chosen.seq_class = SEQ_REPEAT;
      default: chosen.seq_class = SEQ_RSVD;
    endcase
    if (chosen.seq_class == SEQ_BAD) begin
      unique case (choose.status)
        2'd0, 2'd1: chosen.status = FLIT_UNCORRECTABLE;
        2'd2: chosen.status = FLIT_MISCORRECTED;
        default: chosen.status = FLIT_CRC_ERROR;
      endcase
    end else begin
      chosen.status = choose.status[0] ? FLIT_CORRECTED : FLIT_CLEAN;
    end
  end

  // Send beats 0 to 3 on consecutive cycles, a new flit at most every fourth cycle
  assign beat_valid = active_q || (choose.start && may_start);
  assign beat_idx = active_q ? idx_q : 2'd0;
  assign current = active_q ? arriving_q : chosen;
  assign beat_dir = current.dir;
  assign beat_good_payload = good_payload(current);
  assign beat_seq = current.seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      idx_q <= '0;
      arriving_q <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
      idx_q <= '0;
    end else if (beat_valid) begin
      active_q <= beat_idx != 2'd3;
      idx_q <= beat_idx + 1'b1;
      if (!active_q) begin
        arriving_q <= chosen;
      end
    end
  end

  // Limit each direction to the flits its lanes can deliver. A flit is whole in the gearbox at
  // most once per flit time, and the gearbox keeps two.
  if (RateLimit) begin : g_rate
    localparam int unsigned GapW = $clog2(blm_fv_pkg::FlitCycles + 1);

    logic [NumDir-1:0][1:0] whole_q;
    logic [NumDir-1:0][GapW-1:0] since_q;
    logic [NumDir-1:0] arrives;
    logic [NumDir-1:0] leaves;

    assign may_start = whole_q[choose.dir] != '0;

    for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
      assign arrives[dir] = choose.arrive[dir] && since_q[dir] >= GapW'(blm_fv_pkg::FlitCycles - 1) &&
          whole_q[dir] != 2'd2;
      assign leaves[dir] = !active_q && choose.start && may_start && choose.dir == dir_t'(dir);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          whole_q[dir] <= '0;
          since_q[dir] <= '0;
        end else if (flush) begin
          whole_q[dir] <= '0;
          since_q[dir] <= '0;
        end else begin
          whole_q[dir] <= whole_q[dir] + 2'(arrives[dir]) - 2'(leaves[dir]);
          if (arrives[dir]) begin
            since_q[dir] <= '0;
          end else if (since_q[dir] != '1) begin
            since_q[dir] <= since_q[dir] + 1'b1;
          end
        end
      end
    end
  end else begin : g_free
    assign may_start = 1'b1;
  end

  // Hand the record to the tracker output three cycles after beat 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else if (flush) begin
      delay_q <= '0;
    end else begin
      delay_q[0] <= '0;
      if (beat_valid && beat_idx == 2'd3) begin
        delay_q[0] <= current;
      end
      for (int stage = 1; stage < TrackDelay; stage++) begin
        delay_q[stage] <= delay_q[stage-1];
      end
    end
  end

  // Classify payload records as the tracker does. A record chosen as a repeat carries the replay
  // flag, so it neither seeds an unseeded direction nor counts as new, and a lost direction never
  // seeds.
  always_comb begin
    emit = delay_q[TrackDelay-1];
    if (emit.seq_class inside {SEQ_NEW, SEQ_REPEAT}) begin
      if (!known_q[emit.dir]) begin
        emit.seed = (emit.seq_class == SEQ_NEW) && !lost_q[emit.dir];
      end else if (seq_diff(
              emit.seq, highest_q[emit.dir]
          ) != '0 && !seq_diff(
              emit.seq, highest_q[emit.dir]
          ) [SeqW-1]) begin
        emit.seq_class = SEQ_NEW;
      end else begin
        emit.seq_class = SEQ_REPEAT;
      end
    end
  end

  assign emit_good  = emit.valid && (emit.seq_class inside {SEQ_IDLE, SEQ_NEW, SEQ_REPEAT});
  assign emit_new   = emit.valid && emit.seq_class == SEQ_NEW && (known_q[emit.dir] || emit.seed);

  // Place a lost direction from any acknowledgement of it, which covers every order the tracker's
  // own rule can give
  assign emit_place = emit_good && lost_q[~emit.dir] && choose.place;

  // Keep the tracker's sequence state. An outage can lose a known direction in any cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q   <= '0;
      lost_q    <= '0;
      highest_q <= '0;
    end else if (flush) begin
      known_q   <= '0;
      lost_q    <= '0;
      highest_q <= '0;
    end else begin
      if (emit_new) begin
        known_q[emit.dir]   <= 1'b1;
        highest_q[emit.dir] <= emit.seq;
      end
      if (emit_place) begin
        known_q[~emit.dir]   <= 1'b1;
        lost_q[~emit.dir]    <= 1'b0;
        highest_q[~emit.dir] <= emit.ack;
      end
      if (choose.seed && known_q[choose.dir]) begin
        known_q[choose.dir] <= 1'b0;
        lost_q[choose.dir]  <= 1'b1;
      end
    end
  end

  always_comb begin
    track_rebuild_known   = known_q;
    track_rebuild_highest = highest_q;
    if (emit_new) begin
      track_rebuild_highest[emit.dir] = emit.seq;
    end
  end

  // Drive the tracker outputs, with the acknowledgement naming the other direction
  always_comb begin
    track_flit = '0;
    track_flit.valid = emit.valid;
    track_flit.dir = emit.dir;
    track_flit.seq_class = emit.seq_class;
    track_flit.seed = emit.seed;
    track_flit.status = emit.status;
    track_flit.hdr.ftype = (emit.seq_class == SEQ_IDLE) ? FTYPE_IDLE : FTYPE_PAYLOAD;
    track_flit.hdr.seq = WireSeqW'(emit.seq);
    track_flit.hdr.ack = WireSeqW'(emit.ack);
    track_flit.hdr.nak = emit.nak;
    track_flit.ts = choose.ts;

    track_ack = '0;
    track_ack.valid = emit_good;
    track_ack.dir = ~emit.dir;
    track_ack.ack = emit.ack;
    track_ack.nak = emit.nak;
    track_ack.ts = choose.ts;

    track_rebuild_place = '0;
    track_rebuild_place[~emit.dir] = emit_place;
    track_rebuild_far = {NumDir{choose.far}};

    // Count the bad flits that were not new either way, since no missed count is kept here
    track_rebuild_extra = '0;
    if (emit.valid && emit.seq_class == SEQ_NEW && known_q[emit.dir]) begin
      track_rebuild_extra = {choose.extra[1] && choose.extra[0], choose.extra[0]};
    end
  end

endmodule
