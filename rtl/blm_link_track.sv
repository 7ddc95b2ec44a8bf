// Link header parser and sequence tracker

module blm_link_track
  import blm_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  cfg_link_t                  cfg,
    input  cfg_check_t                 cfg_check,
    input  ts_t                        now,
    input  verdict_t                   crc_down_verdict,
    input  align_status_t [NumDir-1:0] align_track_status,
    input  logic          [NumDir-1:0] pcs_track_data,
    output track_flit_t                track_flit,
    output ack_t                       track_ack,
    output track_stat_t   [NumDir-1:0] track_regs_stat,
    output event_t                     track_event,
    output logic          [NumDir-1:0] track_rebuild_known,
    output seq_t          [NumDir-1:0] track_rebuild_highest,
    output logic          [NumDir-1:0] track_rebuild_place,
    output logic          [NumDir-1:0] track_rebuild_far,
    output logic          [       1:0] track_rebuild_extra
);

  localparam int unsigned OutageW = $bits(cfg.reseed_cycles);
  localparam int unsigned BeatsPerFlitX4 = FlitBytes / (NumLanes * LaneBytes);
  localparam seq_t BadCountMax = '1;
  localparam seq_t RunLimit = seq_t'(SeqSpace / 4);
  localparam seq_t RunLong = seq_t'(SeqSpace / 2);
  localparam seq_t TxWindow = seq_t'(SeqSpace / 4);
  localparam logic [OutageW-1:0] OutageLong = OutageW'(BeatsPerFlitX4 * SeqSpace / 2);
  localparam int unsigned PhaseW = $clog2(BeatsPerFlitX4);
  localparam int unsigned SinceW = 7;
  localparam logic [SinceW-1:0] SinceMax = '1;

  // The aligner shows a loss two cycles after the lane beat that causes it
  localparam logic [SinceW-1:0] AlignLag = SinceW'(2);

  // Per-direction sequence state
  logic         [NumDir-1:0]              known_q;
  seq_t         [NumDir-1:0]              highest_q;
  seq_t         [NumDir-1:0]              bad_count_q;
  logic         [NumDir-1:0][OutageW-1:0] outage_q;

  logic         [NumDir-1:0]              known_d;
  seq_t         [NumDir-1:0]              highest_d;
  seq_t         [NumDir-1:0]              bad_count_d;
  logic         [NumDir-1:0][OutageW-1:0] outage_d;
  logic         [NumDir-1:0]              outage_expired;

  // Lost state, placed again from the far end's acknowledgement
  logic         [NumDir-1:0]              lost_q;
  logic         [NumDir-1:0]              armed_q;
  logic         [NumDir-1:0]              far_q;
  seq_t         [NumDir-1:0]              run_q;
  logic         [NumDir-1:0][ PhaseW-1:0] phase_q;
  logic         [NumDir-1:0]              lost_d;
  logic         [NumDir-1:0]              armed_d;
  logic         [NumDir-1:0]              far_d;
  seq_t         [NumDir-1:0]              run_d;
  logic         [NumDir-1:0]              outage_flit;
  logic         [NumDir-1:0]              run_lost;
  logic         [NumDir-1:0]              losing;
  logic                                   place;
  logic                                   place_ahead;
  seq_t                                   place_distance;
  logic         [NumDir-1:0]              place_q;
  logic         [NumDir-1:0]              place_far_q;

  // Acknowledgement check held off from a loss of alignment
  logic         [NumDir-1:0]              aligned_q;
  logic         [NumDir-1:0]              check_off_q;
  logic         [NumDir-1:0][ SinceW-1:0] since_loss_q;
  logic         [NumDir-1:0]              align_fell;
  logic         [SinceW-1:0]              flit_age;
  logic                                   flit_after_loss;
  logic                                   check_resume;

  // Known state as it stood when the verdict's flit arrived
  logic         [NumDir-1:0][ SinceW-1:0] since_unknown_q;
  logic         [NumDir-1:0]              known_at_arrival;
  logic         [NumDir-1:0]              rebuild_known_q;

  // Verdict fields
  logic                                   verdict_here;
  dir_t                                   verdict_dir;
  dir_t                                   named_dir;
  logic                                   verdict_good;
  logic                                   verdict_reserved;
  logic                                   verdict_idle;
  seq_t                                   verdict_seq;
  seq_t                                   verdict_ack;
  seq_t                                   seq_ahead_distance;
  logic                                   seq_ahead;
  seq_t                                   ack_ahead_distance;
  logic                                   ack_unsent;
  logic                                   flit_unsent;
  logic                 [            1:0] flit_extra;

  // Classification
  seq_class_e                             flit_class;
  logic                                   flit_seed;
  logic                                   ack_routed;

  // Output registers
  logic                                   flit_valid_q;
  dir_t                                   flit_dir_q;
  seq_class_e                             flit_class_q;
  logic                                   flit_seed_q;
  logic                                   flit_unsent_q;
  logic                 [            1:0] flit_extra_q;
  flit_status_e                           flit_status_q;
  signature_t                             flit_signature_q;
  link_hdr_t                              flit_hdr_q;
  ts_t                                    flit_ts_q;
  logic                                   ack_valid_q;
  logic                                   event_valid_q;
  event_code_e                            event_code_q;
  track_stat_t  [NumDir-1:0]              stat_d;
  track_stat_t  [NumDir-1:0]              stat_q;

  // Decode the verdict
  assign verdict_here = crc_down_verdict.valid;
  assign verdict_dir = crc_down_verdict.dir;
  assign named_dir = ~crc_down_verdict.dir;
  assign verdict_good = is_good(crc_down_verdict.status);
  assign verdict_reserved = (crc_down_verdict.hdr.ftype != FTYPE_IDLE &&
                             crc_down_verdict.hdr.ftype != FTYPE_PAYLOAD) ||
      (crc_down_verdict.hdr.nak == NAK_RSVD);
  assign verdict_idle = crc_down_verdict.hdr.ftype == FTYPE_IDLE;
  assign verdict_seq = crc_down_verdict.hdr.seq[SeqW-1:0];
  assign verdict_ack = crc_down_verdict.hdr.ack[SeqW-1:0];

  // Compare with the flit's own direction and the direction its ack names
  assign seq_ahead_distance = seq_diff(verdict_seq, highest_q[verdict_dir]);
  assign seq_ahead = (seq_ahead_distance != '0) && !seq_ahead_distance[SeqW-1];
  assign ack_ahead_distance = seq_diff(verdict_ack, highest_q[named_dir]);
  assign ack_unsent = known_at_arrival[named_dir] && !check_off_q[named_dir] &&
      (ack_ahead_distance != '0) &&
      !ack_ahead_distance[SeqW-1] && (ack_ahead_distance > bad_count_q[named_dir]);

  // Flag a flit ahead of anything the transmitter can have sent. A loss of alignment exempts the
  // flit's own direction in the same way as its acknowledgements.
  assign flit_unsent = verdict_good && !verdict_reserved && !verdict_idle &&
      known_q[verdict_dir] && !check_off_q[verdict_dir] && seq_ahead &&
      (seq_ahead_distance > bad_count_q[verdict_dir]);

  // Count the bad flits since the highest that a flit ahead of it shows were not new, one or more
  // and two or more, for the rebuilder's NAK cover
  assign flit_extra[0] = known_q[verdict_dir] && seq_ahead &&
      (seq_ahead_distance <= bad_count_q[verdict_dir]);
  assign flit_extra[1] = known_q[verdict_dir] && seq_ahead &&
      (seq_ahead_distance < bad_count_q[verdict_dir]);

  // Classify the flit
  always_comb begin
    flit_class = SEQ_BAD;
    flit_seed  = 1'b0;
    if (!verdict_good) begin
      flit_class = SEQ_BAD;
    end else if (verdict_reserved) begin
      flit_class = SEQ_RSVD;
    end else if (verdict_idle) begin
      flit_class = SEQ_IDLE;
    end else if (!known_q[verdict_dir]) begin
      flit_class = crc_down_verdict.hdr.replay ? SEQ_REPEAT : SEQ_NEW;
      flit_seed  = !crc_down_verdict.hdr.replay && !lost_q[verdict_dir];
    end else if (seq_ahead) begin
      flit_class = SEQ_NEW;
    end else begin
      flit_class = SEQ_REPEAT;
    end
  end

  assign ack_routed = verdict_here && verdict_good && !verdict_reserved;

  // Count data beats while a direction is unaligned. Eight of them are one flit at x4, and the
  // first beat of every eight adds a flit the outage may have hidden.
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_outage
    assign outage_expired[dir] = !align_track_status[dir].aligned &&
        (outage_q[dir] > cfg.reseed_cycles);
    assign outage_flit[dir] = !align_track_status[dir].aligned && pcs_track_data[dir] &&
        (phase_q[dir] == '0);

    always_comb begin
      outage_d[dir] = outage_q[dir];
      if (align_track_status[dir].aligned) begin
        outage_d[dir] = '0;
      end else if (pcs_track_data[dir] && outage_q[dir] != '1) begin
        outage_d[dir] = outage_q[dir] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q[dir] <= '0;
      end else if (flush || align_track_status[dir].aligned) begin
        phase_q[dir] <= '0;
      end else if (pcs_track_data[dir]) begin
        phase_q[dir] <= phase_q[dir] + 1'b1;
      end
    end
  end

  // Count bad flits since the direction's last good flit
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_run
    always_comb begin
      run_d[dir] = run_q[dir];
      if (verdict_here && verdict_dir == dir) begin
        if (!verdict_good) begin
          run_d[dir] = (run_q[dir] == RunLong) ? RunLong : run_q[dir] + 1'b1;
        end else begin
          run_d[dir] = '0;
        end
      end
    end

    assign run_lost[dir] = run_d[dir] > RunLimit;
  end

  // Place a lost direction from the first acknowledgement of it that follows a good flit of its own
  assign place = ack_routed && lost_q[named_dir] && armed_q[named_dir];
  assign place_distance = seq_diff(verdict_ack, highest_q[named_dir]);
  assign place_ahead = !place_distance[SeqW-1];

  // Hold off the acknowledgement check from a loss of alignment to the next good payload flit.
  // Flits already in the gearbox reach the verdict after the loss, so only a flit whose last lane
  // beat came after the loss resumes the check. A flit reaches its verdict well within the
  // counter's range, so a saturated counter lets every flit through.
  assign flit_age = SinceW'(now - crc_down_verdict.ts);
  assign flit_after_loss = flit_age <= since_loss_q[verdict_dir];
  assign check_resume = verdict_here && (flit_class inside {SEQ_NEW, SEQ_REPEAT}) &&
      flit_after_loss;

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_check_off
    assign align_fell[dir] = aligned_q[dir] && !align_track_status[dir].aligned;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aligned_q[dir] <= 1'b0;
        check_off_q[dir] <= 1'b0;
        since_loss_q[dir] <= '0;
      end else if (flush) begin
        aligned_q[dir] <= 1'b0;
        check_off_q[dir] <= 1'b0;
        since_loss_q[dir] <= '0;
      end else begin
        aligned_q[dir] <= align_track_status[dir].aligned;
        if (align_fell[dir]) begin
          check_off_q[dir]  <= 1'b1;
          since_loss_q[dir] <= '0;
        end else begin
          if (check_resume && verdict_dir == dir) begin
            check_off_q[dir] <= 1'b0;
          end
          if (since_loss_q[dir] != SinceMax) begin
            since_loss_q[dir] <= since_loss_q[dir] + 1'b1;
          end
        end
      end
    end
  end

  // Judge acknowledgements by the state at the arrival of their flit. A flit reaches its verdict
  // some cycles after its last lane beat, so one that arrived before an outage made the state
  // unknown still counts. The counter starts at the aligner's lag to measure from the lane beat.
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_known
    assign known_at_arrival[dir] = known_q[dir] || (flit_age > since_unknown_q[dir]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_unknown_q[dir] <= SinceMax;
        rebuild_known_q[dir] <= 1'b0;
      end else if (flush) begin
        since_unknown_q[dir] <= SinceMax;
        rebuild_known_q[dir] <= 1'b0;
      end else begin
        if (known_q[dir] && !known_d[dir]) begin
          since_unknown_q[dir] <= run_lost[dir] ? flit_age : AlignLag;
        end else if (since_unknown_q[dir] != SinceMax) begin
          since_unknown_q[dir] <= since_unknown_q[dir] + 1'b1;
        end
        rebuild_known_q[dir] <= verdict_here ? known_at_arrival[dir] : known_q[dir];
      end
    end
  end

  // Update the sequence state of the flit's direction
  always_comb begin
    known_d = known_q;
    highest_d = highest_q;
    bad_count_d = bad_count_q;
    lost_d = lost_q;
    armed_d = armed_q;
    far_d = far_q;

    if (verdict_here) begin
      unique case (flit_class)
        SEQ_BAD: begin
          if (bad_count_q[verdict_dir] != BadCountMax) begin
            bad_count_d[verdict_dir] = bad_count_q[verdict_dir] + 1'b1;
          end
        end
        SEQ_NEW: begin
          if (known_q[verdict_dir] || flit_seed) begin
            known_d[verdict_dir] = 1'b1;
            highest_d[verdict_dir] = verdict_seq;
            bad_count_d[verdict_dir] = '0;
          end

          // A replay that moves the highest sequence fills only the flits it passes, so later
          // flits that were bad at the monitor still count as possibly sent.
          if (known_q[verdict_dir] && crc_down_verdict.hdr.replay &&
              (bad_count_q[verdict_dir] > seq_ahead_distance)) begin
            bad_count_d[verdict_dir] = bad_count_q[verdict_dir] - seq_ahead_distance;
          end
        end
        default: begin
        end
      endcase
    end

    // Arm a lost direction at its first good flit, then place it from the far end's ack
    if (verdict_here && verdict_good && lost_q[verdict_dir]) begin
      armed_d[verdict_dir] = 1'b1;
    end
    if (place) begin
      known_d[named_dir] = 1'b1;
      lost_d[named_dir] = 1'b0;
      armed_d[named_dir] = 1'b0;
      far_d[named_dir] = 1'b0;
      bad_count_d[named_dir] = TxWindow;
      if (far_q[named_dir] || place_ahead) begin
        highest_d[named_dir] = verdict_ack;
      end
    end

    for (int dir = 0; dir < NumDir; dir++) begin
      // Add the flits an outage may hide
      if (outage_flit[dir] && bad_count_d[dir] != BadCountMax) begin
        bad_count_d[dir] = bad_count_d[dir] + 1'b1;
      end

      // A long outage or run wins over a verdict of the same cycle
      losing[dir] = known_q[dir] && (outage_expired[dir] || run_lost[dir]);
      if (losing[dir]) begin
        known_d[dir] = 1'b0;
        lost_d[dir]  = 1'b1;
        armed_d[dir] = 1'b0;
      end
      if ((losing[dir] || lost_q[dir]) && !(place && named_dir == dir_t'(dir)) &&
          (run_d[dir] == RunLong || outage_q[dir] >= OutageLong)) begin
        far_d[dir] = 1'b1;
      end
    end
  end

  // Collect the increments
  always_comb begin
    stat_d = '0;
    if (verdict_here) begin
      stat_d[verdict_dir].new_flit = flit_class == SEQ_NEW;
      stat_d[verdict_dir].repeat_flit = flit_class == SEQ_REPEAT;
      stat_d[verdict_dir].idle_flit = flit_class == SEQ_IDLE;
      stat_d[verdict_dir].reserved_flit = flit_class == SEQ_RSVD;
    end
    if (ack_routed) begin
      stat_d[verdict_dir].ack = 1'b1;
      stat_d[verdict_dir].nak_selective = crc_down_verdict.hdr.nak == NAK_SELECTIVE;
      stat_d[verdict_dir].nak_goback = crc_down_verdict.hdr.nak == NAK_GOBACK;
      stat_d[verdict_dir].ack_unsent = ack_unsent;
    end
  end

  // Sequence state registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
      highest_q <= '0;
      bad_count_q <= '0;
      outage_q <= '0;
      lost_q <= '0;
      armed_q <= '0;
      far_q <= '0;
      run_q <= '0;
    end else if (flush) begin
      known_q <= '0;
      highest_q <= '0;
      bad_count_q <= '0;
      outage_q <= '0;
      lost_q <= '0;
      armed_q <= '0;
      far_q <= '0;
      run_q <= '0;
    end else begin
      known_q <= known_d;
      highest_q <= highest_d;
      bad_count_q <= bad_count_d;
      outage_q <= outage_d;
      lost_q <= lost_d;
      armed_q <= armed_d;
      far_q <= far_d;
      run_q <= run_d;
    end
  end

  // Flit record, acknowledgement and event, one cycle after the verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_q <= 1'b0;
      ack_valid_q <= 1'b0;
      place_q <= '0;
      place_far_q <= '0;
      event_valid_q <= 1'b0;
      event_code_q <= EV_NONE;
      stat_q <= '0;
    end else if (flush) begin
      flit_valid_q <= 1'b0;
      ack_valid_q <= 1'b0;
      place_q <= '0;
      event_valid_q <= 1'b0;
      stat_q <= '0;
    end else begin
      flit_valid_q <= verdict_here;
      ack_valid_q <= ack_routed;
      place_q <= '0;
      place_q[named_dir] <= place;
      place_far_q[named_dir] <= far_q[named_dir];
      event_valid_q <= 1'b0;
      stat_q <= stat_d;
      if (verdict_here) begin
        if (flit_class == SEQ_RSVD) begin
          event_valid_q <= 1'b1;
          event_code_q  <= EV_FLIT_RESERVED;
        end else if (ack_routed && ack_unsent && cfg_check.seq_en) begin
          event_valid_q <= 1'b1;
          event_code_q  <= EV_ACK_UNSENT;
        end
      end
    end
  end

  // Keep the flit's fields through a clock gate, which also opens during reset so that they take
  // their reset values without a reset edge
  logic record_clk;

  blm_clock_gate u_record_gate (
      .clk    (clk),
      .en     ((verdict_here && !flush) || !rst_n),
      .test_en(1'b0),
      .gclk   (record_clk)
  );

  always_ff @(posedge record_clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_dir_q <= 1'b0;
      flit_class_q <= SEQ_BAD;
      flit_seed_q <= 1'b0;
      flit_unsent_q <= 1'b0;
      flit_extra_q <= '0;
      flit_status_q <= FLIT_CLEAN;
      flit_signature_q <= '0;
      flit_hdr_q <= '0;
      flit_ts_q <= '0;
    end else begin
      flit_dir_q <= verdict_dir;
      flit_class_q <= flit_class;
      flit_seed_q <= flit_seed;
      flit_unsent_q <= flit_unsent;
      flit_extra_q <= flit_extra;
      flit_status_q <= crc_down_verdict.status;
      flit_signature_q <= crc_down_verdict.signature;
      flit_hdr_q <= crc_down_verdict.hdr;
      flit_ts_q <= crc_down_verdict.ts;
    end
  end

  // Drive the outputs from the shared registers
  assign track_flit = '{
          valid: flit_valid_q,
          dir: flit_dir_q,
          seq_class: flit_class_q,
          seed: flit_seed_q,
          unsent: flit_unsent_q,
          status: flit_status_q,
          signature: flit_signature_q,
          hdr: flit_hdr_q,
          ts: flit_ts_q
      };

  assign track_ack = '{
          valid: ack_valid_q,
          dir: ~flit_dir_q,
          ack: flit_hdr_q.ack[SeqW-1:0],
          nak: nak_kind_e'(flit_hdr_q.nak),
          ts: flit_ts_q
      };

  assign track_event = '{
          valid: event_valid_q,
          code: event_code_q,
          dir: flit_dir_q,
          seq:
          (
          event_code_q == EV_ACK_UNSENT
          ) ?
          flit_hdr_q.ack[SeqW-1:0]
          :
          flit_hdr_q.seq[SeqW-1:0],
          count: 8'd1,
          ts: flit_ts_q
      };

  assign track_regs_stat = stat_q;
  assign track_rebuild_known = rebuild_known_q;
  assign track_rebuild_highest = highest_q;
  assign track_rebuild_place = place_q;
  assign track_rebuild_far = place_far_q;
  assign track_rebuild_extra = flit_extra_q;

  // The timestamp and the rest of the configuration keep every unit on one interface
  logic unused_inputs;
  assign unused_inputs = ^{now[TsW-1:SinceW], cfg.enable, cfg.uncorrectable_limit,
                           align_track_status, cfg_check.nak_timeout, cfg_check.cpl_tick,
                           cfg_check.credit_en, cfg_check.tag_en, cfg_check.credit_pool};

endmodule
