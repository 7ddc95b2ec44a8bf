// Design review cases

class blm_test_review_base extends blm_test_directed_base;

  longint delivered_at[int];
  int watch_abs[$];

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 700;
    cfg.density = 100;

    // Place both far ends 200 cycles away, so that a NAK returns only after 40 flits
    cfg.far_delay[0] = 200;
    cfg.far_delay[1] = 200;
    max_cycles = 150_000;
  endfunction

  // Note the cycle in which each watched flit of direction 0 is delivered
  virtual function void on_cycle();
    foreach (watch_abs[k]) begin
      if (!delivered_at.exists(watch_abs[k]) && env.sb.covered[0].exists(watch_abs[k])) delivered_at[watch_abs[k]] = env.now;
    end
  endfunction

  // Wait until direction 0 has sent `count` new flits and return the next sequence it will send
  task run_until_sent(int count, output int next_abs);
    while (env.partners[0].new_payload_count < count) @(stepped);
    next_abs = env.partners[0].tx_next_abs;
  endtask

  task finish_traffic();
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  function string at_text(int abs_seq);
    return delivered_at.exists(abs_seq) ? $sformatf("%0d", delivered_at[abs_seq]) : "never";
  endfunction

endclass

// R1: a selective hold of exactly 32 flits, then the replay
class blm_test_review_r1_hold32 extends blm_test_review_base;

  int lost;

  function new(virtual blm_tb_if vif);
    super.new("review_r1_hold32", vif);
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;
    watch_abs = '{lost, lost + 32, lost + 33};
    hold32(0, lost);
    finish_traffic();
  endtask

  virtual task check();
    $display("review_r1_hold32: far receiver held at most %0d flits; replay of %0d shown at %0d, delivered at %s; %0d delivered at %s, %0d at %s",
             hold_max[0], lost % SeqMod, replay_shown_at, at_text(lost), (lost + 32) % SeqMod, at_text(lost + 32),
             (lost + 33) % SeqMod, at_text(lost + 33));
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, the case needs 32", hold_max[0]));
    if (env.partners[1].naks_sent[NAK_GOBACK] != 0) fail("the far receiver escalated to go-back");
    foreach (watch_abs[k]) if (!delivered_at.exists(watch_abs[k])) fail($sformatf("flit %0d was not delivered", watch_abs[k] % SeqMod));
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// R2: a replay right after S+32, and CRC-failing flits that name pending sequences
class blm_test_review_r2_alias extends blm_test_review_base;

  int lost;
  bit held_forged;
  bit release_forged;

  function new(virtual blm_tb_if vif);
    super.new("review_r2_alias", vif);
  endfunction

  // Rename flit S+10 to the held S+5, and flit S+33, which follows the replay of S, to S
  virtual function void on_cycle();
    blm_pcs_driver driver = env.drivers[0];
    blm_partner tx = env.partners[0];
    super.on_cycle();
    if (lost == 0 || driver.current == null) return;
    if (!held_forged && tx.tx_next_abs == lost + 10 && tx.replay_queue.size() == 0) begin
      env.channels[0].queue_mask(SEG_TAP, rename_mask(lost + 10, lost + 5));
      held_forged = 1;
    end
    if (!release_forged && driver.current.abs_seq == lost && driver.current.hdr.replay && tx.replay_queue.size() == 0
        && tx.tx_next_abs == lost + 33) begin
      env.channels[0].queue_mask(SEG_TAP, rename_mask(lost + 33, lost));
      release_forged = 1;
    end
  endfunction

  virtual task body();
    int first;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, first);
    watch_abs = '{first + 4, first + 5, first + 32};
    lost = first + 4;
    hold32(0, lost);
    finish_traffic();
  endtask

  virtual task check();
    $display("review_r2_alias: replay of %0d shown at %0d right after %0d; %0d renamed flits at the tap; lost gaps %0d, overflow gaps %0d; CRC error events %0d",
             lost % SeqMod, replay_shown_at, (lost + 32) % SeqMod, env.channels[0].explicit_count, env.sb.gap_seqs[0][GAP_LOST],
             env.sb.gap_seqs[0][GAP_OVERFLOW], event_count(EV_FLIT_CRC_ERROR));
    if (!held_forged || !release_forged || env.channels[0].explicit_count != 2) fail("the two forged flits were not both sent");
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, the case needs 32", hold_max[0]));
    foreach (watch_abs[k]) if (!delivered_at.exists(watch_abs[k])) fail($sformatf("flit %0d was not delivered", watch_abs[k] % SeqMod));

    // The two renamed flits were bad at the monitor only, so each becomes one gap. Flit S+10 is
    // declared as an overflow when S+47 arrives before the far end's ACK passes it, else as lost.
    for (int k = 0; k < 2; k++) begin
      int abs_seq = k == 0 ? lost + 10 : lost + 33;
      if (!env.sb.gap_markers.exists($sformatf("EV_GAP_LOST/0/%0d", abs_seq % SeqMod))
          && !env.sb.gap_markers.exists($sformatf("EV_GAP_OVERFLOW/0/%0d", abs_seq % SeqMod))) begin
        fail($sformatf("no gap at %0d", abs_seq % SeqMod));
      end
    end
    if (env.sb.gap_seqs[0][GAP_LOST] + env.sb.gap_seqs[0][GAP_OVERFLOW] != 2) begin
      fail($sformatf("%0d lost and overflow gap positions, expected 2", env.sb.gap_seqs[0][GAP_LOST] + env.sb.gap_seqs[0][GAP_OVERFLOW]));
    end
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 0) fail("realign gaps on dir 0");
    if (env.sb.delivered[0] + 2 != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits, the far end accepted %0d, and only the two renamed flits may be missing",
                     env.sb.delivered[0], env.partners[1].accepted_count));
    end
    if (event_count(EV_FLIT_CRC_ERROR) != 2) fail($sformatf("%0d CRC error events, expected 2", event_count(EV_FLIT_CRC_ERROR)));
  endtask

endclass

// R3: hold overflow with a NAK pending, then the go-back replay
class blm_test_review_r3_goback extends blm_test_review_base;

  int lost;

  function new(virtual blm_tb_if vif);
    super.new("review_r3_goback", vif);
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;
    watch_abs = '{lost, lost + 36, lost + 37, lost + 45};
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    finish_traffic();
  endtask

  virtual task check();
    $display("review_r3_goback: lost %0d; far receiver sent %0d selective and %0d go-back NAKs; monitor window drops %0d (model), duplicates %0d (model); %0d delivered at %s, %0d at %s",
             lost % SeqMod, env.partners[1].naks_sent[NAK_SELECTIVE], env.partners[1].naks_sent[NAK_GOBACK],
             env.model.stat(0, "rebuild_window_drop"), env.model.stat(0, "rebuild_duplicate"), lost % SeqMod, at_text(lost),
             (lost + 37) % SeqMod, at_text(lost + 37));
    if (env.partners[1].naks_sent[NAK_GOBACK] == 0) fail("the far receiver did not escalate to go-back");
    if (env.model.stat(0, "rebuild_window_drop") == 0) fail("no flit went beyond the window while the NAK was pending");
    foreach (watch_abs[k]) if (!delivered_at.exists(watch_abs[k])) fail($sformatf("flit %0d was not delivered", watch_abs[k] % SeqMod));
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// R9: an 800-flit outage on the monitor tap only
class blm_test_review_r9_outage extends blm_test_review_base;

  function new(virtual blm_tb_if vif);
    super.new("review_r9_outage", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 2500;
    cfg.density = 100;
    max_cycles = 150_000;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(300, next);
    monitor_outage(0, 800);
    finish_traffic();
  endtask

  virtual task check();
    longint lost_during = env.sb.gap_seqs[0][GAP_LOST];
    $display("review_r9_outage: outage of %0d cycles, %0d flits to the far end only; dir 0 realign gaps %0d, lost positions %0d, delivered %0d of %0d accepted",
             outage_end - outage_begin, outage_flits, env.sb.gap_seqs[0][GAP_REALIGN], lost_during, env.sb.delivered[0],
             env.partners[1].accepted_count);
    $display("review_r9_outage: ACK_UNSENT events %0d, counters %0d and %0d (model), %0d stream positions shown again",
             event_count(EV_ACK_UNSENT), env.model.stat(0, "track_ack_unsent"), env.model.stat(1, "track_ack_unsent"),
             env.sb.repeated[0]);
    if (outage_flits < 800) fail($sformatf("only %0d flits went by during the outage", outage_flits));
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 1) fail($sformatf("dir 0 shows %0d realign gaps, expected 1", env.sb.gap_seqs[0][GAP_REALIGN]));
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] != 0) fail("dir 0 shows overflow gaps");
    if (event_count(EV_ACK_UNSENT) != 0) fail("an acknowledgement of an unsent flit was reported");
    for (int d = 0; d < NumDir; d++) begin
      if (env.model.stat(d, "track_ack_unsent") != 0) fail($sformatf("the model counts ACK_UNSENT on dir %0d", d));
    end
    expect_no_gaps(1);
    expect_complete(1);
  endtask

endclass

// S1: the first new flit after a replay into a full hold, and two copies of the replay
class blm_test_review_s1_full_hold_release extends blm_test_review_base;

  int lost[2];

  function new(virtual blm_tb_if vif);
    super.new("review_s1_full_hold_release", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 900;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;

    // Replay once, then replay twice back to back
    for (int k = 0; k < 2; k++) begin
      run_until_sent(100 + 300 * k, next);
      lost[k] = next + 4;
      watch_abs.push_back(lost[k]);
      watch_abs.push_back(lost[k] + 32);
      watch_abs.push_back(lost[k] + 33);
      hold32(0, lost[k], k);
      $display("[%0d] review_s1_full_hold_release: hold %0d released with %0d copies of the replay", env.now, k, k + 1);
    end
    finish_traffic();
  endtask

  virtual task check();
    for (int k = 0; k < 2; k++) begin
      $display("review_s1_full_hold_release: hold %0d: replay of %0d delivered at %s, %0d at %s, first new flit %0d at %s",
               k, lost[k] % SeqMod, at_text(lost[k]), (lost[k] + 32) % SeqMod, at_text(lost[k] + 32),
               (lost[k] + 33) % SeqMod, at_text(lost[k] + 33));
      if (!delivered_at.exists(lost[k] + 33)) fail($sformatf("the first new flit %0d after hold %0d was not delivered", (lost[k] + 33) % SeqMod, k));
      if (env.sb.transmissions[0][lost[k]].size() != 2 + k) fail($sformatf("flit %0d was sent %0d times, expected %0d", lost[k] % SeqMod,
                                                                         env.sb.transmissions[0][lost[k]].size(), 2 + k));
    end
    $display("review_s1_full_hold_release: far receiver held at most %0d; duplicates dropped %0d (model)", hold_max[0],
             env.model.stat(0, "rebuild_duplicate"));
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, the case needs 32", hold_max[0]));
    if (env.model.stat(0, "rebuild_duplicate") < 1) fail("the second copy of the replay was not counted as a duplicate");
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// S2: a lane-width downshift cuts a flit and the transmitter replays from its oldest unacknowledged flit
class blm_test_review_s2_short_outage extends blm_test_review_base;

  int cut_seq = 100;
  bit scheduled;
  int acked_at_cut = -1;
  int replayed;

  function new(virtual blm_tb_if vif);
    super.new("review_s2_short_outage", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 600;
    cfg.density = 100;
    cfg.start_seq[0] = 0;
    max_cycles = 150_000;
  endfunction

  // Downshift from x4 to x1 in the middle of flit 100
  virtual function void on_cycle();
    blm_pcs_driver driver = env.drivers[0];
    super.on_cycle();
    if (!scheduled && driver.current != null && driver.current.payload && !driver.current.hdr.replay
        && driver.current.abs_seq == cut_seq && driver.beat <= 2) begin
      driver.schedule_retrain(WIDTH_X1, 0, RATE_24G, 16, 16, 3);
      scheduled = 1;
    end
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    blm_replay_entry entry;

    watch_abs = '{cut_seq - 1, cut_seq, cut_seq + 1};
    start_steps();
    env.traffic_on = 1;
    while (env.drivers[0].aborted == 0) @(stepped);

    // Resend every unacknowledged flit after the retrain, as the transmitter does after a link retrain
    acked_at_cut = tx.tx_acked_abs;
    tx.replay_queue.delete();
    for (int abs_seq = tx.tx_acked_abs + 1; abs_seq < tx.tx_next_abs; abs_seq++) begin
      entry = new();
      entry.abs_seq = abs_seq;
      entry.cause = CAUSE_TIMER;
      tx.replay_queue.push_back(entry);
    end
    replayed = tx.replay_queue.size();
    $display("[%0d] review_s2_short_outage: flit %0d cut, far end acknowledged %0d, replay of %0d flits from %0d queued",
             env.now, cut_seq, acked_at_cut, replayed, acked_at_cut + 1);
    finish_traffic();
  endtask

  virtual task check();
    int resent = 0;
    for (int abs_seq = acked_at_cut + 1; abs_seq < cut_seq; abs_seq++) begin
      if (env.sb.transmissions[0].exists(abs_seq) && env.sb.transmissions[0][abs_seq].size() > 1) resent++;
    end
    $display("review_s2_short_outage: far end acknowledged %0d at the cut, %0d delivered flits resent, duplicates %0d (model), flit %0d delivered at %s after %0d at %s",
             acked_at_cut, resent, env.model.stat(0, "rebuild_duplicate"), cut_seq, at_text(cut_seq), cut_seq - 1,
             at_text(cut_seq - 1));
    if (!scheduled || env.drivers[0].aborted != 1) fail("the downshift did not cut flit 100");
    if (acked_at_cut >= cut_seq - 1) fail($sformatf("the far end had acknowledged %0d, so nothing delivered was resent", acked_at_cut));
    if (resent == 0) fail("no delivered flit was resent");
    if (env.model.stat(0, "rebuild_duplicate") < resent) fail($sformatf("%0d resent flits but %0d duplicates", resent, env.model.stat(0, "rebuild_duplicate")));
    if (env.model.stat(0, "align_lost") != 1) fail($sformatf("dir 0 lost alignment %0d times, expected 1", env.model.stat(0, "align_lost")));
    foreach (watch_abs[k]) if (!delivered_at.exists(watch_abs[k])) fail($sformatf("flit %0d was not delivered", watch_abs[k]));
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// A monitor-only outage shorter than RESEED_CFG.CYCLES, whose flits the far end acknowledges
class blm_test_review_short_outage_acks extends blm_test_review_base;

  function new(virtual blm_tb_if vif);
    super.new("review_short_outage_acks", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 1200;
    cfg.density = 100;
    max_cycles = 100_000;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(300, next);
    monitor_outage(0, 150);
    finish_traffic();
  endtask

  virtual task check();
    $display("review_short_outage_acks: outage of %0d cycles, %0d flits to the far end only; dir 0 lost positions %0d, realign gaps %0d; ACK_UNSENT events %0d",
             outage_end - outage_begin, outage_flits, env.sb.gap_seqs[0][GAP_LOST], env.sb.gap_seqs[0][GAP_REALIGN],
             event_count(EV_ACK_UNSENT));
    if (outage_flits < 150) fail($sformatf("only %0d flits went by during the outage", outage_flits));
    if (outage_flits > 256) fail("the outage is long enough to lose the sequence state");
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 0) fail("a short outage gave a realign gap");
    if (env.sb.gap_seqs[0][GAP_LOST] == 0) fail("no flit of the outage was declared lost");
    if (event_count(EV_ACK_UNSENT) != 0) fail("an acknowledgement of a flit sent during the outage was reported as unsent");
    for (int d = 0; d < NumDir; d++) begin
      if (env.model.stat(d, "track_ack_unsent") != 0) fail($sformatf("the model counts ACK_UNSENT on dir %0d", d));
    end
    expect_no_gaps(1);
    expect_complete(1);
  endtask

endclass

// A long monitor-only outage after which the transmitter resends its unacknowledged flits, so
// that the first good flits after the realignment carry the replay flag
class blm_test_review_realign_replay extends blm_test_review_base;

  int replay_first;
  int replay_count;
  int first_new;

  function new(virtual blm_tb_if vif);
    super.new("review_realign_replay", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 1500;
    cfg.density = 100;
    max_cycles = 100_000;
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    blm_replay_entry entry;
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(300, next);
    monitor_outage(0, 400);

    // Resend every unacknowledged flit, as after a retrain
    tx.replay_queue.delete();
    replay_first = tx.tx_acked_abs + 1;
    for (int abs_seq = replay_first; abs_seq < tx.tx_next_abs; abs_seq++) begin
      entry = new();
      entry.abs_seq = abs_seq;
      entry.cause = CAUSE_TIMER;
      tx.replay_queue.push_back(entry);
    end
    replay_count = tx.replay_queue.size();
    first_new = tx.tx_next_abs;
    $display("[%0d] review_realign_replay: %0d replays from %0d queued ahead of new flit %0d", env.now, replay_count,
             replay_first % SeqMod, first_new % SeqMod);
    finish_traffic();
  endtask

  virtual task check();
    int shown = 0;
    int resent = 0;

    // Count the replays sent, since the transmitter skips those acknowledged before their turn
    for (int abs_seq = replay_first; abs_seq < first_new; abs_seq++) begin
      if (env.sb.covered[0].exists(abs_seq)) shown++;
      if (env.sb.transmissions[0][abs_seq].size() > 1) resent++;
    end
    // The far end's ACK places E, so the replays beyond it are delivered once and those behind it dropped
    $display("review_realign_replay: outage of %0d cycles; dir 0 realign gaps %0d, %0d flits of the replayed range on the stream, %0d resent, new flit %0d delivered %s; duplicates %0d (model); %0d positions shown twice",
             outage_end - outage_begin, env.sb.gap_seqs[0][GAP_REALIGN], shown, resent, first_new % SeqMod,
             pick(env.sb.covered[0].exists(first_new), "yes", "no"), env.model.stat(0, "rebuild_duplicate"), env.sb.repeated[0]);
    if (resent == 0) fail("no flit was resent after the outage");
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 1) fail($sformatf("dir 0 shows %0d realign gaps, expected 1", env.sb.gap_seqs[0][GAP_REALIGN]));
    if (env.sb.repeated[0] != 0) fail($sformatf("%0d stream positions shown twice", env.sb.repeated[0]));
    if (!env.sb.covered[0].exists(first_new)) fail($sformatf("new flit %0d, which seeds the state, is not on the stream", first_new % SeqMod));
    if (env.model.stat(0, "rebuild_duplicate") < resent - shown) begin
      fail($sformatf("%0d flits resent and %0d delivered, but %0d duplicates (model)", resent, shown,
                     env.model.stat(0, "rebuild_duplicate")));
    end
    expect_no_gaps(1);
    expect_complete(1);
  endtask

endclass

// Flits held behind a monitor-only loss when both directions go dark for longer than
// RESEED_CFG.CYCLES, so that the realign gap discards them
class blm_test_review_realign_held extends blm_test_review_base;

  int lost;

  function new(virtual blm_tb_if vif);
    super.new("review_realign_held", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 1500;
    cfg.density = 100;
    max_cycles = 100_000;
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(300, next);
    lost = next + 2;
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);

    // Cut both directions three flits after the loss, before its acknowledgement comes back
    while (tx.tx_next_abs < lost + 4) @(stepped);
    fork
      monitor_outage(0, 400);
      monitor_outage(1, 400);
    join
    finish_traffic();
  endtask

  virtual task check();
    $display("review_realign_held: lost %0d at the tap; realign gaps %0d and %0d; window drops %0d (model), held discarded at the realign",
             lost % SeqMod, env.sb.gap_seqs[0][GAP_REALIGN], env.sb.gap_seqs[1][GAP_REALIGN],
             env.model.stat(0, "rebuild_window_drop"));
    if (env.channels[0].forced.size() != 0) fail("the forced tap error was not used");
    for (int d = 0; d < NumDir; d++) begin
      if (env.sb.gap_seqs[d][GAP_REALIGN] != 1) fail($sformatf("dir %0d shows %0d realign gaps, expected 1", d, env.sb.gap_seqs[d][GAP_REALIGN]));
      // The placing ACK may lag the far end, so lost gaps may follow the marker
      if (env.sb.gap_seqs[d][GAP_OVERFLOW] != 0) fail($sformatf("dir %0d shows overflow gaps", d));
    end
    if (env.model.stat(0, "rebuild_window_drop") == 0) fail("no held flit was discarded at the realign gap");
  endtask

endclass

// Two copies of a flit that the monitor declared lost, sent after its gap marker and before the
// transmitter has the acknowledgement. Only the first is a late replay.
class blm_test_review_late_copies extends blm_test_review_base;

  int lost;
  longint marker_at = -1;
  longint copies_at = -1;

  function new(virtual blm_tb_if vif);
    super.new("review_late_copies", vif);
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    blm_replay_entry entry;
    string key;
    longint waited = 0;
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);

    // Wait for the marker, then long enough that the first copy meets a gap already shown
    key = $sformatf("EV_GAP_LOST/0/%0d", lost % SeqMod);
    while (!env.sb.gap_markers.exists(key) && waited++ < 20_000) @(stepped);
    if (!env.sb.gap_markers.exists(key)) begin
      fail($sformatf("no lost gap marker for %0d", lost % SeqMod));
    end else begin
      marker_at = env.now;
      wait_cycles(60);
      if (tx.tx_acked_abs >= lost) fail("the transmitter already has the acknowledgement, so it would not resend");
      for (int k = 0; k < 2; k++) begin
        entry = new();
        entry.abs_seq = lost;
        entry.cause = CAUSE_TIMER;
        tx.replay_queue.push_front(entry);
      end
      copies_at = env.now;
      $display("[%0d] review_late_copies: gap marker for %0d shown at %0d, two copies queued", env.now, lost % SeqMod,
               marker_at);
    end
    finish_traffic();
  endtask

  virtual task check();
    $display("review_late_copies: lost %0d at the tap, sent %0d times; late replay events %0d, late replays %0d and duplicates %0d (model)",
             lost % SeqMod, env.sb.transmissions[0][lost].size(), event_count(EV_LATE_REPLAY),
             env.model.stat(0, "rebuild_late_replay"), env.model.stat(0, "rebuild_duplicate"));
    if (env.sb.transmissions[0][lost].size() != 3) fail($sformatf("flit %0d was sent %0d times, expected 3", lost % SeqMod, env.sb.transmissions[0][lost].size()));
    if (env.sb.gap_seqs[0][GAP_LOST] != 1) fail($sformatf("dir 0 shows %0d lost gap positions, expected 1", env.sb.gap_seqs[0][GAP_LOST]));
    if (event_count(EV_LATE_REPLAY) != 1) fail($sformatf("%0d late replay events, expected 1", event_count(EV_LATE_REPLAY)));
    if (env.model.stat(0, "rebuild_late_replay") != 1) fail("the model does not count exactly one late replay");
    if (env.model.stat(0, "rebuild_duplicate") < 1) fail("the second copy was not counted as a duplicate");
    if (env.sb.delivered[0] + 1 != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits, the far end accepted %0d, and only the lost flit may be missing",
                     env.sb.delivered[0], env.partners[1].accepted_count));
    end
  endtask

endclass
