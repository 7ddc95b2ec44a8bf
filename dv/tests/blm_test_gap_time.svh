// Gap event time behind a drain

// Gap marker seen on the stream of direction 0
class blm_seen_marker;
  int seq;
  int count;
  longint at;
endclass

class blm_test_gap_time_base extends blm_test_model_base;

  // An ack is taken 12 cycles after the decoder reads beat 0, which is 3 or more cycles after
  // arrival. The upper bound leaves 4 cycles for the decoder to serve the other direction.
  localparam int DecisionDelay = 15;
  localparam int AckLatency = 19;
  localparam int LatencyLimit = 64;

  blm_seen_marker markers[$];

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  // Keep the far receiver's acknowledgements quick and its NAK slow, so the NAK returns only
  // after the hold of 32 while the acknowledgements of later losses overtake the monitor's drain.
  // Other events behind the drain may then miss 64 cycles, which this test does not measure, so
  // the environment's limit is raised. Gap events are still held to 64 cycles below.
  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 72;
    cfg.far_delay[1] = 200;
    cfg.latency_limit = 1_000;
  endfunction

  virtual function void on_cycle();
    stream_t item = vif.lmon_host_stream[0];
    blm_seen_marker marker;
    super.on_cycle();

    // Record lost-gap markers of dir 0
    if (item.valid === 1'b1 && item.kind == STREAM_GAP && item.reason == GAP_LOST) begin
      marker = new();
      marker.seq = item.seq;
      marker.count = item.count;
      marker.at = env.now;
      markers.push_back(marker);
    end
  endfunction

  // First lost-gap marker of dir 0 shown after `since` that names position seq
  function blm_seen_marker marker_of(int seq, longint since);
    foreach (markers[k]) begin
      if (markers[k].at > since && (seq - markers[k].seq + SeqMod) % SeqMod < markers[k].count) return markers[k];
    end
    return null;
  endfunction

  // Check one gap event against the ack that declared it
  function void check_decision(int t, blm_seen_event seen, blm_flit_rec carrier);
    longint ts = longint'(seen.ev.ts);
    longint earliest = carrier.arrival_ts + DecisionDelay;
    longint latest = carrier.arrival_ts + AckLatency;

    if (ts < earliest || ts > latest) begin
      fail($sformatf("trial %0d: gap event of %0d has ts %0d, expected the decision from %0d to %0d", t,
                     seen.ev.seq, ts, earliest, latest));
    end
    if (seen.at - ts > LatencyLimit) begin
      fail($sformatf("trial %0d: gap event of %0d is presented %0d cycles after its decision (limit %0d)", t,
                     seen.ev.seq, seen.at - ts, LatencyLimit));
    end
  endfunction

endclass

// Flit L of direction 0 is lost before the tap, so the far receiver holds the 32 flits after it,
// and flit L+30 is lost at the tap only. When the replay of L arrives, the far receiver accepts
// the whole hold and its next flit acknowledges L+30, while the monitor still drains L+1 to L+29.
// The marker of L+30 is therefore shown well after the acknowledgement declared it, while its gap
// event leaves at the decision.
class blm_test_gap_time_drain extends blm_test_gap_time_base;

  localparam int Trials = 3;
  localparam int Spacing = 30;

  int lost[Trials];
  int gapped[Trials];
  longint replay_at[Trials];

  function new(virtual blm_tb_if vif);
    super.new("gap_time_drain", vif);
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
    blm_seen_marker marker;
    int reached = 0;

    for (int t = 0; t < Trials; t++) begin
      // Take the first flit of direction 1 that acknowledges L+30 after the replay
      carrier = ack_carrier(1, gapped[t], replay_at[t]);
      seen = gap_event(gapped[t] % SeqMod, replay_at[t]);
      marker = marker_of(gapped[t] % SeqMod, replay_at[t]);
      if (carrier == null) begin
        fail($sformatf("trial %0d: no flit of dir 1 acknowledges %0d", t, gapped[t] % SeqMod));
        continue;
      end
      if (seen == null) begin
        fail($sformatf("trial %0d: no EV_GAP_LOST for %0d", t, gapped[t] % SeqMod));
        continue;
      end
      if (marker == null) begin
        fail($sformatf("trial %0d: no lost-gap marker names %0d", t, gapped[t] % SeqMod));
        continue;
      end
      $display("gap_time_drain: trial %0d, ack of %0d arrives %0d, gap event ts %0d count %0d presented %0d, marker shown %0d",
               t, gapped[t] % SeqMod, carrier.arrival_ts, seen.ev.ts, seen.ev.count, seen.at, marker.at);

      // Expect one position, declared by that ack
      if (seen.ev.count != 1) fail($sformatf("trial %0d: gap event count %0d, expected 1", t, seen.ev.count));
      check_decision(t, seen, carrier);

      // Count the markers shown past the reporting limit of their decision
      if (marker.at - longint'(seen.ev.ts) > LatencyLimit) reached++;
    end

    $display("gap_time_drain: %0d of %0d markers shown more than %0d cycles after their decision", reached, Trials,
             LatencyLimit);
    if (reached == 0) fail("no marker is shown past the reporting limit of its decision, so the test does not reach its case");
  endtask

endclass

// Flit L of direction 0 is lost before the tap, so the far receiver holds the 32 flits after it.
// After the replay of L, flits L+34 to L+36 are lost at the tap only. The far receiver takes them
// one at a time, and each acknowledgement reaches the monitor while it still drains L+1 to L+32,
// so every later one extends the owed run of the one before. Each decision must still issue its
// own gap event, with the positions it declared and its own cycle.
class blm_test_gap_time_merge extends blm_test_gap_time_base;

  localparam int Trials = 3;
  localparam int Offset = 34;
  localparam int Burst = 3;

  int lost[Trials];
  int gapped[Trials];
  longint replay_at[Trials];

  function new(virtual blm_tb_if vif);
    super.new("gap_time_merge", vif);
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
      blm_seen_event burst_events[$];
      blm_seen_marker marker;
      int next_abs = gapped[t];
      int joined = 0;

      // Take the lost-gap events of the burst in the order of their positions
      for (int b = 0; b < Burst; b++) begin
        foreach (seen_events[k]) begin
          if (seen_events[k].ev.code == EV_GAP_LOST && seen_events[k].ev.dir == 0
              && seen_events[k].at > replay_at[t] && seen_events[k].at < replay_at[t] + 1_000
              && seen_events[k].ev.seq == (gapped[t] + b) % SeqMod) begin
            burst_events.push_back(seen_events[k]);
          end
        end
      end

      // Expect one event per ack, covering exactly the burst positions that ack declared first
      foreach (burst_events[k]) begin
        blm_seen_event seen = burst_events[k];
        blm_flit_rec carrier;
        int last_abs = next_abs + seen.ev.count - 1;

        if (seen.ev.seq != next_abs % SeqMod) begin
          fail($sformatf("trial %0d: gap event names %0d, expected the next undeclared position %0d", t, seen.ev.seq,
                         next_abs % SeqMod));
          break;
        end
        carrier = ack_carrier(1, last_abs, replay_at[t]);
        if (carrier == null) begin
          fail($sformatf("trial %0d: no flit of dir 1 acknowledges %0d", t, last_abs % SeqMod));
          break;
        end
        $display("gap_time_merge: trial %0d, gap event of %0d count %0d ts %0d presented %0d (ack of %0d arrives %0d)",
                 t, seen.ev.seq, seen.ev.count, seen.ev.ts, seen.at, carrier.hdr.ack, carrier.arrival_ts);
        if (ack_carrier(1, next_abs, replay_at[t]) != carrier) begin
          fail($sformatf("trial %0d: gap event of %0d count %0d takes positions of more than one ack", t, seen.ev.seq,
                         seen.ev.count));
        end
        if (last_abs < gapped[t] + Burst - 1 && !seq_behind(carrier.hdr.ack, (last_abs + 1) % SeqMod)) begin
          fail($sformatf("trial %0d: gap event of %0d has count %0d, but its ack %0d declares more", t, seen.ev.seq,
                         seen.ev.count, carrier.hdr.ack));
        end
        check_decision(t, seen, carrier);
        if (k > 0 && seen.ev.ts <= burst_events[k-1].ev.ts) begin
          fail($sformatf("trial %0d: gap event of %0d has ts %0d, not after the event before it", t, seen.ev.seq,
                         seen.ev.ts));
        end
        next_abs = last_abs + 1;
      end
      if (next_abs != gapped[t] + Burst) begin
        fail($sformatf("trial %0d: gap events cover %0d of %0d lost flits", t, next_abs - gapped[t], Burst));
      end

      // Count the events whose positions one marker shows after the run grew
      marker = marker_of(gapped[t] % SeqMod, replay_at[t]);
      if (marker == null) begin
        fail($sformatf("trial %0d: no lost-gap marker names %0d", t, gapped[t] % SeqMod));
        continue;
      end
      foreach (burst_events[k]) begin
        if ((burst_events[k].ev.seq - marker.seq + SeqMod) % SeqMod < marker.count
            && marker.at > longint'(burst_events[k].ev.ts)) begin
          joined++;
        end
      end
      $display("gap_time_merge: trial %0d, marker of %0d count %0d shown %0d holds the positions of %0d events",
               t, marker.seq, marker.count, marker.at, joined);
      if (joined > 1) merged++;
    end

    $display("gap_time_merge: %0d of %0d markers hold the positions of several decisions", merged, Trials);
    if (merged == 0) fail("no marker holds the positions of several decisions, so the test does not reach its case");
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
