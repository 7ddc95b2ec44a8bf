// Link monitor scoreboard

typedef class blm_partner;
typedef class blm_txn_scoreboard;

// Gap event the model expects from one decision
typedef struct {
  int count;
  longint ts;
} blm_gap_expect_t;

class blm_scoreboard;

  blm_tb_cfg cfg;
  blm_partner partners[NumDir];

  int errors;
  int printed;
  longint checks;

  // Transmissions by direction and absolute sequence
  blm_flit_rec transmissions[NumDir][int][$];
  blm_flit_rec good_arrivals[NumDir][$];

  // NAKs good at the tap, by carrying direction and arrival time, and the ones the model took
  nak_kind_e nak_kind_at[NumDir][longint];
  int nak_seq_at[NumDir][longint];
  int nak_segment_at[NumDir][longint];
  int selective_pairs[NumDir][longint];
  blm_flit_rec timeout_doubts[NumDir][$];

  // Model predictions
  blm_stream_item expected_items[NumDir][$];
  blm_replay_item expected_replays[NumDir][$];
  longint expected_events[string];
  longint optional_events[string];
  longint expected_event_ts[string][$];

  // Transmissions whose header a test forged at the tap, by direction and transmission index
  bit forged_tx[NumDir][int];

  // Replay records in the order shown, for the directed tests
  replay_t replay_log[$];
  longint replay_log_at[$];

  // Stream assembly
  bit in_flit[NumDir];
  int next_beat[NumDir];
  int flit_seq[NumDir];
  flit_status_e flit_status[NumDir];
  ts_t          flit_ts[NumDir];
  blm_ref_code_pkg::flit_t flit_data[NumDir];

  // Stream position for the ground-truth checks
  bit position_known[NumDir];
  int next_abs[NumDir];
  bit realign_allowed[NumDir];
  bit after_realign[NumDir];
  int exempt_from[NumDir];
  int exempt_low[NumDir][$];
  int exempt_high[NumDir][$];
  int covered[NumDir][int];
  bit delivered_abs[NumDir][int];
  int segment[NumDir];
  longint repeated[NumDir];
  int first_abs[NumDir];
  bit truth_enabled[NumDir];

  // Positions named by the gap markers shown, by code, direction and first sequence
  longint gap_markers[string];

  // Gap events the model expects, by code, direction and first declared position
  blm_gap_expect_t expected_gaps[string][$];

  // A gap event is issued two cycles after its decision, reaches the event port two cycles later
  // at the earliest, and is presented within the reporting limit whatever a test allows others
  localparam int GapPresentFirst = 4;
  localparam int GapPresentLast = 64;

  // Gap events matched exactly
  longint gap_ts_exact;

  // Events presented since reset, and the ones the event log keeps
  longint presented;
  event_t logged[$];

  // Events presented and the counts they carry, by code and direction, and the largest count seen
  longint events_by_dir[event_code_e][NumDir];
  longint counts_by_dir[event_code_e][NumDir];
  int count_peak[event_code_e];

  // A flood test lets the merger lose events. Expected events and gap events that never come are
  // then counted here by code and direction instead of failing, and the test accounts for them.
  bit loss_allowed;
  longint missed_events[event_code_e][NumDir];
  longint missed_gap_events[event_code_e][NumDir];
  event_code_e expected_code[string];
  int expected_dir[string];

  // Timer events wait behind every event shown by a flit, so a flood test lets them pass the
  // reporting limit, which binds the violations that flits show
  bit timer_wait_allowed;

  // Scoreboard of the framer's and checker's events
  blm_txn_scoreboard txn;

  // Cleared in the instance that checks the model's own stream
  bit compare_model = 1;

  // Results
  longint delivered[NumDir];
  longint gap_seqs[NumDir][4];
  longint gap_marker_count[NumDir];
  longint events_seen[event_code_e];
  longint latency_max[event_code_e];
  longint replays_seen[NumDir];
  longint replays_by_class[NumDir][4];
  longint predicted_replays[NumDir][4];

  string label;

  function new(blm_tb_cfg cfg, string label);
    this.cfg = cfg;
    this.label = label;
    for (int d = 0; d < NumDir; d++) begin
      for (int k = 0; k < 4; k++) begin
        gap_seqs[d][k] = 0;
        replays_by_class[d][k] = 0;
        predicted_replays[d][k] = 0;
      end
      realign_allowed[d] = 1;
      truth_enabled[d] = 1;
      first_abs[d] = -1;
      exempt_from[d] = -1;
    end
  endfunction

  function void fail(string text);
    errors++;
    if (printed < 40) begin
      printed++;
      $error("%s: %s", label, text);
    end else if (printed == 40) begin
      printed++;
      $display("scoreboard: further errors are counted but not printed");
    end
  endfunction

  // Record the ground truth

  function void record_tx(blm_flit_rec rec);
    if (rec.payload) transmissions[rec.dir][rec.abs_seq].push_back(rec);
  endfunction

  // Note the NAKs on the link, as the monitor saw them where a test forged the header at the tap
  function void record_arrival(blm_flit_rec rec);
    link_hdr_t hdr = rec.hdr;
    if (forged_tx[rec.dir].exists(rec.tx_index)) hdr = partners[rec.dir].code.get_header(rec.tap_view);
    if (rec.payload && rec.tap_good) good_arrivals[rec.dir].push_back(rec);
    if (rec.tap_good && hdr.nak != NAK_NONE) begin
      nak_kind_at[rec.dir][rec.arrival_ts] = nak_kind_e'(hdr.nak);
      nak_seq_at[rec.dir][rec.arrival_ts] = seq_dist(hdr.ack, -1);
    end
  endfunction

  // Note a NAK for direction d's flits that the model took, with d's stream segment at the time
  function void note_nak(int d, longint ts, nak_kind_e kind, int seq);
    nak_segment_at[1-d][ts] = segment[d];
    if (shadow != null) shadow.note_nak(d, ts, kind, seq);
  endfunction

  function void allow_realign(int d);
    realign_allowed[d] = 1;
  endfunction

  // Stop the ground-truth checks of a direction whose link rules a test breaks
  function void stop_truth(int d, string why);
    truth_enabled[d] = 0;
    $display("scoreboard: ground-truth checks of dir %0d stop here (%s)", d, why);
  endfunction

  // Take predictions from the model

  // Pass the model's own stream through the ground-truth checks as well
  blm_scoreboard shadow;

  function void expect_item(blm_stream_item item);
    expected_items[item.dir].push_back(item);
    if (shadow != null) shadow.take_item(item, item.ts);
  endfunction

  function void expect_replay(blm_replay_item item);
    replay_t record;
    expected_replays[item.dir].push_back(item);
    predicted_replays[item.dir][item.replay_class]++;

    // Hold the model's own pairing to the link's ground truth as well
    if (shadow == null || item.rec == null || !shadow.truth_enabled[item.dir] || forged_tx[item.dir].exists(item.rec.tx_index)) return;
    record = '0;
    record.valid = 1'b1;
    record.dir = dir_t'(item.dir);
    record.seq = seq_t'(item.seq);
    record.replay_class = item.replay_class;
    record.content_ok = item.content_ok;
    record.nak_seq = seq_t'(item.nak_seq);
    record.pair_ts = ts_t'(item.pair_ts);
    shadow.truth_replay(record, item);
  endfunction

  function string event_key(event_code_e code, int dir, int seq);
    if (code inside {EV_ALIGN_LOST, EV_ALIGN_ACQUIRED}) return $sformatf("%0s/%0d", code.name(), dir);
    return $sformatf("%0s/%0d/%0d", code.name(), dir, seq);
  endfunction

  function void expect_optional_event(event_code_e code, int dir, int seq);
    string key = event_key(code, dir, seq);
    if (!optional_events.exists(key)) optional_events[key] = 0;
    optional_events[key]++;
  endfunction

  function void expect_event(event_code_e code, int dir, int seq, longint ts);
    string key = event_key(code, dir, seq);
    expected_code[key] = code;
    expected_dir[key] = dir;
    if (!expected_events.exists(key)) expected_events[key] = 0;
    expected_events[key]++;
    expected_event_ts[key].push_back(ts);
  endfunction

  // Expect the gap event of one decision, with its count saturated as the event carries it
  function void expect_gap_event(event_code_e code, int dir, int seq, int count, longint ts);
    blm_gap_expect_t entry;
    entry.count = count > 255 ? 255 : count;
    entry.ts = ts;
    expected_gaps[event_key(code, dir, seq)].push_back(entry);
    expected_code[event_key(code, dir, seq)] = code;
    expected_dir[event_key(code, dir, seq)] = dir;
  endfunction

  // Make one expected event optional again, when a later finding shows it may not come
  function void relax_event(event_code_e code, int dir, int seq);
    string key = event_key(code, dir, seq);
    if (!expected_events.exists(key) || expected_events[key] == 0) return;
    expected_events[key]--;
    if (!optional_events.exists(key)) optional_events[key] = 0;
    optional_events[key]++;
  endfunction

  // Void the predictions not yet seen, because a reset or flush drops what the DUT held

  function void on_reset(string why, longint now);
    if (why == "reset") begin
      presented = 0;
      logged.delete();
      for (int d = 0; d < NumDir; d++) gap_marker_count[d] = 0;
    end
    for (int d = 0; d < NumDir; d++) begin
      expected_items[d].delete();
      expected_replays[d].delete();
      in_flit[d] = 0;
      next_beat[d] = 0;
      if (position_known[d]) exempt_from[d] = next_abs[d];
      position_known[d] = 0;
      realign_allowed[d] = 1;
      segment[d]++;
    end
    foreach (expected_events[key]) begin
      if (!optional_events.exists(key)) optional_events[key] = 0;
      optional_events[key] += expected_events[key];
    end
    expected_events.delete();
    expected_event_ts.delete();
    gap_markers.delete();
    keep_gaps_issued(why, now);
    if (compare_model) $display("scoreboard: %s, predictions not yet seen are dropped", why);
  endfunction

  // Keep the gap events that a flush cannot stop. An event issued before the flush cycle waits in
  // the merger and is still presented, and the flush drops the events of later issue cycles. A
  // reset clears the merger too.
  function void keep_gaps_issued(string why, longint now);
    blm_gap_expect_t kept[string][$];
    if (why == "flush") begin
      foreach (expected_gaps[key]) begin
        foreach (expected_gaps[key][k]) begin
          if (expected_gaps[key][k].ts + 2 < now) kept[key].push_back(expected_gaps[key][k]);
        end
      end
    end
    expected_gaps = kept;
  endfunction

  // Check a delivered flit against the ground truth
  function void truth_flit(int d, int seq, blm_ref_code_pkg::flit_t data, flit_status_e status,
                           longint ts, longint now);
    int abs_seq;
    link_hdr_t hdr;
    bit header_match = 0;
    bit metadata_match = 0;
    blm_flit_rec copies[$];
    logic [63:0] stamp;

    if (!position_known[d]) begin
      if (!after_realign[d] && !realign_allowed[d]) fail($sformatf("dir %0d: flit %0d with no stream position", d, seq));
      abs_seq = place_stream(d, seq);
    end else begin
      abs_seq = next_abs[d];
      if (seq != abs_seq % SeqMod) begin
        fail($sformatf("dir %0d at %0d: flit %0d delivered where %0d is next", d, now, seq, abs_seq % SeqMod));
        abs_seq = nearest_abs(d, seq);
      end
    end
    next_abs[d] = abs_seq + 1;

    // A realign may start the stream again behind flits it already showed
    if (covered[d].exists(abs_seq)) begin
      if (covered[d][abs_seq] == segment[d]) fail($sformatf("dir %0d: sequence %0d (abs %0d) delivered twice", d, seq, abs_seq));
      else repeated[d]++;
    end
    covered[d][abs_seq] = segment[d];
    delivered_abs[d][abs_seq] = 1;

    if (!partners[d].sent_dwords.exists(abs_seq)) begin
      fail($sformatf("dir %0d at %0d: flit %0d (abs %0d) was never sent", d, now, seq, abs_seq));
      return;
    end

    // Compare every sent byte and the metadata of one good arrival
    hdr = hdr_from_beat(data[BeatW-1:0]);
    for (int k = 0; k < 8; k++) stamp[63-8*k-:8] = data[8*(CrcFirst+k)+:8];
    copies = transmissions[d][abs_seq];
    foreach (copies[t]) begin
      blm_flit_rec rec = copies[t];
      if (!rec.arrived || !rec.tap_good) continue;

      // A copy that a test forged at the tap is compared with what the monitor saw
      if (data[8*CrcFirst-1:0] != rec.sent[8*CrcFirst-1:0]
          && !(forged_tx[d].exists(rec.tx_index) && data[8*CrcFirst-1:0] == rec.tap_view[8*CrcFirst-1:0])) begin
        continue;
      end
      header_match = 1;
      if (stamp == rec.arrival_ts && ts == rec.arrival_ts && status == rec.tap_status
          && data[8*FecFirst+:8] == 8'(rec.tap_status)) begin
        metadata_match = 1;
      end
    end
    if (!header_match) begin
      for (int k = 0; k < CrcFirst; k++) begin
        if (data[8*k+:8] != partners[d].code.get_byte(transmissions[d][abs_seq][0].sent, k)) begin
          fail($sformatf("dir %0d at %0d: flit %0d byte %0d is %02h, sent %02h", d, now, seq, k,
                         data[8*k+:8], partners[d].code.get_byte(transmissions[d][abs_seq][0].sent, k)));
          break;
        end
      end
      if (hdr.seq == seq) fail($sformatf("dir %0d at %0d: flit %0d matches no good copy", d, now, seq));
    end else if (!metadata_match) begin
      fail($sformatf("dir %0d at %0d: flit %0d metadata (ts %0d, status %0d) matches no good arrival",
                     d, now, seq, ts, status));
    end
    for (int k = FecFirst + 1; k < FlitBytes; k++) begin
      if (data[8*k+:8] != 0) fail($sformatf("dir %0d: flit %0d byte %0d is not zero", d, seq, k));
    end
  endfunction

  // Take up the stream position again at the first item after a realign marker, a reset or a flush
  function int place_stream(int d, int seq);
    int abs_seq = nearest_abs(d, seq);
    after_realign[d] = 0;
    realign_allowed[d] = 0;
    if (first_abs[d] < 0) first_abs[d] = abs_seq;

    // Exempt the flits that went by during the outage
    if (exempt_from[d] >= 0 && abs_seq > exempt_from[d]) begin
      exempt_low[d].push_back(exempt_from[d]);
      exempt_high[d].push_back(abs_seq - 1);
    end
    exempt_from[d] = -1;
    position_known[d] = 1;
    return abs_seq;
  endfunction

  // Note a time during which the direction's sequence state was lost, so that the monitor dropped
  // its flits, good or not
  longint lost_from[NumDir][$];
  longint lost_to[NumDir][$];

  function void note_lost_window(int d, longint from_ts, longint to_ts);
    lost_from[d].push_back(from_ts);
    lost_to[d].push_back(to_ts);
    if (shadow != null) shadow.note_lost_window(d, from_ts, to_ts);
  endfunction

  function bit arrived_while_lost(int d, longint ts);
    foreach (lost_from[d][k]) if (ts >= lost_from[d][k] && ts <= lost_to[d][k]) return 1;
    return 0;
  endfunction

  // Find the latest absolute sequence with these low bits
  function int nearest_abs(int d, int seq);
    int last = partners[d].tx_next_abs - 1;
    return last - seq_dist(last, seq);
  endfunction

  // Check a missing sequence number against the ground truth
  function void truth_gap(int d, int seq, gap_reason_e reason, longint ts, longint now);
    int abs_seq;
    bit bad_copy = 0;
    bit beyond = 0;
    blm_flit_rec copies[$];

    // A placing ACK can lag the far end, so lost gaps may follow a realign marker
    if (!position_known[d]) begin
      if (!after_realign[d]) begin
        fail($sformatf("dir %0d: %s gap at %0d with no stream position", d, reason_name(reason), seq));
        return;
      end
      abs_seq = place_stream(d, seq);
    end else begin
      abs_seq = next_abs[d];
      if (seq != abs_seq % SeqMod) begin
        fail($sformatf("dir %0d at %0d: gap at %0d where %0d is next", d, now, seq, abs_seq % SeqMod));
        abs_seq = nearest_abs(d, seq);
      end
    end
    next_abs[d] = abs_seq + 1;
    if (covered[d].exists(abs_seq)) begin
      if (covered[d][abs_seq] == segment[d]) fail($sformatf("dir %0d: sequence %0d covered twice", d, seq));
      repeated[d]++;
      covered[d][abs_seq] = segment[d];
      return;
    end
    covered[d][abs_seq] = segment[d];
    if (compare_model && ts != now) fail($sformatf("dir %0d: gap at %0d has ts %0d, shown at %0d", d, seq, ts, now));

    if (transmissions[d].exists(abs_seq)) begin
      copies = transmissions[d][abs_seq];
      foreach (copies[t]) begin
        if (!copies[t].arrived || !copies[t].tap_good || arrived_while_lost(d, copies[t].arrival_ts)) bad_copy = 1;
      end
    end

    case (reason)
      GAP_LOST: begin
        if (!bad_copy) fail($sformatf("dir %0d at %0d: lost gap at %0d but no copy was bad at the monitor or dropped while its state was lost", d, now, seq));
      end
      GAP_OVERFLOW: begin
        for (int k = good_arrivals[d].size() - 1; k >= 0 && !beyond; k--) begin
          if (good_arrivals[d][k].arrival_ts <= ts && good_arrivals[d][k].abs_seq - abs_seq >= HoldWindow) beyond = 1;
        end
        if (!beyond) fail($sformatf("dir %0d at %0d: overflow gap at %0d with no flit beyond the window", d, now, seq));
      end
      default: fail($sformatf("dir %0d: gap at %0d with reason %0d", d, seq, reason));
    endcase
  endfunction

  function bit same_place(blm_stream_item a, blm_stream_item b);
    if (a.gap != b.gap) return 0;
    if (a.gap && a.reason != b.reason) return 0;
    return (a.gap && a.reason == GAP_REALIGN) || a.seq == b.seq;
  endfunction

  function string item_text(blm_stream_item item);
    if (!item.gap) return $sformatf("flit %0d", item.seq);
    return $sformatf("%s gap %0d", reason_name(item.reason), item.seq);
  endfunction

  function void compare_item(int d, blm_stream_item dut, longint now);
    blm_stream_item model;
    int ahead = -1;

    checks++;
    if (expected_items[d].size() == 0) begin
      fail($sformatf("dir %0d at %0d: %s on the stream, the model expects nothing", d, now, item_text(dut)));
      return;
    end

    // Resynchronize on a mismatch, so that one missing or extra item is reported once
    if (!same_place(expected_items[d][0], dut)) begin
      for (int k = 1; k < expected_items[d].size() && k < 64 && ahead < 0; k++) begin
        if (same_place(expected_items[d][k], dut)) ahead = k;
      end
      if (ahead < 0) begin
        fail($sformatf("dir %0d at %0d: stream shows %s, model expects %s", d, now, item_text(dut),
                       item_text(expected_items[d][0])));
        if (!dut.gap) void'(expected_items[d].pop_front());
        return;
      end
      for (int k = 0; k < ahead; k++) begin
        fail($sformatf("dir %0d at %0d: model expects %s before %s, the stream skips it", d, now,
                       item_text(expected_items[d][0]), item_text(dut)));
        void'(expected_items[d].pop_front());
      end
    end
    model = expected_items[d].pop_front();

    if (dut.gap) return;

    // Take the copy the DUT kept when the model could not tell which one it keeps
    if (model.maybe && !(model.ts == dut.ts && model.data == dut.data)) begin
      foreach (model.alternatives[k]) begin
        if (model.alternatives[k].ts == dut.ts && model.alternatives[k].data == dut.data) begin
          model = model.alternatives[k];
          break;
        end
      end
    end

    if (model.ts != dut.ts || model.status != dut.status) begin
      fail($sformatf("dir %0d at %0d: flit %0d ts %0d status %s, model expects ts %0d status %s", d, now,
                     dut.seq, dut.ts, status_name(dut.status), model.ts, status_name(model.status)));
    end
    if (model.data != dut.data) begin
      for (int k = 0; k < FlitBytes; k++) begin
        if (model.data[8*k+:8] != dut.data[8*k+:8]) begin
          fail($sformatf("dir %0d at %0d: flit %0d byte %0d is %02h, model expects %02h", d, now,
                         dut.seq, k, dut.data[8*k+:8], model.data[8*k+:8]));
          break;
        end
      end
    end
  endfunction

  // Sample the stream of one direction
  function void observe_stream(int d, stream_t beat, longint now);
    blm_stream_item item;

    if ($isunknown(beat.valid)) fail($sformatf("dir %0d at %0d: stream valid is %b", d, now, beat.valid));
    if (beat.valid !== 1'b1) return;

    if (beat.kind == STREAM_GAP) begin
      if (in_flit[d]) fail($sformatf("dir %0d at %0d: gap marker inside flit %0d", d, now, flit_seq[d]));
      if (beat.data != '0) fail($sformatf("dir %0d at %0d: gap marker with data", d, now));
      in_flit[d] = 0;
      gap_marker_count[d]++;
      note_gap_marker(d, beat.reason, beat.seq, beat.count);
      if (beat.reason == GAP_REALIGN) begin
        if (beat.count != 0) fail($sformatf("dir %0d: realign gap with count %0d", d, beat.count));
        item = new();
        item.dir = d;
        item.gap = 1;
        item.reason = GAP_REALIGN;
        item.seq = beat.seq;
        item.ts = beat.ts;
        take_item(item, now);
        return;
      end
      if (beat.count == 0) begin
        fail($sformatf("dir %0d at %0d: %s gap at %0d with count 0", d, now, reason_name(beat.reason), beat.seq));
        return;
      end
      for (int k = 0; k < beat.count; k++) begin
        item = new();
        item.dir = d;
        item.gap = 1;
        item.reason = beat.reason;
        item.seq = seq_dist(beat.seq, -k);
        item.ts = beat.ts;
        take_item(item, now);
      end
      return;
    end

    // Collect beats 0 to 3
    if (beat.idx != next_beat[d]) begin
      fail($sformatf("dir %0d at %0d: beat %0d where beat %0d is next", d, now, beat.idx, next_beat[d]));
    end
    if (beat.idx == 0) begin
      flit_seq[d] = beat.seq;
      flit_status[d] = beat.status;
      flit_ts[d] = beat.ts;
    end else if (beat.seq != flit_seq[d] || beat.status != flit_status[d]) begin
      fail($sformatf("dir %0d at %0d: beat %0d of flit %0d shows seq %0d status %0d, beat 0 showed status %0d", d, now,
                     beat.idx, flit_seq[d], beat.seq, beat.status, flit_status[d]));
    end
    if (beat.ts != flit_ts[d]) fail($sformatf("dir %0d at %0d: beat %0d of flit %0d has ts %0d, beat 0 had %0d", d, now, beat.idx, flit_seq[d], beat.ts, flit_ts[d]));
    flit_data[d][BeatW*beat.idx+:BeatW] = beat.data;
    in_flit[d] = beat.idx != 3;
    next_beat[d] = (beat.idx + 1) % 4;
    if (beat.idx != 3) return;

    if (cfg.verbose && compare_model) $display("[%0d] stream dir %0d flit %0d ts %0d", now, d, flit_seq[d], beat.ts);
    item = new();
    item.dir = d;
    item.gap = 0;
    item.seq = flit_seq[d];
    item.ts = beat.ts;
    item.status = flit_status_e'(beat.status);
    item.data = flit_data[d];
    take_item(item, now);
  endfunction

  // Check one stream item
  function void take_item(blm_stream_item item, longint now);
    int d = item.dir;

    if (!item.gap) begin
      delivered[d]++;
      if (!is_good(item.status)) begin
        fail($sformatf("dir %0d at %0d: flit %0d delivered with status %s", d, now, item.seq, status_name(item.status)));
      end
      if (truth_enabled[d]) truth_flit(d, item.seq, item.data, item.status, item.ts, now);
    end else if (item.reason == GAP_REALIGN) begin
      gap_seqs[d][GAP_REALIGN]++;
      if (truth_enabled[d] && !realign_allowed[d]) fail($sformatf("dir %0d at %0d: realign gap with no outage", d, now));
      realign_allowed[d] = 0;
      if (position_known[d]) exempt_from[d] = next_abs[d];
      position_known[d] = 0;
      after_realign[d] = 1;
      segment[d]++;
    end else begin
      gap_seqs[d][item.reason]++;
      if (truth_enabled[d]) truth_gap(d, item.seq, item.reason, item.ts, now);
    end
    if (compare_model) compare_item(d, item, now);
  endfunction

  // Record the positions a marker names, or 1 for a realign
  function void note_gap_marker(int d, gap_reason_e reason, int seq, int count);
    event_code_e code = reason == GAP_LOST ? EV_GAP_LOST : reason == GAP_OVERFLOW ? EV_GAP_OVERFLOW : EV_GAP_REALIGN;
    string key = event_key(code, d, seq);
    if (!gap_markers.exists(key)) gap_markers[key] = 0;
    gap_markers[key] += reason == GAP_REALIGN ? 1 : (count > 255 ? 255 : count);
  endfunction

  function bit link_event(event_code_e code);
    return code inside {EV_FLIT_UNCORRECTABLE, EV_FLIT_MISCORRECTED, EV_FLIT_CRC_ERROR, EV_FLIT_RESERVED,
                        EV_REPLAY_MISMATCH, EV_REPLAY_UNSENT, EV_NAK_NO_REPLAY, EV_ACK_UNSENT, EV_LATE_REPLAY};
  endfunction

  function void observe_event(event_t ev, longint now);
    string key;
    longint latency;
    int index[$];
    event_code_e code = event_code_e'(ev.code);

    if ($isunknown(ev.valid)) fail($sformatf("event valid is %b at %0d", ev.valid, now));
    if (ev.valid !== 1'b1) return;
    checks++;
    presented++;
    if (logged.size() < EvlogDepth) logged.push_back(ev);
    key = event_key(code, ev.dir, ev.seq);
    if (!events_seen.exists(code)) events_seen[code] = 0;
    events_seen[code] += ev.count;
    if (!events_by_dir.exists(code)) begin
      events_by_dir[code] = '{0, 0};
      counts_by_dir[code] = '{0, 0};
      count_peak[code] = 0;
    end
    events_by_dir[code][ev.dir]++;
    counts_by_dir[code][ev.dir] += ev.count;
    if (ev.count > count_peak[code]) count_peak[code] = ev.count;
    if (cfg.verbose) $display("[%0d] event %s dir %0d seq %0d count %0d ts %0d", now, code.name(), ev.dir, ev.seq, ev.count, ev.ts);

    if (ev.count == 0) fail($sformatf("event %s at %0d has count 0", code.name(), now));

    // Measure latency from the event's own timestamp
    latency = now - longint'(ev.ts);
    if (!latency_max.exists(code) || latency > latency_max[code]) latency_max[code] = latency;
    if (link_event(code) && latency > cfg.latency_limit && !(timer_wait_allowed && code == EV_NAK_NO_REPLAY)) begin
      fail($sformatf("event %s dir %0d seq %0d reported %0d cycles after its ts %0d", code.name(), ev.dir,
                     ev.seq, latency, ev.ts));
    end

    if (txn != null && txn.owns(code)) begin
      txn.observe_event(ev, now);
      return;
    end

    if (code inside {EV_GAP_LOST, EV_GAP_OVERFLOW, EV_GAP_REALIGN}) begin
      check_gap_event(ev, key, now);
      return;
    end

    if ((!expected_events.exists(key) || expected_events[key] < ev.count) && optional_events.exists(key)
        && optional_events[key] >= ev.count) begin
      optional_events[key] -= ev.count;
      return;
    end
    if (!expected_events.exists(key) || expected_events[key] < ev.count) begin
      fail($sformatf("event %s dir %0d seq %0d count %0d ts %0d at %0d is not expected", code.name(),
                     ev.dir, ev.seq, ev.count, ev.ts, now));
      return;
    end
    expected_events[key] -= ev.count;
    if (!(code inside {EV_ALIGN_LOST, EV_ALIGN_ACQUIRED})) begin
      index = expected_event_ts[key].find_first_index(x) with (x == longint'(ev.ts));
      if (index.size() == 0) begin
        fail($sformatf("event %s dir %0d seq %0d has ts %0d, which the model does not expect", code.name(),
                       ev.dir, ev.seq, ev.ts));
      end else begin
        expected_event_ts[key].delete(index[0]);
      end
    end
  endfunction

  function bit same_pairing(replay_t record, blm_replay_item model);
    return record.seq == model.seq && record.replay_class == model.replay_class && record.content_ok == model.content_ok
        && record.nak_seq == model.nak_seq && record.pair_ts == model.pair_ts;
  endfunction

  function string replay_text(int seq, replay_class_e replay_class, bit content_ok, int nak_seq, longint pair_ts);
    string name = replay_class == REPLAY_SELECTIVE ? "selective" : replay_class == REPLAY_GOBACK ? "go-back" :
        replay_class == REPLAY_TIMEOUT ? "timeout" : "none";
    return $sformatf("seq %0d %s%s nak %0d pair ts %0d", seq, name, pick(content_ok, "", " mismatch"), nak_seq, pair_ts);
  endfunction

  function void observe_replay(replay_t record, longint now);
    blm_replay_item model;
    int d = record.dir;

    if ($isunknown(record.valid)) fail($sformatf("replay valid is %b at %0d", record.valid, now));
    if (record.valid !== 1'b1) return;
    if ($isunknown(record)) fail($sformatf("replay record at %0d has unknown fields", now));
    checks++;
    replays_seen[d]++;
    replays_by_class[d][record.replay_class]++;
    replay_log.push_back(record);
    replay_log_at.push_back(now);
    if (cfg.verbose) begin
      $display("[%0d] replay dir %0d %s", now, d, replay_text(record.seq, replay_class_e'(record.replay_class),
                                                              record.content_ok, record.nak_seq, record.pair_ts));
    end

    if (expected_replays[d].size() == 0) begin
      fail($sformatf("dir %0d at %0d: replay record %s, the model expects none", d, now,
                     replay_text(record.seq, replay_class_e'(record.replay_class), record.content_ok, record.nak_seq, record.pair_ts)));
      return;
    end
    model = expected_replays[d].pop_front();
    if (!same_pairing(record, model)) begin
      fail($sformatf("dir %0d at %0d: replay record %s, model expects %s", d, now,
                     replay_text(record.seq, replay_class_e'(record.replay_class), record.content_ok, record.nak_seq, record.pair_ts),
                     replay_text(model.seq, model.replay_class, model.content_ok, model.nak_seq, model.pair_ts)));
    end
    if (model.rec != null && truth_enabled[d] && !(forged_tx[d].exists(model.rec.tx_index))) truth_replay(record, model);
  endfunction

  // Check a pairing against the NAKs that were really on the link and the cause of the copy
  function void truth_replay(replay_t record, blm_replay_item model);
    int d = record.dir;
    int o = 1 - d;
    blm_flit_rec rec = model.rec;
    longint ts = record.pair_ts;
    bit cause_seen;

    case (record.replay_class)
      REPLAY_SELECTIVE: begin
        if (!nak_kind_at[o].exists(ts) || nak_kind_at[o][ts] != NAK_SELECTIVE || nak_seq_at[o][ts] != record.seq
            || record.nak_seq != record.seq) begin
          fail($sformatf("dir %0d: replay %0d paired with a selective NAK for %0d at %0d, which no good flit carried", d,
                         record.seq, record.nak_seq, ts));
        end else if (++selective_pairs[o][ts] > 1) begin
          fail($sformatf("dir %0d: replay %0d is a second replay paired with the selective NAK at %0d", d, record.seq, ts));
        end
      end
      REPLAY_GOBACK: begin
        if (!nak_kind_at[o].exists(ts) || nak_kind_at[o][ts] != NAK_GOBACK || nak_seq_at[o][ts] != record.nak_seq) begin
          fail($sformatf("dir %0d: replay %0d paired with a go-back NAK for %0d at %0d, which no good flit carried", d,
                         record.seq, record.nak_seq, ts));
        end
      end
      REPLAY_TIMEOUT: begin
        // A copy sent for a NAK that the monitor took in the same stream segment must pair with a
        // NAK, which is decided at the end, once the far end has taken its copies
        cause_seen = rec.cause inside {CAUSE_SELECTIVE, CAUSE_GOBACK} && nak_kind_at[o].exists(rec.cause_ts)
            && nak_segment_at[o].exists(rec.cause_ts) && nak_segment_at[o][rec.cause_ts] == segment[d];
        if (rec.cause == CAUSE_NEW) begin
          fail($sformatf("dir %0d: replay record for %0d, which was not resent", d, record.seq));
        end else if (cause_seen) begin
          timeout_doubts[d].push_back(rec);
        end
      end
      default: fail($sformatf("dir %0d: replay %0d with the reserved class %0d", d, record.seq, record.replay_class));
    endcase
  endfunction

  // A copy sent for a NAK but paired with a timeout is right only when the NAK was already
  // paired with another copy, or when the far end took this sequence from a copy sent for
  // another reason, so that the monitor could not tell which copy answered the NAK
  function void check_timeout_doubts(int d);
    int o = 1 - d;
    int wrong[longint];
    int first_wrong[longint];
    foreach (timeout_doubts[d][k]) begin
      blm_flit_rec rec = timeout_doubts[d][k];
      blm_flit_rec filled = partners[o].accepted.exists(rec.abs_seq) ? partners[o].accepted[rec.abs_seq] : null;
      bit answered_elsewhere = selective_pairs[o].exists(rec.cause_ts) && selective_pairs[o][rec.cause_ts] > 0;
      bit shadowed = filled != null && !(filled.cause == rec.cause && filled.cause_ts == rec.cause_ts);
      if (answered_elsewhere || shadowed) continue;
      if (!wrong.exists(rec.cause_ts)) begin
        wrong[rec.cause_ts] = 0;
        first_wrong[rec.cause_ts] = rec.abs_seq % SeqMod;
      end
      wrong[rec.cause_ts]++;
    end

    // Report each NAK once, with the number of its copies paired with a timeout
    foreach (wrong[ts]) begin
      fail($sformatf("dir %0d: %0d copies sent for the %s NAK for %0d at %0d, which the monitor saw, are paired with a timeout (first %0d)",
                     d, wrong[ts], nak_kind_at[o][ts] == NAK_SELECTIVE ? "selective" : "go-back", nak_seq_at[o][ts], ts,
                     first_wrong[ts]));
    end
    timeout_doubts[d].delete();
  endfunction

  // Match a gap event exactly to the decision the model expects: code, direction, first position,
  // count and decision cycle, presented from the fourth to the 64th cycle after the decision
  function void check_gap_event(event_t ev, string key, longint now);
    event_code_e code = event_code_e'(ev.code);
    longint ts = longint'(ev.ts);
    string text = $sformatf("event %s dir %0d seq %0d count %0d ts %0d at %0d", code.name(), ev.dir, ev.seq, ev.count,
                            ts, now);
    int index[$];

    if (now - ts < GapPresentFirst) fail($sformatf("%s is presented before the fourth cycle after its decision", text));
    if (now - ts > GapPresentLast) fail($sformatf("%s is presented more than 64 cycles after its decision", text));

    if (expected_gaps.exists(key)) index = expected_gaps[key].find_first_index(x) with (x.ts == ts && x.count == ev.count);
    if (index.size() > 0) begin
      expected_gaps[key].delete(index[0]);
      gap_ts_exact++;
      return;
    end

    if (expected_gaps.exists(key) && expected_gaps[key].size() > 0) begin
      fail($sformatf("%s, the model expects count %0d ts %0d", text, expected_gaps[key][0].count, expected_gaps[key][0].ts));
      void'(expected_gaps[key].pop_front());
    end else begin
      fail($sformatf("%s is not expected", text));
    end
  endfunction

  function void note_missed(ref longint missed[event_code_e][NumDir], input string key, longint times);
    event_code_e code = expected_code[key];
    if (!missed.exists(code)) missed[code] = '{0, 0};
    missed[code][expected_dir[key]] += times;
  endfunction

  // Run the end checks
  function void final_checks();
    foreach (expected_events[key]) begin
      if (expected_events[key] == 0) continue;
      if (loss_allowed) note_missed(missed_events, key, expected_events[key]);
      else fail($sformatf("event %s expected %0d more times", key, expected_events[key]));
    end
    foreach (expected_gaps[key]) begin
      foreach (expected_gaps[key][k]) begin
        if (loss_allowed) begin
          note_missed(missed_gap_events, key, 1);
          continue;
        end
        fail($sformatf("gap event %s count %0d ts %0d never presented", key, expected_gaps[key][k].count,
                       expected_gaps[key][k].ts));
      end
    end

    for (int d = 0; d < NumDir; d++) begin
      if (in_flit[d]) fail($sformatf("dir %0d: stream ends inside a flit", d));
      if (compare_model && expected_items[d].size() != 0) begin
        fail($sformatf("dir %0d: %0d items the model expects never appeared, first %s %0d", d,
                       expected_items[d].size(), pick(expected_items[d][0].gap, "gap", "flit"), expected_items[d][0].seq));
      end
      if (compare_model && expected_replays[d].size() != 0) begin
        fail($sformatf("dir %0d: %0d replay records the model expects never appeared, first %0d", d,
                       expected_replays[d].size(), expected_replays[d][0].seq));
      end
      if (truth_enabled[d]) check_coverage(d);
      if (truth_enabled[d]) check_timeout_doubts(d);
    end
  endfunction

  function bit exempt(int d, int abs_seq);
    for (int k = 0; k < exempt_low[d].size(); k++) begin
      if (abs_seq >= exempt_low[d][k] && abs_seq <= exempt_high[d][k]) return 1;
    end
    return 0;
  endfunction

  // Check that the stream covers what the far receiver accepted, and nothing more
  function void check_coverage(int d);
    if (first_abs[d] >= 0) begin
      for (int abs_seq = first_abs[d]; abs_seq < partners[1-d].rx_expected_abs; abs_seq++) begin
        if (!covered[d].exists(abs_seq) && !exempt(d, abs_seq)) begin
          fail($sformatf("dir %0d: sequence %0d (abs %0d) accepted by the far end, not on the stream", d,
                         abs_seq % SeqMod, abs_seq));
          break;
        end
      end
    end else if (partners[1-d].accepted_count > 0) begin
      fail($sformatf("dir %0d: the far end accepted %0d flits and the stream shows none", d, partners[1-d].accepted_count));
    end
    for (int abs_seq = next_abs[d] - 1; abs_seq >= first_abs[d] && first_abs[d] >= 0; abs_seq--) begin
      if (covered[d].exists(abs_seq) && !partners[1-d].accepted.exists(abs_seq)) begin
        fail($sformatf("dir %0d: sequence %0d (abs %0d) on the stream, never accepted by the far end", d,
                       abs_seq % SeqMod, abs_seq));
        break;
      end
    end
  endfunction

endclass
