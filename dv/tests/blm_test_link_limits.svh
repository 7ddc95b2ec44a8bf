// Replay and rebuild limits

// The late-replay window. A flit lost at the tap alone is declared a gap, direction 0 sends new
// flits until P lies 64 or 65 positions beyond it and pauses, and a timer replay of the lost flit
// then arrives alone. At 64 positions the copy is a late replay, at 65 a duplicate.
class blm_test_late_window extends blm_test_match_base;

  localparam logic [11:0] RebuildDuplicate = 12'h078;
  localparam logic [11:0] RebuildLateReplay = 12'h084;

  int distances[2] = '{64, 65};
  int lost[2];
  longint late_added[2];
  longint duplicates_added[2];
  int events_for[2];

  function new(virtual blm_tb_if vif);
    super.new("late_window", vif);
  endfunction

  // Return the far end's acknowledgements to the transmitter of direction 0 only after 3,000
  // cycles, so that it can still replay a flit that the monitor has long declared a gap. Its
  // credit updates come as late, so the far end's posted pool is the largest that CREDIT_POOL
  // allows, which lasts both trials. With the common pool the transmitter can wait for credit
  // until the ACK of G arrives and drops the replay.
  virtual function void configure();
    super.configure();
    cfg.new_flits = 500;
    cfg.far_delay[1] = 3000;
    cfg.replay_timer = 100_000;
    cfg.initial_credit[CLASS_POSTED] = 16384;
  endfunction

  task trial(int index);
    blm_partner tx = env.partners[0];
    longint late_before;
    longint duplicates_before;
    longint late_after;
    longint duplicates_after;

    // Lose flit G at the tap and send new flits up to G + distance - 1
    pause_direction(0);
    wait_cycles(300);
    lost[index] = tx.tx_next_abs;
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost[index]);
    env.drivers[0].paused = 0;
    while (tx.tx_next_abs < lost[index] + distances[index]) @(stepped);
    pause_direction(0);
    wait_cycles(600);
    blm_config_reads::counter(this, 0, RebuildLateReplay, late_before);
    blm_config_reads::counter(this, 0, RebuildDuplicate, duplicates_before);

    // Send one timer replay of G alone, before the far end's ACK of G drops it
    queue_replays(0, lost[index], lost[index]);
    env.drivers[0].paused = 0;
    while (!is_sending(0, lost[index], 1)) begin
      @(stepped);
      if (tx.tx_acked_abs >= lost[index] && !is_sending(0, lost[index], 1)) begin
        fail($sformatf("the ACK of %0d reached the transmitter before its replay was sent", lost[index] % SeqMod));
        break;
      end
    end
    pause_direction(0);
    wait_cycles(300);
    blm_config_reads::counter(this, 0, RebuildLateReplay, late_after);
    blm_config_reads::counter(this, 0, RebuildDuplicate, duplicates_after);
    late_added[index] = late_after - late_before;
    duplicates_added[index] = duplicates_after - duplicates_before;
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_LATE_REPLAY && seen_events[k].ev.seq == lost[index] % SeqMod) events_for[index]++;
    end
    $display("[%0d] %s: copy of %0d with P %0d positions beyond it: %0d late replays, %0d duplicates, %0d EV_LATE_REPLAY",
             env.now, name, lost[index] % SeqMod, distances[index], late_added[index], duplicates_added[index], events_for[index]);
    env.drivers[0].paused = 0;
    wait_cycles(500);
  endtask

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(60, next);
    trial(0);
    trial(1);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    for (int k = 0; k < 2; k++) begin
      if (!has_gap_marker(EV_GAP_LOST, 0, lost[k]) && !has_gap_marker(EV_GAP_OVERFLOW, 0, lost[k])) begin
        fail($sformatf("no gap was declared for %0d", lost[k] % SeqMod));
      end
      if (copies_of(0, lost[k]) != 2) fail($sformatf("flit %0d was sent %0d times, expected twice", lost[k] % SeqMod, copies_of(0, lost[k])));
    end
    if (late_added[0] != 1 || duplicates_added[0] != 0 || events_for[0] != 1) begin
      fail($sformatf("a copy 64 positions behind P gave %0d late replays, %0d duplicates and %0d events, expected one late replay",
                     late_added[0], duplicates_added[0], events_for[0]));
    end
    if (late_added[1] != 0 || duplicates_added[1] != 1 || events_for[1] != 0) begin
      fail($sformatf("a copy 65 positions behind P gave %0d late replays, %0d duplicates and %0d events, expected one duplicate",
                     late_added[1], duplicates_added[1], events_for[1]));
    end
  endtask

endclass

// The unsent rule at its boundary. Three new flits are bad at the tap only, so the missed count is
// three. A timer replay three ahead of the highest sequence is then a legal replay, and in a
// second round the next new flit, given the replay flag at the tap, lies four ahead and is a
// replay of a flit never sent.
class blm_test_unsent_boundary extends blm_test_match_base;

  localparam int Missed = 3;

  int highest[2];
  int replayed;
  int forged;
  int unsent_events[2];
  int unsent_seq = -1;

  function new(virtual blm_tb_if vif);
    super.new("unsent_boundary", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 500;
  endfunction

  // Set the replay flag of one copy at the tap, sealed so that the flit stays good
  function blm_ref_code_pkg::flit_t replay_flag_mask();
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.replay = 1'b1;
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  // Pause and make the next Missed new flits bad at the tap only
  task bad_run(int round);
    blm_partner tx = env.partners[0];
    pause_direction(0);
    wait_cycles(200);
    highest[round] = tx.tx_next_abs - 1;
    for (int k = 1; k <= Missed; k++) env.channels[0].force_error(SEG_TAP, ERR_TWO, highest[round] + k);
  endtask

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;
    int events_before;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);

    // A timer replay of the last bad flit, exactly Missed ahead
    bad_run(0);
    replayed = highest[0] + Missed;
    env.drivers[0].paused = 0;
    while (tx.tx_next_abs <= replayed) @(stepped);
    queue_replays(0, replayed, replayed);
    events_before = event_count(EV_REPLAY_UNSENT);
    while (!is_sending(0, replayed, 1)) @(stepped);
    wait_cycles(300);
    unsent_events[0] = event_count(EV_REPLAY_UNSENT) - events_before;
    $display("[%0d] %s: replay of %0d, %0d ahead of %0d after %0d bad flits: %0d EV_REPLAY_UNSENT", env.now, name,
             replayed % SeqMod, Missed, highest[0] % SeqMod, Missed, unsent_events[0]);
    run_until_sent(tx.new_payload_count + 100, next);

    // The next new flit with the replay flag set, Missed + 1 ahead
    bad_run(1);
    forged = highest[1] + Missed + 1;
    env.channels[0].force_mask(SEG_TAP, replay_flag_mask(), forged, 0);
    events_before = event_count(EV_REPLAY_UNSENT);
    env.drivers[0].paused = 0;
    while (!is_sending(0, forged, 0)) @(stepped);
    env.sb.forged_tx[0][env.drivers[0].current.tx_index] = 1;
    env.sb.shadow.forged_tx[0][env.drivers[0].current.tx_index] = 1;
    wait_cycles(300);
    unsent_events[1] = event_count(EV_REPLAY_UNSENT) - events_before;
    foreach (seen_events[k]) if (seen_events[k].ev.code == EV_REPLAY_UNSENT) unsent_seq = seen_events[k].ev.seq;
    $display("[%0d] %s: new flit %0d with the replay flag, %0d ahead of %0d after %0d bad flits: %0d EV_REPLAY_UNSENT", env.now,
             name, forged % SeqMod, Missed + 1, highest[1] % SeqMod, Missed, unsent_events[1]);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (env.channels[0].forged_count != 1) fail($sformatf("%0d flits forged at the tap, expected 1", env.channels[0].forged_count));
    if (copies_of(0, replayed) != 2) fail($sformatf("flit %0d was sent %0d times, expected twice", replayed % SeqMod, copies_of(0, replayed)));
    if (unsent_events[0] != 0) fail($sformatf("a replay %0d ahead after %0d bad flits gave %0d EV_REPLAY_UNSENT, expected none", Missed,
                                              Missed, unsent_events[0]));
    if (unsent_events[1] != 1 || unsent_seq != forged % SeqMod) begin
      fail($sformatf("a replay %0d ahead after %0d bad flits gave %0d EV_REPLAY_UNSENT (last for %0d), expected one for %0d", Missed + 1,
                     Missed, unsent_events[1], unsent_seq, forged % SeqMod));
    end
  endtask

endclass

// Idle flits whose seq field is changed at the tap on a quiet link, to values around the last
// flit sent and far from it. The field of an idle flit is ignored, so the new flits that follow
// are tracked, matched and delivered as if nothing had happened.
class blm_test_idle_seq extends blm_test_model_base;

  localparam int Targets = 10;

  int offsets[Targets] = '{1, 2, 37, 200, 511, 512, 900, -5, 0, -300};
  int forged[NumDir];
  longint delivered_before[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("idle_seq", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 300;
    max_cycles = 200_000;
  endfunction

  function blm_ref_code_pkg::flit_t seq_mask(int from, int to);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.seq = WireSeqW'(from ^ to);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    while (!env.link_quiet()) @(stepped);
    wait_cycles(200);

    // Give every second idle transmission another sequence number
    for (int d = 0; d < NumDir; d++) begin
      blm_partner tx = env.partners[d];
      int first = tx.tx_count + 2;
      int idle_seq = tx.tx_next_abs % SeqMod;
      for (int k = 0; k < Targets; k++) begin
        int target = (tx.tx_next_abs - 1 + offsets[k] + SeqMod) % SeqMod;
        if (target == idle_seq) continue;
        env.sb.forged_tx[d][first + 2 * k] = 1;
        env.sb.shadow.forged_tx[d][first + 2 * k] = 1;
        env.channels[d].force_mask(SEG_TAP, seq_mask(idle_seq, target), 0, 0, first + 2 * k);
        forged[d]++;
      end
      $display("[%0d] %s: dir %0d changes the seq field of %0d idle flits at the tap, last flit sent %0d", env.now, name, d,
               forged[d], (tx.tx_next_abs - 1) % SeqMod);
    end
    while (env.channels[0].forced_masks.size() != 0 || env.channels[1].forced_masks.size() != 0) @(stepped);
    wait_cycles(300);

    // Send new flits again
    for (int d = 0; d < NumDir; d++) delivered_before[d] = env.sb.delivered[d];
    cfg.new_flits += 300;
    for (int d = 0; d < NumDir; d++) env.partners[d].txn.generate_new = 1;
    $display("[%0d] %s: new traffic after the forged idle flits", env.now, name);
    wait_cycles(100);
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    print_events();
    if (env.channels[0].forged_count + env.channels[1].forged_count != forged[0] + forged[1]) begin
      fail($sformatf("%0d idle flits forged, %0d planned", env.channels[0].forged_count + env.channels[1].forged_count, forged[0] + forged[1]));
    end
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d delivered %0d flits after the forged idle flits", name, d, env.sb.delivered[d] - delivered_before[d]);
      if (env.sb.delivered[d] - delivered_before[d] < 250) fail($sformatf("dir %0d delivered only %0d new flits after the forged idle flits", d,
                                                                          env.sb.delivered[d] - delivered_before[d]));
      if (env.model.stat(d, "track_repeat") != 0) fail($sformatf("dir %0d counts %0d repeated flits", d, env.model.stat(d, "track_repeat")));
      expect_no_gaps(d);
      expect_complete(d);
    end
    foreach (env.sb.events_seen[code]) begin
      if (code != EV_ALIGN_ACQUIRED) fail($sformatf("%0d %s events on a clean link", env.sb.events_seen[code], code.name()));
    end
  endtask

endclass

// A selective NAK repeated while the first one is pending. The far end NAKs flit N, the
// transmitter drops the resend, and 1,000 cycles later a flit of direction 1 is given the same
// selective NAK at the tap. The second NAK replaces the first, so the one EV_NAK_NO_REPLAY comes
// NAK_TIMEOUT after the second NAK, and the timer replay of N pairs with the second NAK.
class blm_test_nak_repeat extends blm_test_match_base;

  localparam int NakTimeout = 3000;
  localparam int Held = 5;
  localparam int RepeatAfter = 1000;

  int lost;
  int repeat_index = -1;
  longint first_at = -1;
  longint repeat_at = -1;
  longint expired_at[$];

  function new(virtual blm_tb_if vif);
    super.new("nak_repeat", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.replay_timer = 3 * NakTimeout;
    max_cycles = 200_000;
  endfunction

  function blm_ref_code_pkg::flit_t nak_mask();
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.nak = 2'(NAK_SELECTIVE);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    blm_flit_rec nak;
    int next;

    start_steps();
    set_nak_timeout(NakTimeout);
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    stop_and_wait_replay(lost + Held);
    tx.replay_queue.delete();
    nak = nak_flit(1, NAK_SELECTIVE, lost);
    if (nak != null) first_at = nak.arrival_ts;
    $display("[%0d] %s: the transmitter drops the selective resend of %0d, NAKed at %0d", env.now, name, lost % SeqMod, first_at);

    // Repeat the NAK on a flit of direction 1, whose ACK still names the flit before N
    wait_cycles(RepeatAfter);
    repeat_index = env.partners[1].tx_count + 1;
    env.sb.forged_tx[1][repeat_index] = 1;
    env.sb.shadow.forged_tx[1][repeat_index] = 1;
    env.channels[1].force_mask(SEG_TAP, nak_mask(), 0, 0, repeat_index);
    while (env.channels[1].forced_masks.size() != 0) @(stepped);
    wait_cycles(50);
    foreach (sent_recs[1][k]) if (sent_recs[1][k].tx_index == repeat_index) repeat_at = sent_recs[1][k].arrival_ts;
    $display("[%0d] %s: selective NAK repeated on transmission %0d of dir 1, arrived at %0d", env.now, name, repeat_index, repeat_at);

    while (tx.replay_queue.size() == 0) @(stepped);
    env.drivers[0].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec repeated = null;
    foreach (sent_recs[1][k]) if (sent_recs[1][k].tx_index == repeat_index) repeated = sent_recs[1][k];
    foreach (seen_events[k]) if (seen_events[k].ev.code == EV_NAK_NO_REPLAY) expired_at.push_back(seen_events[k].ev.ts);
    $display("%s: NAK for %0d at %0d, repeated at %0d; EV_NAK_NO_REPLAY at %s, expected %0d", name, lost % SeqMod, first_at, repeat_at,
             expired_at.size() > 0 ? $sformatf("%0d", expired_at[0]) : "never", repeat_at + NakTimeout);
    if (first_at < 0 || repeated == null || repeat_at < 0) begin
      fail("the first NAK or its repeat did not reach the monitor");
      return;
    end
    if (repeated.hdr.ack != (lost - 1) % SeqMod || !repeated.tap_good) fail("the repeated NAK does not name the lost flit");
    if (expired_at.size() != 1) fail($sformatf("%0d EV_NAK_NO_REPLAY, expected 1", expired_at.size()));
    else if (expired_at[0] != repeat_at + NakTimeout) begin
      fail($sformatf("the NAK timer ran out at %0d, expected %0d from the repeated NAK", expired_at[0], repeat_at + NakTimeout));
    end
    records_of(0, lost, lost, first_at, found);
    expect_pairing("replay of the NAKed flit", found, 1, REPLAY_SELECTIVE, lost, repeat_at);
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// A flush while the timer of an unanswered NAK runs clears the NAK, so its timer never runs out
class blm_test_flush_nak_timer extends blm_test_match_base;

  localparam int NakTimeout = 3000;
  localparam int Held = 5;

  int lost;
  longint nak_at = -1;
  longint flushed_at = -1;

  function new(virtual blm_tb_if vif);
    super.new("flush_nak_timer", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.replay_timer = 3 * NakTimeout;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 20;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    blm_flit_rec nak;
    int next;

    start_steps();
    set_nak_timeout(NakTimeout);
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    stop_and_wait_replay(lost + Held);
    tx.replay_queue.delete();
    nak = nak_flit(1, NAK_SELECTIVE, lost);
    if (nak != null) nak_at = nak.arrival_ts;

    // Flush with the link paused half way through the NAK's timer
    wait_cycles(NakTimeout / 2 - 300);
    pause_direction(1);
    wait_cycles(300);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    flushed_at = env.apb.last_ts + 1;
    $display("[%0d] %s: NAK for %0d at %0d, flushed at %0d, its timer would run out at %0d", env.now, name, lost % SeqMod, nak_at,
             flushed_at, nak_at + NakTimeout);
    for (int d = 0; d < NumDir; d++) env.drivers[d].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0 || env.drivers[1].os_while_paused > 0) @(stepped);
    env.drivers[1].paused = 0;
    while (tx.replay_queue.size() == 0) @(stepped);
    env.drivers[0].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (nak_at < 0) fail("no selective NAK reached the monitor");
    if (flushed_at < 0 || flushed_at >= nak_at + NakTimeout) fail("the flush did not come while the NAK's timer ran");
    if (env.now < nak_at + 2 * NakTimeout) fail("the test ended before the NAK's timer could have run out");
    if (event_count(EV_NAK_NO_REPLAY) != 0) fail($sformatf("%0d EV_NAK_NO_REPLAY after the flush cleared the NAK", event_count(EV_NAK_NO_REPLAY)));
  endtask

endclass

// Pending NAKs retired when the other direction goes unseen. The far end NAKs flit N of direction
// 0 and then sends nothing while direction 0 sends 300 more flits and its resend of N is dropped.
// The verdict after the 256th retires the NAK as answered but unseen, so its timer of 6,000 cycles
// never reports.
class blm_test_nak_retire extends blm_test_match_base;

  localparam int NakTimeout = 6000;
  localparam int Held = 5;
  localparam int UnseenFlits = 300;
  localparam logic [11:0] MatchNakUnseen = 12'h0A0;

  int lost;
  longint nak_at = -1;
  longint unseen_before;
  longint unseen_after;
  int flits_unseen;

  function new(virtual blm_tb_if vif);
    super.new("nak_retire", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.replay_timer = 100_000;
    cfg.new_flits = 800;
    max_cycles = 300_000;
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    blm_flit_rec nak;
    longint flits_before;
    int next;

    start_steps();
    set_nak_timeout(NakTimeout);
    env.traffic_on = 1;
    run_until_sent(100, next);
    blm_config_reads::counter(this, 0, MatchNakUnseen, unseen_before);
    lost = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);

    // Stop direction 1 once its NAK for N has passed the monitor
    while (nak_flit(1, NAK_SELECTIVE, lost) == null) @(stepped);
    pause_direction(1);
    nak = nak_flit(1, NAK_SELECTIVE, lost);
    nak_at = nak.arrival_ts;
    while (tx.replay_queue.size() == 0 && env.now < nak_at + 1000) @(stepped);
    tx.replay_queue.delete();

    // Direction 0 sends on alone
    flits_before = env.drivers[0].flits;
    while (env.drivers[0].flits < flits_before + UnseenFlits) @(stepped);
    flits_unseen = env.drivers[0].flits - flits_before;
    wait_cycles(100);
    blm_config_reads::counter(this, 0, MatchNakUnseen, unseen_after);
    $display("[%0d] %s: NAK for %0d at %0d, then %0d flits of dir 0 with dir 1 stopped: MATCH_NAK_UNSEEN %0d to %0d", env.now,
             name, lost % SeqMod, nak_at, flits_unseen, unseen_before, unseen_after);

    // Resume direction 1 once the NAK's timer would have run out
    while (env.now < nak_at + NakTimeout + 500) @(stepped);
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (nak_at < 0) fail("no selective NAK reached the monitor");
    if (flits_unseen < UnseenFlits) fail($sformatf("direction 0 sent %0d flits alone, expected %0d", flits_unseen, UnseenFlits));
    if (unseen_after - unseen_before != 1) fail($sformatf("MATCH_NAK_UNSEEN went up by %0d with dir 1 unseen, expected 1",
                                                          unseen_after - unseen_before));
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_NAK_NO_REPLAY && seen_events[k].ev.seq == lost % SeqMod && seen_events[k].ev.dir == 0
          && longint'(seen_events[k].ev.ts) <= nak_at + NakTimeout + 1) begin
        fail($sformatf("EV_NAK_NO_REPLAY for %0d at %0d after the NAK was retired", lost % SeqMod, seen_events[k].ev.ts));
      end
    end
  endtask

endclass
