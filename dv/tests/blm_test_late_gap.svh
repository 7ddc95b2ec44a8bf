// Late replay meeting a gap marker

// Flits A and A+8 lost at the tap, and a late copy of A swept across the marker of A+8
class blm_test_late_at_gap extends blm_test_review_base;

  localparam int Trials = 27;
  localparam int FirstDelay = 34;
  localparam int FlitCycles = 9;
  localparam int Spacing = 8;

  int lost_first[Trials];
  int lost_second[Trials];
  int queued_after[Trials];
  int shifted[Trials];
  int near = 0;
  int earlier = 0;
  int later = 0;
  int closest = 1_000_000;
  longint late_counted;
  longint gaps_counted;

  function new(virtual blm_tb_if vif);
    super.new("late_at_gap", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 60 * Trials + 200;
    max_cycles = 600_000;
  endfunction

  // Find the cycle an event of direction 0 was shown on the event port
  function longint shown_at(event_code_e code, int seq);
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == code && seen_events[k].ev.dir == 0 && seen_events[k].ev.seq == seq) begin
        return seen_events[k].at;
      end
    end
    return -1;
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    blm_replay_entry entry;
    string key;
    longint waited;
    int next;
    blm_count_set counts;
    longint taken_at;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);

    for (int t = 0; t < Trials; t++) begin
      // Lose A and A+8 at the tap
      next = tx.tx_next_abs;
      lost_first[t] = next + 2;
      lost_second[t] = next + 2 + Spacing;
      env.channels[0].force_error(SEG_TAP, ERR_TWO, lost_first[t]);
      env.channels[0].force_error(SEG_TAP, ERR_TWO, lost_second[t]);

      // Wait for A's marker, shift direction 0 by a few cycles, then queue one timer replay of A.
      // Copies that come within 48 cycles of the marker may be counted either way, so the delay
      // starts later.
      key = $sformatf("EV_GAP_LOST/0/%0d", lost_first[t] % SeqMod);
      waited = 0;
      while (!env.sb.gap_markers.exists(key) && waited++ < 20_000) @(stepped);
      if (!env.sb.gap_markers.exists(key)) begin
        fail($sformatf("trial %0d: no lost gap marker for %0d", t, lost_first[t] % SeqMod));
        break;
      end
      shifted[t] = t % FlitCycles;
      queued_after[t] = FirstDelay + FlitCycles * (t / FlitCycles);
      if (shifted[t] > 0) begin
        pause_direction(0);
        wait_cycles(shifted[t]);
        env.drivers[0].paused = 0;
      end
      wait_cycles(queued_after[t]);
      entry = new();
      entry.abs_seq = lost_first[t];
      entry.cause = CAUSE_TIMER;
      tx.replay_queue.push_front(entry);

      // Let the second marker pass before the next trial
      key = $sformatf("EV_GAP_LOST/0/%0d", lost_second[t] % SeqMod);
      waited = 0;
      while (!env.sb.gap_markers.exists(key) && waited++ < 20_000) @(stepped);
      wait_cycles(100);
      if (t % 8 == 7) begin
        $display("[%0d] late_at_gap: %0d of %0d trials done", env.now, t + 1, Trials);
      end
    end

    // Read the counters once the link is quiet
    while (!env.link_quiet()) @(stepped);
    snapshot(counts, taken_at);
    late_counted = counts.count[0][counter_index("rebuild_late_replay")];
    gaps_counted = counts.count[0][counter_index("rebuild_gap")];
    stop_steps();
  endtask

  virtual task check();
    longint late_at;
    longint gap_at;
    longint distance;
    int late_events;

    // Measure how close each late replay came to the second marker on the event port
    late_events = 0;
    for (int t = 0; t < Trials; t++) begin
      late_at = shown_at(EV_LATE_REPLAY, lost_first[t] % SeqMod);
      gap_at = shown_at(EV_GAP_LOST, lost_second[t] % SeqMod);
      if (late_at < 0) begin
        fail($sformatf("trial %0d: no EV_LATE_REPLAY for %0d (second gap at %0d, copy queued %0d cycles after the first marker)",
                       t, lost_first[t] % SeqMod, lost_second[t] % SeqMod, queued_after[t]));
        continue;
      end
      late_events++;
      if (gap_at < 0) continue;
      $display("late_at_gap: trial %0d, copy of %0d queued %0d cycles after its marker with a shift of %0d, late replay event %0d cycles after the gap event of %0d",
               t, lost_first[t] % SeqMod, queued_after[t], shifted[t], late_at - gap_at, lost_second[t] % SeqMod);
      if (late_at < gap_at) earlier++;
      else later++;
      distance = late_at > gap_at ? late_at - gap_at : gap_at - late_at;
      if (distance < closest) closest = distance;
      if (distance <= 2) near++;
    end
    $display("late_at_gap: %0d trials, %0d late replay events, %0d before and %0d after the second gap event, %0d within 2 cycles of it (closest %0d)",
             Trials, late_events, earlier, later, near, closest);
    $display("late_at_gap: REBUILD_LATE_REPLAY %0d, REBUILD_GAP %0d, lost gap positions on the stream %0d",
             late_counted, gaps_counted, env.sb.gap_seqs[0][GAP_LOST]);

    // Every copy comes after its gap's marker, so each one is a late replay with its own event

    if (event_count(EV_LATE_REPLAY) != Trials) begin
      fail($sformatf("%0d late replay events, expected %0d", event_count(EV_LATE_REPLAY), Trials));
    end
    if (late_counted != Trials) fail($sformatf("REBUILD_LATE_REPLAY reads %0d, expected %0d", late_counted, Trials));
    if (gaps_counted != 2 * Trials) fail($sformatf("REBUILD_GAP reads %0d, expected %0d", gaps_counted, 2 * Trials));
    if (env.sb.gap_seqs[0][GAP_LOST] != 2 * Trials) begin
      fail($sformatf("dir 0 shows %0d lost gap positions, expected %0d", env.sb.gap_seqs[0][GAP_LOST], 2 * Trials));
    end
    if (earlier == 0 || later == 0) fail("the late replays do not cross the second gap event, so the test does not reach its case");
  endtask

endclass
