// Framer and checker scoreboard

// Event of the framer or checker as presented
class blm_txn_seen;
  event_t ev;
  longint at;
endclass

class blm_txn_scoreboard;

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
  blm_ref_code_pkg::flit_t flit_data[NumDir];
  int flit_seq[NumDir];
  longint beat_shown[NumDir][4];
  longint anchor_ts[NumDir];
  int held_rank[NumDir];
  longint held_shown[NumDir][$];
  longint flits_seen[NumDir];

  // Events of the framer and checker
  blm_txn_seen seen[$];

  // Overrun events that the rules allow, each leaving up to a flit of headers unchecked
  int allowed_overruns[NumDir];

  // Framer and checker counters as read at the end, for the tests
  longint dut_counters[NumDir][NumTxnCounters];

  // Latency figures
  longint worst_latency[event_code_e];
  longint held_latency[int];
  event_code_e held_latency_code[int];

  function new(blm_tb_cfg cfg, blm_partner partners[NumDir]);
    this.cfg = cfg;
    foreach (partners[d]) this.partners[d] = partners[d];
    model = new();
    model.fresh = 1;
    enabled = $test$plusargs("check_txn");
    for (int d = 0; d < NumDir; d++) begin
      anchor_ts[d] = 0;
      held_rank[d] = 0;
    end
  endfunction

  // Count failures in the link scoreboard, so that the test result includes them
  function void fail(string text);
    errors++;
    sb.fail({"transactions: ", text});
  endfunction

  function bit owns(event_code_e code);
    return code inside {EV_FRAMING_ERROR, EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION,
                        EV_COMPLETION_TIMEOUT, EV_LENGTH_ERROR};
  endfunction

  // Collect the rebuilt streams

  function void observe_stream(int d, stream_t beat, longint now);
    blm_txn_item item;
    link_hdr_t hdr;

    if (beat.valid !== 1'b1) return;
    if (beat.kind == STREAM_GAP) begin
      item = new();
      item.dir = d;
      item.gap = 1;
      item.seq = beat.seq;
      item.count = beat.count;
      item.shown_at = now;
      model.items[d].push_back(item);
      return;
    end

    flit_data[d][BeatW*beat.idx+:BeatW] = beat.data;
    beat_shown[d][beat.idx] = now;
    if (beat.idx == 0) flit_seq[d] = beat.seq;
    if (beat.idx != 3) return;

    item = new();
    item.dir = d;
    item.gap = 0;
    item.seq = flit_seq[d];
    item.ts = beat.ts;
    item.shown_at = now;
    hdr = hdr_from_beat(flit_data[d][BeatW-1:0]);
    item.start = hdr.start;
    item.beat_shown = beat_shown[d];
    for (int k = 0; k < PayloadDwords; k++) begin
      for (int b = 0; b < 4; b++) item.dwords[k][31-8*b-:8] = flit_data[d][8*(PayloadFirst+4*k+b)+:8];
    end

    // Number the flits released behind a replay
    item.held = now - item.ts > model.held_threshold;
    if (item.held) begin
      held_rank[d]++;
      held_shown[d].push_back(now);
    end else begin
      anchor_ts[d] = item.ts;
      held_rank[d] = 0;
    end
    item.anchor_ts = anchor_ts[d];
    item.held_rank = held_rank[d];
    model.items[d].push_back(item);
    keep_flit(item);
    flits_seen[d]++;
  endfunction

  function void observe_event(event_t ev, longint now);
    blm_txn_seen entry = new();
    entry.ev = ev;
    entry.at = now;
    seen.push_back(entry);
  endfunction

  // Tell the model when the checker overran in this epoch, because an overrun puts the read tables
  // in doubt
  int epoch_first_seen;

  function void feed_overruns();
    for (int d = 0; d < NumDir; d++) model.overrun_at[d].delete();
    for (int k = epoch_first_seen; k < seen.size(); k++) begin
      if (seen[k].ev.code == EV_CHECK_OVERRUN) model.overrun_at[seen[k].ev.dir].push_back(seen[k].at);
    end
  endfunction

  // Close the epoch at a reset or flush. Events of flits shown just before it may be cut off.
  function void on_reset(string why, longint now);
    feed_overruns();
    model.run_epoch(now, why == "flush");
    foreach (model.expects[key]) begin
      if (model.expects[key].shown_at > now - 128 && model.expects[key].seen == 0) begin
        model.expects[key].min_count = 0;
        model.expects[key].flex = 0;
      end
    end
    if (why == "reset") model.restart_counters();
    if (why == "reset") model.carried = '{default: 0};
    model.fresh = 0;
    model.reset_epoch = why == "reset";

    // A reset restarts the timestamp
    model.epoch_start = why == "reset" ? 0 : now;
    epoch_first_seen = seen.size();
  endfunction

  // Whether a direction released held flits between two times
  function bit hold_between(longint from, longint to);
    for (int d = 0; d < NumDir; d++) begin
      foreach (held_shown[d][k]) if (held_shown[d][k] >= from && held_shown[d][k] <= to) return 1;
    end
    return 0;
  endfunction

  // Match the presented events with the predictions
  function void match_events();
    foreach (seen[k]) begin
      event_t ev = seen[k].ev;
      event_code_e code = event_code_e'(ev.code);
      string key;
      blm_txn_expect entry;
      int left;
      longint latency = seen[k].at - longint'(ev.ts);

      if (!worst_latency.exists(code) || latency > worst_latency[code]) worst_latency[code] = latency;

      if (code == EV_COMPLETION_TIMEOUT) begin
        left = ev.count;
        foreach (model.timeouts[j]) begin
          blm_txn_expect window = model.timeouts[j];
          if (left == 0) break;
          if (window.dir == ev.dir && window.seq == ev.seq && longint'(ev.ts) >= window.ts_lo
              && longint'(ev.ts) <= window.ts_hi && window.seen < window.max_count) begin
            window.seen++;
            left--;
          end
        end
        if (left > 0) begin
          fail($sformatf("%s dir %0d seq %0d count %0d ts %0d at %0d: %0d of them match no read that could time out then",
                         code.name(), ev.dir, ev.seq, ev.count, ev.ts, seen[k].at, left));
        end
        continue;
      end

      // Overruns are legal only where a test allows them, or while a nearly full hold drains
      if (code == EV_CHECK_OVERRUN) begin
        int rank = held_rank_of(ev.dir, ev.seq, ev.ts);
        allowed_overruns[ev.dir] += ev.count;
        if (!model.overrun_allowed && rank < model.full_hold) begin
          fail($sformatf("EV_CHECK_OVERRUN dir %0d seq %0d count %0d ts %0d at %0d on legal traffic (%0d flits behind the last replay)",
                         ev.dir, ev.seq, ev.count, ev.ts, seen[k].at, rank));
        end
        continue;
      end

      key = model.key_of(code, ev.dir, ev.seq, ev.ts);
      if (!model.expects.exists(key)) begin
        fail($sformatf("%s dir %0d seq %0d count %0d ts %0d at %0d is not expected", code.name(), ev.dir, ev.seq, ev.count,
                       ev.ts, seen[k].at));
        continue;
      end
      entry = model.expects[key];
      entry.seen += ev.count;
      if (entry.seen > entry.max_count) begin
        fail($sformatf("%s dir %0d seq %0d ts %0d: %0d reported, at most %0d expected", code.name(), ev.dir, ev.seq, ev.ts,
                       entry.seen, entry.max_count));
      end

      // Held flits and checks that waited for a holding direction are measured apart
      if (entry.held || hold_between(longint'(ev.ts), seen[k].at)) begin
        int rank = held_rank_of(ev.dir, ev.seq, ev.ts);
        if (rank > 0) begin
          longint from_replay = seen[k].at - anchor_of(ev.dir, ev.seq, ev.ts);
          if (!held_latency.exists(rank) || from_replay > held_latency[rank]) begin
            held_latency[rank] = from_replay;
            held_latency_code[rank] = code;
          end
        end
      end else if (latency > cfg.latency_limit) begin
        fail($sformatf("%s dir %0d seq %0d reported %0d cycles after its ts %0d", code.name(), ev.dir, ev.seq, latency, ev.ts));
      end
    end

    foreach (model.expects[key]) begin
      blm_txn_expect entry = model.expects[key];
      if (entry.seen < entry.min_count) begin
        fail($sformatf("%s dir %0d seq %0d ts %0d: %0d reported, expected %0d%s", entry.code.name(), entry.dir, entry.seq,
                       entry.ts_lo, entry.seen, entry.min_count,
                       pick(entry.min_count != entry.max_count, $sformatf(" to %0d", entry.max_count), "")));
      end
    end
    foreach (model.timeouts[j]) begin
      if (model.timeouts[j].seen < model.timeouts[j].min_count) begin
        fail($sformatf("EV_COMPLETION_TIMEOUT dir %0d seq %0d: no event between %0d and %0d", model.timeouts[j].dir,
                       model.timeouts[j].seq, model.timeouts[j].ts_lo, model.timeouts[j].ts_hi));
      end
    end
  endfunction

  // Held flits kept for latency lookups, by direction, sequence and arrival
  blm_txn_item shown_flits[NumDir][string];

  function void keep_flit(blm_txn_item item);
    if (item.held) shown_flits[item.dir][$sformatf("%0d/%0d", item.seq, item.ts)] = item;
  endfunction

  function int held_rank_of(int d, int seq, longint ts);
    string key = $sformatf("%0d/%0d", seq, ts);
    return shown_flits[d].exists(key) ? shown_flits[d][key].held_rank : 0;
  endfunction

  function longint anchor_of(int d, int seq, longint ts);
    string key = $sformatf("%0d/%0d", seq, ts);
    return shown_flits[d].exists(key) ? shown_flits[d][key].anchor_ts : ts;
  endfunction

  // Drop what was counted before a clear of the statistics
  function void clear_stats(longint now);
    model.restart_counters();
    model.stats_from = now;
  endfunction

  function void final_checks(longint now);
    if (required) enabled = 1;
    if (!enabled) begin
      $display("transactions: %0d framer and checker events not compared (+check_txn not given)", seen.size());
      return;
    end
    feed_overruns();
    model.run_epoch(now);
    match_events();
  endfunction

  // Compare the framer and checker counters with the model

  localparam logic [11:0] FirstCounter = 12'h0A4;

  task check_counters(blm_apb_driver apb);
    logic [31:0] data;
    bit slverr;
    longint uv_total = 0;
    longint deficit = 0;
    string names[NumTxnCounters] = '{"TXN_HEADERS", "FRAMING_ERRORS", "UNCHECKED", "CREDIT_OVERFLOWS", "TAG_REUSES",
                                     "UNEXPECTED_COMPLETIONS", "LENGTH_ERRORS", "COMPLETION_TIMEOUTS", "UNVERIFIABLE"};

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

    $display("counter                   dir 0 DUT   model range        dir 1 DUT   model range");
    for (int k = 0; k < NumTxnCounters; k++) begin
      string line = names[k];
      while (line.len() < 24) line = {line, " "};
      for (int d = 0; d < NumDir; d++) begin
        blm_txn_range range = model.counters[d][k];
        apb.transfer(0, RegStatsDir + RegStatsStride * d + FirstCounter + 4 * k, '0, '0, data, slverr);
        if (slverr) fail($sformatf("%s dir %0d read completes with pslverr", names[k], d));
        dut_counters[d][k] = data;
        if (k == TXC_UNCHECKED) range.hi += PayloadDwords * allowed_overruns[d];
        line = {line, $sformatf("  %10d  %7d to %-7d", data, range.lo, range.hi)};
        if (k == TXC_UNVERIFIABLE) begin
          uv_total += data;
          continue;
        end
        if (data < range.lo || data > range.hi) begin
          fail($sformatf("counter %s dir %0d reads %0d, the model allows %0d to %0d", names[k], d, data, range.lo, range.hi));
        end
      end
      $display("%s", line);
    end

    // Unverifiable checks are compared over both directions, and must cover every flexible check not reported
    foreach (model.expects[key]) begin
      if (model.expects[key].shown_at <= model.stats_from + 100) continue;
      if (model.expects[key].flex > 0 && model.expects[key].seen < model.expects[key].max_count) begin
        int missing = model.expects[key].max_count - model.expects[key].seen;
        deficit += missing < model.expects[key].flex ? missing : model.expects[key].flex;
      end
    end
    $display("UNVERIFIABLE, both directions: %0d, the model allows %0d to %0d and needs %0d for unreported open checks", uv_total,
             model.unverifiable.lo, model.unverifiable.hi, deficit);
    if (uv_total < model.unverifiable.lo + deficit || uv_total > model.unverifiable.hi) begin
      fail($sformatf("unverifiable checks read %0d, the model allows %0d to %0d", uv_total, model.unverifiable.lo + deficit,
                     model.unverifiable.hi));
    end
  endtask

  function void report();
    $display("transactions: %0d + %0d flits framed by the model, %0d events from the framer and checker", flits_seen[0],
             flits_seen[1], seen.size());
    foreach (model.predicted[code]) begin
      $display("transactions: %s predicted at least %0d, worst latency %0d cycles", code.name(), model.predicted[code],
               worst_latency.exists(code) ? worst_latency[code] : -1);
    end
    $display("transactions: %0d checks judged uncertain by the model", model.uncertain_total());
    foreach (model.uncertain_by[why]) $display("transactions: %0d uncertain: %s", model.uncertain_by[why], why);
    foreach (held_latency[rank]) begin
      $display("held latency: flit E+%0d reported %0d cycles after the replay's last beat (%s)", rank, held_latency[rank],
               held_latency_code[rank].name());
    end
    $display("transaction scoreboard: %0d errors", errors);
  endfunction

endclass
