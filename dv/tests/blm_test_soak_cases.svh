// Cases traced from the soak seeds

// Soak seed 104: a go-back NAK for L reaches the monitor after a flush and before any new flit of
// direction 0, so the end of its train is unknown. The far end lost L behind the retimer, and its
// selective NAK came back too late for its hold of 32 flits, so it fell back to go-back. The
// selective copy of L then passes the monitor while direction 0 is still unaligned after the
// flush, the far end takes it, and its ACK of L reaches the monitor before the go-back train. New
// flits come in between. With N as the end, that ACK would close the record at the next new flit
// and pair the whole train with a timeout. Every copy of the train must pair with the go-back NAK.
class blm_test_soak_goback_end extends blm_test_review_base;

  localparam int QuietOs = 100_000;

  int lost;
  longint flush_cycle;
  longint goback_seen;
  longint aligned_again;
  longint ack_seen;
  longint train_seen;

  function new(virtual blm_tb_if vif);
    super.new("soak_goback_end", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);

    // Direction 0 acquires again only when the test asks for an ordered set, direction 1 soon
    cfg.os_interval[0] = QuietOs;
    cfg.os_interval[1] = 8;
    cfg.new_flits = 600;
    max_cycles = 60_000;
  endfunction

  // Note the first good flit of direction 1 that acknowledges L, and the first copy of L
  virtual function void on_cycle();
    super.on_cycle();
    if (flush_cycle < 0 || lost < 0) return;
    if (ack_seen < 0) begin
      foreach (env.sb.good_arrivals[1][k]) begin
        blm_flit_rec rec = env.sb.good_arrivals[1][k];
        if (rec.arrival_ts > flush_cycle && rec.hdr.ack == WireSeqW'(lost)) begin
          ack_seen = rec.arrival_ts;
          break;
        end
      end
    end
  endfunction

  virtual task body();
    bit slverr;
    blm_partner rx = env.partners[1];

    lost = -1;
    flush_cycle = -1;
    ack_seen = -1;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;

    // The far end alone misses L
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_TWO, lost);
    $display("[%0d] %s: dir 0 flit %0d is lost behind the retimer", env.now, name, lost % SeqMod);

    // Flush while the far end holds, before the selective copy passes the monitor
    while (!(rx.rx_state == RX_HOLD && rx.held.num() >= 16)) @(stepped);
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr) fail("the flush write completes with pslverr");
    flush_cycle = env.now;
    $display("[%0d] %s: monitor flushed while the far end holds %0d flits", env.now, name, rx.held.num());

    // Let direction 0 acquire once the go-back NAK has reached its verdict
    while (rx.rx_state != RX_GOBACK) @(stepped);
    goback_seen = env.now;
    wait_cycles(60);
    cfg.os_interval[0] = 0;
    while (env.drivers[0].flits_since_os != 0) @(stepped);
    cfg.os_interval[0] = QuietOs;
    aligned_again = env.now;
    $display("[%0d] %s: far end went to go-back at %0d, dir 0 sends an ordered set", env.now, name, goback_seen);

    // Once the train is out, count again from zero, because the flush discarded flits that the
    // model had counted
    while (env.partners[0].replay_queue.size() != 0 || env.drivers[0].current != null && env.drivers[0].current.hdr.replay) @(stepped);
    wait_cycles(200);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    int train = 0;
    int wrong = 0;
    blm_flit_rec first_copy;

    // Find the go-back copies of L and later that the monitor saw
    foreach (env.sb.transmissions[0][abs_seq]) begin
      foreach (env.sb.transmissions[0][abs_seq][k]) begin
        blm_flit_rec rec = env.sb.transmissions[0][abs_seq][k];
        if (rec.cause == CAUSE_GOBACK && rec.arrived && rec.tap_good) begin
          train++;
          if (first_copy == null || rec.arrival_ts < first_copy.arrival_ts) first_copy = rec;
        end
      end
    end
    if (first_copy != null) train_seen = first_copy.arrival_ts;
    foreach (env.sb.replay_log[k]) begin
      replay_t record = env.sb.replay_log[k];
      if (record.dir == 0 && env.sb.replay_log_at[k] > train_seen && record.replay_class != REPLAY_GOBACK) wrong++;
    end
    $display("%s: flush at %0d, go-back at the far end at %0d, dir 0 aligned again at %0d, ACK of %0d at %0d, train of %0d copies from %0d; %0d records after it not go-back",
             name, flush_cycle, goback_seen, aligned_again, lost % SeqMod, ack_seen, train, train_seen, wrong);

    // Check that the stimulus made the case
    if (first_copy == null || first_copy.abs_seq != lost) fail("no go-back train from L passed the monitor");
    if (ack_seen < 0 || ack_seen >= train_seen) fail("the far end's ACK of L did not reach the monitor before the train");
    if (env.sb.transmissions[0][lost].size() < 3) fail("L was not sent three times");

    // Check the outcome
    if (wrong != 0) fail($sformatf("%0d replay records of the train are not go-back", wrong));
  endtask

endclass

// Soak seed 104, after the fixes above: a flush hides the far end's selective NAK for L, because
// direction 1, which carries it, is unaligned when it passes. The far end loses L+3 as well and
// falls back to go-back at once. The selective copy of L then reaches the monitor after the
// go-back NAK and is followed by new flits, so it looks like the start of the train. It answers
// the record, but it must not count as one of its own replays, or the next new flit would close
// the record and the train that follows would pair with a timeout.
class blm_test_soak_selective_copy extends blm_test_review_base;

  localparam int QuietOs = 100_000;

  int lost;
  longint flush_cycle;
  longint nak_flit_start;

  function new(virtual blm_tb_if vif);
    super.new("soak_selective_copy", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);

    // Direction 1 acquires again only when the test asks for an ordered set, direction 0 soon
    cfg.os_interval[0] = 8;
    cfg.os_interval[1] = QuietOs;
    cfg.new_flits = 600;
    max_cycles = 60_000;
  endfunction

  virtual task body();
    bit slverr;
    blm_partner rx = env.partners[1];

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;

    // The far end alone misses L and L+3
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_TWO, lost);
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_TWO, lost + 3);
    $display("[%0d] %s: dir 0 flits %0d and %0d are lost behind the retimer", env.now, name, lost % SeqMod,
             (lost + 3) % SeqMod);

    // Flush while the flit that carries the selective NAK is on the wire
    while (rx.rx_state != RX_HOLD) @(stepped);
    while (rx.nak_pending) @(stepped);
    nak_flit_start = env.now;
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr) fail("the flush write completes with pslverr");
    flush_cycle = env.now;
    $display("[%0d] %s: monitor flushed while the selective NAK's flit is on the wire", env.now, name);

    // Let direction 1 acquire at its next flit boundary, before the far end's go-back NAK
    cfg.os_interval[1] = 0;
    while (env.drivers[1].flits_since_os != 0) @(stepped);
    cfg.os_interval[1] = QuietOs;

    // Once the train is out, count again from zero, because the flush discarded flits that the
    // model had counted
    while (rx.rx_state != RX_GOBACK) @(stepped);
    while (env.partners[0].replay_queue.size() == 0) @(stepped);
    while (env.partners[0].replay_queue.size() != 0 || env.drivers[0].current != null && env.drivers[0].current.hdr.replay) @(stepped);
    wait_cycles(200);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    blm_flit_rec nak;
    blm_flit_rec selective_copy;
    blm_flit_rec train_first;
    int wrong = 0;

    // Find the go-back NAK the monitor saw, the selective copy of L and the first copy of the train
    foreach (env.sb.good_arrivals[1][k]) begin
      blm_flit_rec rec = env.sb.good_arrivals[1][k];
      if (nak == null && rec.arrival_ts > flush_cycle && rec.hdr.nak == NAK_GOBACK) nak = rec;
    end
    foreach (env.sb.transmissions[0][lost][k]) begin
      blm_flit_rec rec = env.sb.transmissions[0][lost][k];
      if (rec.cause == CAUSE_SELECTIVE && rec.arrived && rec.tap_good) selective_copy = rec;
      if (rec.cause == CAUSE_GOBACK && rec.arrived && rec.tap_good && train_first == null) train_first = rec;
    end
    foreach (env.sb.replay_log[k]) begin
      replay_t record = env.sb.replay_log[k];
      if (record.dir == 0 && train_first != null && env.sb.replay_log_at[k] > train_first.arrival_ts
          && record.replay_class != REPLAY_GOBACK) begin
        wrong++;
      end
    end
    $display("%s: flush at %0d, go-back NAK at %0d, selective copy of %0d at %0d, train from %0d; %0d records of the train not go-back",
             name, flush_cycle, nak == null ? -1 : nak.arrival_ts, lost % SeqMod,
             selective_copy == null ? -1 : selective_copy.arrival_ts, train_first == null ? -1 : train_first.arrival_ts, wrong);

    // Check that the stimulus made the case
    if (nak == null || seq_dist(nak.hdr.ack, -1) != lost % SeqMod) fail("the monitor saw no go-back NAK for L after the flush");
    if (selective_copy == null || nak == null || selective_copy.arrival_ts < nak.arrival_ts) begin
      fail("the selective copy of L did not reach the monitor after the go-back NAK");
    end
    if (train_first == null) fail("no go-back train from L reached the monitor");
    if (env.sb.nak_seq_at[1].exists(nak_flit_start) || env.model.stat(0, "match_selective") != 0) begin
      fail("the monitor paired a replay with the selective NAK, which the flush should have hidden");
    end

    // Check the outcome
    if (wrong != 0) fail($sformatf("%0d replay records of the train are not go-back", wrong));
  endtask

endclass

// Soak seed 106, after the first fix: a go-back NAK for L reaches the monitor after a flush, and
// direction 0 acquires again only while the go-back train passes, so the first flits of the
// direction after the flush are replays. None of them has a flit of its direction before it, so
// none shows that the train has begun, and the end of the train is unknown until the first new
// flit after it. The record must still close once the far end acknowledges that flit, so that a
// later go-back NAK for M opens a record of its own and its train pairs with M. Sequence numbers
// from 512 on make a replay compare as not ahead of a cleared sequence 0.
class blm_test_soak_flush_train extends blm_test_review_base;

  localparam int QuietOs = 100_000;

  int lost;
  int second;
  longint flush_cycle;
  longint acquired_at;

  function new(virtual blm_tb_if vif);
    super.new("soak_flush_train", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
    cfg.start_seq[0] = 500;
    cfg.os_interval[0] = QuietOs;
    cfg.os_interval[1] = 8;
    cfg.new_flits = 900;
    max_cycles = 80_000;
  endfunction

  virtual task body();
    bit slverr;
    blm_partner rx = env.partners[1];

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;

    // The far end alone misses L and L+3, and goes back at once. The flush comes first, so that
    // direction 1 has acquired again when the go-back NAK passes.
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_TWO, lost);
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_TWO, lost + 3);
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr) fail("the flush write completes with pslverr");
    flush_cycle = env.now;
    $display("[%0d] %s: dir 0 flits %0d and %0d lost behind the retimer, monitor flushed", env.now, name,
             lost % SeqMod, (lost + 3) % SeqMod);

    // Let direction 0 acquire once its go-back train is on the wire
    while (!(env.drivers[0].current != null && env.drivers[0].current.cause == CAUSE_GOBACK)) @(stepped);
    cfg.os_interval[0] = 0;
    while (env.drivers[0].flits_since_os != 0) @(stepped);
    cfg.os_interval[0] = QuietOs;
    acquired_at = env.now;
    $display("[%0d] %s: dir 0 acquires during the go-back train", env.now, name);

    // Once the train is out, count again from zero, because the flush discarded flits that the
    // model had counted
    while (env.partners[0].replay_queue.size() != 0 || env.drivers[0].current != null && env.drivers[0].current.hdr.replay) @(stepped);
    wait_cycles(200);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;

    // A second go-back NAK, for M, long after the far end has acknowledged the first train
    wait_cycles(2000);
    second = env.partners[0].tx_next_abs + 4;
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_TWO, second);
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_TWO, second + 3);
    $display("[%0d] %s: dir 0 flits %0d and %0d lost behind the retimer", env.now, name, second % SeqMod,
             (second + 3) % SeqMod);
    finish_traffic();
  endtask

  // Whether the model took a go-back NAK for abs_seq, carried by direction 1, after the flush
  function bit goback_taken(int abs_seq);
    foreach (env.sb.nak_segment_at[1][ts]) begin
      if (ts > flush_cycle && env.sb.nak_kind_at[1].exists(ts) && env.sb.nak_kind_at[1][ts] == NAK_GOBACK
          && env.sb.nak_seq_at[1][ts] == abs_seq % SeqMod) begin
        return 1;
      end
    end
    return 0;
  endfunction

  virtual task check();
    blm_flit_rec first_seen;
    int train = 0;
    int wrong = 0;

    // Find the first good flit of direction 0 after the flush, and the second train's records
    foreach (env.sb.good_arrivals[0][k]) begin
      if (first_seen == null && env.sb.good_arrivals[0][k].arrival_ts > acquired_at) first_seen = env.sb.good_arrivals[0][k];
    end
    foreach (env.sb.replay_log[k]) begin
      replay_t record = env.sb.replay_log[k];
      if (record.dir == 0 && seq_dist(record.seq, second % SeqMod) < 40) begin
        train++;
        if (record.replay_class == REPLAY_TIMEOUT || record.nak_seq != second % SeqMod) wrong++;
      end
    end
    $display("%s: first flit after dir 0 acquires %0d%s, second train %0d records, %0d not paired with a NAK for %0d",
             name, first_seen == null ? -1 : first_seen.hdr.seq, first_seen != null && first_seen.hdr.replay ? " (a replay)" : "",
             train, wrong, second % SeqMod);

    // Check that the stimulus made the case
    if (first_seen == null || !first_seen.hdr.replay || first_seen.hdr.seq < 512) begin
      fail("the first flit after direction 0 acquired was not a replay from sequence 512 on");
    end
    if (train == 0) fail("no replay of the second go-back train reached the monitor");
    if (!goback_taken(lost)) fail("the monitor did not take the go-back NAK for L after the flush");
    if (!goback_taken(second)) fail("the monitor did not take the go-back NAK for M");

    // Check the outcome
    if (wrong != 0) fail($sformatf("%0d records of the second train do not pair with its own NAK", wrong));
  endtask

endclass

// Soak seeds 102 and 107: S and S+21 are lost on the monitor tap alone while direction 0 sends S+1
// to S+30 and stops. The far end's ACK of S+30 makes P pass the whole run at once, and E then needs
// about 80 cycles to release S+1 to S+20. A timer replay of S+21 reaches its verdict in that time.
// S+21 is owed a lost gap, so the copy is a late replay and S+21 is never delivered, however far
// the release has got.
class blm_test_soak_owed_copy extends blm_test_model_base;

  localparam int HeldRun = 30;
  localparam int Owed = 21;

  // Cycles from the first beat of the ACK's flit to the replay's release
  localparam int ReplayDelay = 30;

  int lost;
  bit armed;
  blm_flit_rec carrier;
  longint replay_at = -1;

  function new(virtual blm_tb_if vif);
    super.new("soak_owed_copy", vif);
  endfunction

  // Send the replay of S+21 a fixed time after the flit whose ACK covers the run
  virtual function void on_cycle();
    blm_flit_rec rec;
    super.on_cycle();
    if (armed && carrier == null) begin
      rec = env.drivers[1].current;
      if (rec != null && rec.first_beat_ts == env.now && !rec.forged_ack
          && !seq_behind(rec.hdr.ack, (lost + HeldRun) % SeqMod)) begin
        carrier = rec;
        replay_at = env.now + ReplayDelay;
      end
    end
    if (env.now == replay_at) begin
      queue_replays(0, lost + Owed, lost + Owed);
      env.drivers[0].paused = 0;
    end
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    watch_abs = '{lost, lost + Owed - 1, lost + Owed};
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost + Owed);

    // Stop direction 1 before S is sent, and direction 0 after S+30, until the far end has taken
    // S+30, so that the first ACK of S that the monitor sees covers the whole run
    pause_direction(1);
    while (!is_sending(0, lost + HeldRun, 0)) @(stepped);
    pause_direction(0);
    while (env.partners[1].rx_expected_abs <= lost + HeldRun) @(stepped);
    armed = 1;
    env.drivers[1].paused = 0;
    $display("[%0d] %s: %0d and %0d bad at the tap, far end has taken up to %0d", env.now, name, lost % SeqMod,
             (lost + Owed) % SeqMod, (lost + HeldRun) % SeqMod);
    while (replay_at < 0 || env.now <= replay_at) @(stepped);
    finish_traffic();
  endtask

  virtual task check();
    longint copy_at = arrival(lost + Owed, 1);
    longint ack_at = carrier != null ? carrier.arrival_ts : -1;
    longint before_at = flit_at.exists(lost + Owed - 1) ? flit_at[lost + Owed - 1] : -1;

    $display("%s: ACK of %0d at %0d, copy of %0d at %0d, %0d shown at %0d; %0d delivered at %s; lost positions %0d; late replays %0d, events %0d (model %0d)",
             name, (lost + HeldRun) % SeqMod, ack_at, (lost + Owed) % SeqMod, copy_at, (lost + Owed - 1) % SeqMod,
             before_at, (lost + Owed) % SeqMod, flit_text(lost + Owed), env.sb.gap_seqs[0][GAP_LOST],
             env.model.stat(0, "rebuild_late_replay"), event_count(EV_LATE_REPLAY),
             env.model.stat(0, "rebuild_late_replay"));

    // Check that the copy came after the ACK, and was decided before E reached it
    if (ack_at < 0 || copy_at < 0) begin
      fail("the ACK of the run or the copy of S+21 was not seen");
    end else if (copy_at <= ack_at) begin
      fail("the copy of S+21 arrived before the ACK that covers it");
    end else if (before_at < 0 || before_at < copy_at + 24) begin
      fail("E reached S+21 before the copy was decided, so the case does not depend on the release");
    end

    // Check the outcome against the model
    if (delivered(lost + Owed)) fail($sformatf("flit %0d was delivered from its late copy", (lost + Owed) % SeqMod));
    if (env.model.stat(0, "rebuild_late_replay") != 1) fail("the model does not count one late replay");
    if (event_count(EV_LATE_REPLAY) != 1) fail($sformatf("%0d late replays reported, expected 1", event_count(EV_LATE_REPLAY)));
    if (env.sb.gap_seqs[0][GAP_LOST] != 2) fail($sformatf("expected 2 lost positions, saw %0d", env.sb.gap_seqs[0][GAP_LOST]));
  endtask

endclass

// Soak seeds 103 and 108: S is lost before both the monitor and the far end, and direction 0 stops
// after S+36 until the selective NAK is in. The far receiver's hold overflows at S+33 and it goes
// back to S. The selective replay is lost before both as well, and the monitor alone misses the
// go-back copy of S, so it keeps P at S with S+1 to S+36 held and drops the first copies beyond
// them. The far ends are 450 cycles away, so the go-back copies beyond S+36 arrive before the far
// end's ACK of S, with the go-back NAK pending. They are replays, which the transmitter sends no
// more, so they must not be dropped: the first of them declares S an overflow gap and every flit
// the far end accepts after S is delivered.
class blm_test_soak_goback_replay extends blm_test_review_base;

  localparam int Window = 37;
  localparam int FarDelay = 450;

  int lost;

  function new(virtual blm_tb_if vif);
    super.new("soak_goback_replay", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
    cfg.far_delay[0] = FarDelay;
    cfg.far_delay[1] = FarDelay;
    cfg.new_flits = 400;
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost, 1);
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost, 2);
    $display("[%0d] %s: dir 0 flit %0d and its next copy lost before both, the third on the tap", env.now, name,
             lost % SeqMod);
    hold32(0, lost, 0, Window - 1);
    finish_traffic();
  endtask

  virtual task check();
    int beyond = 0;

    // Count the go-back copies beyond S+36 that passed the monitor
    foreach (env.sb.transmissions[0][abs_seq]) begin
      if (abs_seq < lost + Window) continue;
      foreach (env.sb.transmissions[0][abs_seq][k]) begin
        blm_flit_rec rec = env.sb.transmissions[0][abs_seq][k];
        if (rec.cause == CAUSE_GOBACK && rec.arrived && rec.tap_good) beyond++;
      end
    end
    $display("%s: %0d go-back copies beyond %0d; overflow %0d, lost %0d positions; window drops %0d (model)",
             name, beyond, (lost + Window - 1) % SeqMod, env.sb.gap_seqs[0][GAP_OVERFLOW],
             env.sb.gap_seqs[0][GAP_LOST], env.model.stat(0, "rebuild_window_drop"));

    // Check that the stimulus made the case
    if (env.partners[1].naks_sent[NAK_GOBACK] == 0) fail("the far receiver did not go back");
    if (env.sb.transmissions[0][lost].size() < 3) fail("S was not sent three times");
    if (beyond == 0) fail("no go-back copy beyond the window passed the monitor");
    if (env.model.stat(0, "rebuild_window_drop") == 0) fail("no first copy beyond the window was dropped");

    // Check the outcome. A go-back copy dropped beyond the window would later be declared lost.
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] != 1) fail($sformatf("expected S as the one overflow position, saw %0d", env.sb.gap_seqs[0][GAP_OVERFLOW]));
    if (env.sb.gap_seqs[0][GAP_LOST] != 0) fail($sformatf("expected no lost gap, saw %0d positions", env.sb.gap_seqs[0][GAP_LOST]));
    if (env.sb.delivered[0] + 1 != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits and one gap, the far end accepted %0d", env.sb.delivered[0],
                     env.partners[1].accepted_count));
    end
  endtask

endclass

// Soak seed 101: the far end NAKs L, and its selective copy of L is bad at the monitor but good at
// the far end, which takes it and the flits it holds. The ACK that covers L comes late, and first
// copies of L+37 and beyond pass the monitor before it. The pending NAK alone would drop them as
// window drops, as if the far receiver had gone back, and the ACK would then declare them lost.
// The bad copy after the NAK ends that inference, so they are stored behind an overflow gap at L.
class blm_test_soak_nak_answered extends blm_test_review_base;

  localparam int Hold = 20;
  localparam int Beyond = 40;

  int lost;
  bit far_went_back;

  function new(virtual blm_tb_if vif);
    super.new("soak_nak_answered", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
    cfg.new_flits = 300;
    max_cycles = 60_000;
  endfunction

  virtual function void on_cycle();
    super.on_cycle();
    if (env.partners[1].rx_state == RX_GOBACK) far_went_back = 1;
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;

    // Lose L at both ends, then its selective copy at the monitor alone
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost, 1);
    hold32(0, lost, 0, Hold);
    $display("[%0d] %s: selective copy of %0d sent, bad at the monitor only", env.now, name, lost % SeqMod);

    // Hold back the ACKs until first copies beyond the window have passed the monitor
    pause_direction(1);
    while (env.partners[0].tx_next_abs < lost + Beyond + 1) @(stepped);
    wait_cycles(150);
    $display("[%0d] %s: dir 0 sent up to %0d, ACKs resume", env.now, name, (lost + Beyond) % SeqMod);
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    blm_flit_rec copy;
    blm_flit_rec beyond;
    longint ack_at = -1;

    // Find the selective copy of L, the first copy beyond the window and the ACK that covers L
    foreach (env.sb.transmissions[0][lost][k]) begin
      blm_flit_rec rec = env.sb.transmissions[0][lost][k];
      if (rec.cause == CAUSE_SELECTIVE && copy == null) copy = rec;
    end
    foreach (env.sb.good_arrivals[0][k]) begin
      blm_flit_rec rec = env.sb.good_arrivals[0][k];
      if (beyond == null && rec.abs_seq >= lost + HoldWindow && !rec.hdr.replay) beyond = rec;
    end
    foreach (env.sb.good_arrivals[1][k]) begin
      blm_flit_rec rec = env.sb.good_arrivals[1][k];
      if (ack_at < 0 && copy != null && rec.arrival_ts > copy.arrival_ts && !seq_behind(rec.hdr.ack, lost % SeqMod)) begin
        ack_at = rec.arrival_ts;
      end
    end
    $display("%s: copy of %0d at %0d, first flit beyond the window at %0d, ACK of %0d at %0d", name, lost % SeqMod,
             copy == null ? -1 : copy.arrival_ts, beyond == null ? -1 : beyond.arrival_ts, lost % SeqMod, ack_at);

    // Check that the stimulus made the case
    if (copy == null || !copy.arrived || copy.tap_good || !copy.far_good) begin
      fail("the selective copy of L was not bad at the monitor and good at the far end");
    end
    if (far_went_back) fail("the far receiver went back");
    if (beyond == null || ack_at < 0 || beyond.arrival_ts > ack_at) begin
      fail("no first copy beyond the window passed the monitor before the ACK of L");
    end

    // Check the outcome
    if (env.model.stat(0, "rebuild_window_drop") != 0) fail("a first copy beyond the window was dropped");
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] != 1) fail($sformatf("expected L as the one overflow position, saw %0d", env.sb.gap_seqs[0][GAP_OVERFLOW]));
    if (env.sb.gap_seqs[0][GAP_LOST] != 0) fail($sformatf("expected no lost gap, saw %0d positions", env.sb.gap_seqs[0][GAP_LOST]));
  endtask

endclass

// Soak seed 107: an overflow gap at L, and then, a whole turn of the sequence space later, a lost
// gap at L+1024. The flit L is lost on the monitor tap alone while direction 1 is paused, so first
// copies beyond the window pass it before the far end's ACK does. L+1024 is lost on the tap alone
// with the ACKs flowing, so its ACK passes it and the gap must be lost, whatever reason the same
// position took a turn before.
class blm_test_soak_overflow_turn extends blm_test_review_base;

  localparam int Beyond = 40;
  localparam int StallCycles = 1000;

  int lost;
  int again;

  function new(virtual blm_tb_if vif);
    super.new("soak_overflow_turn", vif);
  endfunction

  // Give the far end of direction 0 a posted pool that covers every flit up to L+Beyond, because
  // its credit updates travel on direction 1, which the test pauses. With the common pool the
  // transmitter can run dry first and wait for ever.
  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
    cfg.new_flits = 1300;
    cfg.initial_credit[CLASS_POSTED] = 16384;
  endfunction

  virtual task body();
    int sent;
    longint sent_at;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);
    lost += 4;
    again = lost + SeqMod;
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TAP, ERR_TWO, again);

    // Hold back the ACKs of L until first copies beyond the window have passed the monitor
    pause_direction(1);
    sent = env.partners[0].tx_next_abs;
    sent_at = env.cycle;
    while (env.partners[0].tx_next_abs < lost + Beyond + 1) begin
      @(stepped);
      if (env.partners[0].tx_next_abs != sent) begin
        sent = env.partners[0].tx_next_abs;
        sent_at = env.cycle;
      end else if (env.cycle - sent_at > StallCycles) begin
        fail($sformatf("dir 0 sent no new flit for %0d cycles at %0d while dir 1 was paused (posted room %0d, non-posted room %0d)",
                       StallCycles, sent % SeqMod, env.partners[0].txn.room(CLASS_POSTED),
                       env.partners[0].txn.room(CLASS_NONPOSTED)));
        break;
      end
    end
    wait_cycles(150);
    $display("[%0d] %s: dir 0 sent up to %0d with %0d bad at the tap, ACKs resume", env.now, name,
             (lost + Beyond) % SeqMod, lost % SeqMod);
    env.drivers[1].paused = 0;

    // Run a turn of the sequence space to the second loss at the same position
    while (env.partners[0].tx_next_abs <= again) @(stepped);
    $display("[%0d] %s: dir 0 sent %0d again, bad at the tap", env.now, name, again % SeqMod);
    finish_traffic();
  endtask

  function bit copy_lost_at_tap(int abs_seq);
    if (!env.sb.transmissions[0].exists(abs_seq)) return 0;
    foreach (env.sb.transmissions[0][abs_seq][k]) begin
      blm_flit_rec rec = env.sb.transmissions[0][abs_seq][k];
      if (rec.arrived && !rec.tap_good && rec.far_good) return 1;
    end
    return 0;
  endfunction

  function longint marker(event_code_e code, int abs_seq);
    string key = $sformatf("%0s/%0d/%0d", code.name(), 0, abs_seq % SeqMod);
    return env.sb.gap_markers.exists(key) ? env.sb.gap_markers[key] : 0;
  endfunction

  virtual task check();
    $display("%s: %0d overflow at %0d, %0d lost at %0d a turn later; overflow %0d, lost %0d positions",
             name, marker(EV_GAP_OVERFLOW, lost), lost % SeqMod, marker(EV_GAP_LOST, again), again % SeqMod,
             env.sb.gap_seqs[0][GAP_OVERFLOW], env.sb.gap_seqs[0][GAP_LOST]);

    // Check that the stimulus made the case
    if (!copy_lost_at_tap(lost) || !copy_lost_at_tap(again)) fail("L and L+1024 were not lost on the tap alone");
    if (env.partners[1].naks_sent[NAK_SELECTIVE] + env.partners[1].naks_sent[NAK_GOBACK] != 0) begin
      fail("the far receiver sent a NAK");
    end

    // Check the outcome
    if (marker(EV_GAP_OVERFLOW, lost) != 1) fail($sformatf("no overflow gap of one position at %0d", lost % SeqMod));
    if (marker(EV_GAP_LOST, again) != 1) fail($sformatf("no lost gap of one position at %0d", again % SeqMod));
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] != 1) fail($sformatf("expected 1 overflow position, saw %0d", env.sb.gap_seqs[0][GAP_OVERFLOW]));
    if (env.sb.gap_seqs[0][GAP_LOST] != 1) fail($sformatf("expected 1 lost position, saw %0d", env.sb.gap_seqs[0][GAP_LOST]));
  endtask

endclass

function automatic blm_test_base make_soak_test(string name, virtual blm_tb_if vif);
  case (name)
    "soak_goback_end": begin
      blm_test_soak_goback_end test = new(vif);
      return test;
    end
    "soak_nak_answered": begin
      blm_test_soak_nak_answered test = new(vif);
      return test;
    end
    "soak_selective_copy": begin
      blm_test_soak_selective_copy test = new(vif);
      return test;
    end
    "soak_flush_train": begin
      blm_test_soak_flush_train test = new(vif);
      return test;
    end
    "soak_owed_copy": begin
      blm_test_soak_owed_copy test = new(vif);
      return test;
    end
    "soak_goback_replay": begin
      blm_test_soak_goback_replay test = new(vif);
      return test;
    end
    "soak_overflow_turn": begin
      blm_test_soak_overflow_turn test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
