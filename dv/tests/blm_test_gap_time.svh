// Gap event time behind a drain

// Flit L of direction 0 is lost before the tap, so the far receiver holds the 32 flits after it,
// and flit L+30 is lost at the tap only. When the replay of L arrives, the far receiver accepts
// the whole hold and its next flit acknowledges L+30, while the monitor still drains L+1 to L+29.
// The marker of L+30 is therefore shown well after the acknowledgement declared it, and the gap
// event must carry the declaration cycle.
class blm_test_gap_time_drain extends blm_test_model_base;

  localparam int Trials = 3;
  localparam int Spacing = 30;
  localparam int AckLatency = 19;
  localparam int MinLag = 24;

  int lost[Trials];
  int gapped[Trials];
  longint replay_at[Trials];

  function new(virtual blm_tb_if vif);
    super.new("gap_time_drain", vif);
  endfunction

  // Keep the far receiver's acknowledgements quick and its NAK slow, so the NAK returns only
  // after the hold of 32 while the acknowledgement of L+30 overtakes the monitor's drain. A gap
  // event may then trail its declaration by the drain, which the 64-cycle reporting limit does
  // not cover.
  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 72;
    cfg.far_delay[1] = 200;
    cfg.latency_limit = 1_000;
  endfunction

  function blm_seen_event gap_event(int seq, longint since);
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_GAP_LOST && seen_events[k].ev.dir == 0 && seen_events[k].ev.seq == seq
          && seen_events[k].at > since) begin
        return seen_events[k];
      end
    end
    return null;
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);

    for (int t = 0; t < Trials; t++) begin
      // Lose L before the tap and L+30 at the tap alone
      next = env.partners[0].tx_next_abs;
      lost[t] = next + 4;
      gapped[t] = lost[t] + Spacing;
      env.channels[0].force_error(SEG_TAP, ERR_TWO, gapped[t]);
      $display("[%0d] gap_time_drain: trial %0d loses %0d before the tap and %0d at the tap", env.now, t,
               lost[t] % SeqMod, gapped[t] % SeqMod);
      hold32(0, lost[t]);
      replay_at[t] = replay_shown_at;

      // Let the drain and the marker pass before the next trial
      wait_cycles(1_000);
    end
    finish_traffic();
  endtask

  virtual task check();
    blm_flit_rec carrier;
    blm_seen_event seen;
    longint earliest;
    longint latest;
    int reached = 0;

    for (int t = 0; t < Trials; t++) begin
      // Take the first flit of direction 1 that acknowledges L+30 after the replay
      carrier = ack_carrier(1, gapped[t], replay_at[t]);
      seen = gap_event(gapped[t] % SeqMod, replay_at[t]);
      if (carrier == null) begin
        fail($sformatf("trial %0d: no flit of dir 1 acknowledges %0d", t, gapped[t] % SeqMod));
        continue;
      end
      if (seen == null) begin
        fail($sformatf("trial %0d: no EV_GAP_LOST for %0d", t, gapped[t] % SeqMod));
        continue;
      end

      // Expect the cycle the rebuilder took the acknowledgement
      earliest = carrier.arrival_ts;
      latest = carrier.arrival_ts + AckLatency;
      $display("gap_time_drain: trial %0d, ack of %0d arrives %0d, gap event shown %0d with ts %0d count %0d (expected ts %0d to %0d)",
               t, gapped[t] % SeqMod, carrier.arrival_ts, seen.at, seen.ev.ts, seen.ev.count, earliest, latest);
      if (seen.ev.count != 1) fail($sformatf("trial %0d: gap event count %0d, expected 1", t, seen.ev.count));
      if (longint'(seen.ev.ts) < earliest || longint'(seen.ev.ts) > latest) begin
        fail($sformatf("trial %0d: gap event of %0d has ts %0d, expected the declaration from %0d to %0d", t,
                       gapped[t] % SeqMod, seen.ev.ts, earliest, latest));
      end
      if (seen.at >= latest + MinLag) reached++;
    end

    // Count the trials whose marker trailed the declaration
    $display("gap_time_drain: %0d of %0d markers shown at least %0d cycles after their declaration", reached,
             Trials, MinLag);
    if (reached == 0) fail("no marker trails its declaration, so the test does not reach its case");
  endtask

endclass

// Flit L of direction 0 is lost before the tap, so the far receiver holds the 32 flits after it.
// After the replay of L, flits L+34 to L+36 are lost at the tap only. The far receiver takes them
// one at a time, and each acknowledgement reaches the monitor while it still drains L+1 to L+32,
// so every later one extends the owed run of the one before. Each gap event must carry the
// cycle in which the first position of its marker was declared, whichever way the runs merge.
class blm_test_gap_time_merge extends blm_test_model_base;

  localparam int Trials = 3;
  localparam int Offset = 34;
  localparam int Burst = 3;
  localparam int AckLatency = 19;

  int lost[Trials];
  int gapped[Trials];
  longint replay_at[Trials];

  function new(virtual blm_tb_if vif);
    super.new("gap_time_merge", vif);
  endfunction

  // Keep the far receiver's acknowledgements quick and its NAK slow, as in the drain test
  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 72;
    cfg.far_delay[1] = 200;
    cfg.latency_limit = 1_000;
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);

    for (int t = 0; t < Trials; t++) begin
      // Lose L before the tap and a burst after the hold at the tap alone
      next = env.partners[0].tx_next_abs;
      lost[t] = next + 4;
      gapped[t] = lost[t] + Offset;
      for (int k = 0; k < Burst; k++) env.channels[0].force_error(SEG_TAP, ERR_TWO, gapped[t] + k);
      $display("[%0d] gap_time_merge: trial %0d loses %0d before the tap and %0d to %0d at the tap", env.now, t,
               lost[t] % SeqMod, gapped[t] % SeqMod, (gapped[t] + Burst - 1) % SeqMod);
      hold32(0, lost[t]);
      replay_at[t] = replay_shown_at;
      wait_cycles(1_000);
    end
    finish_traffic();
  endtask

  virtual task check();
    int merged = 0;

    for (int t = 0; t < Trials; t++) begin
      int covered = 0;

      // Check every lost-gap event of the burst against the acknowledgement of its first position
      foreach (seen_events[k]) begin
        blm_seen_event seen = seen_events[k];
        int first;
        blm_flit_rec carrier;

        if (seen.ev.code != EV_GAP_LOST || seen.ev.dir != 0 || seen.at <= replay_at[t]) continue;
        first = -1;
        for (int b = 0; b < Burst; b++) begin
          if (seen.ev.seq == (gapped[t] + b) % SeqMod) first = gapped[t] + b;
        end
        if (first < 0) continue;

        carrier = ack_carrier(1, first, replay_at[t]);
        if (carrier == null) begin
          fail($sformatf("trial %0d: no flit of dir 1 acknowledges %0d", t, first % SeqMod));
          continue;
        end
        $display("gap_time_merge: trial %0d, gap event of %0d count %0d shown %0d with ts %0d (ack arrives %0d)", t,
                 first % SeqMod, seen.ev.count, seen.at, seen.ev.ts, carrier.arrival_ts);
        if (longint'(seen.ev.ts) < carrier.arrival_ts || longint'(seen.ev.ts) > carrier.arrival_ts + AckLatency) begin
          fail($sformatf("trial %0d: gap event of %0d has ts %0d, expected the declaration from %0d to %0d", t,
                         first % SeqMod, seen.ev.ts, carrier.arrival_ts, carrier.arrival_ts + AckLatency));
        end
        covered += seen.ev.count;
        if (seen.ev.count > 1) merged++;
      end
      if (covered != Burst) fail($sformatf("trial %0d: gap events cover %0d of %0d lost flits", t, covered, Burst));
    end

    // Count the markers whose run took the positions of several acknowledgements
    $display("gap_time_merge: %0d markers name positions of several acknowledgements", merged);
    if (merged == 0) fail("no marker merges positions of several acknowledgements, so the test does not reach its case");
  endtask

endclass

function automatic blm_test_base make_gap_time_test(string name, virtual blm_tb_if vif);
  case (name)
    "gap_time_drain": begin
      blm_test_gap_time_drain test = new(vif);
      return test;
    end
    "gap_time_merge": begin
      blm_test_gap_time_merge test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
