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

// Sequence numbering of a direction, as the tracker keeps it
typedef enum int {
  SEQ_UNSEEDED = 0,
  SEQ_KNOWN,
  SEQ_LOST
} seq_state_e;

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

// No-replay timer of a NAK, with the arrival time of the flit that stopped it
class blm_nak_timer;
  int dir;
  int seq;
  nak_kind_e kind;
  longint start_ts;
  bit stopped;
  bit by_ack;
  longint stop_ts;
  bit expected;
  int unsigned timeout;
endclass

// Far end's ACK, held until the rebuilder may release and gap up to it
class blm_deferred_ack;
  int dir;
  link_hdr_t hdr;
  longint ts;
  longint take;
  longint decided;
  longint reach;
endclass

class blm_ref_model;

  // Cycles after a timer runs out at which the model settles it, beyond any flit still in decode
  localparam int TimerSettle = 32;

  // Cycles before the run-out in which a stopping flit may or may not be in time
  localparam int TimerRace = 24;

  // Cycles from the model's decoder take of a flit to the decoder's read of its beat 0 (D), and
  // from D to the rebuilder's take of the ack it carries and to its decision
  localparam int DecodeRead = 3;
  localparam int AckTakeLag = 12;
  localparam int DecideLag = 14;

  // Latest read of a copy of P, after the carrier's read and after a copy already waited for, that
  // holds back an ACK's gaps
  localparam int CopyWaitReach = 6;
  localparam int CopyChainReach = 8;

  // Outages and runs of bad flits that count as long
  localparam int LongOutageBeats = 4096;
  localparam int LongBadRun = 512;
  localparam int LostBadRun = 256;

  blm_tb_cfg cfg;
  blm_ref_code_pkg::blm_ref_code code;
  blm_scoreboard sb;

  // Aligner
  bit enabled = 1;
  longint disabled_since;
  bit aligned[NumDir];
  mode_t sampled[NumDir];
  int beat_count[NumDir];
  blm_ref_code_pkg::flit_t buffer[NumDir];
  blm_flit_rec buffer_rec[NumDir];
  bit last_os[NumDir];
  bit confirmed[NumDir];
  int good_run[NumDir];
  int uncorrectable_run[NumDir];
  longint outage_beats[NumDir];
  bit status_next[NumDir];
  bit status_late[NumDir];

  // Flits waiting for the shared decoder
  blm_ref_code_pkg::flit_t waiting_flit[NumDir][$];
  blm_flit_rec waiting_rec[NumDir][$];
  longint waiting_ts[NumDir][$];
  int waiting_epoch[NumDir][$];
  longint decoder_free;
  int chosen;
  int last_served;

  // Last flit given to the decoder per direction
  blm_flit_rec decoded_rec[NumDir];
  longint decoded_at[NumDir];

  // Tracker
  seq_state_e seq_state[NumDir];
  int highest[NumDir];
  int missed[NumDir];
  int bad_run[NumDir];
  bit long_loss[NumDir];
  longint lost_since[NumDir];
  bit loss_ended[NumDir];

  // Acquisitions since reset, and the ACK_UNSENT exemption of a direction that lost alignment
  int epoch[NumDir];
  int loss_epoch[NumDir];
  exempt_e ack_exempt[NumDir];
  longint ack_unsent_optional[NumDir];

  // Unsent acknowledgements seen while SEQ_EN was set, which set IRQ_STATUS.ACK_UNSENT
  longint ack_unsent_irq[NumDir];
  longint ack_unsent_irq_optional[NumDir];

  // Matcher
  bit table_valid[NumDir][ReplayEntries];
  int table_high[NumDir][ReplayEntries];
  signature_t table_signature[NumDir][ReplayEntries];
  bit selective_pending[NumDir];
  int selective_seq[NumDir];
  longint selective_ts[NumDir];
  bit goback_open[NumDir];
  int goback_start[NumDir];
  int goback_latest[NumDir];
  longint goback_ts[NumDir];
  bit goback_answered[NumDir];
  int goback_end[NumDir];
  bit goback_end_known[NumDir];
  bit goback_begun[NumDir];
  bit goback_own[NumDir];
  bit goback_end_acked[NumDir];
  bit last_payload_valid[NumDir];
  int last_payload_seq[NumDir];
  bit last_new_valid[NumDir];
  int last_new_seq[NumDir];
  bit timeout_active[NumDir];
  int timeout_last[NumDir];
  int timeout_first[NumDir];
  longint timeout_ts[NumDir];
  blm_nak_timer nak_timers[$];

  // Verdicts of each direction since the last good flit of the other, which carries its NAKs
  int since_carrier[NumDir];

  // Counts the specification leaves open, as a slack around the model's own count
  longint stat_slack[NumDir][string];

  // Rebuilder, which acts on each far-end ACK one decoded flit late
  bit e_known[NumDir];
  bit outage[NumDir];
  blm_deferred_ack deferred[$];
  int e_seq[NumDir];
  blm_stream_item held[NumDir][int];
  bit gap_declared[NumDir][SeqMod];
  bit far_nak_pending[NumDir];
  bit far_nak_covering[NumDir];
  nak_kind_e far_nak_kind[NumDir];
  int far_nak_seq[NumDir];
  int far_nak_high[NumDir];

  // Rebuilder counts that the model leaves open, none under the current rules
  int ambiguous[NumDir];

  // Statistics by counter name
  longint stats[NumDir][string];

  // Every flit record in verdict order, kept only when a test asks for it
  bit keep_flit_log;
  blm_cap_flit flit_log[$];

  function new(blm_tb_cfg cfg, blm_ref_code_pkg::blm_ref_code code, blm_scoreboard sb);
    this.cfg = cfg;
    this.code = code;
    this.sb = sb;
    for (int d = 0; d < NumDir; d++) begin
      clear_direction(d);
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
    seq_state[d] = SEQ_UNSEEDED;
    missed[d] = 0;
    bad_run[d] = 0;
    outage_beats[d] = 0;
    status_next[d] = 0;
    status_late[d] = 0;
    since_carrier[d] = 0;
    ack_exempt[d] = EXEMPT_NONE;
    held[d].delete();
    forget_sequence(d);
  endfunction

  function void forget_sequence(int d);
    e_known[d] = 0;
    outage[d] = 0;
    for (int i = 0; i < ReplayEntries; i++) table_valid[d][i] = 0;
    for (int i = 0; i < SeqMod; i++) gap_declared[d][i] = 0;
    clear_naks(d);
    far_nak_pending[d] = 0;
  endfunction

  // Drop the NAK records of a direction and their timers
  function void clear_naks(int d);
    last_payload_valid[d] = 0;
    last_new_valid[d] = 0;
    selective_pending[d] = 0;
    goback_open[d] = 0;
    timeout_active[d] = 0;
    for (int k = nak_timers.size() - 1; k >= 0; k--) if (nak_timers[k].dir == d) nak_timers.delete(k);
  endfunction

  function void clear_decoder();
    for (int d = 0; d < NumDir; d++) begin
      waiting_flit[d].delete();
      waiting_rec[d].delete();
      waiting_ts[d].delete();
      waiting_epoch[d].delete();
    end
    decoder_free = 0;
    chosen = 0;
    last_served = 1;
  endfunction

  function void reset_all();
    enabled = 1;
    clear_decoder();
    for (int d = 0; d < NumDir; d++) begin
      clear_direction(d);
      stats[d].delete();
      stat_slack[d].delete();
      ack_unsent_irq[d] = 0;
      ack_unsent_irq_optional[d] = 0;
    end
    nak_timers.delete();
    deferred.delete();
  endfunction

  function void clear_stats();
    for (int d = 0; d < NumDir; d++) begin
      stats[d].delete();
      stat_slack[d].delete();
    end
  endfunction

  // Let the DUT's count be above the model's by one more (up) or below it by one more (down)
  function void allow(int dir, string name, bit up = 1);
    string key = {name, up ? "/up" : "/down"};
    if (!stat_slack[dir].exists(key)) stat_slack[dir][key] = 0;
    stat_slack[dir][key]++;
  endfunction

  function longint slack(int dir, string name, bit up);
    string key = {name, up ? "/up" : "/down"};
    return stat_slack[dir].exists(key) ? stat_slack[dir][key] : 0;
  endfunction

  function void flush();
    clear_decoder();
    for (int d = 0; d < NumDir; d++) begin
      clear_direction(d);
    end
    nak_timers.delete();
    deferred.delete();
  endfunction

  // The sequence rules report only while CHECK_CTRL.SEQ_EN is set
  function void emit(event_code_e code_value, int dir, int seq, longint ts);
    if (code_value inside {EV_REPLAY_MISMATCH, EV_REPLAY_UNSENT, EV_NAK_NO_REPLAY, EV_ACK_UNSENT} && !cfg.seq_en) return;
    sb.expect_event(code_value, dir, seq, ts);
  endfunction

  function void emit_optional(event_code_e code_value, int dir, int seq);
    if (code_value inside {EV_REPLAY_MISMATCH, EV_REPLAY_UNSENT, EV_NAK_NO_REPLAY, EV_ACK_UNSENT} && !cfg.seq_en) return;
    sb.expect_optional_event(code_value, dir, seq);
  endfunction

  function void miss(int d);
    if (missed[d] < 1023) missed[d]++;
  endfunction

  // Lose a known sequence state after a long outage or run of bad flits
  function void lose_state(int d, longint now);
    lost_since[d] = now;
    seq_state[d] = SEQ_LOST;
    for (int i = 0; i < ReplayEntries; i++) table_valid[d][i] = 0;
    outage[d] = 1;
    loss_ended[d] = 0;
    long_loss[d] = 0;
    sb.allow_realign(d);
    sb.shadow.allow_realign(d);
    if (cfg.verbose) $display("[%0d] model: dir %0d sequence state lost", now, d);
  endfunction

  // Lose and acquire alignment

  function void lose(int d, longint now, bit report = 1);
    aligned[d] = 0;
    beat_count[d] = 0;
    loss_epoch[d] = epoch[d];
    ack_exempt[d] = EXEMPT_FULL;
    if (!report) return;
    count(d, "align_lost");
    emit(EV_ALIGN_LOST, d, 0, now);
  endfunction

  // Follow CTRL.ENABLE. Clearing it loses alignment without a report, and beats are dropped until
  // it is set again. Tests change it only while the link is paused, because the model does not
  // follow the cycle in which the aligner sees the new value.
  function void set_enable(bit on, longint now);
    if (!on) begin
      for (int d = 0; d < NumDir; d++) if (aligned[d]) lose(d, now, 0);
      disabled_since = now;
    end else begin
      // Let the scoreboard take the flits dropped meanwhile as unseen by the monitor
      for (int d = 0; d < NumDir; d++) sb.note_lost_window(d, disabled_since, now);
    end
    enabled = on;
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

    // Count the data beats of an outage, one missed flit per eight, from the alignment status,
    // which is two cycles behind the lane beats
    status_late[d] = status_next[d];
    status_next[d] = aligned[d];
    if (status_late[d]) outage_beats[d] = 0;
    if (!status_late[d] && valid && !os) begin
      if (outage_beats[d] % 8 == 0) miss(d);
      outage_beats[d]++;
      if (seq_state[d] == SEQ_KNOWN && outage_beats[d] > longint'(cfg.reseed_cycles)) lose_state(d, now);
      if (seq_state[d] == SEQ_LOST && !loss_ended[d] && outage_beats[d] >= LongOutageBeats) long_loss[d] = 1;
    end

    if (!valid) return;

    // Drop the beats while CTRL.ENABLE is clear, but keep watching for ordered sets
    if (!enabled) begin
      last_os[d] = os;
      return;
    end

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

  // Give the decoder one waiting flit when it is free, four cycles a flit. In the last cycle of a
  // flit, and in every idle cycle, the decoder chooses for the next cycle the one direction that
  // is ready, or else the direction it did not serve last, and it starts only a flit of the chosen
  // direction. A flit is ready in the model's cycle of its arrival, three cycles before the
  // decoder can read its beat 0.
  function void serve_decoder(longint now);
    int other;
    serve_chosen(now);
    other = 1 - last_served;
    if (now + 1 < decoder_free) return;
    if (waiting_ts[other].size() > 0 || waiting_ts[last_served].size() == 0) chosen = other;
    else chosen = last_served;
  endfunction

  function void serve_chosen(longint now);
    blm_ref_code_pkg::fec_decode_t decoded;
    link_hdr_t hdr;
    int d;
    blm_deferred_ack waited[$];

    if (now < decoder_free || waiting_ts[chosen].size() == 0) begin
      settle_deferred(now + DecodeRead);
      return;
    end
    d = chosen;
    last_served = d;
    decoder_free = now + BeatsPerFlit;
    decoded_rec[d] = waiting_rec[d][0];
    decoded_at[d] = now;

    // Let a copy of P that the decoder reads in time hold back the ACK's gaps, which are then
    // declared at that copy's decision
    decoded = code.fec_decode(waiting_flit[d][0]);
    hdr = code.get_header(decoded.flit);
    settle_deferred(now + DecodeRead, d, hdr.seq);
    foreach (deferred[k]) if (deferred[k].dir == d) waited.push_back(deferred[k]);
    flit_arrival(d, waiting_flit[d].pop_front(), decoded, waiting_rec[d].pop_front(), waiting_ts[d].pop_front(),
                 waiting_epoch[d].pop_front());

    // Extend the wait to a further copy of the new P that the decoder reads while this one waits
    foreach (waited[k]) begin
      waited[k].decided = now + DecodeRead + DecideLag;
      waited[k].reach = now + DecodeRead + CopyChainReach;
    end
  endfunction

  // Apply, in order per direction, the ACKs that a flit read in cycle read cannot hold back. A
  // flit of direction dir naming P holds back the oldest ACK of its direction when it is read in
  // reach, and every later one with it. ACKs taken by the cycle of an earlier ACK's decision join
  // that decision with the latest of them, since the rebuilder keeps only the latest ACK, and an
  // ACK that P has passed is dropped, as the rebuilder moves it with E.
  function void settle_deferred(longint read, int dir = -1, int seq = -1);
    blm_deferred_ack kept[$];
    bit held_back[NumDir];
    bit consumed[int];
    int latest;

    foreach (deferred[k]) begin
      blm_deferred_ack item = deferred[k];
      int o = item.dir;
      if (consumed.exists(k) || !e_known[o] || seq_behind(item.hdr.ack, e_seq[o])) continue;
      if (held_back[o] || (read <= item.reach && (o != dir || seq == e_seq[o]))) begin
        held_back[o] = 1;
        kept.push_back(item);
        continue;
      end
      latest = k;
      for (int m = k + 1; m < deferred.size(); m++) begin
        if (deferred[m].dir != o) continue;
        if (deferred[m].take > item.decided) break;
        consumed[m] = 1;
        latest = m;
      end
      rebuild_release(o, deferred[latest].hdr, deferred[latest].ts, item.decided);
    end
    deferred = kept;
  endfunction

  // Keep the ACK of the flit the decoder has just taken for direction o's rebuilder
  function void defer_ack(int o, link_hdr_t hdr, longint now);
    blm_deferred_ack item = new();
    item.dir = o;
    item.hdr = hdr;
    item.ts = now;
    item.take = decoded_at[1-o] + DecodeRead + AckTakeLag;
    item.decided = item.take;
    item.reach = decoded_at[1-o] + DecodeRead + CopyWaitReach;
    deferred.push_back(item);
  endfunction

  // Feed the verdict back to the aligner. A bad verdict of the current acquisition before it is
  // confirmed loses alignment, which a test follows only with the direction paused after that flit,
  // because the aligner acts on the verdict some cycles later than this.
  function void align_verdict(int d, flit_status_e status, longint now, int flit_epoch);
    if (!confirmed[d]) begin
      if (is_good(status)) begin
        good_run[d]++;
        if (good_run[d] == 2) confirmed[d] = 1;
      end else if (aligned[d] && flit_epoch == epoch[d]) begin
        lose(d, now);
      end
      return;
    end
    if (status == FLIT_UNCORRECTABLE) begin
      uncorrectable_run[d]++;
      // The aligner acts on the verdict some cycles later than this, so a test that reaches the
      // limit pauses the direction after the run
      if (cfg.uncorrectable_limit != 0 && uncorrectable_run[d] >= cfg.uncorrectable_limit) lose(d, now);
    end else begin
      uncorrectable_run[d] = 0;
    end
  endfunction

  // Decode, check and track one flit

  function void flit_arrival(int d, blm_ref_code_pkg::flit_t flit, blm_ref_code_pkg::fec_decode_t decoded,
                            blm_flit_rec rec, longint now, int flit_epoch);
    flit_status_e status;
    link_hdr_t hdr;
    link_hdr_t raw_hdr;
    bit is_new;
    bit unsent;
    bit unsent_either;
    int ahead;

    status = code.flit_status(decoded.result, decoded.flit);
    hdr = code.get_header(decoded.flit);
    align_verdict(d, status, now, flit_epoch);

    // Retire the NAKs of this direction once its carrier has been unseen for 256 verdicts
    if (since_carrier[d] >= 256) retire_naks(d, now);
    since_carrier[d]++;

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
      miss(d);
      bad_run[d]++;

      if (seq_state[d] == SEQ_KNOWN && bad_run[d] > LostBadRun) lose_state(d, now);
      if (seq_state[d] == SEQ_LOST && !loss_ended[d] && bad_run[d] >= LongBadRun) long_loss[d] = 1;
      case (status)
        FLIT_UNCORRECTABLE: emit(EV_FLIT_UNCORRECTABLE, d, hdr.seq, now);
        FLIT_MISCORRECTED: begin
          // Report the sequence after the wrong correction, which can differ from the received one
          emit(EV_FLIT_MISCORRECTED, d, hdr.seq, now);
          raw_hdr = code.get_header(flit);
          if (cfg.verbose) $display("[%0d] model: dir %0d miscorrected flit, seq %0d as received, %0d corrected", now, d, raw_hdr.seq, hdr.seq);
        end
        default: emit(EV_FLIT_CRC_ERROR, d, hdr.seq, now);
      endcase
      log_flit(d, REC_BAD, REPLAY_NONE, status, decoded.flit, now, flit);
      return;
    end

    // A good flit ends an outage or a run of bad flits, and one that is not reserved shows the NAKs
    // of the other direction
    bad_run[d] = 0;
    if (seq_state[d] == SEQ_LOST) loss_ended[d] = 1;

    if (!(hdr.ftype inside {FTYPE_IDLE, FTYPE_PAYLOAD}) || hdr.nak == NAK_RSVD) begin
      count(d, "track_reserved");
      emit(EV_FLIT_RESERVED, d, hdr.seq, now);
      log_flit(d, REC_RESERVED, REPLAY_NONE, status, decoded.flit, now);
      return;
    end

    since_carrier[1-d] = 0;
    if (hdr.ftype == FTYPE_IDLE) begin
      count(d, "track_idle");
      log_flit(d, REC_IDLE, REPLAY_NONE, status, decoded.flit, now);
      route_ack(d, hdr, now);
      return;
    end

    // Seed an unseeded state only from a flit sent for the first time. A lost state is placed
    // from the far end's ACK instead.
    ahead = seq_dist(hdr.seq, highest[d]);
    case (seq_state[d])
      SEQ_KNOWN: is_new = seq_ahead(hdr.seq, highest[d]);
      default: is_new = !hdr.replay;
    endcase

    // Flag a flit that cannot have been sent yet, except while a loss of alignment exempts the
    // direction. The flit that ends the exemption may or may not be flagged.
    unsent = seq_state[d] == SEQ_KNOWN && seq_ahead(hdr.seq, highest[d]) && ahead > missed[d];
    unsent_either = 0;
    if (unsent && ack_exempt[d] != EXEMPT_NONE) begin
      unsent_either = ack_exempt[d] == EXEMPT_MAYBE || flit_epoch > loss_epoch[d];
      unsent = 0;
    end

    // End the cover of the far end's NAK at a first copy that shows bad flits since the highest
    // sequence that were not new, one after a selective NAK and two after a go-back NAK, or after a
    // go-back NAK at a replay ahead of N. The flit itself is decided without the cover.
    if ((!hdr.replay && seq_state[d] == SEQ_KNOWN && seq_ahead(hdr.seq, highest[d])
         && missed[d] >= (far_nak_kind[d] == NAK_GOBACK ? ahead + 1 : ahead))
        || (far_nak_kind[d] == NAK_GOBACK && hdr.replay && seq_ahead(hdr.seq, far_nak_seq[d]))) begin
      if (far_nak_covering[d] && cfg.verbose) $display("[%0d] model: dir %0d flit %0d ends the NAK's cover", now, d, hdr.seq);
      far_nak_covering[d] = 0;
    end

    match_flit(d, hdr, is_new, unsent, unsent_either, decoded.flit, rec, now, status);
    if (is_new) count(d, "track_new");
    else count(d, "track_repeat");
    if (is_new && seq_state[d] != SEQ_LOST) begin
      // Lower the missed count only by the distance a replay moves the highest sequence. Clearing
      // it would make the far end's ACK of a later bad flit look like an ACK of an unsent flit.
      if (seq_state[d] == SEQ_KNOWN && hdr.replay) begin
        missed[d] -= ahead;
        if (missed[d] < 0) missed[d] = 0;
      end else begin
        missed[d] = 0;
      end
      seq_state[d] = SEQ_KNOWN;
      highest[d] = hdr.seq;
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

    if (seq_state[o] == SEQ_KNOWN && seq_ahead(hdr.ack, highest[o]) && seq_dist(hdr.ack, highest[o]) > missed[o]
        && ack_exempt[o] != EXEMPT_FULL) begin
      if (ack_exempt[o] == EXEMPT_MAYBE) begin
        ack_unsent_optional[d]++;
        if (cfg.seq_en) ack_unsent_irq_optional[d]++;
        emit_optional(EV_ACK_UNSENT, d, hdr.ack);
      end else begin
        count(d, "track_ack_unsent");
        if (cfg.seq_en) ack_unsent_irq[d]++;
        emit(EV_ACK_UNSENT, d, hdr.ack, now);
      end
      if (cfg.verbose) begin
        $display("[%0d] model: dir %0d ACK %0d of unsent flit%s, highest of dir %0d is %0d with %0d missed", now, d, hdr.ack,
                 pick(ack_exempt[o] == EXEMPT_MAYBE, " (optional)", ""), o, highest[o], missed[o]);
      end
    end

    match_ack(o, hdr, now);

    // Place a lost direction from the first ACK after its outage or run has ended. An ACK whose
    // flit arrived before the loss, or in its cycle, still releases and gaps.
    if (seq_state[o] == SEQ_LOST) begin
      if (now <= lost_since[o]) begin
        defer_ack(o, hdr, now);
        return;
      end
      if (!loss_ended[o]) return;
      if (seq_ahead(hdr.ack, highest[o]) || long_loss[o]) highest[o] = hdr.ack;
      missed[o] = 256;
      seq_state[o] = SEQ_KNOWN;
      outage[o] = 0;
      sb.note_lost_window(o, lost_since[o], now);
      if (cfg.verbose) $display("[%0d] model: dir %0d placed from ACK %0d%s", now, o, hdr.ack, pick(long_loss[o], " after a long loss", ""));
      rebuild_place(o, hdr.ack, now, decoded_at[d] + DecodeRead + AckTakeLag);
      return;
    end
    rebuild_ack(o, hdr, now);
    defer_ack(o, hdr, now);
  endfunction

  // Match replays

  function blm_nak_timer find_timer(int d, nak_kind_e kind);
    foreach (nak_timers[k]) begin
      if (nak_timers[k].dir == d && nak_timers[k].kind == kind && !nak_timers[k].stopped) return nak_timers[k];
    end
    return null;
  endfunction

  // Start the running timer of a direction and kind, dropping the one it replaces. A timer the
  // ACK of the same flit has just stopped stays until it is settled, because that NAK counts as
  // answered but unseen.
  function void start_timer(int d, nak_kind_e kind, int seq, longint now);
    blm_nak_timer timer = new();
    for (int k = nak_timers.size() - 1; k >= 0; k--) begin
      if (nak_timers[k].dir == d && nak_timers[k].kind == kind && !nak_timers[k].stopped) nak_timers.delete(k);
    end
    timer.dir = d;
    timer.kind = kind;
    timer.seq = seq;
    timer.start_ts = now;
    timer.timeout = cfg.nak_timeout;
    nak_timers.push_back(timer);
  endfunction

  // Stop a running timer with the arrival time of the flit that stops it
  function void stop_timer(int d, nak_kind_e kind, longint at, bit by_ack);
    blm_nak_timer timer = find_timer(d, kind);
    if (timer == null || timer.stopped) return;
    timer.stopped = 1;
    timer.stop_ts = at;
    timer.by_ack = by_ack;
  endfunction

  // Follow the far end's ACK and NAK of direction o's flits
  function void match_ack(int o, link_hdr_t hdr, longint now);
    int nak_seq = seq_dist(hdr.ack, -1);

    // Retire a selective NAK whose replay was bad at the monitor
    if (selective_pending[o] && !seq_behind(hdr.ack, selective_seq[o])) begin
      selective_pending[o] = 0;
      stop_timer(o, NAK_SELECTIVE, now, 1);
      if (cfg.verbose) $display("[%0d] model: dir %0d selective NAK %0d answered by the ACK", now, o, selective_seq[o]);
    end

    // Mark a go-back record answered, which leaves it open, and note an ACK past its train
    if (goback_open[o] && !goback_answered[o] && !seq_behind(hdr.ack, goback_latest[o])) begin
      goback_answered[o] = 1;
      stop_timer(o, NAK_GOBACK, now, 1);
    end
    if (goback_open[o] && goback_end_known[o] && !seq_behind(hdr.ack, goback_end[o])) goback_end_acked[o] = 1;

    if (hdr.nak == NAK_NONE) return;
    sb.note_nak(o, now, nak_kind_e'(hdr.nak), nak_seq);
    start_timer(o, nak_kind_e'(hdr.nak), nak_seq, now);

    // A selective NAK replaces a pending one, since the ACK has retired any other
    if (hdr.nak == NAK_SELECTIVE) begin
      selective_pending[o] = 1;
      selective_seq[o] = nak_seq;
      selective_ts[o] = now;
      return;
    end

    // A go-back NAK leaves a pending selective NAK alone. A second one keeps the open record's
    // start and opening NAK, and moves only the latest NAKed sequence.
    if (!goback_open[o]) begin
      goback_open[o] = 1;
      goback_start[o] = nak_seq;
      goback_ts[o] = now;
    end
    goback_latest[o] = nak_seq;
    goback_answered[o] = 0;
    goback_begun[o] = 0;
    goback_own[o] = 0;
    goback_end_acked[o] = 0;
    goback_end[o] = last_new_valid[o] && !seq_behind(last_new_seq[o], nak_seq) ? last_new_seq[o] : nak_seq;

    // With no new flit since reset or a flush the end of the train is unknown until the next new
    // flit
    goback_end_known[o] = last_new_valid[o];
    if (cfg.verbose) $display("[%0d] model: dir %0d go-back NAK %0d, record from %0d", now, o, nak_seq, goback_start[o]);
  endfunction

  // Retire the pending NAKs of a direction whose carrier has gone unseen
  function void retire_naks(int d, longint now);
    if (selective_pending[d]) stop_timer(d, NAK_SELECTIVE, now, 1);
    if (goback_open[d] && !goback_answered[d]) stop_timer(d, NAK_GOBACK, now, 1);
    if ((selective_pending[d] || goback_open[d]) && cfg.verbose) begin
      $display("[%0d] model: dir %0d NAKs retired, the other direction unseen for 256 flits", now, d);
    end
    selective_pending[d] = 0;
    goback_open[d] = 0;
  endfunction

  function void match_flit(int d, link_hdr_t hdr, bit is_new, bit unsent, bit unsent_either,
                           blm_ref_code_pkg::flit_t flit, blm_flit_rec rec, longint now,
                           flit_status_e status = FLIT_CLEAN);
    int s = hdr.seq;
    int index = s % ReplayEntries;
    bit recorded = table_valid[d][index] && table_high[d][index] == s / ReplayEntries;
    signature_t signature = code.signature(flit);
    blm_replay_item item;

    // A replay not ahead of the flit before it shows that a train has begun since the latest NAK
    if ((hdr.replay || (recorded && !is_new)) && goback_open[d] && last_payload_valid[d]
        && !seq_ahead(s, last_payload_seq[d])) begin
      goback_begun[d] = 1;
    end

    if (hdr.replay || (recorded && !is_new)) begin
      item = new();
      item.dir = d;
      item.seq = s;
      item.rec = rec;
      item.content_ok = 1;

      if (unsent) begin
        count(d, "match_unsent");
        emit(EV_REPLAY_UNSENT, d, s, now);
      end else if (unsent_either) begin
        allow(d, "match_unsent");
        emit_optional(EV_REPLAY_UNSENT, d, s);
      end
      if (recorded && table_signature[d][index] != signature) begin
        item.content_ok = 0;
        count(d, "match_mismatch");
        emit(EV_REPLAY_MISMATCH, d, s, now);
      end

      if (selective_pending[d] && selective_seq[d] == s) begin
        item.replay_class = REPLAY_SELECTIVE;
        item.nak_seq = s;
        item.pair_ts = selective_ts[d];
        selective_pending[d] = 0;
        stop_timer(d, NAK_SELECTIVE, now, 0);
        timeout_active[d] = 0;
      end else if (goback_open[d] && !seq_behind(s, goback_start[d])) begin
        // A copy of the latest NAKed flit alone may be a selective copy whose NAK went unseen
        if (goback_begun[d] && seq_ahead(s, goback_latest[d])) goback_own[d] = 1;
        item.replay_class = REPLAY_GOBACK;
        item.nak_seq = goback_start[d];
        item.pair_ts = goback_ts[d];
        if (!seq_behind(s, goback_latest[d])) begin
          goback_answered[d] = 1;
          stop_timer(d, NAK_GOBACK, now, 0);
        end
        timeout_active[d] = 0;
      end else begin
        // Join the group of the previous good payload flit when it was a timeout replay behind this one
        item.replay_class = REPLAY_TIMEOUT;
        if (!(timeout_active[d] && seq_ahead(s, timeout_last[d]))) begin
          timeout_first[d] = s;
          timeout_ts[d] = now;
        end
        timeout_active[d] = 1;
        timeout_last[d] = s;
        item.nak_seq = timeout_first[d];
        item.pair_ts = timeout_ts[d];
      end
      case (item.replay_class)
        REPLAY_SELECTIVE: count(d, "match_selective");
        REPLAY_GOBACK: count(d, "match_goback");
        default: count(d, "match_timeout");
      endcase
      if (cfg.verbose) begin
        $display("[%0d] model: dir %0d replay %0d class %0d nak %0d pair ts %0d%s%s", now, d, s, item.replay_class,
                 item.nak_seq, item.pair_ts, pick(item.content_ok, "", " mismatch"), pick(unsent, " unsent", ""));
      end
      sb.expect_replay(item);
    end else begin
      timeout_active[d] = 0;
    end

    // Close the record at a new flit once its own train has been seen or the far end has the train
    if (goback_open[d] && !hdr.replay && ((goback_answered[d] && goback_own[d]) || goback_end_acked[d])) goback_open[d] = 0;
    last_payload_valid[d] = 1;
    last_payload_seq[d] = s;
    if (item == null) begin
      last_new_valid[d] = 1;
      last_new_seq[d] = s;

      // A record whose end is unknown takes it from the first new flit after the NAK
      if (goback_open[d] && !goback_end_known[d]) begin
        goback_end[d] = s;
        goback_end_known[d] = 1;
      end
    end

    if (item == null) log_flit(d, REC_NEW, REPLAY_NONE, status, flit, now);
    else log_flit(d, recorded ? REC_DUPLICATE : REC_REPLAY, item.replay_class, status, flit, now);

    table_valid[d][index] = 1;
    table_high[d][index] = s / ReplayEntries;
    table_signature[d][index] = signature;
  endfunction

  // Keep the flit record of a verdict for the trigger and capture tests
  function void log_flit(int d, rec_class_e rec_class, replay_class_e replay_class, flit_status_e status,
                         blm_ref_code_pkg::flit_t flit, longint now, blm_ref_code_pkg::flit_t received = flit);
    blm_cap_flit record;
    if (!keep_flit_log) return;
    record = new();
    record.dir = d;
    record.rec_class = rec_class;
    record.replay_class = replay_class;
    record.status = status;

    // Derive the signature from the CRC field, which for a bad flit differs from that of its bytes
    record.signature = code.field_signature(flit);
    record.received_signature = code.signature(received);

    record.hdr = code.get_header(flit);
    record.ts = now;
    record.decoded_at = decoded_at[d];
    record.order = flit_log.size();
    record.data = flit;
    flit_log.push_back(record);
  endfunction

  // Rebuild the stream

  function void deliver_held(int d, longint now);
    while (held[d].exists(e_seq[d])) begin
      sb.expect_item(held[d][e_seq[d]]);
      count(d, "rebuild_delivered");
      gap_declared[d][e_seq[d]] = 0;
      held[d].delete(e_seq[d]);
      e_seq[d] = seq_dist(e_seq[d], -1);
    end
  endfunction

  // Deliver or declare a gap for every position before limit, as one decision taken in cycle
  // decided. Its gap event names the first position it declares and how many, held flits apart.
  function void advance_to(int d, int limit, gap_reason_e reason, longint now, longint decided);
    int first = -1;
    int length = 0;
    int declared_first = -1;
    int declared = 0;

    while (seq_ahead(limit, e_seq[d])) begin
      if (held[d].exists(e_seq[d])) begin
        close_run(d, first, length, reason, now);
        first = -1;
        length = 0;
        deliver_held(d, now);
        continue;
      end
      if (first < 0) first = e_seq[d];
      if (declared_first < 0) declared_first = e_seq[d];
      length++;
      declared++;
      gap_declared[d][e_seq[d]] = 1;
      e_seq[d] = seq_dist(e_seq[d], -1);
    end
    close_run(d, first, length, reason, now);
    deliver_held(d, now);

    if (declared == 0) return;
    sb.expect_gap_event(reason == GAP_LOST ? EV_GAP_LOST : EV_GAP_OVERFLOW, d, declared_first, declared, decided);
    if (cfg.verbose) begin
      $display("[%0d] model: dir %0d %s decision at %0d declares %0d positions from %0d", now, d, reason_name(reason),
               decided, declared, declared_first);
    end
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
    if (!far_nak_pending[d] || !far_nak_covering[d]) return 0;
    if (far_nak_kind[d] == NAK_SELECTIVE) return far_nak_seq[d] == e;
    return !seq_behind(e, far_nak_seq[d]);
  endfunction

  // Place E again from the ACK that places a lost direction, behind one realign gap after a long
  // loss or when the far end is not within 256 positions behind E
  function void rebuild_place(int o, int ack, longint now, longint taken);
    blm_stream_item marker;
    int next = seq_dist(ack, -1);

    if (!e_known[o] || !(long_loss[o] || seq_dist(e_seq[o], next) > 256)) return;
    marker = new();
    marker.dir = o;
    marker.gap = 1;
    marker.reason = GAP_REALIGN;
    marker.seq = e_seq[o];
    marker.ts = now;
    sb.expect_item(marker);
    sb.expect_gap_event(EV_GAP_REALIGN, o, e_seq[o], 1, taken);
    count(o, "rebuild_gap");
    count(o, "rebuild_window_drop", held[o].num());
    if (cfg.verbose) $display("[%0d] model: dir %0d realigns from E %0d to %0d, %0d held flits discarded", now, o, e_seq[o], next, held[o].num());
    held[o].delete();
    far_nak_pending[o] = 0;
    e_seq[o] = next;
  endfunction

  // Release and gap up to the far end's ACK, one decoded flit after the ACK. An ACK whose flit
  // arrived before the state was lost still counts.
  function void rebuild_release(int o, link_hdr_t hdr, longint now, longint taken);
    if (!e_known[o]) return;
    if (!seq_behind(hdr.ack, e_seq[o])) advance_to(o, seq_dist(hdr.ack, -1), GAP_LOST, now, taken);
  endfunction

  // Follow the far end's NAKs, ignored while the sequence state is unseeded or lost
  function void rebuild_ack(int o, link_hdr_t hdr, longint now);
    int retire_at;

    if (!e_known[o] || seq_state[o] == SEQ_LOST) return;

    // Retire a go-back NAK only once the far end has everything up to H, because the flits
    // dropped beyond the window are still on their way as go-back copies
    if (far_nak_pending[o]) begin
      retire_at = far_nak_kind[o] == NAK_GOBACK ? far_nak_high[o] : far_nak_seq[o];
      if (!seq_behind(hdr.ack, retire_at)) far_nak_pending[o] = 0;
    end

    if (hdr.nak != NAK_NONE) begin
      far_nak_pending[o] = 1;
      far_nak_covering[o] = 1;
      far_nak_kind[o] = nak_kind_e'(hdr.nak);
      far_nak_seq[o] = seq_dist(hdr.ack, -1);
      far_nak_high[o] = seq_behind(highest[o], far_nak_seq[o]) ? far_nak_seq[o] : highest[o];
      if (cfg.verbose) begin
        $display("[%0d] model: dir %0d rebuilder takes a %s NAK for %0d, highest %0d", now, o,
                 pick(hdr.nak == NAK_SELECTIVE, "selective", "go-back"), far_nak_seq[o], highest[o]);
      end
    end
  endfunction

  // Classify a flit behind P. The first copy of a position declared a gap within the 64 positions
  // before P is a late replay, whether or not its marker has been shown, and every other copy is a
  // duplicate.
  function void rebuild_behind(int d, int s, longint now);
    bit late = gap_declared[d][s] && seq_dist(e_seq[d], s) <= 64;

    if (late) begin
      gap_declared[d][s] = 0;
      count(d, "rebuild_late_replay");
      emit(EV_LATE_REPLAY, d, s, now);
    end else begin
      count(d, "rebuild_duplicate");
    end
    if (cfg.verbose) $display("[%0d] model: dir %0d flit %0d behind P %0d%s", now, d, s, e_seq[d], pick(late, ", late replay", ""));
  endfunction

  function void rebuild_flit(int d, link_hdr_t hdr, blm_ref_code_pkg::flit_t flit, flit_status_e status,
                             blm_flit_rec rec, longint now);
    blm_stream_item item = new();
    int s = hdr.seq;
    int offset;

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

    // Drop every flit while the state is lost, and seed E from the first good flit sent for the
    // first time. An old copy is only a repeat.
    if (seq_state[d] == SEQ_LOST || (!e_known[d] && hdr.replay)) begin
      count(d, "rebuild_duplicate");
      if (cfg.verbose) $display("[%0d] model: dir %0d drops %0d while the state is %s", now, d, s, pick(e_known[d], "lost", "unseeded"));
      return;
    end
    if (!e_known[d]) begin
      held[d].delete();
      e_known[d] = 1;
      e_seq[d] = s;
    end

    offset = seq_dist(s, e_seq[d]);
    if (offset >= 512) begin
      rebuild_behind(d, s, now);
      return;
    end

    // Test the window against the decision pointer. A NAK covering it drops only a first copy
    // beyond the window, because the far end resends that one and a replayed copy is the resend.
    if (offset >= HoldWindow && nak_covers(d, e_seq[d]) && !hdr.replay) begin
      count(d, "rebuild_window_drop");
      if (cfg.verbose) $display("[%0d] model: dir %0d drops %0d beyond the window of P %0d", now, d, s, e_seq[d]);
      return;
    end
    if (offset < HoldWindow && held[d].exists(s)) begin
      count(d, "rebuild_duplicate");
      return;
    end

    if (offset >= HoldWindow) begin
      if (cfg.verbose) begin
        $display("[%0d] model: dir %0d flit %0d beyond the window of E %0d, far NAK %s kind %0d seq %0d", now, d, s,
                 e_seq[d], pick(far_nak_pending[d], "pending", "none"), far_nak_kind[d], far_nak_seq[d]);
      end
      advance_to(d, seq_dist(s, HoldWindow - 1), GAP_OVERFLOW, now, decoded_at[d] + DecodeRead + DecideLag);
    end
    held[d][s] = item;
    deliver_held(d, now);
  endfunction

  // Settle the no-replay timers. A timer runs out when the timestamp reads T + NAK_TIMEOUT, T
  // being the arrival of the NAK's flit. A replay or ACK whose flit arrives within TimerRace
  // cycles before that may or may not stop it in time, so both outcomes are accepted there. The
  // event is expected from the run-out on, and its counts are settled once every flit that
  // arrived before the run-out has been decoded.
  function void expire_timers(longint now);
    for (int k = nak_timers.size() - 1; k >= 0; k--) begin
      blm_nak_timer timer = nak_timers[k];
      longint run_out = timer.start_ts + longint'(timer.timeout);
      bit in_time = timer.stopped && timer.stop_ts < run_out - TimerRace;
      bit racing = timer.stopped && !in_time && timer.stop_ts < run_out;

      if (in_time) begin
        if (timer.by_ack) count(timer.dir, "match_nak_unseen");
        if (timer.by_ack && cfg.verbose) begin
          $display("[%0d] model: dir %0d NAK %0d at %0d answered but unseen, stopped by a flit at %0d", now, timer.dir,
                   timer.seq, timer.start_ts, timer.stop_ts);
        end
        nak_timers.delete(k);
        continue;
      end
      if (now >= run_out && !timer.expected) begin
        timer.expected = 1;
        if (cfg.seq_en) begin
          sb.expect_event(EV_NAK_NO_REPLAY, timer.dir, timer.seq, run_out);
        end
      end
      if (now < run_out + TimerSettle) continue;
      if (racing) begin
        allow(timer.dir, "match_nak_no_replay");
        if (timer.by_ack) begin
          count(timer.dir, "match_nak_unseen");
          allow(timer.dir, "match_nak_unseen", 0);
        end
        if (cfg.seq_en) sb.relax_event(EV_NAK_NO_REPLAY, timer.dir, timer.seq);
      end else begin
        count(timer.dir, "match_nak_no_replay");
        if (cfg.verbose) $display("[%0d] model: dir %0d NAK %0d has no replay, timer ran out at %0d", now, timer.dir, timer.seq, run_out);
      end
      nak_timers.delete(k);
    end
  endfunction

endclass
