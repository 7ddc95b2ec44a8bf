// Replay matching cases

class blm_test_match_base extends blm_test_model_base;

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  // Bring the NAK round trip under the 32-flit hold, so that a selective NAK stays selective
  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 72;
    cfg.far_delay[1] = 72;
  endfunction

  // Replay records of direction d for absolute sequences first to last, shown from since and before upto
  function void records_of(int d, int abs_first, int abs_last, longint since, ref replay_t found[$],
                           input longint upto = -1);
    found.delete();
    foreach (env.sb.replay_log[k]) begin
      replay_t record = env.sb.replay_log[k];
      if (record.dir == d && seq_dist(record.seq, abs_first % SeqMod) <= abs_last - abs_first
          && env.sb.replay_log_at[k] >= since && (upto < 0 || env.sb.replay_log_at[k] < upto)) begin
        found.push_back(record);
      end
    end
  endfunction

  function int copies_of(int d, int abs_seq);
    return env.sb.transmissions[d].exists(abs_seq) ? env.sb.transmissions[d][abs_seq].size() : 0;
  endfunction

  function int class_count(int d, replay_class_e replay_class);
    return env.sb.replays_by_class[d][replay_class];
  endfunction

  // First NAK of a kind for abs_seq, carried by direction o and good at the tap after since
  function blm_flit_rec nak_flit(int o, nak_kind_e kind, int abs_seq, longint since = 0);
    foreach (sent_recs[o][k]) begin
      blm_flit_rec rec = sent_recs[o][k];
      if (rec.arrived && rec.tap_good && rec.hdr.nak == kind && seq_dist(rec.hdr.ack, -1) == abs_seq % SeqMod
          && rec.arrival_ts > since) begin
        return rec;
      end
    end
    return null;
  endfunction

  function string class_name(replay_class_e replay_class);
    case (replay_class)
      REPLAY_SELECTIVE: return "selective";
      REPLAY_GOBACK: return "go-back";
      REPLAY_TIMEOUT: return "timeout";
      default: return "none";
    endcase
  endfunction

  // Check that every record has the class, and the NAK where one is named
  function void expect_pairing(string what, replay_t found[$], int count, replay_class_e replay_class,
                               int nak_abs = -1, longint pair_ts = -1);
    int wrong = 0;
    if (found.size() != count) fail($sformatf("%s: %0d replay records, expected %0d", what, found.size(), count));
    foreach (found[k]) begin
      if (found[k].replay_class != replay_class || (nak_abs >= 0 && found[k].nak_seq != nak_abs % SeqMod)
          || (pair_ts >= 0 && found[k].pair_ts != pair_ts)) begin
        if (wrong++ < 4) begin
          fail($sformatf("%s: record of %0d is %s, NAK %0d at %0d; expected %s, NAK %0d at %0d", what, found[k].seq,
                         class_name(replay_class_e'(found[k].replay_class)), found[k].nak_seq, found[k].pair_ts,
                         class_name(replay_class), nak_abs % SeqMod, pair_ts));
        end
      end
    end
    $display("%s: %0d records, %0d not %s", what, found.size(), wrong, class_name(replay_class));
  endfunction

  // Set the no-replay timer of the NAKs
  task set_nak_timeout(int cycles);
    expect_write(RegNakTimeout, 32'(cycles));
    $display("[%0d] %s: NAK_TIMEOUT set to %0d cycles", env.now, name, cycles);
  endtask

  localparam logic [11:0] RegNakTimeout = 12'h040;

  // Stop direction 0 after abs_last and wait until the transmitter has queued a replay
  task stop_and_wait_replay(int abs_last, int limit = 20_000);
    longint waited = 0;
    while (env.partners[0].tx_next_abs <= abs_last) @(stepped);
    env.drivers[0].paused = 1;
    while (env.partners[0].replay_queue.size() == 0 && waited++ < limit) @(stepped);
    if (env.partners[0].replay_queue.size() == 0) fail($sformatf("no replay queued within %0d cycles", limit));
  endtask

  function void expect_no_event(event_code_e code);
    if (event_count(code) != 0) fail($sformatf("%0d %s events", event_count(code), code.name()));
  endfunction

endclass

// S4: a go-back train of 51 flits with the far end's ACK passing its start mid-train
class blm_test_match_goback_train extends blm_test_match_base;

  localparam int TrainFlits = 51;

  int lost;
  blm_flit_rec nak;

  function new(virtual blm_tb_if vif);
    super.new("match_goback_train", vif);
  endfunction

  // Return the NAK to the transmitter only after the whole train is sent, but the ACK to the
  // monitor soon after the train starts
  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 100;
    cfg.far_delay[1] = 500;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;

    // Lose two flits before the retimer, so that the far end goes straight to go-back
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost + 1);
    stop_and_wait_replay(lost + TrainFlits - 1);
    $display("[%0d] %s: go-back train of %0d flits from %0d queued", env.now, name, env.partners[0].replay_queue.size(),
             lost % SeqMod);
    if (env.partners[0].replay_queue.size() != TrainFlits || env.partners[0].replay_queue[0].cause != CAUSE_GOBACK) begin
      fail("the transmitter did not queue one go-back train of 51 flits");
    end
    env.drivers[0].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec carrier;
    longint first_at = arrival(lost, 1);
    longint last_at = arrival(lost + TrainFlits - 1, 1);

    nak = nak_flit(1, NAK_GOBACK, lost);
    carrier = ack_carrier(1, lost, first_at);
    $display("%s: go-back NAK for %0d at %s; train from %0d to %0d; ACK passing %0d at %s", name, lost % SeqMod,
             nak == null ? "never" : $sformatf("%0d", nak.arrival_ts), first_at, last_at, lost % SeqMod,
             carrier == null ? "never" : $sformatf("%0d", carrier.arrival_ts));

    // Check that the stimulus made the case
    if (nak == null) begin
      fail("no go-back NAK reached the monitor");
      return;
    end
    if (carrier == null || !(carrier.arrival_ts > first_at && carrier.arrival_ts < last_at)) begin
      fail("the far end's ACK did not pass the train's start during the train");
    end
    if (env.partners[1].naks_sent[NAK_SELECTIVE] != 0) fail("the far end sent a selective NAK");

    records_of(0, lost, lost + TrainFlits - 1, nak.arrival_ts, found);
    expect_pairing("go-back train", found, TrainFlits, REPLAY_GOBACK, lost, nak.arrival_ts);
    if (class_count(0, REPLAY_TIMEOUT) != 0) fail($sformatf("%0d timeout replays on dir 0", class_count(0, REPLAY_TIMEOUT)));
    expect_no_event(EV_NAK_NO_REPLAY);
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// R8: a selective replay bad at the monitor only, answered but unseen
class blm_test_match_unseen_replay extends blm_test_match_base;

  localparam int NakTimeout = 2000;

  int lost;

  function new(virtual blm_tb_if vif);
    super.new("match_unseen_replay", vif);
  endfunction

  virtual task body();
    int next;
    start_steps();
    set_nak_timeout(NakTimeout);
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost, 1);
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec nak = nak_flit(1, NAK_SELECTIVE, lost);
    blm_flit_rec carrier = ack_carrier(1, lost, arrival(lost, 1));

    $display("%s: selective NAK for %0d at %s, replay bad at the tap at %0d, ACK passing it at %s; traffic ended at %0d",
             name, lost % SeqMod, nak == null ? "never" : $sformatf("%0d", nak.arrival_ts), arrival(lost, 1),
             carrier == null ? "never" : $sformatf("%0d", carrier.arrival_ts), env.now);
    if (nak == null || carrier == null) begin
      fail("the NAK or the ACK that answers it did not reach the monitor");
      return;
    end
    if (copies_of(0, lost) != 2 || env.sb.transmissions[0][lost][1].tap_good) fail("the replay was not sent once, bad at the tap");
    if (env.now - nak.arrival_ts < 2 * NakTimeout) fail("the test ended before the NAK's timer could expire");

    records_of(0, lost, lost, 0, found);
    if (found.size() != 0) fail($sformatf("%0d replay records for %0d, which the monitor never saw good", found.size(), lost % SeqMod));
    expect_no_event(EV_NAK_NO_REPLAY);
    if (env.model.stat(0, "match_nak_unseen") != 1) fail("the model does not count one NAK answered but unseen");
    if (env.sb.gap_seqs[0][GAP_LOST] != 1 || !has_gap_marker(EV_GAP_LOST, 0, lost)) fail($sformatf("expected one lost gap, at %0d", lost % SeqMod));
    expect_no_gaps(1);
  endtask

endclass

// A flit clean at the retimer but NAKed by the far end, optionally with the replay's content changed at the tap
class blm_test_match_far_nak extends blm_test_match_base;

  bit change_content;
  int lost;

  function new(virtual blm_tb_if vif, bit change_content);
    super.new(change_content ? string'("match_content_differs") : string'("match_far_nak"), vif);
    this.change_content = change_content;
  endfunction

  // Flip one payload byte and seal the difference, so the copy stays good with other content
  function blm_ref_code_pkg::flit_t content_mask();
    blm_ref_code_pkg::flit_t mask = '0;
    mask[8*(PayloadFirst+100)+:8] = 8'h5A;
    return env.code.seal(mask);
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_THREE, lost);
    if (change_content) env.channels[0].force_mask(SEG_TAP, content_mask(), lost, 1);
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec nak = nak_flit(1, NAK_SELECTIVE, lost);

    if (nak == null) begin
      fail($sformatf("no selective NAK for %0d reached the monitor", lost % SeqMod));
      return;
    end
    if (copies_of(0, lost) != 2 || !env.sb.transmissions[0][lost][0].tap_good || !env.sb.transmissions[0][lost][1].tap_good) begin
      fail("the flit and its replay were not both good at the tap");
    end
    if (change_content && env.channels[0].forged_count != 1) fail("the replay's content was not changed");

    records_of(0, lost, lost, 0, found);
    expect_pairing("replay of the far end's loss", found, 1, REPLAY_SELECTIVE, lost, nak.arrival_ts);
    if (found.size() == 1 && found[0].content_ok != !change_content) begin
      fail($sformatf("the record shows content %s", pick(found[0].content_ok, "equal", "different")));
    end
    if (change_content) begin
      if (event_count(EV_REPLAY_MISMATCH) != 1) fail($sformatf("%0d replay mismatch events, expected 1", event_count(EV_REPLAY_MISMATCH)));
    end else begin
      expect_no_event(EV_REPLAY_MISMATCH);
    end
    if (env.model.stat(0, "rebuild_duplicate") != 1) fail("the replay was not dropped as the one duplicate");
    expect_no_event(EV_NAK_NO_REPLAY);
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// A replay of a flit never sent, forged at the tap from an idle flit once the traffic has ended
class blm_test_match_unsent extends blm_test_match_base;

  localparam int Ahead = 3;

  int forged_seq;
  int forged_index;

  function new(virtual blm_tb_if vif);
    super.new("match_unsent", vif);
  endfunction

  // Turn an idle flit into a payload replay of forged_seq, sealed so that it stays good
  function blm_ref_code_pkg::flit_t forge_mask(int idle_seq);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.ftype = FTYPE_IDLE ^ FTYPE_PAYLOAD;
    delta.replay = 1'b1;
    delta.seq = WireSeqW'(idle_seq ^ forged_seq);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    start_steps();
    env.traffic_on = 1;
    while (!env.link_quiet()) @(stepped);
    wait_cycles(200);

    // An idle flit carries the next sequence number, which the mask moves further ahead
    forged_seq = (tx.tx_next_abs - 1 + Ahead) % SeqMod;
    forged_index = tx.tx_count + 1;
    env.sb.forged_tx[0][forged_index] = 1;
    env.channels[0].force_mask(SEG_TAP, forge_mask(tx.tx_next_abs % SeqMod), 0, 0, forged_index);
    $display("[%0d] %s: idle flit #%0d of dir 0 turns into a replay of %0d at the tap, %0d ahead of the last flit sent",
             env.now, name, forged_index, forged_seq, Ahead);
    while (tx.tx_count <= forged_index + 2) @(stepped);
    wait_cycles(300);
    stop_steps();
  endtask

  virtual task check();
    replay_t found[$];
    if (env.channels[0].forged_count != 1) fail("the idle flit was not forged");
    records_of(0, forged_seq, forged_seq, 0, found);
    expect_pairing("forged replay", found, 1, REPLAY_TIMEOUT);
    if (event_count(EV_REPLAY_UNSENT) != 1) fail($sformatf("%0d unsent replay events, expected 1", event_count(EV_REPLAY_UNSENT)));
    if (!env.sb.events_seen.exists(EV_REPLAY_UNSENT)) return;
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_REPLAY_UNSENT && seen_events[k].ev.seq != forged_seq) begin
        fail($sformatf("the unsent replay event names %0d, expected %0d", seen_events[k].ev.seq, forged_seq));
      end
    end
    expect_no_event(EV_REPLAY_MISMATCH);
  endtask

endclass

// A selective NAK the transmitter never receives, so its timer expires before a timer replay comes
class blm_test_match_nak_unanswered extends blm_test_match_base;

  localparam int NakTimeout = 3000;
  localparam int Held = 5;

  int lost;
  longint replay_queued_at;

  function new(virtual blm_tb_if vif);
    super.new("match_nak_unanswered", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.replay_timer = 3 * NakTimeout;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;

    start_steps();
    set_nak_timeout(NakTimeout);
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);

    // Drop the resend that the NAK asks for, as if the NAK were lost on its way to the transmitter
    stop_and_wait_replay(lost + Held);
    tx.replay_queue.delete();
    $display("[%0d] %s: the transmitter drops the selective resend of %0d and waits for its replay timer", env.now, name,
             lost % SeqMod);
    while (tx.replay_queue.size() == 0) @(stepped);
    replay_queued_at = env.now;
    $display("[%0d] %s: replay timer resends from %0d", env.now, name, tx.replay_queue[0].abs_seq % SeqMod);
    env.drivers[0].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec nak = nak_flit(1, NAK_SELECTIVE, lost);
    longint expired_at = -1;

    if (nak == null) begin
      fail($sformatf("no selective NAK for %0d reached the monitor", lost % SeqMod));
      return;
    end
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_NAK_NO_REPLAY) expired_at = seen_events[k].ev.ts;
    end
    $display("%s: NAK for %0d at %0d, no-replay event at %0d, timer replay queued at %0d", name, lost % SeqMod,
             nak.arrival_ts, expired_at, replay_queued_at);
    if (replay_queued_at - nak.arrival_ts <= NakTimeout + 200) fail("the timer replay came before the NAK could expire");
    if (event_count(EV_NAK_NO_REPLAY) != 1) fail($sformatf("%0d NAK-with-no-replay events, expected 1", event_count(EV_NAK_NO_REPLAY)));
    if (env.model.stat(0, "match_nak_no_replay") != 1) fail("the model does not count one NAK with no replay");

    // The expired NAK stays pending, so the late copy of S still pairs with it
    records_of(0, lost, lost, nak.arrival_ts, found);
    expect_pairing("late replay of the NAKed flit", found, 1, REPLAY_SELECTIVE, lost, nak.arrival_ts);
    records_of(0, lost + 1, lost + Held, nak.arrival_ts, found);
    expect_pairing("rest of the timer train", found, Held, REPLAY_TIMEOUT, -1, found.size() > 0 ? found[0].pair_ts : -1);
    if (found.size() > 0 && found[0].pair_ts != arrival(lost + 1, 1)) fail("the timer train is not paired with its first copy's arrival");
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// Timer replays with no NAK: two trains, the second with a copy bad at the tap
class blm_test_match_timeout_trains extends blm_test_match_base;

  int first[2];
  int last[2];

  function new(virtual blm_tb_if vif);
    super.new("match_timeout_trains", vif);
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;

    start_steps();
    env.traffic_on = 1;
    for (int t = 0; t < 2; t++) begin
      run_until_sent(100 + 150 * t, next);

      // Resend every unacknowledged flit, as the replay timer does
      while (tx.tx_acked_abs + 1 >= tx.tx_next_abs - 4) @(stepped);
      first[t] = tx.tx_acked_abs + 1;
      last[t] = tx.tx_next_abs - 1;
      if (t == 1) env.channels[0].force_error(SEG_TAP, ERR_TWO, last[t] - 2, 1);
      queue_replays(0, first[t], last[t]);
      $display("[%0d] %s: timer train %0d from %0d to %0d%s", env.now, name, t, first[t] % SeqMod, last[t] % SeqMod,
               pick(t == 1, ", third copy from the end bad at the tap", ""));
    end
    finish_traffic();
  endtask

  // The transmitter skips the copies acknowledged before their turn, so a train starts at its
  // first flit really sent again
  virtual task check();
    replay_t found[$];
    for (int t = 0; t < 2; t++) begin
      int head_abs = first[t];
      int good = 0;
      longint head;
      while (head_abs <= last[t] && copies_of(0, head_abs) < 2) head_abs++;
      for (int abs_seq = head_abs; abs_seq <= last[t]; abs_seq++) begin
        if (copies_of(0, abs_seq) >= 2 && env.sb.transmissions[0][abs_seq][1].tap_good) good++;
      end
      head = arrival(head_abs, 1);
      $display("%s: train %0d resends %0d to %0d, %0d copies good at the tap", name, t, head_abs % SeqMod,
               last[t] % SeqMod, good);
      if (last[t] - head_abs < 3) fail($sformatf("timer train %0d resent fewer than four flits", t));
      records_of(0, head_abs, last[t], head, found);
      expect_pairing($sformatf("timer train %0d", t), found, good, REPLAY_TIMEOUT, head_abs, head);
    end
    if (class_count(0, REPLAY_SELECTIVE) + class_count(0, REPLAY_GOBACK) != 0) fail("replays paired with a NAK on dir 0");
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// Sequence wrap inside a selective hold and inside a go-back train
class blm_test_match_wrap extends blm_test_match_base;

  int selective_lost;
  int goback_lost;

  function new(virtual blm_tb_if vif);
    super.new("match_wrap", vif);
  endfunction

  // Keep the NAK round trip above 32 flits, which the full hold needs
  virtual function void configure();
    super.configure();
    cfg.new_flits = 1300;
    cfg.start_seq[0] = 900;
    cfg.far_delay[0] = 200;
    cfg.far_delay[1] = 200;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;

    // Hold 1021 to 1023 and 0 to 28 behind a selective NAK for 1020
    selective_lost = 1020;
    watch_abs = '{selective_lost, selective_lost + 3, selective_lost + 4, selective_lost + 32};
    while (env.partners[0].tx_next_abs < selective_lost - 20) @(stepped);
    hold32(0, selective_lost);

    // Lose 2040 and 2041, which go back across the next wrap
    goback_lost = 2040;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, goback_lost);
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, goback_lost + 1);
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec selective = nak_flit(1, NAK_SELECTIVE, selective_lost);
    blm_flit_rec goback = nak_flit(1, NAK_GOBACK, goback_lost);
    int train_last;

    if (selective == null || goback == null) begin
      fail("the selective or the go-back NAK did not reach the monitor");
      return;
    end
    records_of(0, selective_lost, selective_lost, selective.arrival_ts, found, goback.arrival_ts);
    expect_pairing("selective replay of 1020", found, 1, REPLAY_SELECTIVE, selective_lost, selective.arrival_ts);
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, the case needs 32", hold_max[0]));

    // The train runs from 2040 (1016) to the last flit sent before the NAK came back
    train_last = goback_lost;
    while (env.sb.transmissions[0].exists(train_last + 1) && env.sb.transmissions[0][train_last + 1].size() > 1
           && env.sb.transmissions[0][train_last + 1][1].cause == CAUSE_GOBACK) begin
      train_last++;
    end
    $display("%s: go-back train from %0d to %0d", name, goback_lost % SeqMod, train_last % SeqMod);
    if (train_last % SeqMod >= goback_lost % SeqMod) fail("the go-back train does not wrap");
    records_of(0, goback_lost, train_last, goback.arrival_ts, found);
    expect_pairing("go-back train across the wrap", found, train_last - goback_lost + 1, REPLAY_GOBACK, goback_lost,
                   goback.arrival_ts);
    if (class_count(0, REPLAY_TIMEOUT) != 0) fail("timeout replays on dir 0");
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// A selective NAK for S and a go-back NAK for S. With order 0 the selective replay passes the
// monitor before the go-back NAK arrives, while the far end still holds the flits after S. With
// order 1 the go-back NAK reaches the monitor first, and with order 2 the selective replay is
// also lost before the retimer, so the train's copy of S answers the selective NAK.
class blm_test_match_selective_goback extends blm_test_match_base;

  int order;
  int lost;
  int second_loss;

  function new(virtual blm_tb_if vif, int order);
    super.new(order == 0 ? string'("match_goback_while_held") :
              order == 1 ? string'("match_selective_then_goback") :
              string'("match_selective_lost_then_goback"), vif);
    this.order = order;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = order == 0 ? 140 : 72;
    cfg.far_delay[1] = order == 0 ? 72 : 300;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    second_loss = lost + (order == 0 ? 14 : 3);
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, second_loss);
    if (order == 2) env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost, 1);
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec selective = nak_flit(1, NAK_SELECTIVE, lost);
    blm_flit_rec goback = nak_flit(1, NAK_GOBACK, lost);
    blm_flit_rec copy;
    int copies = copies_of(0, lost);
    int train_last = lost;

    if (selective == null || goback == null) begin
      fail("the selective or the go-back NAK did not reach the monitor");
      return;
    end
    if (copies != 3) begin
      fail($sformatf("flit %0d was sent %0d times, expected the original, the selective copy and the train", lost % SeqMod, copies));
      return;
    end
    copy = env.sb.transmissions[0][lost][1];
    $display("%s: selective NAK at %0d, go-back NAK at %0d, selective copy at %0d (%s), train copy at %0d", name,
             selective.arrival_ts, goback.arrival_ts, copy.arrival_ts, pick(copy.tap_good, "good", "bad"),
             arrival(lost, 2));

    // Check that the stimulus made the case
    if (copy.cause != CAUSE_SELECTIVE || env.sb.transmissions[0][lost][2].cause != CAUSE_GOBACK) fail("the copies of S have the wrong causes");
    if (order == 0 && !(copy.arrival_ts < goback.arrival_ts)) fail("the go-back NAK came before the selective copy");
    if (order != 0 && !(goback.arrival_ts < copy.arrival_ts)) fail("the selective copy came before the go-back NAK");
    if (order == 0 && hold_max[0] < 10) fail("the far end was not holding flits when the go-back NAK came");

    while (env.sb.transmissions[0].exists(train_last + 1) && env.sb.transmissions[0][train_last + 1].size() > 1
           && env.sb.transmissions[0][train_last + 1][$].cause == CAUSE_GOBACK) begin
      train_last++;
    end

    // The first good copy of S answers the selective NAK, the rest the go-back NAK
    records_of(0, lost, lost, selective.arrival_ts, found);
    if (found.size() != (order == 2 ? 1 : 2)) begin
      fail($sformatf("%0d records for %0d", found.size(), lost % SeqMod));
    end else begin
      if (found[0].replay_class != REPLAY_SELECTIVE || found[0].pair_ts != selective.arrival_ts) begin
        fail($sformatf("the first good copy of %0d is not paired with the selective NAK", lost % SeqMod));
      end
      if (order != 2 && (found[1].replay_class != REPLAY_GOBACK || found[1].pair_ts != goback.arrival_ts)) begin
        fail($sformatf("the train's copy of %0d is not paired with the go-back NAK", lost % SeqMod));
      end
    end
    records_of(0, lost + 1, train_last, goback.arrival_ts, found);
    expect_pairing("rest of the go-back train", found, train_last - lost, REPLAY_GOBACK, lost, goback.arrival_ts);
    if (class_count(0, REPLAY_TIMEOUT) != 0) fail("timeout replays on dir 0");
    expect_no_event(EV_NAK_NO_REPLAY);
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// A second go-back NAK that reaches the monitor before the first NAK's train starts
class blm_test_match_second_goback extends blm_test_match_base;

  int lost;
  blm_flit_rec first_nak;

  function new(virtual blm_tb_if vif);
    super.new("match_second_goback", vif);
  endfunction

  // Let the monitor see the far end's NAKs long before the transmitter does
  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 100;
    cfg.far_delay[1] = 400;
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost + 1);

    // At the first go-back NAK, start a timer train that fills S and loses S+2 and S+3
    while (first_nak == null) begin
      @(stepped);
      first_nak = nak_flit(1, NAK_GOBACK, lost);
    end
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost + 2, 1);
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost + 3, 1);
    queue_replays(0, lost, tx.tx_next_abs - 1);
    $display("[%0d] %s: go-back NAK for %0d seen, timer train from %0d queued", env.now, name, lost % SeqMod, lost % SeqMod);

    // Send nothing but replays until both go-back NAKs have reached the transmitter, as a
    // transmitter with a full window would. A new flit would close the record.
    while (tx.nak_replays < 2) begin
      env.drivers[0].paused = tx.replay_queue.size() == 0;
      @(stepped);
    end
    env.drivers[0].paused = 0;
    $display("[%0d] %s: the transmitter has both go-back NAKs", env.now, name);
    finish_traffic();
  endtask

  virtual task check();
    replay_t found[$];
    blm_flit_rec second_nak = nak_flit(1, NAK_GOBACK, lost + 2);
    longint train_start = -1;

    if (first_nak == null || second_nak == null) begin
      fail("the two go-back NAKs did not both reach the monitor");
      return;
    end
    foreach (env.sb.transmissions[0][lost][k]) begin
      if (env.sb.transmissions[0][lost][k].cause == CAUSE_GOBACK && train_start < 0) train_start = env.sb.transmissions[0][lost][k].first_beat_ts;
    end
    $display("%s: go-back NAKs for %0d at %0d and for %0d at %0d, train for %0d starts at %0d", name, lost % SeqMod,
             first_nak.arrival_ts, (lost + 2) % SeqMod, second_nak.arrival_ts, lost % SeqMod, train_start);
    if (train_start < 0 || second_nak.arrival_ts >= train_start) fail("the second NAK did not arrive before the first train");

    records_of(0, lost, lost + 400, first_nak.arrival_ts, found);
    foreach (found[k]) begin
      if (found[k].replay_class != REPLAY_GOBACK || found[k].nak_seq != lost % SeqMod || found[k].pair_ts != first_nak.arrival_ts) begin
        fail($sformatf("record of %0d is %s with NAK %0d at %0d, expected the go-back NAK that opened the record",
                       found[k].seq, class_name(replay_class_e'(found[k].replay_class)), found[k].nak_seq, found[k].pair_ts));
        break;
      end
    end
    $display("%s: %0d records after the first NAK", name, found.size());
    if (found.size() == 0) fail("no replay records");
    if (class_count(0, REPLAY_TIMEOUT) != 0) fail("timeout replays on dir 0");
    expect_no_event(EV_NAK_NO_REPLAY);
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass
