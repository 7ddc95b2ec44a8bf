// Link monitor reference model

typedef class blm_scoreboard;

// Rebuilt stream item, a flit or one missing sequence number
class blm_stream_item;
  int dir;
  bit gap;
  gap_reason_e reason;
  int seq;
  flit_status_e status;
  longint ts;
  blm_ref_code_pkg::flit_t data;
  blm_flit_rec rec;

  // Set when the DUT may keep a later copy instead, which then joins the alternatives
  bit maybe;
  blm_stream_item alternatives[$];
endclass

// Whether acknowledgements naming a direction are checked for ACK_UNSENT
typedef enum int {
  EXEMPT_NONE = 0,
  EXEMPT_MAYBE,
  EXEMPT_FULL
} exempt_e;

class blm_replay_item;
  int dir;
  int seq;
  replay_class_e replay_class;
  bit content_ok;
  int nak_seq;
  longint pair_ts;
  blm_flit_rec rec;
endclass

class blm_nak_timer;
  int dir;
  int seq;
  longint start_ts;
  bit stopped;
  bit reported;
endclass

class blm_ref_model;

  blm_tb_cfg cfg;
  blm_ref_code_pkg::blm_ref_code code;
  blm_scoreboard sb;

  // Aligner
  bit aligned[NumDir];
  mode_t sampled[NumDir];
  int beat_count[NumDir];
  blm_ref_code_pkg::flit_t buffer[NumDir];
  blm_flit_rec buffer_rec[NumDir];
  bit last_os[NumDir];
  bit confirmed[NumDir];
  int good_run[NumDir];
  int uncorrectable_run[NumDir];
  longint unaligned_cycles[NumDir];

  // Flits waiting for the shared decoder
  blm_ref_code_pkg::flit_t waiting_flit[NumDir][$];
  blm_flit_rec waiting_rec[NumDir][$];
  longint waiting_ts[NumDir][$];
  int waiting_epoch[NumDir][$];
  longint decoder_free;
  int tie_winner;

  // Last flit given to the decoder per direction
  blm_flit_rec decoded_rec[NumDir];
  longint decoded_at[NumDir];

  // Tracker
  bit known[NumDir];
  int highest[NumDir];
  int bad_count[NumDir];

  // Acquisitions since reset, and the ACK_UNSENT exemption of a direction that lost alignment
  int epoch[NumDir];
  int loss_epoch[NumDir];
  exempt_e ack_exempt[NumDir];
  longint ack_unsent_optional[NumDir];

  // Matcher
  bit table_valid[NumDir][256];
  int table_high[NumDir][256];
  signature_t table_signature[NumDir][256];
  bit selective_pending[NumDir];
  int selective_seq[NumDir];
  longint selective_ts[NumDir];
  bit goback_valid[NumDir];
  int goback_first[NumDir];
  int goback_last[NumDir];
  longint goback_ts[NumDir];
  bit timeout_active[NumDir];
  int timeout_next[NumDir];
  longint timeout_ts[NumDir];
  blm_nak_timer nak_timers[$];

  // Rebuilder
  bit e_known[NumDir];
  bit outage[NumDir];
  int e_seq[NumDir];
  blm_stream_item held[NumDir][int];
  bit gap_declared[NumDir][SeqMod];
  longint gap_time[NumDir][SeqMod];
  bit late_either[NumDir][SeqMod];
  longint gap_shown_by[NumDir][SeqMod];
  bit far_nak_pending[NumDir];
  nak_kind_e far_nak_kind[NumDir];
  int far_nak_seq[NumDir];
  int far_nak_high[NumDir];

  // Release times of the positions behind E, at the fastest release rate and at a slow bound
  longint release_fast[NumDir][$];
  longint release_slow[NumDir][$];
  blm_stream_item maybe_items[NumDir][int];
  int ambiguous[NumDir];

  // Statistics by counter name
  longint stats[NumDir][string];

  function new(blm_tb_cfg cfg, blm_ref_code_pkg::blm_ref_code code, blm_scoreboard sb);
    this.cfg = cfg;
    this.code = code;
    this.sb = sb;
    for (int d = 0; d < NumDir; d++) begin
      clear_direction(d);
      unaligned_cycles[d] = 0;
    end
  endfunction

  function void count(int dir, string name, longint amount = 1);
    if (!stats[dir].exists(name)) stats[dir][name] = 0;
    stats[dir][name] += amount;
  endfunction

  function longint stat(int dir, string name);
    return stats[dir].exists(name) ? stats[dir][name] : 0;
  endfunction

  // Clear a direction to unaligned with unknown sequence state
  function void clear_direction(int d);
    aligned[d] = 0;
    beat_count[d] = 0;
    last_os[d] = 0;
    confirmed[d] = 0;
    known[d] = 0;
    bad_count[d] = 0;
    ack_exempt[d] = EXEMPT_NONE;
    held[d].delete();
    forget_sequence(d);
  endfunction

  // Keep the held flits after an outage, because the realign gap discards and counts them
  function void forget_sequence(int d, bit after_outage = 0);
    known[d] = 0;
    e_known[d] = 0;
    outage[d] = after_outage;
    for (int i = 0; i < 256; i++) table_valid[d][i] = 0;
    for (int i = 0; i < SeqMod; i++) begin
      gap_declared[d][i] = 0;
      late_either[d][i] = 0;
    end
    selective_pending[d] = 0;
    goback_valid[d] = 0;
    timeout_active[d] = 0;
    far_nak_pending[d] = 0;
    release_fast[d].delete();
    release_slow[d].delete();
    maybe_items[d].delete();
    foreach (nak_timers[k]) if (nak_timers[k].dir == d) nak_timers[k].stopped = 1;
  endfunction

  function void clear_decoder();
    for (int d = 0; d < NumDir; d++) begin
      waiting_flit[d].delete();
      waiting_rec[d].delete();
      waiting_ts[d].delete();
      waiting_epoch[d].delete();
    end
    decoder_free = 0;
    tie_winner = 0;
  endfunction

  function void reset_all();
    clear_decoder();
    for (int d = 0; d < NumDir; d++) begin
      clear_direction(d);
      unaligned_cycles[d] = 0;
      stats[d].delete();
    end
    nak_timers.delete();
  endfunction

  function void clear_stats();
    for (int d = 0; d < NumDir; d++) stats[d].delete();
  endfunction

  function void flush();
    clear_decoder();
    for (int d = 0; d < NumDir; d++) begin
      clear_direction(d);
      unaligned_cycles[d] = 0;
    end
    nak_timers.delete();
  endfunction

  // Expect the matcher's events only where the replay checks are on, since the matcher comes later
  function void emit(event_code_e code_value, int dir, int seq, longint ts);
    if (code_value inside {EV_REPLAY_MISMATCH, EV_REPLAY_UNSENT, EV_NAK_NO_REPLAY} && !cfg.check_replay) return;
    sb.expect_event(code_value, dir, seq, ts);
  endfunction

  // Lose and acquire alignment

  function void lose(int d, longint now);
    aligned[d] = 0;
    beat_count[d] = 0;
    unaligned_cycles[d] = 0;
    loss_epoch[d] = epoch[d];
    ack_exempt[d] = EXEMPT_FULL;
    count(d, "align_lost");
    emit(EV_ALIGN_LOST, d, 0, now);
  endfunction

  function void acquire(int d, mode_t mode, longint now);
    aligned[d] = 1;
    sampled[d] = mode;
    beat_count[d] = 0;
    epoch[d]++;
    confirmed[d] = 0;
    good_run[d] = 0;
    uncorrectable_run[d] = 0;
    count(d, "align_acquired");
    emit(EV_ALIGN_ACQUIRED, d, 0, now);
  endfunction

  function void unstripe(int d, logic [PcsW-1:0] data);
    int n = 1 << sampled[d].width;
    int first = 8 * n * beat_count[d];
    int logical;
    int physical;
    for (int k = 0; k < 8 * n; k++) begin
      logical = k % n;
      physical = sampled[d].reverse ? n - 1 - logical : logical;
      buffer[d][8*(first+k)+:8] = data[64*physical+8*(k/n)+:8];
    end
  endfunction

  // Follow one cycle of PCS input
  function void observe_pcs(int d, longint now, bit valid, bit os, bit sod, logic [PcsW-1:0] data,
                            mode_t mode, blm_flit_rec rec);
    if (aligned[d] && mode != sampled[d]) lose(d, now);

    if (!aligned[d]) begin
      unaligned_cycles[d]++;
      if (unaligned_cycles[d] == longint'(cfg.reseed_cycles) + 1 && (known[d] || e_known[d])) begin
        forget_sequence(d, 1);
      end
    end

    if (!valid) return;

    if (os) begin
      count(d, "os_beat");
      if (aligned[d] && beat_count[d] > 0) lose(d, now);
      last_os[d] = 1;
      return;
    end

    if (aligned[d] && sod && beat_count[d] > 0) lose(d, now);
    if (!aligned[d] && (sod || last_os[d]) && mode.width != WIDTH_RSVD) acquire(d, mode, now);
    last_os[d] = 0;
    if (!aligned[d]) return;

    if (beat_count[d] == 0) buffer_rec[d] = rec;
    unstripe(d, data);
    beat_count[d]++;
    if (beat_count[d] == 32 / (1 << sampled[d].width)) begin
      beat_count[d] = 0;
      waiting_flit[d].push_back(buffer[d]);
      waiting_rec[d].push_back(buffer_rec[d]);
      waiting_ts[d].push_back(now);
      waiting_epoch[d].push_back(epoch[d]);
    end
  endfunction

  // Give the decoder one waiting flit when it is free, four cycles a flit
  function void serve_decoder(longint now);
    int d;
    if (now < decoder_free) return;
    if (waiting_ts[0].size() > 0 && waiting_ts[1].size() > 0) d = tie_winner;
    else if (waiting_ts[0].size() > 0) d = 0;
    else if (waiting_ts[1].size() > 0) d = 1;
    else return;
    tie_winner = 1 - d;
    decoder_free = now + BeatsPerFlit;
    decoded_rec[d] = waiting_rec[d][0];
    decoded_at[d] = now;
    flit_arrival(d, waiting_flit[d].pop_front(), waiting_rec[d].pop_front(), waiting_ts[d].pop_front(),
                 waiting_epoch[d].pop_front());
  endfunction

  // Feed the verdict back to the aligner
  function void align_verdict(int d, flit_status_e status, longint now);
    if (!confirmed[d]) begin
      if (is_good(status)) begin
        good_run[d]++;
        if (good_run[d] == 2) confirmed[d] = 1;
      end else begin
        $error("model: dir %0d bad flit at %0d before alignment is confirmed, which the stimulus must avoid",
               d, now);
      end
      return;
    end
    if (status == FLIT_UNCORRECTABLE) begin
      uncorrectable_run[d]++;
      if (cfg.uncorrectable_limit != 0 && uncorrectable_run[d] >= cfg.uncorrectable_limit) begin
        $error("model: dir %0d reached the uncorrectable limit at %0d, which the stimulus must avoid",
               d, now);
      end
    end else begin
      uncorrectable_run[d] = 0;
    end
  endfunction

  // Decode, check and track one flit

  function void flit_arrival(int d, blm_ref_code_pkg::flit_t flit, blm_flit_rec rec, longint now, int flit_epoch);
    blm_ref_code_pkg::fec_decode_t decoded;
    flit_status_e status;
    link_hdr_t hdr;
    link_hdr_t raw_hdr;
    bit is_new;

    decoded = code.fec_decode(flit);
    status = code.flit_status(decoded.result, decoded.flit);
    hdr = code.get_header(decoded.flit);
    align_verdict(d, status, now);

    count(d, "align_flit");
    if (decoded.result == FEC_CORRECTED) count(d, "fec_symbols", decoded.symbols);
    case (status)
      FLIT_CLEAN: count(d, "crc_clean");
      FLIT_CORRECTED: count(d, "crc_corrected");
      FLIT_UNCORRECTABLE: count(d, "crc_uncorrectable");
      FLIT_MISCORRECTED: count(d, "crc_miscorrected");
      default: count(d, "crc_error");
    endcase

    if (!is_good(status)) begin
      bad_count[d]++;
      case (status)
        FLIT_UNCORRECTABLE: emit(EV_FLIT_UNCORRECTABLE, d, hdr.seq, now);
        FLIT_MISCORRECTED: begin
          // Accept the sequence from before or after the wrong correction, because the
          // specification does not say which one is reported.
          emit(EV_FLIT_MISCORRECTED, d, hdr.seq, now);
          raw_hdr = code.get_header(flit);
          if (raw_hdr.seq != hdr.seq) sb.alias_event(EV_FLIT_MISCORRECTED, d, raw_hdr.seq, hdr.seq);
          if (cfg.verbose) $display("[%0d] model: dir %0d miscorrected flit, seq %0d as received, %0d corrected", now, d, raw_hdr.seq, hdr.seq);
        end
        default: emit(EV_FLIT_CRC_ERROR, d, hdr.seq, now);
      endcase
      return;
    end

    if (!(hdr.ftype inside {FTYPE_IDLE, FTYPE_PAYLOAD}) || hdr.nak == NAK_RSVD) begin
      count(d, "track_reserved");
      emit(EV_FLIT_RESERVED, d, hdr.seq, now);
      return;
    end

    if (hdr.ftype == FTYPE_IDLE) begin
      count(d, "track_idle");
      route_ack(d, hdr, now);
      return;
    end

    // Seed an unknown state only from a flit sent for the first time
    is_new = known[d] ? seq_ahead(hdr.seq, highest[d]) : !hdr.replay;
    match_flit(d, hdr, is_new, decoded.flit, rec, now);
    if (is_new) begin
      count(d, "track_new");

      // Lower the bad count only by the distance a replay moves the highest sequence. Clearing
      // it would make the far end's ACK of a later bad flit look like an ACK of an unsent flit.
      if (known[d] && hdr.replay) begin
        bad_count[d] -= seq_dist(hdr.seq, highest[d]);
        if (bad_count[d] < 0) bad_count[d] = 0;
      end else begin
        bad_count[d] = 0;
      end
      known[d] = 1;
      highest[d] = hdr.seq;
    end else begin
      count(d, "track_repeat");
    end

    // End the exemption at the first good payload flit after the loss. A flit that was whole
    // before the loss may or may not end it, since the pipeline order of the two is not specified.
    if (flit_epoch > loss_epoch[d]) ack_exempt[d] = EXEMPT_NONE;
    else if (ack_exempt[d] == EXEMPT_FULL) ack_exempt[d] = EXEMPT_MAYBE;

    rebuild_flit(d, hdr, decoded.flit, status, rec, now);
    route_ack(d, hdr, now);
  endfunction

  // Route the ACK and NAK of a good flit to the opposite direction
  function void route_ack(int d, link_hdr_t hdr, longint now);
    int o = 1 - d;
    count(d, "track_ack");
    if (hdr.nak == NAK_SELECTIVE) count(d, "track_nak_selective");
    if (hdr.nak == NAK_GOBACK) count(d, "track_nak_goback");

    if (known[o] && seq_ahead(hdr.ack, highest[o]) && seq_dist(hdr.ack, highest[o]) > bad_count[o]
        && ack_exempt[o] != EXEMPT_FULL) begin
      if (ack_exempt[o] == EXEMPT_MAYBE) begin
        ack_unsent_optional[d]++;
        sb.expect_optional_event(EV_ACK_UNSENT, d, hdr.ack);
      end else begin
        count(d, "track_ack_unsent");
        emit(EV_ACK_UNSENT, d, hdr.ack, now);
      end
      if (cfg.verbose) begin
        $display("[%0d] model: dir %0d ACK %0d of unsent flit%s, highest of dir %0d is %0d with %0d bad", now, d, hdr.ack,
                 pick(ack_exempt[o] == EXEMPT_MAYBE, " (optional)", ""), o, highest[o], bad_count[o]);
      end
    end

    match_ack(o, hdr, now);
    rebuild_ack(o, hdr, now);
  endfunction

  // Match replays

  function void match_ack(int o, link_hdr_t hdr, longint now);
    int nak_seq = seq_dist(hdr.ack, -1);
    blm_nak_timer timer;

    // Stop the timers that the ACK answers
    foreach (nak_timers[k]) begin
      if (nak_timers[k].dir == o && !nak_timers[k].stopped && !seq_behind(hdr.ack, nak_timers[k].seq)) begin
        nak_timers[k].stopped = 1;
      end
    end
    if (selective_pending[o] && !seq_behind(hdr.ack, selective_seq[o])) begin
      selective_pending[o] = 0;
      count(o, "nak_answered_unseen");
    end

    if (hdr.nak == NAK_NONE) return;
    timer = new();
    timer.dir = o;
    timer.seq = nak_seq;
    timer.start_ts = now;
    nak_timers.push_back(timer);
    if (hdr.nak == NAK_SELECTIVE) begin
      selective_pending[o] = 1;
      selective_seq[o] = nak_seq;
      selective_ts[o] = now;
    end else begin
      selective_pending[o] = 0;
      goback_valid[o] = 1;
      goback_first[o] = nak_seq;
      goback_last[o] = highest[o];
      goback_ts[o] = now;
    end
  endfunction

  function void stop_timer(int d, int seq);
    foreach (nak_timers[k]) begin
      if (nak_timers[k].dir == d && nak_timers[k].seq == seq) nak_timers[k].stopped = 1;
    end
  endfunction

  function void match_flit(int d, link_hdr_t hdr, bit is_new, blm_ref_code_pkg::flit_t flit, blm_flit_rec rec,
                           longint now);
    int s = hdr.seq;
    int index = s % 256;
    bit recorded = table_valid[d][index] && table_high[d][index] == s / 256;
    signature_t signature = code.signature(flit);
    blm_replay_item item;

    if (hdr.replay || (recorded && !is_new)) begin
      item = new();
      item.dir = d;
      item.seq = s;
      item.rec = rec;
      item.content_ok = 1;

      if (known[d] && seq_ahead(s, highest[d]) && seq_dist(s, highest[d]) > bad_count[d]) begin
        emit(EV_REPLAY_UNSENT, d, s, now);
      end
      if (recorded && table_signature[d][index] != signature) begin
        item.content_ok = 0;
        emit(EV_REPLAY_MISMATCH, d, s, now);
      end

      if (selective_pending[d] && selective_seq[d] == s) begin
        item.replay_class = REPLAY_SELECTIVE;
        item.nak_seq = s;
        item.pair_ts = selective_ts[d];
        selective_pending[d] = 0;
        stop_timer(d, s);
        timeout_active[d] = 0;
      end else if (goback_valid[d] && !seq_behind(s, goback_first[d]) && !seq_ahead(s, goback_last[d])) begin
        item.replay_class = REPLAY_GOBACK;
        item.nak_seq = goback_first[d];
        item.pair_ts = goback_ts[d];
        stop_timer(d, goback_first[d]);
        if (s == goback_last[d]) goback_valid[d] = 0;
        timeout_active[d] = 0;
      end else begin
        item.replay_class = REPLAY_TIMEOUT;
        if (!(timeout_active[d] && timeout_next[d] == s)) begin
          timeout_active[d] = 1;
          timeout_ts[d] = now;
        end
        timeout_next[d] = seq_dist(s, -1);
        item.nak_seq = s;
        item.pair_ts = timeout_ts[d];
      end
      sb.expect_replay(item);
    end else begin
      timeout_active[d] = 0;
      if (goback_valid[d] && seq_ahead(s, goback_last[d])) goback_valid[d] = 0;
    end

    table_valid[d][index] = 1;
    table_high[d][index] = s / 256;
    table_signature[d][index] = signature;
  endfunction

  // Rebuild the stream

  // Note when a released position leaves the DUT: four cycles a flit at best, six with stalls
  function void note_release(int d, longint now, int cycles_fast, int cycles_slow);
    longint fast = release_fast[d].size() > 0 ? release_fast[d][$] : now;
    longint slow = release_slow[d].size() > 0 ? release_slow[d][$] : now + 8;
    if (fast < now) fast = now;
    if (slow < now + 8) slow = now + 8;
    release_fast[d].push_back(fast + cycles_fast);
    release_slow[d].push_back(slow + cycles_slow);
  endfunction

  // Bound the DUT's delivery pointer at time now
  function void lagging_e(int d, longint now, output int e_fast, output int e_slow);
    int behind_fast = 0;
    while (release_slow[d].size() > 0 && release_slow[d][0] <= now) begin
      void'(release_slow[d].pop_front());
      void'(release_fast[d].pop_front());
    end
    for (int k = release_fast[d].size() - 1; k >= 0 && release_fast[d][k] > now; k--) behind_fast++;
    e_fast = seq_dist(e_seq[d], behind_fast);
    e_slow = seq_dist(e_seq[d], release_slow[d].size());
  endfunction

  function void deliver_held(int d, longint now);
    while (held[d].exists(e_seq[d])) begin
      sb.expect_item(held[d][e_seq[d]]);
      count(d, "rebuild_delivered");
      note_release(d, now, 4, 6);
      gap_declared[d][e_seq[d]] = 0;
      late_either[d][e_seq[d]] = 0;
      held[d].delete(e_seq[d]);
      e_seq[d] = seq_dist(e_seq[d], -1);
    end
  endfunction

  // Deliver or declare a gap for every position before limit
  function void advance_to(int d, int limit, gap_reason_e reason, longint now);
    int first = -1;
    int length = 0;

    while (seq_ahead(limit, e_seq[d])) begin
      if (held[d].exists(e_seq[d])) begin
        close_run(d, first, length, reason, now);
        first = -1;
        length = 0;
        deliver_held(d, now);
        continue;
      end
      if (first < 0) first = e_seq[d];
      length++;
      note_release(d, now, 0, 1);
      gap_declared[d][e_seq[d]] = 1;
      late_either[d][e_seq[d]] = 0;
      gap_time[d][e_seq[d]] = now;
      gap_shown_by[d][e_seq[d]] = release_slow[d][$];
      e_seq[d] = seq_dist(e_seq[d], -1);
    end
    close_run(d, first, length, reason, now);
    deliver_held(d, now);
  endfunction

  function void close_run(int d, int first, int length, gap_reason_e reason, longint now);
    blm_stream_item item;
    if (first < 0) return;
    count(d, "rebuild_gap");
    count(d, "rebuild_gap_seqs", length);
    for (int k = 0; k < length; k++) begin
      item = new();
      item.dir = d;
      item.gap = 1;
      item.reason = reason;
      item.seq = seq_dist(first, -k);
      item.ts = now;
      sb.expect_item(item);
    end
  endfunction

  function bit nak_covers(int d, int e);
    if (!far_nak_pending[d]) return 0;
    if (far_nak_kind[d] == NAK_SELECTIVE) return far_nak_seq[d] == e;
    return !seq_behind(e, far_nak_seq[d]);
  endfunction

  // Follow the far end's ACK and NAK, ignored while the sequence state is unknown
  function void rebuild_ack(int o, link_hdr_t hdr, longint now);
    int retire_at;

    if (!e_known[o]) return;

    // Retire a go-back NAK only once the far end has everything up to H, because the flits
    // dropped beyond the window are still on their way as go-back copies
    if (far_nak_pending[o]) begin
      retire_at = far_nak_kind[o] == NAK_GOBACK ? far_nak_high[o] : far_nak_seq[o];
      if (!seq_behind(hdr.ack, retire_at)) far_nak_pending[o] = 0;
    end

    if (!seq_behind(hdr.ack, e_seq[o])) advance_to(o, seq_dist(hdr.ack, -1), GAP_LOST, now);

    if (hdr.nak != NAK_NONE) begin
      far_nak_pending[o] = 1;
      far_nak_kind[o] = nak_kind_e'(hdr.nak);
      far_nak_seq[o] = seq_dist(hdr.ack, -1);
      far_nak_high[o] = highest[o];
      if (cfg.verbose) begin
        $display("[%0d] model: dir %0d rebuilder takes a %s NAK for %0d, highest %0d", now, o,
                 pick(hdr.nak == NAK_SELECTIVE, "selective", "go-back"), far_nak_seq[o], highest[o]);
      end
    end
  endfunction

  // Classify a flit behind E. Only the first copy after the marker is a late replay, and a copy
  // that meets a marker not yet shown may be either, so the next copy may be the late one.
  function void rebuild_behind(int d, int s, longint now);
    bit recent = now - gap_time[d][s] < 48 || now <= gap_shown_by[d][s];

    if (gap_declared[d][s] && seq_dist(e_seq[d], s) <= 64) begin
      gap_declared[d][s] = 0;
      count(d, "rebuild_late_replay");
      if (recent) begin
        sb.expect_optional_event(EV_LATE_REPLAY, d, s);
        late_either[d][s] = 1;
        ambiguous[d]++;
      end else begin
        emit(EV_LATE_REPLAY, d, s, now);
      end
    end else if (late_either[d][s] && seq_dist(e_seq[d], s) <= 64) begin
      late_either[d][s] = 0;
      count(d, "rebuild_duplicate");
      sb.expect_optional_event(EV_LATE_REPLAY, d, s);
      ambiguous[d]++;
    end else begin
      count(d, "rebuild_duplicate");
    end
    if (cfg.verbose) $display("[%0d] model: dir %0d flit %0d behind E %0d%s", now, d, s, e_seq[d], pick(recent, ", gap recent", ""));
  endfunction

  function void rebuild_flit(int d, link_hdr_t hdr, blm_ref_code_pkg::flit_t flit, flit_status_e status,
                             blm_flit_rec rec, longint now);
    blm_stream_item item = new();
    int s = hdr.seq;
    int offset;
    int e_fast;
    int e_slow;
    int outcome;
    bit drop_any = 0;
    bit drop_all = 1;

    item.dir = d;
    item.gap = 0;
    item.seq = s;
    item.status = status;
    item.ts = now;
    item.rec = rec;
    item.data = flit;
    for (int k = 0; k < 8; k++) item.data[8*(CrcFirst+k)+:8] = now[63-8*k-:8];
    item.data[8*FecFirst+:8] = 8'(status);
    for (int k = FecFirst + 1; k < FlitBytes; k++) item.data[8*k+:8] = 8'h00;

    // Seed E from the first good flit sent for the first time, behind a realign gap only after
    // an outage. An old copy is only a repeat.
    if (!e_known[d]) begin
      if (hdr.replay) begin
        count(d, "rebuild_duplicate");
        if (cfg.verbose) $display("[%0d] model: dir %0d drops replay %0d while the state is unknown", now, d, s);
        return;
      end
      if (outage[d]) begin
        blm_stream_item marker = new();
        marker.dir = d;
        marker.gap = 1;
        marker.reason = GAP_REALIGN;
        marker.seq = s;
        marker.ts = now;
        sb.expect_item(marker);
        count(d, "rebuild_gap");
        count(d, "rebuild_window_drop", held[d].num());
        if (cfg.verbose) $display("[%0d] model: dir %0d realigns at %0d, %0d held flits discarded", now, d, s, held[d].num());
      end
      held[d].delete();
      e_known[d] = 1;
      e_seq[d] = s;
      outage[d] = 0;
    end

    // Offer a later copy of a flit whose first copy the DUT may have dropped
    if (maybe_items[d].exists(s)) maybe_items[d][s].alternatives.push_back(item);

    offset = seq_dist(s, e_seq[d]);
    if (offset >= 512) begin
      rebuild_behind(d, s, now);
      return;
    end

    // Test the window at every place the DUT's pointer can be while it releases a run
    lagging_e(d, now, e_fast, e_slow);
    for (int e = e_slow; ; e = seq_dist(e, -1)) begin
      outcome = seq_dist(s, e) >= HoldWindow && seq_dist(s, e) < 512 && nak_covers(d, e);
      drop_any |= outcome;
      drop_all &= outcome;
      if (e == e_fast) break;
    end
    if (drop_all || (offset >= HoldWindow && nak_covers(d, e_seq[d]))) begin
      count(d, "rebuild_window_drop");
      if (cfg.verbose) $display("[%0d] model: dir %0d drops %0d beyond the window of E %0d", now, d, s, e_seq[d]);
      return;
    end
    if (offset < HoldWindow && held[d].exists(s)) begin
      count(d, "rebuild_duplicate");
      return;
    end

    // Take either copy where the window test depends on how far the release has got
    if (drop_any) begin
      item.maybe = 1;
      maybe_items[d][s] = item;
      ambiguous[d]++;
      if (cfg.verbose) $display("[%0d] model: dir %0d stores %0d, which the DUT may drop (E %0d to %0d)", now, d, s, e_slow, e_fast);
    end
    if (offset >= HoldWindow) begin
      if (cfg.verbose) begin
        $display("[%0d] model: dir %0d flit %0d beyond the window of E %0d, far NAK %s kind %0d seq %0d", now, d, s,
                 e_seq[d], pick(far_nak_pending[d], "pending", "none"), far_nak_kind[d], far_nak_seq[d]);
      end
      advance_to(d, seq_dist(s, HoldWindow - 1), GAP_OVERFLOW, now);
    end
    held[d][s] = item;
    deliver_held(d, now);
  endfunction

  // Expire no-replay timers
  function void expire_timers(longint now);
    foreach (nak_timers[k]) begin
      if (!nak_timers[k].stopped && !nak_timers[k].reported
          && now - nak_timers[k].start_ts > longint'(cfg.nak_timeout)) begin
        nak_timers[k].reported = 1;
        emit(EV_NAK_NO_REPLAY, nak_timers[k].dir, nak_timers[k].seq, nak_timers[k].start_ts + cfg.nak_timeout);
      end
    end
    while (nak_timers.size() > 0 && (nak_timers[0].stopped || nak_timers[0].reported)) begin
      void'(nak_timers.pop_front());
    end
  endfunction

endclass
