// Framer and checker scoreboard

// Event of the framer or checker as presented
class blm_txn_seen;
  event_t ev;
  longint at;
endclass

class blm_txn_scoreboard;

  // Entry points
  //   observe_stream(d, beat, now)      every cycle, the rebuilt stream of direction d, ahead of the
  //                                     link scoreboard, whose expected gaps it reads
  //   observe_trig(d, slots, now)       every cycle, check_trig_txn of direction d
  //   observe_leave(d, shown, take, evict, now)  every cycle, frame_check_beat.valid,
  //                                     check_frame_take and frame_check_evict of d
  //   observe_event(ev, now)            every event of the framer and checker
  //   flit_arrived(rec)                 every flit at the monitor's input, with its arrival time
  //   on_reset(why, now)                "reset" or "flush", closes the epoch
  //   settle_cycles(now, reach)         cycles to run so that no timeout due within reach is open,
  //                                     before final_checks, a snapshot, a clear or a flush
  //   final_checks(now), check_counters(apb, snapshot_ts), report()
  //   unpredicted()                     checks the model could not predict, which tests require to be 0

  blm_tb_cfg cfg;
  blm_partner partners[NumDir];
  blm_txn_model model;
  blm_scoreboard sb;

  // Compare the framer and checker with the model, in every test given +check_txn and in the
  // transaction tests, which fail when the counters cannot be read
  bit enabled;
  bit required;

  int errors;

  // Stream assembly
  blm_txn_item building[NumDir];
  blm_ref_code_pkg::flit_t flit_data[NumDir];
  longint flits_seen[NumDir];

  // Every flit shown, for the tests, and by direction, sequence and arrival
  blm_txn_item shown[NumDir][$];
  blm_txn_item shown_by_key[string];
  longint markers_seen[NumDir];

  // Flits that reached the monitor since the last reset, and the markers whose deciding flit was
  // found among them
  blm_txn_arrival arrivals[NumDir][$];
  int markers_inferred;
  int markers_from_model;
  int markers_disagree;

  // Events of the framer and checker
  blm_txn_seen seen[$];

  // Framer and checker counters as read at the end, for the tests
  longint dut_counters[NumDir][NumTxnCounters];

  longint worst_latency[event_code_e];

  // With merger losses allowed, predicted events that were never presented are counted here
  bit loss_allowed;
  int missing_events;

  function new(blm_tb_cfg cfg, blm_partner partners[NumDir]);
    this.cfg = cfg;
    foreach (partners[d]) this.partners[d] = partners[d];
    model = new();
    enabled = $test$plusargs("check_txn");
  endfunction

  function void fail(string text);
    errors++;
    sb.fail({"transactions: ", text});
  endfunction

  function bit owns(event_code_e code);
    return code inside {EV_FRAMING_ERROR, EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION,
                        EV_COMPLETION_TIMEOUT, EV_LENGTH_ERROR};
  endfunction

  function int unpredicted();
    return model.unpredicted_total();
  endfunction

  // Collect the rebuilt streams

  function void observe_stream(int d, stream_t beat, longint now);
    blm_txn_item item;

    if (beat.valid !== 1'b1) return;
    if (beat.kind == STREAM_GAP) begin
      item = new();
      item.dir = d;
      item.gap = 1;
      item.seq = beat.seq;
      item.count = beat.count;
      item.reason = beat.reason;
      item.ts = beat.ts;
      item.shown_at = now;
      item.ot_seen[0] = beat.ot;
      begin
        longint inferred = deciding_arrival(d, item, now);
        item.decided_ts = expected_decider(d, item);
        if (item.decided_ts >= 0) markers_from_model++;
        if (item.decided_ts >= 0 && inferred >= 0 && inferred != item.decided_ts) markers_disagree++;
        if (item.decided_ts < 0) item.decided_ts = inferred;
        if (item.decided_ts >= 0 && inferred == item.decided_ts) markers_inferred++;
        if (item.decided_ts >= 0 && item.reason == GAP_LOST) item.decided_ts = earliest_active_ack(d, item.decided_ts, item.seq);
      end
      model.items[d].push_back(item);
      markers_seen[d]++;
      return;
    end

    if (beat.idx == 0) begin
      building[d] = new();
      building[d].dir = d;
      building[d].seq = beat.seq;
      building[d].ts = beat.ts;
    end
    item = building[d];
    if (item == null) return;
    flit_data[d][BeatW*beat.idx+:BeatW] = beat.data;
    item.beat_shown[beat.idx] = now;
    item.ot_seen[beat.idx] = beat.ot;
    if (beat.idx != 3) return;

    item.shown_at = now;
    item.start = hdr_from_beat(flit_data[d][BeatW-1:0]).start;
    for (int k = 0; k < PayloadDwords; k++) begin
      for (int b = 0; b < 4; b++) item.dwords[k][31-8*b-:8] = flit_data[d][8*(PayloadFirst+4*k+b)+:8];
    end
    model.items[d].push_back(item);
    shown[d].push_back(item);
    shown_by_key[$sformatf("%0d/%0d/%0d", d, item.seq, item.ts)] = item;
    building[d] = null;
    flits_seen[d]++;
  endfunction

  function void flit_arrived(blm_flit_rec rec);
    blm_txn_arrival entry = new();
    entry.ts = rec.arrival_ts;
    entry.seq = rec.hdr.seq;
    entry.ack = rec.hdr.ack;
    entry.payload = rec.payload;
    entry.good = rec.tap_good && !rec.forged_ack;
    arrivals[rec.dir].push_back(entry);
    model.arrivals[rec.dir].push_back(entry);
  endfunction

  // Arrival of the flit that decided a gap marker, as the link model expects the marker. The link
  // model stamps each expected gap with the arrival time of the flit whose header it was handling,
  // which is the flit whose ack or overflow decided it. This runs before the link scoreboard takes
  // the marker, over the same 64 items that it searches.
  function longint expected_decider(int d, blm_txn_item marker);
    for (int k = 0; k < sb.expected_items[d].size() && k < 64; k++) begin
      blm_stream_item expected = sb.expected_items[d][k];
      if (!expected.gap || expected.reason != marker.reason) continue;
      if (marker.reason == GAP_REALIGN || expected.seq == marker.seq) return expected.ts;
    end
    return -1;
  endfunction

  // Arrival of the flit that decided a gap marker shown at `now`, or -1 where the testbench cannot
  // tell. A lost gap is decided by the earliest good flit of the other direction in the run of
  // flits whose ack is not behind the marker's sequence. An overflow gap is decided by the earliest
  // good payload flit of the direction, within the last 4,000 cycles, beyond the window from it.
  // The flit whose ack placed a realigned direction is not known.
  function longint deciding_arrival(int d, blm_txn_item marker, longint now);
    longint found = -1;
    case (marker.reason)
      GAP_LOST: begin
        for (int n = arrivals[1-d].size() - 1; n >= 0; n--) begin
          blm_txn_arrival flit = arrivals[1-d][n];
          if (flit.ts > now || !flit.good) continue;
          if (seq_behind(flit.ack, marker.seq)) break;
          found = flit.ts;
        end
      end
      GAP_OVERFLOW: begin
        for (int n = arrivals[d].size() - 1; n >= 0; n--) begin
          blm_txn_arrival flit = arrivals[d][n];
          int ahead = seq_dist(flit.seq, marker.seq);
          if (flit.ts < now - 4000) break;
          if (flit.ts > now || !flit.good || !flit.payload) continue;
          if (ahead >= HoldWindow && ahead < 512) found = flit.ts;
        end
      end
      default: found = -1;
    endcase
    return found;
  endfunction

  // Cycle in which the release of direction d moved E past sequence s (beat 3 of its flit, or the
  // marker of its gap), a cycle far ahead while s is not behind the gap at gap_seq, which is not
  // released yet, and -1 when the testbench cannot tell
  function longint released_at(int d, int s, int gap_seq);
    int looked = 0;
    if (!seq_behind(s, gap_seq)) return 64'h7FFF_FFFF_FFFF_FFFF;
    for (int n = model.items[d].size() - 1; n >= 0 && looked < 600; n--, looked++) begin
      blm_txn_item item = model.items[d][n];
      if (!item.gap && item.seq == s) return item.beat_shown[3];
      if (item.gap && item.count > 0 && seq_dist(s, item.seq) < item.count) return item.shown_at;
      if (item.gap && item.count == 0) return -1;
    end
    return -1;
  endfunction

  // Arrival whose base time a lost gap takes. An ack that reaches the rebuilder while the ack before
  // it is still not behind E keeps the earlier ack's base time, so walk back over the good flits of
  // the other direction while the flit that the earlier ack names was not yet released when the
  // later ack arrived. An ack reaches the rebuilder AckReachFirst to AckReachLast cycles after its
  // flit, and where the release falls in that window the base is unknown (-1).
  localparam int AckReachFirst = 12;
  localparam int AckReachLast = 19;

  function longint earliest_active_ack(int d, longint decided_ts, int gap_seq);
    longint base = decided_ts;
    int n = arrivals[1-d].size() - 1;
    while (n >= 0 && arrivals[1-d][n].ts != decided_ts) n--;
    if (n < 0) return decided_ts;
    for (int p = n - 1; p >= 0; p--) begin
      blm_txn_arrival flit = arrivals[1-d][p];
      longint released;
      if (!flit.good) continue;
      released = released_at(d, flit.ack, gap_seq);
      if (released < 0) return -1;
      if (released < base + AckReachFirst) return base;
      if (released <= base + AckReachLast + 1) begin
        if (model.debug) begin
          $display("txn model: dir %0d gap at %0d decided by the ack of the flit that arrived at %0d; the ack %0d of the flit that arrived at %0d was passed at %0d, inside the reach window",
                   d, gap_seq, base, flit.ack, flit.ts, released);
        end
        return -1;
      end
      base = flit.ts;
    end
    return base;
  endfunction

  function void observe_trig(int d, txn_slots_t slots, longint now);
    for (int k = 0; k < CheckSlots; k++) begin
      if (slots.valid[k] !== 1'b1) continue;
      model.applied[d].push_back(slots.hdr[k]);
      model.applied_cycle[d].push_back(now);
    end
  endfunction

  // The take may be high while the framer shows nothing, so an item leaves only while one is shown
  function void observe_leave(int d, logic shown, logic take, logic evict, longint now);
    if (shown !== 1'b1 || (take !== 1'b1 && evict !== 1'b1)) return;
    model.leave_cycle[d].push_back(now);
    model.leave_evict[d].push_back(evict === 1'b1);
  endfunction

  function void observe_event(event_t ev, longint now);
    blm_txn_seen entry = new();
    entry.ev = ev;
    entry.at = now;
    seen.push_back(entry);
    if (ev.code == EV_CHECK_OVERRUN) begin
      model.overruns[ev.dir].push_back(ev);
      if (model.debug) $display("txn model: [%0d] dir %0d EV_CHECK_OVERRUN seq %0d ts %0d count %0d", now, ev.dir, ev.seq, ev.ts, ev.count);
    end
  endfunction

  // Hand the beats of a flit cut off by a reset or flush to the model, whose framer and checker
  // may have taken headers from them
  function void cut_flit(int d);
    blm_txn_item item = building[d];
    item.beats = 0;
    while (item.beats < 4 && item.beat_shown[item.beats] > 0) item.beats++;
    if (item.beats == 0) return;
    item.shown_at = item.beat_shown[item.beats-1];
    item.start = hdr_from_beat(flit_data[d][BeatW-1:0]).start;
    for (int k = 0; k < PayloadDwords; k++) begin
      if (PayloadFirst + 4 * k + 3 >= BeatBytes * item.beats) item.dwords[k] = NopDwordInt;
      else for (int b = 0; b < 4; b++) item.dwords[k][31-8*b-:8] = flit_data[d][8*(PayloadFirst+4*k+b)+:8];
    end
    model.items[d].push_back(item);
  endfunction

  // Close the epoch at a reset or flush
  // A reset also clears the statistics and restarts the timestamp, and cuts off what the checker
  // had in flight as a flush does
  function void on_reset(string why, longint now);
    for (int d = 0; d < NumDir; d++) if (building[d] != null) cut_flit(d);
    model.run_epoch(now, 1, why == "reset");
    if (why == "reset") begin
      model.flush_cause = -1;
      model.credit_pool = '{default: 16'h4000};
      model.restart_counters();
      model.stats_from = -1000000;
    end
    for (int d = 0; d < NumDir; d++) begin
      building[d] = null;
      if (why == "reset") arrivals[d].delete();
    end
  endfunction

  // Cycles to run before the end checks, so that every read due soon is swept and its timeout has
  // left before the end, however many wait in the timer queue
  function longint settle_cycles(longint now, longint reach = 200_000);
    longint by = model.settled_by(now + reach);
    if (by < 0 || by + 32 <= now) return 0;
    return by + 32 - now;
  endfunction

  // Report the order time, framer and eviction errors first, because they explain the rest
  function void order_errors();
    $display("transactions: %0d order time errors, %0d framer, eviction and application errors", model.ot_errors,
             model.order_errors);
    foreach (model.order_error_text[j]) fail(model.order_error_text[j]);
    if (model.order_errors > model.order_error_text.size()) begin
      fail($sformatf("%0d framer, eviction and application errors in all, the first %0d shown above", model.order_errors,
                     model.order_error_text.size()));
    end
    foreach (model.ot_error_text[j]) fail(model.ot_error_text[j]);
    if (model.ot_errors > model.ot_error_text.size()) begin
      fail($sformatf("%0d order time errors in all, the first %0d shown above", model.ot_errors, model.ot_error_text.size()));
    end
  endfunction

  // Match the presented events with the predictions
  function void match_events();
    string last_flit = "";
    int last_rank = -1;
    event_code_e rank_order[5] = '{EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION,
                                   EV_LENGTH_ERROR};

    foreach (seen[k]) begin
      event_t ev = seen[k].ev;
      event_code_e code = event_code_e'(ev.code);
      string key;
      string flit;
      int rank = -1;
      longint latency = seen[k].at - longint'(ev.ts);

      if (code == EV_COMPLETION_TIMEOUT) begin
        int left = ev.count;
        foreach (model.timeouts[j]) begin
          blm_txn_timeout entry = model.timeouts[j];
          if (left == 0) break;
          if (entry.dir == ev.dir && entry.seq == ev.seq && entry.seen == 0 && 32'(entry.due) == ev.ts[31:0]) begin
            entry.seen = 1;
            left--;
          end
        end

        // A merged entry keeps the first timestamp, and a read of the same flit may be due a tick later
        foreach (model.timeouts[j]) begin
          blm_txn_timeout entry = model.timeouts[j];
          if (left == 0) break;
          if (entry.dir == ev.dir && entry.seq == ev.seq && entry.seen == 0 && 32'(entry.due) > ev.ts[31:0]
              && 32'(entry.due) - ev.ts[31:0] <= model.period() && seen[k].at <= entry.leave_by + 4 * model.SweepCycles) begin
            entry.seen = 1;
            left--;
          end
        end
        if (left > 0) begin
          fail($sformatf("EV_COMPLETION_TIMEOUT dir %0d seq %0d count %0d ts %0d at %0d: %0d of them match no predicted timeout",
                         ev.dir, ev.seq, ev.count, ev.ts, seen[k].at, left));
        end
        if (ev.ts[63:32] != 32'(seen[k].at >> 32)) begin
          fail($sformatf("EV_COMPLETION_TIMEOUT dir %0d seq %0d: ts bits 63:32 read %0d at %0d", ev.dir, ev.seq, ev.ts[63:32],
                         seen[k].at));
        end
        continue;
      end

      if (!worst_latency.exists(code) || latency > worst_latency[code]) worst_latency[code] = latency;
      if (latency > cfg.latency_limit && !waited_for_hold(ev.dir, ev.seq, ev.ts, seen[k].at)) begin
        fail($sformatf("%s dir %0d seq %0d reported %0d cycles after its ts %0d, with no hold on the way", code.name(), ev.dir,
                       ev.seq, latency, ev.ts));
      end
      key = model.key_of(code, ev.dir, ev.seq, ev.ts);
      if (!model.expects.exists(key)) begin
        fail($sformatf("%s dir %0d seq %0d count %0d ts %0d at %0d is not predicted", code.name(), ev.dir, ev.seq, ev.count,
                       ev.ts, seen[k].at));
        continue;
      end
      model.expects[key].seen += ev.count;

      // Events of one flit leave in the stated code order
      foreach (rank_order[r]) if (rank_order[r] == code) rank = r;
      flit = $sformatf("%0d/%0d/%0d", ev.dir, ev.seq, ev.ts);
      if (rank >= 0) begin
        if (flit == last_flit && rank <= last_rank) begin
          fail($sformatf("%s dir %0d seq %0d ts %0d presented after a later code of its flit", code.name(), ev.dir, ev.seq,
                         ev.ts));
        end
        last_flit = flit;
        last_rank = rank;
      end
    end

    foreach (model.expect_order[j]) begin
      blm_txn_expect entry = model.expect_order[j];
      if (entry.seen == 0 && loss_allowed) missing_events++;
      else if (entry.seen != entry.count) begin
        fail($sformatf("%s dir %0d seq %0d ts %0d: %0d reported, the model predicts %0d", entry.code.name(), entry.dir,
                       entry.seq, entry.ts, entry.seen, entry.count));
      end
    end
    foreach (model.timeouts[j]) begin
      if (model.timeouts[j].seen == 0 && loss_allowed) missing_events++;
      else if (model.timeouts[j].seen == 0) begin
        fail($sformatf("EV_COMPLETION_TIMEOUT dir %0d seq %0d due %0d was not reported", model.timeouts[j].dir,
                       model.timeouts[j].seq, model.timeouts[j].due));
      end
    end
  endfunction

  // Whether a flit waited in the hold, or behind a held flit of the other direction shown before
  // its event, in which cases its latency is measured apart
  function bit waited_for_hold(int d, int seq, longint ts, longint at);
    string key = $sformatf("%0d/%0d/%0d", d, seq, ts);
    if (shown_by_key.exists(key) && shown_by_key[key].beat_shown[0] - ts > OrderLag) return 1;
    foreach (shown[1-d][k]) begin
      blm_txn_item other = shown[1-d][k];
      if (other.beat_shown[0] >= ts && other.beat_shown[0] <= at && other.beat_shown[0] - other.ts > OrderLag) return 1;
    end
    return 0;
  endfunction

  function void clear_stats(longint now);
    model.restart_counters();
    model.stats_from = now;
  endfunction

  function void final_checks(longint now);
    if (required) enabled = 1;
    model.run_epoch(now);
    if (!enabled) begin
      $display("transactions: %0d framer and checker events not compared (+check_txn not given)", seen.size());
      return;
    end
    order_errors();
    match_events();
    if (unpredicted() != 0) fail($sformatf("the model could not predict %0d checks", unpredicted()));
  endfunction

  // Compare the framer and checker counters with the model

  localparam logic [11:0] FirstCounter = 12'h0A4;

  task check_counters(blm_apb_driver apb, longint snapshot_ts);
    logic [31:0] data;
    bit slverr;
    longint predicted[NumDir][NumTxnCounters];
    string names[NumTxnCounters] = '{"TXN_HEADERS", "FRAMING_ERRORS", "UNCHECKED", "CREDIT_OVERFLOWS", "TAG_REUSES",
                                     "UNEXPECTED_COMPLETIONS", "LENGTH_ERRORS", "COMPLETION_TIMEOUTS", "UNVERIFIABLE"};

    // Headers and unchecked headers are counted in 32 bits, faults and violations in 16, and each
    // counter saturates
    int widths[NumTxnCounters] = '{32, 16, 32, 16, 16, 16, 16, 16, 16};

    if (!enabled) begin
      $display("transaction counters: not compared (+check_txn not given)");
      return;
    end
    apb.transfer(0, RegStatsDir + FirstCounter, '0, '0, data, slverr);
    if (slverr) begin
      if (required) fail("the framer and checker counters answer pslverr, so they cannot be checked");
      else $display("transaction counters: not built (pslverr at 0x%03h), not compared", RegStatsDir + FirstCounter);
      return;
    end

    // Apply the streams so far up to the snapshot
    model.counters_at(snapshot_ts, predicted);

    $display("counter                   dir 0 DUT    model      dir 1 DUT    model");
    for (int k = 0; k < NumTxnCounters; k++) begin
      string line = names[k];
      while (line.len() < 24) line = {line, " "};
      for (int d = 0; d < NumDir; d++) begin
        longint expected = predicted[d][k];
        if (expected > (longint'(1) << widths[k]) - 1) expected = (longint'(1) << widths[k]) - 1;
        apb.transfer(0, RegStatsDir + RegStatsStride * d + FirstCounter + 4 * k, '0, '0, data, slverr);
        if (slverr) fail($sformatf("%s dir %0d read completes with pslverr", names[k], d));
        dut_counters[d][k] = data;
        line = {line, $sformatf("  %10d %10d", data, expected)};
        if (longint'(data) != expected) fail($sformatf("counter %s dir %0d reads %0d, the model predicts %0d", names[k], d, data,
                                                       expected));
      end
      $display("%s", line);
    end
  endtask

  function void report();
    $display("transactions: %0d + %0d flits and %0d + %0d gap markers framed by the model, %0d events from the framer and checker",
             flits_seen[0], flits_seen[1], markers_seen[0], markers_seen[1], seen.size());
    foreach (model.predicted[code]) begin
      $display("transactions: %s predicted %0d, worst latency %0d cycles", code.name(), model.predicted[code],
               worst_latency.exists(code) ? worst_latency[code] : -1);
    end
    $display("transactions: gap order times not predicted: %0d; deciding flits from the link model %0d, found again from the flits at the input %0d, found apart %0d",
             model.gap_ot_unpredicted, markers_from_model, markers_inferred, markers_disagree);
    foreach (model.unpredicted_by[why]) $display("transactions: not predicted: %0d %s", model.unpredicted_by[why], why);
    $display("transactions: checks not predicted by the model: %0d", unpredicted());
    $display("transaction scoreboard: %0d errors", errors);
  endfunction

endclass
