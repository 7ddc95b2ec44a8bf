// Protocol model cases

class blm_test_model_base extends blm_test_review_base;

  // Directions driven at one beat a cycle
  bit full_rate[NumDir];

  // Every transmission the PCS drivers start, idle flits included
  blm_flit_rec sent_recs[NumDir][$];
  blm_flit_rec last_current[NumDir];

  // Cycle in which each watched direction 0 flit ended on the stream, gap markers excluded
  longint flit_at[int];

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  virtual function void on_cycle();
    blm_flit_rec rec;
    stream_t beat = vif.lmon_host_stream[0];
    super.on_cycle();

    // Take beat 3 of a watched flit that arrived less than 4,000 cycles ago, so that a flit
    // with the same sequence number from another turn of the sequence space is not taken for it
    if (beat.valid === 1'b1 && beat.kind == STREAM_FLIT && beat.idx == 3) begin
      foreach (watch_abs[k]) begin
        if (beat.seq == watch_abs[k] % SeqMod && !flit_at.exists(watch_abs[k]) && arrival(watch_abs[k]) >= 0
            && env.now - arrival(watch_abs[k]) < 4_000) begin
          flit_at[watch_abs[k]] = env.now;
        end
      end
    end

    for (int d = 0; d < NumDir; d++) begin
      rec = env.drivers[d].current;
      if (rec != null && rec != last_current[d]) sent_recs[d].push_back(rec);
      last_current[d] = rec;
      if (full_rate[d]) env.drivers[d].credit = 17;
    end
  endfunction

  // Set the rate of one direction from the next cycle on
  function void set_full_rate(int d, bit on);
    full_rate[d] = on;
    if (on) env.drivers[d].credit = 17;
  endfunction

  function bit is_sending(int d, int abs_seq, bit replay);
    blm_flit_rec rec = env.drivers[d].current;
    return rec != null && rec.payload && rec.abs_seq == abs_seq && rec.hdr.replay == replay;
  endfunction

  // Queue timer replays of abs_first to abs_last ahead of anything the transmitter has queued
  function void queue_replays(int d, int abs_first, int abs_last);
    blm_replay_entry entry;
    for (int abs_seq = abs_last; abs_seq >= abs_first; abs_seq--) begin
      entry = new();
      entry.abs_seq = abs_seq;
      entry.cause = CAUSE_TIMER;
      env.partners[d].replay_queue.push_front(entry);
    end
  endfunction

  // Find the first flit of direction d, good at the tap and arriving after `since`, whose ACK
  // is not behind seq
  function blm_flit_rec ack_carrier(int d, int seq, longint since);
    for (int k = 0; k < sent_recs[d].size(); k++) begin
      blm_flit_rec rec = sent_recs[d][k];
      if (rec.arrived && rec.tap_good && !rec.forged_ack && rec.arrival_ts > since
          && !seq_behind(rec.hdr.ack, seq % SeqMod)) begin
        return rec;
      end
    end
    return null;
  endfunction

  // Arrival time of one transmission of a direction 0 flit, or -1
  function longint arrival(int abs_seq, int copy = 0);
    if (!env.sb.transmissions[0].exists(abs_seq) || env.sb.transmissions[0][abs_seq].size() <= copy) return -1;
    if (!env.sb.transmissions[0][abs_seq][copy].arrived) return -1;
    return env.sb.transmissions[0][abs_seq][copy].arrival_ts;
  endfunction

  function bit delivered(int abs_seq);
    return flit_at.exists(abs_seq);
  endfunction

  function string flit_text(int abs_seq);
    return flit_at.exists(abs_seq) ? $sformatf("%0d", flit_at[abs_seq]) : "never";
  endfunction

  function bit has_gap_marker(event_code_e code, int d, int abs_seq);
    return env.sb.gap_markers.exists($sformatf("%0s/%0d/%0d", code.name(), d, abs_seq % SeqMod));
  endfunction

  function void print_events();
    foreach (env.sb.events_seen[code]) begin
      $display("%s: event %s seen %0d times", name, code.name(), env.sb.events_seen[code]);
    end
  endfunction

endclass

// S and S+1 bad at the tap, a timer replay of S, then the far end's ACK of S+1
class blm_test_model_replay_moves_tracker extends blm_test_model_base;

  int lost;
  longint ack_at = -1;

  function new(virtual blm_tb_if vif);
    super.new("model_replay_moves_tracker", vif);
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    watch_abs = '{lost, lost + 1};
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost + 1);

    // Queue the replay of S while S+1 is on the wire
    while (!is_sending(0, lost + 1, 0)) @(stepped);
    queue_replays(0, lost, lost);
    $display("[%0d] %s: %0d and %0d bad at the tap, timer replay of %0d queued", env.now, name, lost % SeqMod,
             (lost + 1) % SeqMod, lost % SeqMod);

    // Hold new flits back until the transmitter has the ACK of S+1, which the monitor saw first
    while (!is_sending(0, lost, 1)) @(stepped);
    pause_direction(0);
    while (tx.tx_acked_abs < lost + 1) @(stepped);
    $display("[%0d] %s: transmitter has the ACK of %0d, new flits resume", env.now, name, (lost + 1) % SeqMod);
    env.drivers[0].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    blm_flit_rec carrier = ack_carrier(1, lost + 1, arrival(lost + 1));
    longint replay_at = arrival(lost, 1);
    longint next_new_at = arrival(lost + 2);

    if (carrier != null) ack_at = carrier.arrival_ts;
    $display("%s: replay of %0d arrived at %0d, ACK of %0d at %0d, next new flit at %0d", name, lost % SeqMod, replay_at,
             (lost + 1) % SeqMod, ack_at, next_new_at);
    $display("%s: ACK_UNSENT events %0d, model counts %0d and %0d; lost gap positions %0d; %0d delivered at %s",
             name, event_count(EV_ACK_UNSENT), env.model.stat(0, "track_ack_unsent"), env.model.stat(1, "track_ack_unsent"),
             env.sb.gap_seqs[0][GAP_LOST], lost % SeqMod, flit_text(lost));

    // Check that the stimulus made the case
    if (replay_at < 0) fail($sformatf("the replay of %0d did not arrive", lost % SeqMod));
    if (ack_at < 0) fail($sformatf("no good flit carried the ACK of %0d", (lost + 1) % SeqMod));
    if (!(replay_at < ack_at && ack_at < next_new_at)) fail("the ACK did not arrive between the replay and the next new flit");

    if (event_count(EV_ACK_UNSENT) != 0) fail("an acknowledgement of an unsent flit was reported");
    for (int d = 0; d < NumDir; d++) begin
      if (env.model.stat(d, "track_ack_unsent") != 0) fail($sformatf("the model counts ACK_UNSENT on dir %0d", d));
    end
    if (!delivered(lost)) fail($sformatf("flit %0d was not delivered from its replay", lost % SeqMod));
    if (env.sb.gap_seqs[0][GAP_LOST] != 1 || !has_gap_marker(EV_GAP_LOST, 0, lost + 1)) begin
      fail($sformatf("expected one lost gap, at %0d", (lost + 1) % SeqMod));
    end
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] + env.sb.gap_seqs[0][GAP_REALIGN] != 0) fail("overflow or realign gaps on dir 0");
    if (env.sb.delivered[0] + 1 != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits, the far end accepted %0d, and only %0d may be missing",
                     env.sb.delivered[0], env.partners[1].accepted_count, (lost + 1) % SeqMod));
    end
  endtask

endclass

// S bad at the tap with S+1 to S+32 held, released by the far end's ACK while new flits keep
// arriving, then the same with S lost on the first segment and released by its selective replay
class blm_test_model_window_during_release extends blm_test_model_base;

  int lost[2];

  function new(virtual blm_tb_if vif);
    super.new("model_window_during_release", vif);
  endfunction

  // Delay the far end so that its ACK of S reaches the monitor between S+32 and S+37
  virtual function void configure();
    super.configure();
    cfg.new_flits = 1000;
    cfg.far_delay[0] = 296;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;

    // Release by the far end's ACK
    run_until_sent(100, next);
    lost[0] = next + 4;
    for (int k = 0; k <= 50; k++) watch_abs.push_back(lost[0] + k);
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost[0]);
    $display("[%0d] %s: run 1, %0d bad at the tap only", env.now, name, lost[0] % SeqMod);
    while (env.partners[0].tx_next_abs < lost[0] + 60) @(stepped);

    // Release by the selective replay
    run_until_sent(400, next);
    lost[1] = next + 4;
    for (int k = 0; k <= 50; k++) watch_abs.push_back(lost[1] + k);
    $display("[%0d] %s: run 2, %0d lost before the retimer", env.now, name, lost[1] % SeqMod);
    hold32(0, lost[1]);
    finish_traffic();
  endtask

  // Largest spacing between the last beats of consecutive transmissions from S+33 to S+45. An
  // idle flit between new flits keeps the link busy, so it counts as back to back.
  function longint link_spacing(int base);
    longint widest = 0;
    longint previous = -1;
    longint first = arrival(base + 33);
    longint last = arrival(base + 45);
    if (first < 0 || last < 0) return -1;
    for (int k = 0; k < sent_recs[0].size(); k++) begin
      blm_flit_rec rec = sent_recs[0][k];
      if (!rec.arrived || rec.arrival_ts < first || rec.arrival_ts > last) continue;
      if (previous >= 0 && rec.arrival_ts - previous > widest) widest = rec.arrival_ts - previous;
      previous = rec.arrival_ts;
    end
    return widest;
  endfunction

  virtual task check();
    blm_flit_rec carrier = ack_carrier(1, lost[0], arrival(lost[0]));
    longint ack_at = carrier != null ? carrier.arrival_ts : -1;
    int missing = 0;

    $display("%s: run 1: %0d arrived at %0d, %0d at %0d; ACK passing %0d at %0d; widest spacing from S+33 to S+45 %0d cycles; %0d delivered at %s",
             name, (lost[0] + 32) % SeqMod, arrival(lost[0] + 32), (lost[0] + 37) % SeqMod, arrival(lost[0] + 37),
             lost[0] % SeqMod, ack_at, link_spacing(lost[0]), (lost[0] + 32) % SeqMod, flit_text(lost[0] + 32));
    $display("%s: run 2: far receiver held %0d; replay of %0d shown at %0d; %0d arrived at %0d; widest spacing from S+33 to S+45 %0d cycles; %0d delivered at %s",
             name, hold_max[0], lost[1] % SeqMod, replay_shown_at, (lost[1] + 33) % SeqMod, arrival(lost[1] + 33),
             link_spacing(lost[1]), (lost[1] + 32) % SeqMod, flit_text(lost[1] + 32));
    $display("%s: lost gap positions %0d, overflow %0d, realign %0d; window drops %0d (model)", name,
             env.sb.gap_seqs[0][GAP_LOST], env.sb.gap_seqs[0][GAP_OVERFLOW], env.sb.gap_seqs[0][GAP_REALIGN],
             env.model.stat(0, "rebuild_window_drop"));

    // Check that the stimulus made both cases
    if (!(arrival(lost[0] + 32) < ack_at && ack_at < arrival(lost[0] + 37))) begin
      fail($sformatf("the ACK passing %0d did not arrive between %0d and %0d", lost[0] % SeqMod, (lost[0] + 32) % SeqMod,
                     (lost[0] + 37) % SeqMod));
    end
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, run 2 needs 32", hold_max[0]));
    for (int r = 0; r < 2; r++) begin
      longint spacing = link_spacing(lost[r]);
      if (spacing < 0 || spacing > 12) fail($sformatf("run %0d: the link was not busy from S+33 to S+45 (widest spacing %0d)", r + 1, spacing));
    end
    if (!delivered(lost[1] + 32) || flit_at[lost[1] + 32] <= arrival(lost[1] + 33)) begin
      fail("run 2: the first new flit did not arrive during the release");
    end

    // Every flit after S is delivered in both runs, and S itself in the second
    for (int r = 0; r < 2; r++) begin
      for (int k = r == 0 ? 1 : 0; k <= 50; k++) begin
        if (!delivered(lost[r] + k)) missing++;
      end
    end
    if (missing != 0) fail($sformatf("%0d watched flits were not delivered", missing));
    if (env.sb.gap_seqs[0][GAP_LOST] != 1 || !has_gap_marker(EV_GAP_LOST, 0, lost[0])) begin
      fail($sformatf("expected one lost gap, at %0d", lost[0] % SeqMod));
    end
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] + env.sb.gap_seqs[0][GAP_REALIGN] != 0) fail("overflow or realign gaps on dir 0");
    if (env.model.stat(0, "rebuild_window_drop") != 0) fail("the model drops flits beyond the window");
    if (env.sb.delivered[0] + 1 != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits, the far end accepted %0d, and only %0d may be missing",
                     env.sb.delivered[0], env.partners[1].accepted_count, lost[0] % SeqMod));
    end
    expect_no_gaps(1);
    expect_complete(1);
  endtask

endclass

// S and a copy of S back to back at one beat a cycle, with S held up in the decoder
class blm_test_model_two_copies extends blm_test_model_base;

  blm_flit_rec original;
  blm_flit_rec copy;
  blm_flit_rec other;
  longint original_decoded = -1;
  longint copy_decoded = -1;

  function new(virtual blm_tb_if vif);
    super.new("model_two_copies", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 300;
  endfunction

  // Note when the model's decoder takes each copy
  virtual function void on_cycle();
    super.on_cycle();
    if (original != null && env.model.decoded_rec[0] == original && original_decoded < 0) original_decoded = env.model.decoded_at[0];
    if (copy != null && env.model.decoded_rec[0] == copy && copy_decoded < 0) copy_decoded = env.model.decoded_at[0];
  endfunction

  virtual task body();
    blm_flit_rec previous;

    start_steps();
    env.traffic_on = 1;

    // Let the traffic end, so that both directions send idle flits and nothing is unacknowledged
    while (!env.link_quiet()) @(stepped);
    wait_cycles(100);

    // Make direction 0 the last one the decoder serves, so that direction 1 wins the next tie
    pause_direction(1);
    previous = env.drivers[0].current;
    while (env.drivers[0].current == null || env.drivers[0].current == previous) @(stepped);
    pause_direction(0);
    wait_cycles(40);

    // Start an idle flit of direction 1 and a new flit S of direction 0 in the same cycle, after
    // one ordered-set beat each
    env.partners[0].txn.generate_new = 1;
    for (int d = 0; d < NumDir; d++) begin
      set_full_rate(d, 1);
      env.drivers[d].os_left = 1;
      env.drivers[d].paused = 0;
    end
    while (env.drivers[0].current == null) @(stepped);
    original = env.drivers[0].current;
    other = env.drivers[1].current;
    env.drivers[1].paused = 1;
    if (!original.payload || original.hdr.replay) begin
      fail("direction 0 did not start a new payload flit");
    end else begin
      queue_replays(0, original.abs_seq, original.abs_seq);
      watch_abs = '{original.abs_seq};
      $display("[%0d] %s: %0d started, its copy queued behind it", env.now, name, original.abs_seq % SeqMod);

      // Return to the configured rate once the copy is on the wire
      while (!is_sending(0, original.abs_seq, 1)) @(stepped);
      copy = env.drivers[0].current;
      while (env.drivers[0].current == copy) @(stepped);
    end
    for (int d = 0; d < NumDir; d++) set_full_rate(d, 0);
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    if (original == null || copy == null || other == null) begin
      fail("the two copies were not sent");
      return;
    end
    $display("%s: %0d last beats at %0d and %0d, direction 1 flit at %0d; model decoder takes them at %0d and %0d (%0d cycles apart)",
             name, original.abs_seq % SeqMod, original.arrival_ts, copy.arrival_ts, other.arrival_ts, original_decoded,
             copy_decoded, copy_decoded - original_decoded);
    $display("%s: %0d delivered at %s; duplicates %0d, late replays %0d, window drops %0d (model)", name,
             original.abs_seq % SeqMod, flit_text(original.abs_seq), env.model.stat(0, "rebuild_duplicate"),
             env.model.stat(0, "rebuild_late_replay"), env.model.stat(0, "rebuild_window_drop"));

    // Check that the stimulus made the case
    if (!original.tap_good || !copy.tap_good) fail("a copy was bad at the tap");
    if (copy.arrival_ts - original.arrival_ts != env.drivers[0].beats_per_flit()) fail("the copies were not back to back at one beat a cycle");
    if (other.arrival_ts != original.arrival_ts) fail("the direction 1 flit did not end in the same cycle as the first copy");
    if (copy_decoded - original_decoded > 5) fail("the model's decoder took the copies more than five cycles apart");

    if (!delivered(original.abs_seq)) fail($sformatf("flit %0d was not delivered", original.abs_seq % SeqMod));
    if (env.model.stat(0, "rebuild_duplicate") != 1) fail("the model does not count exactly one duplicate");
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// S bad at the tap, and a timer replay of S still in the monitor when the far end's ACK of S arrives
class blm_test_model_ack_during_replay extends blm_test_model_base;

  // Cycles from the ACK flit's last beat to the replay's last beat
  localparam int ReplayLag = 2;

  int lost;
  int last_sent;
  bit armed;
  blm_flit_rec carrier;
  longint resume_at = -1;

  function new(virtual blm_tb_if vif);
    super.new("model_ack_during_replay", vif);
  endfunction

  // Start the replay train so that its first flit ends ReplayLag cycles after the ACK flit
  virtual function void on_cycle();
    blm_flit_rec rec;
    super.on_cycle();
    if (armed && carrier == null) begin
      rec = env.drivers[1].current;
      if (rec != null && rec.first_beat_ts == env.now && !rec.forged_ack && !seq_behind(rec.hdr.ack, lost % SeqMod)) begin
        carrier = rec;
        queue_replays(0, lost, last_sent);
        resume_at = env.now + ReplayLag - 1;
      end
    end
    if (env.now == resume_at) begin
      set_full_rate(0, 1);
      env.drivers[0].paused = 0;
    end
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    last_sent = lost + 2;
    watch_abs = '{lost, lost + 1, lost + 2};
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);

    // Stop direction 0 after S+2 and wait for the far end's first ACK of S at one beat a cycle
    while (!is_sending(0, last_sent, 0)) @(stepped);
    pause_direction(0);
    set_full_rate(1, 1);
    armed = 1;
    $display("[%0d] %s: %0d bad at the tap, direction 0 waits after %0d", env.now, name, lost % SeqMod, last_sent % SeqMod);
    while (carrier == null) @(stepped);
    $display("[%0d] %s: ACK %0d leaves the far end, replays of %0d to %0d follow %0d cycles behind", env.now, name,
             carrier.hdr.ack, lost % SeqMod, last_sent % SeqMod, ReplayLag);

    // Return to the configured rate after the replays
    while (!is_sending(0, last_sent, 1)) @(stepped);
    while (env.drivers[0].current != null && env.drivers[0].current.abs_seq == last_sent) @(stepped);
    for (int d = 0; d < NumDir; d++) set_full_rate(d, 0);
    finish_traffic();
  endtask

  virtual task check();
    longint replay_first = -1;
    longint replay_last = arrival(lost, 1);
    longint ack_at = carrier != null ? carrier.arrival_ts : -1;

    if (env.sb.transmissions[0][lost].size() > 1) replay_first = env.sb.transmissions[0][lost][1].first_beat_ts;
    $display("%s: ACK flit's last beat at %0d, replay of %0d from %0d to %0d; lost gap positions %0d; %0d delivered at %s; late replay events %0d; late replays %0d and duplicates %0d (model)",
             name, ack_at, lost % SeqMod, replay_first, replay_last, env.sb.gap_seqs[0][GAP_LOST], lost % SeqMod,
             flit_text(lost), event_count(EV_LATE_REPLAY), env.model.stat(0, "rebuild_late_replay"),
             env.model.stat(0, "rebuild_duplicate"));

    // Check that the replay was inside the monitor when the ACK arrived
    if (ack_at < 0 || replay_first < 0) begin
      fail("the ACK or the replay was not sent");
    end else if (!(replay_first < ack_at && ack_at < replay_last)) begin
      fail("the replay was not on its way through the monitor when the ACK arrived");
    end
    if (env.sb.transmissions[0][lost].size() != 2 || !env.sb.transmissions[0][lost][1].tap_good) fail("the replay of S was not sent once, good");

    // The gap waits for the copy in the pipeline, so S is delivered from it
    if (env.sb.gap_seqs[0][GAP_LOST] != 0) fail($sformatf("expected no lost gap, saw %0d positions", env.sb.gap_seqs[0][GAP_LOST]));
    if (!delivered(lost)) fail($sformatf("flit %0d was not delivered from its replay", lost % SeqMod));
    if (event_count(EV_LATE_REPLAY) != 0) fail("a late replay was reported");
    if (env.model.stat(0, "rebuild_late_replay") + env.model.stat(0, "rebuild_duplicate") < 2) begin
      fail("the model does not drop the replays of the held flits");
    end
    if (!delivered(lost + 1) || !delivered(lost + 2)) fail("the held flits were not delivered");
    expect_complete(0);
  endtask

endclass

// Both directions retrain with ordered sets only, for more cycles than RESEED_CFG.CYCLES, and the
// transmitters then replay what the far ends have not acknowledged
class blm_test_model_retrain extends blm_test_model_base;

  // Ordered-set beats after the downshift, about 2,700 cycles at 24 Gb/s
  localparam int TrainingBeats = 2400;

  int cut = 100;
  bit scheduled;
  int acked_at_cut[NumDir];
  int next_at_cut[NumDir];
  longint lost_at[NumDir];
  longint acquired_at[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("model_retrain", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 600;
    cfg.start_seq[0] = 0;
    cfg.far_delay[0] = 72;
    cfg.far_delay[1] = 72;
    max_cycles = 150_000;
  endfunction

  // Retrain both directions at the flit boundary after flit 99 of direction 0, and downshift to x2
  // so that both lose alignment
  virtual function void on_cycle();
    super.on_cycle();
    if (!scheduled && is_sending(0, cut - 1, 0)) begin
      for (int d = 0; d < NumDir; d++) env.drivers[d].schedule_retrain(WIDTH_X2, 0, RATE_24G, 16, TrainingBeats, -1);
      scheduled = 1;
    end
    for (int d = 0; d < NumDir; d++) begin
      if (scheduled && lost_at[d] == 0 && !env.model.aligned[d]) lost_at[d] = env.now;
      if (lost_at[d] != 0 && acquired_at[d] == 0 && env.model.aligned[d]) acquired_at[d] = env.now;
    end
  endfunction

  virtual task body();
    watch_abs = '{cut - 1, cut};
    start_steps();
    env.traffic_on = 1;
    while (env.drivers[0].active == null || env.drivers[1].active == null) @(stepped);
    for (int d = 0; d < NumDir; d++) begin
      next_at_cut[d] = env.partners[d].tx_next_abs;
      acked_at_cut[d] = env.partners[d].tx_acked_abs;
    end
    $display("[%0d] %s: link retrains; dir 0 sent up to %0d and has the ACK of %0d; dir 1 sent up to %0d and has the ACK of %0d",
             env.now, name, next_at_cut[0] - 1, acked_at_cut[0], (next_at_cut[1] - 1) % SeqMod, acked_at_cut[1] % SeqMod);
    while (env.drivers[0].active != null || env.drivers[1].active != null) @(stepped);
    $display("[%0d] %s: training ends, the transmitters replay", env.now, name);
    finish_traffic();
  endtask

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      int resent = 0;
      int first_resent = -1;
      for (int abs_seq = acked_at_cut[d] + 1; abs_seq < next_at_cut[d]; abs_seq++) begin
        if (env.sb.transmissions[d].exists(abs_seq) && env.sb.transmissions[d][abs_seq].size() > 1) begin
          if (first_resent < 0) first_resent = abs_seq;
          resent++;
        end
      end
      $display("%s: dir %0d unaligned for %0d cycles; next new flit %0d, %0d flits resent from %0d; realign gaps %0d although no flit was missed: %s; %0d shown twice; delivered %0d of %0d accepted",
               name, d, acquired_at[d] - lost_at[d], next_at_cut[d] % SeqMod, resent, first_resent % SeqMod, env.sb.gap_seqs[d][GAP_REALIGN],
               pick(env.sb.gap_seqs[d][GAP_REALIGN] != 0, "yes", "no"), env.sb.repeated[d], env.sb.delivered[d],
               env.partners[1-d].accepted_count);

      // Check that the stimulus made the case
      if (lost_at[d] == 0 || acquired_at[d] == 0) fail($sformatf("dir %0d did not lose and acquire alignment", d));
      else if (acquired_at[d] - lost_at[d] <= cfg.reseed_cycles) fail($sformatf("dir %0d was not unaligned for longer than RESEED_CFG.CYCLES", d));
      if (resent == 0) fail($sformatf("dir %0d resent no delivered flit", d));

      // Nothing is delivered twice and nothing is missing. The retrain carries no flit, so it
      // hides none and declares no realign gap.
      if (env.sb.repeated[d] != 0) fail($sformatf("dir %0d shows %0d stream positions twice", d, env.sb.repeated[d]));
      if (env.sb.gap_seqs[d][GAP_LOST] + env.sb.gap_seqs[d][GAP_OVERFLOW] != 0) fail($sformatf("dir %0d shows lost or overflow gaps", d));
      if (env.sb.gap_seqs[d][GAP_REALIGN] != 0) fail($sformatf("dir %0d shows a realign gap after a retrain that missed no flit", d));
      if (env.model.stat(d, "align_lost") != 1) fail($sformatf("dir %0d lost alignment %0d times, expected 1", d, env.model.stat(d, "align_lost")));
      expect_complete(d);
    end
    if (!delivered(cut - 1) || !delivered(cut)) fail($sformatf("flits %0d and %0d were not both delivered", cut - 1, cut));
    if (event_count(EV_ACK_UNSENT) != 0) fail("an acknowledgement of an unsent flit was reported");
  endtask

endclass

// The reverse direction bad at the tap for 600 flits while the forward direction runs clean
class blm_test_model_reverse_unseen extends blm_test_model_base;

  localparam int BlindFlits = 600;

  int first_blind;
  longint blind_begin;
  longint blind_end;
  longint forward_during;

  function new(virtual blm_tb_if vif);
    super.new("model_reverse_unseen", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1500;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    longint delivered_before;
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(200, next);

    // Corrupt every transmission of direction 1, idle flits included, with a CRC error the FEC
    // cannot see, so that the aligner keeps alignment throughout
    first_blind = env.partners[1].tx_count + 2;
    for (int k = 0; k < BlindFlits; k++) env.channels[1].force_error(SEG_TAP, ERR_CODEWORD, 0, 0, first_blind + k);
    while (env.partners[1].tx_count <= first_blind) @(stepped);
    blind_begin = env.now;
    delivered_before = env.sb.delivered[0];
    $display("[%0d] %s: dir 1 goes bad at the tap for %0d flits", env.now, name, BlindFlits);
    while (env.channels[1].forced.size() != 0 || env.drivers[1].current != null) @(stepped);
    blind_end = env.now;
    forward_during = env.sb.delivered[0] - delivered_before;
    $display("[%0d] %s: dir 1 good again after %0d cycles, dir 0 delivered %0d flits meanwhile", env.now, name,
             blind_end - blind_begin, forward_during);
    finish_traffic();
  endtask

  virtual task check();
    $display("%s: dir 1 bad at the tap %0d times; dir 0 gap markers %0d, delivered %0d of %0d accepted; dir 1 lost gap positions %0d",
             name, env.channels[1].tap_bad_count, env.sb.gap_marker_count[0], env.sb.delivered[0],
             env.partners[1].accepted_count, env.sb.gap_seqs[1][GAP_LOST]);
    print_events();

    // Check that the stimulus made the case
    if (env.channels[1].tap_bad_count < BlindFlits) fail($sformatf("only %0d dir 1 flits were bad at the tap", env.channels[1].tap_bad_count));
    if (forward_during <= 512) fail($sformatf("dir 0 delivered only %0d flits while dir 1 was unseen, so no ACK could go stale", forward_during));

    expect_no_gaps(0);
    expect_complete(0);
    if (event_count(EV_ACK_UNSENT) != 0) fail("an acknowledgement of an unsent flit was reported");
  endtask

endclass
