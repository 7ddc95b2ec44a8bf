// Replay matcher proof harness

module blm_replay_match_fv
  import blm_pkg::*;
  import blm_replay_match_fv_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input match_choice_t choose
);

  localparam dir_t Dir = 1'b0;
  localparam int unsigned IndexW = $clog2(ReplayEntries);
  localparam int unsigned UpperW = SeqW - IndexW;
  localparam int unsigned VerdictLag = 6;

  logic                                        flush;
  cfg_check_t                                  cfg_check;
  logic        [              3:0]             timeout_q;
  ts_t                                         now_q;
  ts_t                                         now_before_q;

  // Beats and verdicts of the shared pipeline
  logic        [              1:0]             beats_left_q;
  dir_t                                        beat_dir_q;
  logic                                        start;
  link_hdr_t                                   start_hdr;
  track_flit_t                                 start_flit;
  beat_data_t                                  start_data;
  track_flit_t [   VerdictLag-1:0]             pipe_q;
  beat_t                                       crc_down_beat;
  track_flit_t                                 track_flit;
  ack_t                                        track_ack;

  replay_t                                     match_host_replay;
  flit_rec_t                                   match_rec;
  match_stat_t                                 match_regs_stat;
  event_t                                      match_event;
  event_t                                      match_timer_event;

  // Table updated in arrival order
  logic        [ReplayEntries-1:0]             ref_valid_q;
  logic        [ReplayEntries-1:0][UpperW-1:0] ref_upper_q;
  logic        [ReplayEntries-1:0][       1:0] ref_signature_q;
  logic                                        verdict_here;
  logic                                        verdict_payload;
  seq_t                                        verdict_seq;
  logic        [       IndexW-1:0]             verdict_index;
  logic                                        ref_recorded;
  logic                                        ref_replay;
  logic                                        ref_content_ok;
  rec_class_e                                  ref_class;
  logic                                        expect_valid_q;
  logic                                        expect_replay_q;
  logic                                        expect_content_ok_q;
  rec_class_e                                  expect_class_q;
  logic                                        ref_known_q;
  logic                                        ref_lost;

  // NAKs and timeout groups seen from outside
  logic                                        ack_here;
  logic                                        sel_seen_q;
  seq_t                                        sel_seq_q;
  ts_t                                         sel_ts_q;
  logic                                        sel_used_q;
  logic                                        goback_seen_q;
  seq_t                                        goback_seq_q;
  ts_t                                         goback_ts_q;
  logic                                        last_timeout_q;
  seq_t                                        last_seq_q;
  seq_t                                        group_seq_q;
  ts_t                                         group_ts_q;
  logic                                        record_payload;
  logic                                        record_timeout;
  logic                                        group_continues;

  // Property terms
  logic                                        ok_once;
  logic                                        ok_order;
  logic                                        ok_paired;
  logic                                        ok_nak_once;

  function automatic logic behind(input seq_t a, input seq_t b);
    seq_t distance;
    distance = seq_diff(a, b);
    return distance[SeqW-1];
  endfunction

  assign flush = choose.flush;

  // Hold the timeout from reset, and let the event enable change any cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q <= choose.timeout;
    end
  end

  assign cfg_check = '{
          nak_timeout: {20'd0, timeout_q},
          cpl_tick: '0,
          credit_en: 1'b0,
          tag_en: 1'b0,
          seq_en: choose.seq_en,
          credit_pool: '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    now_before_q <= now_q;
  end

  // Start a flit when the engine is free, any class the tracker can give
  assign start = choose.start && (beats_left_q == '0) && !flush;

  always_comb begin
    start_hdr = '0;
    start_hdr.ftype = (choose.kind == KindIdle) ? FTYPE_IDLE :
        (choose.kind == KindReserved) ? 3'd3 : FTYPE_PAYLOAD;
    start_hdr.replay = choose.replay;
    start_hdr.nak = choose.nak;
    start_hdr.seq = WireSeqW'(choose.seq);
    start_hdr.ack = WireSeqW'(choose.ack);

    start_flit = '0;
    start_flit.valid = 1'b1;
    start_flit.dir = choose.dir;
    start_flit.status = (choose.kind == KindBad) ? FLIT_CRC_ERROR : FLIT_CLEAN;
    start_flit.signature = SignatureW'(choose.signature);
    start_flit.hdr = start_hdr;
    start_flit.ts = now_q;
    unique case (choose.kind)
      KindBad: start_flit.seq_class = SEQ_BAD;
      KindIdle: start_flit.seq_class = SEQ_IDLE;
      KindReserved: start_flit.seq_class = SEQ_RSVD;
      KindNew: start_flit.seq_class = SEQ_NEW;
      default: start_flit.seq_class = SEQ_REPEAT;
    endcase
    start_flit.seed = choose.seed && (choose.kind == KindNew);
    start_flit.unsent = choose.unsent && (start_flit.seq_class inside {SEQ_NEW, SEQ_REPEAT});

    start_data = '0;
    for (int b = 0; b < HdrBytes; b++) begin
      start_data[8*b+:8] = start_hdr[HdrW-1-8*b-:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      beat_dir_q <= 1'b0;
      pipe_q <= '0;
    end else if (flush) begin
      beats_left_q <= '0;
      pipe_q <= '0;
    end else begin
      if (start) begin
        beats_left_q <= 2'd3;
        beat_dir_q   <= choose.dir;
      end else if (beats_left_q != '0) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      pipe_q <= {pipe_q[VerdictLag-2:0], start ? start_flit : track_flit_t'('0)};
    end
  end

  always_comb begin
    crc_down_beat = '0;
    if (start) begin
      crc_down_beat = '{valid: 1'b1, dir: choose.dir, idx: 2'd0, data: start_data};
    end else if (beats_left_q != '0) begin
      crc_down_beat.valid = 1'b1;
      crc_down_beat.dir   = beat_dir_q;
      crc_down_beat.idx   = beat_idx_t'(3'd4 - {1'b0, beats_left_q});
    end
  end

  // Present the verdict, and the acknowledgement of a good flit of the other direction
  assign track_flit = pipe_q[VerdictLag-1];

  always_comb begin
    track_ack = '0;
    if (track_flit.valid && track_flit.dir != Dir &&
        track_flit.seq_class inside {SEQ_NEW, SEQ_REPEAT, SEQ_IDLE}) begin
      track_ack.valid = 1'b1;
      track_ack.dir = Dir;
      track_ack.ack = track_flit.hdr.ack[SeqW-1:0];
      track_ack.nak = (track_flit.hdr.nak == NAK_RSVD) ? NAK_NONE : nak_kind_e'(track_flit.hdr.nak);
      track_ack.ts = track_flit.ts;
    end
  end

  blm_replay_match #(
      .Dir(Dir)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .cfg_check        (cfg_check),
      .now              (now_q),
      .now_before       (now_before_q),
      .crc_down_beat    (crc_down_beat),
      .track_flit       (track_flit),
      .track_ack        (track_ack),
      .track_match_known(choose.known),
      .match_host_replay(match_host_replay),
      .match_rec        (match_rec),
      .match_regs_stat  (match_regs_stat),
      .match_event      (match_event),
      .match_timer_event(match_timer_event)
  );

  // Classify against a table that every good payload flit updates in arrival order, and that
  // empties when the tracker's state is lost
  assign ref_lost = ref_known_q && !choose.known;
  assign verdict_here = track_flit.valid && (track_flit.dir == Dir) && !flush;
  assign verdict_payload = track_flit.seq_class inside {SEQ_NEW, SEQ_REPEAT};
  assign verdict_seq = track_flit.hdr.seq[SeqW-1:0];
  assign verdict_index = verdict_seq[IndexW-1:0];
  assign ref_recorded = ref_valid_q[verdict_index] && !ref_lost &&
      (ref_upper_q[verdict_index] == verdict_seq[SeqW-1:IndexW]) &&
      (track_flit.seq_class == SEQ_REPEAT);
  assign ref_replay = verdict_payload && (track_flit.hdr.replay || ref_recorded);
  assign ref_content_ok = !ref_recorded ||
      (ref_signature_q[verdict_index] == track_flit.signature[1:0]);

  always_comb begin
    unique case (track_flit.seq_class)
      SEQ_BAD:  ref_class = REC_BAD;
      SEQ_IDLE: ref_class = REC_IDLE;
      SEQ_RSVD: ref_class = REC_RESERVED;
      default:  ref_class = !ref_replay ? REC_NEW : ref_recorded ? REC_DUPLICATE : REC_REPLAY;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      ref_upper_q <= '0;
      ref_signature_q <= '0;
      ref_known_q <= 1'b0;
      expect_valid_q <= 1'b0;
      expect_replay_q <= 1'b0;
      expect_content_ok_q <= 1'b0;
      expect_class_q <= REC_NEW;
    end else if (flush) begin
      ref_valid_q <= '0;
      ref_known_q <= 1'b0;
      expect_valid_q <= 1'b0;
      expect_replay_q <= 1'b0;
    end else begin
      expect_valid_q <= verdict_here;
      expect_replay_q <= verdict_here && ref_replay;
      expect_content_ok_q <= ref_content_ok;
      expect_class_q <= ref_class;
      ref_known_q <= choose.known;
      if (ref_lost) begin
        ref_valid_q <= '0;
      end
      if (verdict_here && verdict_payload) begin
        ref_valid_q[verdict_index] <= 1'b1;
        ref_upper_q[verdict_index] <= verdict_seq[SeqW-1:IndexW];
        ref_signature_q[verdict_index] <= track_flit.signature[1:0];
      end
    end
  end

  // Follow the NAKs, the opening NAK of each go-back record and each timeout group
  assign ack_here = track_ack.valid && !flush;
  assign record_payload = match_rec.valid &&
      (match_rec.rec_class inside {REC_NEW, REC_DUPLICATE, REC_REPLAY});
  assign record_timeout = match_host_replay.valid &&
      (match_host_replay.replay_class == REPLAY_TIMEOUT);
  assign group_continues = last_timeout_q && !behind(
      match_host_replay.seq, last_seq_q
  ) && (match_host_replay.seq != last_seq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_seen_q <= 1'b0;
      sel_seq_q <= '0;
      sel_ts_q <= '0;
      sel_used_q <= 1'b0;
      goback_seen_q <= 1'b0;
      goback_seq_q <= '0;
      goback_ts_q <= '0;
      last_timeout_q <= 1'b0;
      last_seq_q <= '0;
      group_seq_q <= '0;
      group_ts_q <= '0;
    end else if (flush) begin
      sel_seen_q <= 1'b0;
      goback_seen_q <= 1'b0;
      last_timeout_q <= 1'b0;
    end else begin
      if (ack_here && track_ack.nak == NAK_SELECTIVE) begin
        sel_seen_q <= 1'b1;
        sel_seq_q  <= track_ack.ack + 1'b1;
        sel_ts_q   <= track_ack.ts;
        sel_used_q <= 1'b0;
      end else if (match_host_replay.valid &&
                   match_host_replay.replay_class == REPLAY_SELECTIVE) begin
        sel_used_q <= 1'b1;
      end
      if (ack_here && track_ack.nak == NAK_GOBACK && !u_dut.goback_open_q) begin
        goback_seen_q <= 1'b1;
        goback_seq_q  <= track_ack.ack + 1'b1;
        goback_ts_q   <= track_ack.ts;
      end
      if (record_payload) begin
        last_timeout_q <= record_timeout;
        last_seq_q <= match_rec.hdr.seq[SeqW-1:0];
        if (record_timeout && !group_continues) begin
          group_seq_q <= match_host_replay.seq;
          group_ts_q  <= match_rec.ts;
        end
      end
    end
  end

  // Each verdict gets one record, and each replay one class and one count
  assign ok_once = (match_rec.valid == expect_valid_q) &&
      (match_host_replay.valid == expect_replay_q) &&
      (!match_rec.valid || ((match_rec.replay_class != REPLAY_NONE) == expect_replay_q)) &&
      ($countones(
      {match_regs_stat.selective, match_regs_stat.goback, match_regs_stat.timeout}
  ) == (match_host_replay.valid ? 1 : 0));

  // Classes and content checks agree with the table updated in arrival order
  assign ok_order = !expect_valid_q ||
      ((match_rec.rec_class == expect_class_q) &&
       (!match_host_replay.valid || match_host_replay.content_ok == expect_content_ok_q));

  // A replay names the selective NAK of its sequence, its record's opening go-back NAK, or the
  // first replay of its timeout group
  always_comb begin
    ok_paired = 1'b1;
    if (match_host_replay.valid) begin
      unique case (match_host_replay.replay_class)
        REPLAY_SELECTIVE: begin
          ok_paired = sel_seen_q && (match_host_replay.seq == sel_seq_q) &&
              (match_host_replay.nak_seq == sel_seq_q) && (match_host_replay.pair_ts == sel_ts_q);
        end
        REPLAY_GOBACK: begin
          ok_paired = goback_seen_q && (match_host_replay.nak_seq == goback_seq_q) &&
              (match_host_replay.pair_ts == goback_ts_q) &&
              !behind(match_host_replay.seq, goback_seq_q);
        end
        REPLAY_TIMEOUT: begin
          if (group_continues) begin
            ok_paired = (match_host_replay.nak_seq == group_seq_q) &&
                (match_host_replay.pair_ts == group_ts_q);
          end else begin
            ok_paired = (match_host_replay.nak_seq == match_host_replay.seq) &&
                (match_host_replay.pair_ts == match_rec.ts);
          end
        end
        default: ok_paired = 1'b0;
      endcase
    end
  end

  // A selective NAK pairs with one replay at most
  assign ok_nak_once = !(match_host_replay.valid &&
                         match_host_replay.replay_class == REPLAY_SELECTIVE && sel_used_q);

  logic unused_outputs;
  assign unused_outputs = ^{match_event, match_timer_event, match_rec.signature,
                            match_rec.status, match_regs_stat};

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  always_comb begin
    if (rst_n) begin
      a_once : assert (ok_once);
      a_order : assert (ok_order);
      a_paired : assert (ok_paired);
      a_nak_once : assert (ok_nak_once);
    end
  end

  // Reach each pairing, a forwarded write and a second copy right behind the first
  always_comb begin
    if (rst_n) begin
      c_selective :
      cover (match_host_replay.valid && match_host_replay.replay_class == REPLAY_SELECTIVE);
      c_goback :
      cover (match_host_replay.valid && match_host_replay.replay_class == REPLAY_GOBACK
          && match_host_replay.seq != match_host_replay.nak_seq);
      c_timeout_group : cover (record_timeout && group_continues);
      c_forward :
      cover (u_dut.flit_here && u_dut.write_known_q &&
                         u_dut.write_index_q == u_dut.flit_index && u_dut.flit_recorded);
      c_write_waits : cover (u_dut.write_pending_q && u_dut.beat_first);
      c_mismatch : cover (match_host_replay.valid && !match_host_replay.content_ok);
      c_no_replay : cover (match_timer_event.valid);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_once :
  assert property (ok_once);
  a_order :
  assert property (ok_order);
  a_paired :
  assert property (ok_paired);
  a_nak_once :
  assert property (ok_nak_once);
`endif

endmodule
