// Configuration and register tests

// Register reads shared by the tests below
class blm_config_reads;

  // Take a snapshot and read one counter of one direction
  static task counter(blm_test_directed_base test, int d, logic [11:0] offset, output longint value);
    logic [31:0] data;
    bit slverr;
    test.expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));
    test.read_reg(RegStatsDir + RegStatsStride * d + offset, data, slverr);
    if (slverr !== 1'b0) test.fail($sformatf("counter at 0x%03h of dir %0d completes with pslverr", offset, d));
    value = data;
  endtask

  static task register(blm_test_directed_base test, logic [11:0] offset, output logic [31:0] value);
    bit slverr;
    test.read_reg(offset, value, slverr);
    if (slverr !== 1'b0) test.fail($sformatf("read of 0x%03h completes with pslverr", offset));
  endtask

endclass

// Replay mismatches with CHECK_CTRL.SEQ_EN clear, then set. The matcher counts both, but only the
// second one is reported and sets IRQ_STATUS.SEQUENCE.
class blm_test_seq_en_off extends blm_test_match_base;

  localparam logic [11:0] MatchMismatch = 12'h094;
  localparam int IrqSequence = 10;

  int changed[2];
  longint mismatches[2];
  longint events[2];
  logic [31:0] irq_status[2];

  function new(virtual blm_tb_if vif);
    super.new("seq_en_off", vif);
  endfunction

  // Flip one payload byte of the replay and seal it, so the copy stays good with other content
  function blm_ref_code_pkg::flit_t content_mask();
    blm_ref_code_pkg::flit_t mask = '0;
    mask[8*(PayloadFirst+40)+:8] = 8'hC3;
    return env.code.seal(mask);
  endfunction

  // Lose a flit before the far receiver only and change its selective replay at the tap
  task mismatch_round(int round);
    int next;
    run_until_sent(150 + 200 * round, next);
    changed[round] = next + 4;
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_THREE, changed[round]);
    env.channels[0].force_mask(SEG_TAP, content_mask(), changed[round], 1);
    while (arrival(changed[round], 1) < 0) @(stepped);
    wait_cycles(400);
    blm_config_reads::counter(this, 0, MatchMismatch, mismatches[round]);
    blm_config_reads::register(this, RegIrqStatus, irq_status[round]);
    events[round] = event_count(EV_REPLAY_MISMATCH);
    $display("[%0d] %s: round %0d, replay of %0d changed at the tap: MATCH_MISMATCH %0d, EV_REPLAY_MISMATCH %0d, IRQ_STATUS %03h",
             env.now, name, round, changed[round] % SeqMod, mismatches[round], events[round], irq_status[round]);
  endtask

  virtual task body();
    start_steps();
    expect_write(RegCheckCtrl, (1 << CheckCreditEn) | (1 << CheckTagEn));
    $display("[%0d] %s: CHECK_CTRL.SEQ_EN cleared", env.now, name);
    env.traffic_on = 1;
    mismatch_round(0);
    expect_write(RegCheckCtrl, (1 << CheckCreditEn) | (1 << CheckTagEn) | (1 << CheckSeqEn));
    $display("[%0d] %s: CHECK_CTRL.SEQ_EN set", env.now, name);
    mismatch_round(1);
    finish_traffic();
  endtask

  virtual task check();
    if (env.channels[0].forged_count != 2) fail($sformatf("%0d replays changed at the tap, expected 2", env.channels[0].forged_count));
    for (int round = 0; round < 2; round++) begin
      if (copies_of(0, changed[round]) != 2) fail($sformatf("flit %0d was sent %0d times, expected twice", changed[round] % SeqMod,
                                                            copies_of(0, changed[round])));
    end

    // The matcher counts whatever SEQ_EN holds
    if (mismatches[0] != 1) fail($sformatf("MATCH_MISMATCH reads %0d after the first mismatch, expected 1", mismatches[0]));
    if (mismatches[1] != 2) fail($sformatf("MATCH_MISMATCH reads %0d after the second mismatch, expected 2", mismatches[1]));

    // Only the mismatch with SEQ_EN set is reported and raises the interrupt cause
    if (events[0] != 0) fail($sformatf("%0d EV_REPLAY_MISMATCH with SEQ_EN clear, expected none", events[0]));
    if (irq_status[0][IrqSequence] !== 1'b0) fail($sformatf("IRQ_STATUS reads %03h with SEQ_EN clear, SEQUENCE must stay clear", irq_status[0]));
    if (events[1] != 1) fail($sformatf("%0d EV_REPLAY_MISMATCH after SEQ_EN was set, expected 1", events[1]));
    if (irq_status[1][IrqSequence] !== 1'b1) fail($sformatf("IRQ_STATUS reads %03h after a mismatch with SEQ_EN set, SEQUENCE must be set", irq_status[1]));
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// Tag and credit violations with CHECK_CTRL.TAG_EN and CREDIT_EN clear, then set. Disabled checks
// report and count nothing and set no PROTOCOL interrupt. After a flush with the bits set again,
// the same violations are reported.
class blm_test_check_en_off extends blm_test_txn_base;

  localparam logic [11:0] CheckCreditOverflow = 12'h0B0;
  localparam int CheckCounters = 4;
  localparam int IrqProtocol = 11;

  string counter_names[CheckCounters] = '{"CHECK_CREDIT_OVERFLOW", "CHECK_TAG_REUSE", "CHECK_UNEXPECTED", "CHECK_LENGTH_ERROR"};
  event_code_e codes[CheckCounters] = '{EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR};
  longint off_counts[NumDir][CheckCounters];
  longint off_events[CheckCounters];
  logic [31:0] irq_off;
  logic [31:0] irq_on;
  int breaks_off[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("check_en_off", vif);
  endfunction

  // The flush between the two settings is a cause of doubt
  virtual function void configure();
    super.configure();
    certain = 0;
    cfg.new_flits = 2100;
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_POSTED] = 80;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
    cfg.credit_step = 8;
  endfunction

  function int seen_code(event_code_e code);
    int found = 0;
    for (int d = 0; d < NumDir; d++) found += presented(code, d);
    return found;
  endfunction

  // Pause both directions until every item is applied, then write CHECK_CTRL
  task write_check_ctrl(logic [31:0] value);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(600);
    expect_write(RegCheckCtrl, value);
    $display("[%0d] %s: CHECK_CTRL set to %0h with the link paused", env.now, name, value);
  endtask

  // Break the tag and credit rules in both directions. After the flush a count has only a lower
  // base, which trails the true count by up to the pool, so the second overdraft is far larger.
  task break_rules(int count);
    for (int d = 0; d < NumDir; d++) begin
      engine(d).break_rule(BREAK_TAG_REUSE);
      engine(d).break_rule(BREAK_UNEXPECTED);
      engine(d).break_rule(BREAK_SHORT);
      engine(d).overdraw(CLASS_POSTED, count == 1 ? 200 : 1000);
    end
    $display("[%0d] %s: both partners reuse a tag, send an unexpected and a short completion and overdraw posted credits (%0d)",
             env.now, name, count);
  endtask

  virtual task traffic();
    // Keep the doubt after the flush to eight periods of 1,024 cycles
    set_cpl_tick(1024);
    write_check_ctrl(1 << CheckSeqEn);
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    wait_sent(0, 200);
    break_rules(1);
    wait_sent(0, 500);

    // Read the counters and the interrupt cause with the checks off
    write_check_ctrl(1 << CheckSeqEn);
    for (int d = 0; d < NumDir; d++) begin
      for (int k = 0; k < CheckCounters; k++) begin
        blm_config_reads::counter(this, d, CheckCreditOverflow + 12'(4 * k), off_counts[d][k]);
      end
      breaks_off[d] = engine(d).breaks_made[BREAK_TAG_REUSE] + engine(d).breaks_made[BREAK_UNEXPECTED]
          + engine(d).breaks_made[BREAK_SHORT] + engine(d).breaks_made[BREAK_CREDIT];
    end
    foreach (codes[k]) off_events[k] = seen_code(codes[k]);
    blm_config_reads::register(this, RegIrqStatus, irq_off);
    $display("[%0d] %s: with the checks off, %0d and %0d rules broken, IRQ_STATUS %03h", env.now, name, breaks_off[0],
             breaks_off[1], irq_off);

    // Flush before the bits are set again, because the transaction model holds one setting per
    // epoch between flushes
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    $display("[%0d] %s: flushed with the link paused", env.now, name);

    // Set the bits again and break the rules once more
    write_check_ctrl((1 << CheckSeqEn) | (1 << CheckTagEn) | (1 << CheckCreditEn));
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    wait_sent(0, 1600);
    break_rules(2);
    wait_sent(0, 1900);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(600);
    blm_config_reads::register(this, RegIrqStatus, irq_on);
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      if (breaks_off[d] == 0) fail($sformatf("dir %0d broke no rule while the checks were off", d));
      for (int k = 0; k < CheckCounters; k++) begin
        if (off_counts[d][k] != 0) fail($sformatf("dir %0d %s reads %0d with the check disabled", d, counter_names[k], off_counts[d][k]));
      end
    end
    foreach (codes[k]) begin
      $display("%s: %s presented %0d times with the checks off, %0d in all", name, codes[k].name(), off_events[k], seen_code(codes[k]));
      if (off_events[k] != 0) fail($sformatf("%0d %s presented with the check disabled", off_events[k], codes[k].name()));
    end
    if (irq_off[IrqProtocol] !== 1'b0) fail($sformatf("IRQ_STATUS reads %03h with the checks off, PROTOCOL must stay clear", irq_off));

    // Once enabled, the same kinds of violation are reported again
    if (seen_code(EV_TAG_REUSE) + seen_code(EV_UNEXPECTED_COMPLETION) + seen_code(EV_LENGTH_ERROR) == 0) begin
      fail("no tag check reported anything after TAG_EN was set");
    end
    if (seen_code(EV_CREDIT_OVERFLOW) == 0) fail("no credit overflow reported after CREDIT_EN was set");
    if (irq_on[IrqProtocol] !== 1'b1) fail($sformatf("IRQ_STATUS reads %03h after the checks reported, PROTOCOL must be set", irq_on));
  endtask

endclass

// RESEED_CFG below its reset value. Two outages of direction 0 with CTRL.ENABLE clear, one shorter
// and one longer than the configured data beats. Only the longer one loses the sequence state and
// ends in a realign gap, although both are far below the reset value of 2,048.
class blm_test_reseed_cfg extends blm_test_model_base;

  localparam int ReseedBeats = 512;
  localparam int ShortFlits = 30;
  localparam int LongFlits = 100;

  longint realign_events[2];
  longint realign_positions[2];
  int outage_beats[2];

  function new(virtual blm_tb_if vif);
    super.new("reseed_cfg", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1000;
    max_cycles = 250_000;
  endfunction

  // Let the replays of an outage settle
  task settle();
    wait_cycles(4000);
    while (env.partners[0].rx_state != RX_NORMAL || env.partners[1].rx_state != RX_NORMAL) @(stepped);
  endtask

  // Clear CTRL.ENABLE while direction 0 sends `flits` flits at x4, which are data beats of an outage
  task outage(int index, int flits);
    longint flits_before;
    longint events_before = event_count(EV_GAP_REALIGN);
    longint positions_before = env.sb.gap_seqs[0][GAP_REALIGN];

    while (!env.model.confirmed[0] || !env.model.confirmed[1]) @(stepped);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    expect_write(RegCtrl, 32'h0);
    flits_before = env.drivers[0].flits;
    env.drivers[0].paused = 0;
    while (env.drivers[0].flits < flits_before + flits) @(stepped);
    pause_direction(0);
    outage_beats[index] = flits * 32 / (1 << env.drivers[0].width);

    // Let direction 1 send ordered sets, so that it acquires at its first data beat
    env.drivers[1].os_while_paused = 4;
    while (env.drivers[1].os_while_paused > 0) @(stepped);
    wait_cycles(100);
    expect_write(RegCtrl, 32'h1 << CtrlEnable);
    $display("[%0d] %s: CTRL.ENABLE set again after %0d flits of dir 0 (%0d data beats, RESEED_CFG %0d)", env.now, name,
             env.drivers[0].flits - flits_before, outage_beats[index], ReseedBeats);
    env.drivers[0].sod_next = 1;
    env.drivers[1].sod_next = 0;
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    settle();
    realign_events[index] = event_count(EV_GAP_REALIGN) - events_before;
    realign_positions[index] = env.sb.gap_seqs[0][GAP_REALIGN] - positions_before;
    $display("[%0d] %s: outage %0d gave %0d EV_GAP_REALIGN, %0d realign markers of dir 0", env.now, name, index,
             realign_events[index], realign_positions[index]);
  endtask

  virtual task body();
    int next;
    start_steps();
    expect_write(RegReseedCfg, ReseedBeats);
    cfg.reseed_cycles = ReseedBeats;
    env.traffic_on = 1;
    run_until_sent(200, next);
    outage(0, ShortFlits);
    run_until_sent(500, next);
    outage(1, LongFlits);
    finish_traffic();
  endtask

  virtual task check();
    logic [31:0] value;
    bit slverr;
    print_events();
    if (outage_beats[0] >= ReseedBeats || outage_beats[1] <= ReseedBeats) fail("the outages do not straddle RESEED_CFG");
    if (realign_events[0] != 0 || realign_positions[0] != 0) begin
      fail($sformatf("an outage of %0d data beats gave %0d realign events, RESEED_CFG is %0d", outage_beats[0], realign_events[0],
                     ReseedBeats));
    end
    if (realign_events[1] != 1 || realign_positions[1] != 1) begin
      fail($sformatf("an outage of %0d data beats gave %0d realign events and %0d markers, expected one each as RESEED_CFG is %0d",
                     outage_beats[1], realign_events[1], realign_positions[1], ReseedBeats));
    end
    if (env.sb.gap_seqs[1][GAP_REALIGN] != 0) fail("dir 1, which sent nothing while disabled, shows a realign gap");
  endtask

endclass

// A new NAK_TIMEOUT applies only to timers that start after the write. The first NAK is left
// unanswered with 3,000 cycles, NAK_TIMEOUT is raised to 6,000 while its timer runs, and a second
// unanswered NAK follows. Each EV_NAK_NO_REPLAY must carry its own NAK's arrival plus its timeout.
class blm_test_nak_timeout_change extends blm_test_match_base;

  localparam int FirstTimeout = 3000;
  localparam int SecondTimeout = 6000;
  localparam int Held = 5;

  int lost[2];
  longint written_at;

  function new(virtual blm_tb_if vif);
    super.new("nak_timeout_change", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.replay_timer = 2 * SecondTimeout;
    max_cycles = 300_000;
  endfunction

  // Lose a flit before the far end and drop the selective resend that its NAK asks for
  task unanswered_nak(int index, int after, bit raise_timeout);
    blm_partner tx = env.partners[0];
    int next;
    run_until_sent(after, next);
    lost[index] = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost[index]);
    stop_and_wait_replay(lost[index] + Held);
    if (raise_timeout) begin
      set_nak_timeout(SecondTimeout);
      written_at = env.apb.last_ts;
    end
    tx.replay_queue.delete();
    $display("[%0d] %s: the transmitter drops the selective resend of %0d", env.now, name, lost[index] % SeqMod);
    while (tx.replay_queue.size() == 0) @(stepped);
    env.drivers[0].paused = 0;
  endtask

  virtual task body();
    start_steps();
    set_nak_timeout(FirstTimeout);
    env.traffic_on = 1;
    unanswered_nak(0, 100, 1);
    unanswered_nak(1, 400, 0);
    finish_traffic();
  endtask

  virtual task check();
    int timeouts[2] = '{FirstTimeout, SecondTimeout};
    for (int k = 0; k < 2; k++) begin
      blm_flit_rec nak = nak_flit(1, NAK_SELECTIVE, lost[k]);
      longint expired = -1;
      int found = 0;
      if (nak == null) begin
        fail($sformatf("no selective NAK for %0d reached the monitor", lost[k] % SeqMod));
        continue;
      end
      foreach (seen_events[j]) begin
        if (seen_events[j].ev.code == EV_NAK_NO_REPLAY && seen_events[j].ev.seq == lost[k] % SeqMod
            && longint'(seen_events[j].ev.ts) > nak.arrival_ts) begin
          expired = seen_events[j].ev.ts;
          found++;
        end
      end
      $display("%s: NAK %0d for %0d arrived at %0d%s, no-replay event at %0d, expected %0d", name, k, lost[k] % SeqMod,
               nak.arrival_ts, k == 0 ? $sformatf(", NAK_TIMEOUT written at %0d", written_at) : "", expired,
               nak.arrival_ts + timeouts[k]);
      if (k == 0 && written_at <= nak.arrival_ts + 24) fail("NAK_TIMEOUT was written before the first NAK reached the matcher");
      if (found != 1) fail($sformatf("%0d EV_NAK_NO_REPLAY for %0d, expected 1", found, lost[k] % SeqMod));
      else if (expired != nak.arrival_ts + timeouts[k]) begin
        fail($sformatf("the timer of the NAK for %0d ran out at %0d, expected %0d (NAK_TIMEOUT %0d)", lost[k] % SeqMod, expired,
                       nak.arrival_ts + timeouts[k], timeouts[k]));
      end
    end
    if (event_count(EV_NAK_NO_REPLAY) != 2) fail($sformatf("%0d EV_NAK_NO_REPLAY, expected 2", event_count(EV_NAK_NO_REPLAY)));
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// CPL_TICK of 300 cycles ages in periods of 512. Reads that are never answered time out with due
// times that are multiples of 512, three to four periods after the read.
class blm_test_cpl_tick_round extends blm_test_txn_break;

  localparam int TickCycles = 300;
  localparam int Period = 512;

  function new(virtual blm_tb_if vif);
    super.new("cpl_tick_round", vif, BREAK_NO_ANSWER, EV_COMPLETION_TIMEOUT);
  endfunction

  virtual task traffic();
    set_cpl_tick(TickCycles);
    for (int round = 1; round <= times; round++) begin
      wait_sent(0, 350 * round);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_NO_ANSWER, 2);
      $display("[%0d] %s: both partners leave two reads unanswered", env.now, name);
    end
  endtask

  virtual task check();
    int found = 0;
    super.check();
    if (env.txn_sb.model.period() != Period) fail($sformatf("the model ages in periods of %0d, expected %0d", env.txn_sb.model.period(), Period));
    foreach (env.txn_sb.seen[k]) begin
      event_t ev = env.txn_sb.seen[k].ev;
      if (ev.code != EV_COMPLETION_TIMEOUT) continue;
      found++;
      if (ev.ts[31:0] % Period != 0) fail($sformatf("EV_COMPLETION_TIMEOUT of dir %0d seq %0d has due time %0d, not a multiple of %0d",
                                                    ev.dir, ev.seq, ev.ts[31:0], Period));
    end
    $display("%s: %0d completion timeouts presented, each due on a multiple of %0d cycles", name, found, Period);
    if (found < 2 * times) fail($sformatf("%0d completion timeouts presented, at least %0d expected", found, 2 * times));
  endtask

endclass

// CPL_TICK of 0 stops aging. Reads that are never answered never time out, however long they wait.
class blm_test_cpl_tick_zero extends blm_test_txn_base;

  localparam int Rounds = 3;
  localparam int WaitCycles = 40_000;

  function new(virtual blm_tb_if vif);
    super.new("cpl_tick_zero", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1200;
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
  endfunction

  virtual task traffic();
    set_cpl_tick(0);
    for (int round = 1; round <= Rounds; round++) begin
      wait_sent(0, 350 * round);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_NO_ANSWER, 2);
      $display("[%0d] %s: both partners leave two reads unanswered", env.now, name);
    end
  endtask

  virtual task body();
    super.body();
    $display("[%0d] %s: waiting %0d cycles, far beyond four periods of the longest tick", env.now, name, WaitCycles);
    env.run_cycles(WaitCycles);
  endtask

  virtual task check();
    longint timeouts;
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d left %0d reads unanswered, %0d EV_COMPLETION_TIMEOUT presented", name, d,
               engine(d).breaks_made[BREAK_NO_ANSWER], presented(EV_COMPLETION_TIMEOUT, d));
      if (engine(d).breaks_made[BREAK_NO_ANSWER] == 0) fail($sformatf("dir %0d answered every read", d));
      if (presented(EV_COMPLETION_TIMEOUT, d) != 0) fail($sformatf("dir %0d reported %0d completion timeouts with aging stopped", d,
                                                                   presented(EV_COMPLETION_TIMEOUT, d)));
    end
    if (predicted(EV_COMPLETION_TIMEOUT) != 0) fail($sformatf("the model predicts %0d completion timeouts with aging stopped",
                                                              predicted(EV_COMPLETION_TIMEOUT)));
  endtask

endclass

// Write-1 action bits with their byte lane off, STOP on a ring that is not recording, CLEAR_STATS
// against the shadows, a window read after a flush, and the interrupt pin for bits 8 and 9
class blm_test_regs_actions extends blm_test_capture_base;

  localparam logic [11:0] AlignFlit = 12'h000;
  localparam int IrqTrigger = 8;
  localparam int IrqCapture = 9;

  function new(virtual blm_tb_if vif);
    super.new("regs_actions", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 500;
  endfunction

  task expect_pin(bit value, string what);
    wait_cycles(1);
    if (vif.lmon_host_irq !== value) fail($sformatf("%s: lmon_host_irq is %b, expected %b", what, vif.lmon_host_irq, value));
  endtask

  // Read the window, which returns 0 unless the ring has stopped
  task expect_window(bit stopped, string what);
    logic [31:0] data;
    bit slverr;
    expect_write(RegCapWindowRow, 32'h5);
    read_reg(RegCapWindow0 + 12'h8, data, slverr);
    if (slverr !== 1'b0 || (!stopped && data !== 32'h0)) fail($sformatf("%s: window read returns %08h pslverr %b", what, data, slverr));
  endtask

  task trigger_phase();
    clear_trigger();
    set_state(0, 8'h00, 1, 0, 1, 1);

    // ARM with its byte lane off does nothing
    expect_write(RegTrigCtrl, 32'(1 << TrigArm), 4'hE);
    wait_cycles(100);
    expect_trig_status("TRIG_STATUS after ARM with byte lane 0 off");
    if (pulses.size() != 0) fail("the trigger fired after an ARM with its byte lane off");

    // An empty ALL condition with a count of 1 fires at once
    expect_write(RegIrqEnable, 32'(1 << IrqTrigger));
    arm_trigger();
    wait_pulse(50);
    if (pulses.size() != 1) fail($sformatf("%0d trigger pulses after ARM with an empty ALL condition, expected 1", pulses.size()));
    trig.armed = 0;
    trig.fired = 1;
    wait_cycles(4);
    if (pulses.size() > 0) begin
      trigger_to_pin = irq_high_at - pulses[0];
      if (trigger_to_pin != 2) fail($sformatf("lmon_host_irq rose %0d cycles after the trigger pulse, expected 2", trigger_to_pin));
    end
    expect_trig_status("TRIG_STATUS after the trigger fired");
    expect_pin(1, "TRIGGER_FIRED enabled and set");
    expect_write(RegIrqStatus, 32'(1 << IrqTrigger));
    expect_pin(0, "TRIGGER_FIRED cleared");
    expect_write(RegIrqEnable, 32'h0);
    $display("[%0d] %s: ARM with its lane off ignored, ARM fired at %0d, lmon_host_irq rose %0d cycles later", env.now, name,
             pulses.size() > 0 ? pulses[0] : -1, trigger_to_pin);
  endtask

  longint trigger_to_pin = -1;

  task capture_phase();
    logic [31:0] status_before;
    logic [31:0] after;
    logic [31:0] irq;
    bit slverr;

    // After reset the ring is idle, STOP does nothing and the window answers without an error
    expect_read(RegCapStatus, 32'h0, "CAP_STATUS after reset");
    expect_window(0, "idle ring after reset");
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_cycles(20);
    expect_read(RegCapStatus, 32'h0, "CAP_STATUS after STOP of an idle ring");
    expect_write(RegCapCtrl, 32'(1 << CapArm), 4'hE);
    wait_cycles(20);
    expect_read(RegCapStatus, 32'h0, "CAP_STATUS after ARM with byte lane 0 off");
    read_reg(RegIrqStatus, irq, slverr);
    if (irq[IrqCapture] !== 1'b0) fail($sformatf("IRQ_STATUS reads %03h after STOP of an idle ring", irq));

    // STOP with its lane off leaves an armed ring recording
    arm_capture(FilterAll, 256, 255);
    resume_all();
    run_flits(0, 20);
    expect_write(RegCapCtrl, 32'(1 << CapStop), 4'hE);
    wait_cycles(20);
    expect_armed("after STOP with byte lane 0 off", 0);
    expect_window_refused("armed ring");
    expect_write(RegIrqEnable, 32'(1 << IrqCapture));
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_stopped("STOP", 1000);
    pause_all();
    expect_pin(1, "CAPTURE_STOPPED enabled and set");
    expect_window(1, "stopped ring");

    // STOP of a stopped ring changes nothing and raises no new interrupt
    expect_write(RegIrqStatus, 32'(1 << IrqCapture));
    read_reg(RegCapStatus, status_before, slverr);
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_cycles(20);
    read_reg(RegCapStatus, after, slverr);
    read_reg(RegIrqStatus, irq, slverr);
    if (after !== status_before) fail($sformatf("CAP_STATUS moved from %08h to %08h at STOP of a stopped ring", status_before, after));
    if (irq[IrqCapture] !== 1'b0) fail($sformatf("IRQ_STATUS reads %03h after STOP of a stopped ring", irq));
    expect_pin(0, "CAPTURE_STOPPED cleared");
    expect_write(RegIrqEnable, 32'h0);
    $display("[%0d] %s: stopped ring reads CAP_STATUS %08h", env.now, name, after);
  endtask

  task flush_phase();
    logic [31:0] status;
    logic [31:0] kept;
    logic [31:0] again;
    bit slverr;

    // FLUSH and CLEAR_STATS with byte lane 0 off do nothing
    blm_config_reads::counter(this, 0, AlignFlit, flits_kept);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush) | (1 << CtrlClearStats), 4'hE);
    wait_cycles(10);
    read_reg(RegStatus, status, slverr);
    if (status[0] !== 1'b1 || status[8] !== 1'b1) fail($sformatf("STATUS reads %04h after FLUSH with byte lane 0 off", status[15:0]));
    blm_config_reads::counter(this, 0, AlignFlit, flits_after_lane_off);

    // CLEAR_STATS clears the live counters but not the shadows
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlClearStats));
    read_reg(RegStatsDir + AlignFlit, kept, slverr);
    blm_config_reads::counter(this, 0, AlignFlit, flits_after_clear);
    $display("[%0d] %s: ALIGN_FLIT dir 0 %0d, %0d after CLEAR_STATS and FLUSH with lane 0 off, shadow %0d after CLEAR_STATS, %0d after the next snapshot",
             env.now, name, flits_kept, flits_after_lane_off, kept, flits_after_clear);
    if (flits_after_lane_off != flits_kept) fail("ALIGN_FLIT moved with the link paused or was cleared with lane 0 off");
    if (kept !== 32'(flits_kept)) fail($sformatf("the ALIGN_FLIT shadow reads %0d after CLEAR_STATS, the last snapshot held %0d", kept, flits_kept));
    if (flits_after_clear != 0) fail($sformatf("ALIGN_FLIT reads %0d after CLEAR_STATS with the link paused", flits_after_clear));

    // A flush with the ring stopped makes it idle, and the window answers 0 without an error
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    trig.flush();
    wait_cycles(10);
    read_reg(RegStatus, status, slverr);
    if (status[0] !== 1'b0 || status[8] !== 1'b0) fail($sformatf("STATUS reads %04h after a flush with the link paused", status[15:0]));
    read_reg(RegCapStatus, again, slverr);
    if (again[2:0] !== 3'b000) fail($sformatf("CAP_STATUS reads %08h after a flush", again));
    expect_window(0, "ring after a flush");
    restart_reporting();

    // An empty log reads 0 in every word, also after entries were popped
    expect_read(RegEvlogEvent, 32'h0, "EVLOG_EVENT of the emptied log");
    expect_read(RegEvlogTsLo, 32'h0, "EVLOG_TS_LO of the emptied log");
    expect_read(RegEvlogTsHi, 32'h0, "EVLOG_TS_HI of the emptied log");

    // Send ordered sets, so that both directions acquire at their first data beat
    for (int d = 0; d < NumDir; d++) env.drivers[d].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0 || env.drivers[1].os_while_paused > 0) @(stepped);
  endtask

  longint flits_kept;
  longint flits_after_lane_off;
  longint flits_after_clear;

  virtual task body();
    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 60);
    pause_all();
    capture_phase();
    trigger_phase();
    flush_phase();
    resume_all();
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

endclass

// An APB access whose setup phase starts while rst_n is low waits and completes at the fourth
// clock edge after rst_n rises, a write with its effect and a read with the reset value
class blm_test_reset_access extends blm_test_directed_base;

  int completed_edge[2];
  logic [31:0] after_reset[2][4];
  string after_names[4] = '{"ALIGN_FLIT_LO shadow", "SNAPSHOT_TIME_LO", "EVLOG_STATUS", "EVLOG_TS_LO"};
  logic [31:0] read_value;
  logic [31:0] written_value;

  function new(virtual blm_tb_if vif);
    super.new("reset_access", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 800;
    cfg.density = 100;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 40;
    max_cycles = 200_000;
  endfunction

  // Assert rst_n, start an access two cycles before it rises, and count the edges after the rise
  task reset_with_access(int index, bit write);
    logic [31:0] data;
    bit slverr;
    bit done = 0;
    int edges = 0;

    expect_write(RegIrqEnable, 32'h81);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));
    @(posedge vif.clk);
    #0.4;
    vif.rst_n = 0;
    repeat (4) @(negedge vif.clk);
    fork
      begin
        if (write) write_reg(RegIrqEnable, 32'h5A, slverr, 4'hF, 1);
        else read_reg(RegIrqEnable, data, slverr, 1);
        done = 1;
      end
      begin
        repeat (2) @(negedge vif.clk);
        vif.rst_n = 1;
        while (!done) begin
          @(posedge vif.clk);
          edges++;
          if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 && completed_edge[index] == 0) completed_edge[index] = edges;
        end
      end
    join
    if (slverr !== 1'b0) fail($sformatf("the access started in reset completes with pslverr"));
    if (!write) read_value = data;
    $display("[%0d] %s: %s started in reset completed at edge %0d after rst_n rose%s", vif.ts, name, write ? "write" : "read",
             completed_edge[index], write ? "" : $sformatf(", IRQ_ENABLE read %08h", data));
    if (write) begin
      read_reg(RegIrqEnable, written_value, slverr);
      expect_write(RegIrqEnable, 32'h0);
    end

    // The shadows, the log and the interrupt causes read 0 until they are set again
    read_reg(RegStatsDir, after_reset[index][0], slverr);
    read_reg(RegSnapshotTimeLo, after_reset[index][1], slverr);
    read_reg(RegEvlogStatus, after_reset[index][2], slverr);
    read_reg(RegEvlogTsLo, after_reset[index][3], slverr);
    wait_cycles(2000);
  endtask

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    wait_cycles(3000);
    reset_with_access(0, 0);
    reset_with_access(1, 1);
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    for (int k = 0; k < 2; k++) begin
      if (completed_edge[k] != 4) fail($sformatf("the %s started in reset completed at edge %0d, expected edge 4", k == 0 ? "read" : "write",
                                                 completed_edge[k]));
    end
    if (read_value !== 32'h0) fail($sformatf("IRQ_ENABLE read in reset returns %08h, expected the reset value 0", read_value));
    for (int k = 0; k < 2; k++) begin
      foreach (after_names[j]) begin
        if (after_reset[k][j] !== 32'h0) fail($sformatf("%s reads %08h after reset %0d, a snapshot before it", after_names[j], after_reset[k][j], k));
      end
    end
    if (written_value !== 32'h5A) fail($sformatf("IRQ_ENABLE reads %08h after the write started in reset, expected 0000005a", written_value));
  endtask

endclass

// A flush keeps the event log, IRQ_STATUS, the shadows and the timestamp
class blm_test_flush_keeps extends blm_test_directed_base;

  logic [31:0] before_words[$];
  logic [31:0] after_words[$];
  logic [11:0] kept_regs[8] = '{RegEvlogStatus, RegEvlogEvent, RegEvlogTsLo, RegEvlogTsHi, RegIrqStatus, RegSnapshotTimeLo,
                                RegSnapshotTimeHi, RegStatsDir + 12'h020};
  string kept_names[8] = '{"EVLOG_STATUS", "EVLOG_EVENT", "EVLOG_TS_LO", "EVLOG_TS_HI", "IRQ_STATUS", "SNAPSHOT_TIME_LO",
                           "SNAPSHOT_TIME_HI", "CRC_CLEAN_LO shadow"};
  longint snapshot_after;
  logic [31:0] time_after[2];
  logic [31:0] status_before;
  logic [31:0] status_after;
  bit check_mode;

  function new(virtual blm_tb_if vif, string name = "flush_keeps");
    super.new(name, vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 1500;
    cfg.density = 100;
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TAP] = 20_000;
      cfg.os_interval[d] = 40;
    end
    max_cycles = 200_000;
  endfunction

  task read_kept(ref logic [31:0] words[$]);
    logic [31:0] data;
    words.delete();
    foreach (kept_regs[k]) begin
      blm_config_reads::register(this, kept_regs[k], data);
      words.push_back(data);
    end
  endtask

  virtual task body();
    bit slverr;
    start_steps();
    env.traffic_on = 1;
    wait_cycles(4000);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));
    wait_cycles(50);
    read_kept(before_words);
    blm_config_reads::register(this, RegStatus, status_before);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    wait_cycles(20);
    read_kept(after_words);
    blm_config_reads::register(this, RegStatus, status_after);

    // A snapshot after the flush takes the timestamp, which the flush left running
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));
    snapshot_after = env.apb.last_ts;
    blm_config_reads::register(this, RegSnapshotTimeLo, time_after[0]);
    blm_config_reads::register(this, RegSnapshotTimeHi, time_after[1]);
    foreach (kept_regs[k]) $display("%s: %s reads %08h before the flush and %08h after", name, kept_names[k], before_words[k], after_words[k]);
    $display("[%0d] %s: snapshot after the flush at %0d reads %0d", env.now, name, snapshot_after, {time_after[1], time_after[0]});

    // Send ordered sets, so that both directions acquire at their first data beat
    for (int d = 0; d < NumDir; d++) env.drivers[d].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0 || env.drivers[1].os_while_paused > 0) @(stepped);
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    if (before_words[0] == 0 || before_words[4][0] !== 1'b1) fail("no event was logged before the flush, so the case is not made");
    foreach (kept_regs[k]) begin
      if (after_words[k] !== before_words[k]) fail($sformatf("%s reads %08h after the flush, %08h before", kept_names[k], after_words[k],
                                                             before_words[k]));
    end
    $display("%s: STATUS reads %04h before the flush and %04h after", name, status_before[15:0], status_after[15:0]);
    if (status_after[0] !== 1'b0 || status_after[8] !== 1'b0) fail($sformatf("STATUS reads %04h after the flush", status_after[15:0]));

    // The mode fields keep the mode of the last acquisition
    for (int d = 0; d < NumDir && check_mode; d++) begin
      if (status_after[8*d+2+:5] !== status_before[8*d+2+:5]) begin
        fail($sformatf("STATUS mode of dir %0d reads %05b after the flush, %05b as last acquired", d, status_after[8*d+2+:5],
                       status_before[8*d+2+:5]));
      end
    end
    if ({time_after[1], time_after[0]} !== 64'(snapshot_after)) begin
      fail($sformatf("SNAPSHOT_TIME reads %0d after the flush, the snapshot completed at %0d", {time_after[1], time_after[0]}, snapshot_after));
    end
  endtask

endclass

// The same flush, where STATUS must keep the width, reversal and rate of each direction's last
// acquisition while showing both directions unaligned
class blm_test_flush_status_mode extends blm_test_flush_keeps;

  function new(virtual blm_tb_if vif);
    super.new(vif, "flush_status_mode");
    check_mode = 1;
  endfunction

endclass

// Acknowledgements of flits never sent with CHECK_CTRL.SEQ_EN clear, then set. TRACK_ACK_UNSENT
// counts both under the carrying direction, but only the second one is reported, and only the
// second one sets IRQ_STATUS.ACK_UNSENT, because a disabled check sets no interrupt bit. Neither
// sets SEQUENCE.
class blm_test_ack_unsent_seq_off extends blm_test_model_base;

  localparam logic [11:0] TrackAckUnsent = 12'h064;
  localparam int IrqAckUnsent = 7;
  localparam int IrqSequence = 10;

  longint counts[2];
  int events[2];
  logic [31:0] irq_status[2];
  int forged_ack[2];

  function new(virtual blm_tb_if vif);
    super.new("ack_unsent_seq_off", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 300;
  endfunction

  task forge(int round, int ahead);
    int events_before = event_count(EV_ACK_UNSENT);
    forged_ack[round] = (env.partners[1].rx_expected_abs - 1 + ahead) % SeqMod;
    env.partners[1].forge_ack_ahead = ahead;
    wait_cycles(300);
    blm_config_reads::counter(this, 1, TrackAckUnsent, counts[round]);
    blm_config_reads::register(this, RegIrqStatus, irq_status[round]);
    events[round] = event_count(EV_ACK_UNSENT) - events_before;
    $display("[%0d] %s: dir 1 acknowledges %0d, %0d ahead, with SEQ_EN %0d: TRACK_ACK_UNSENT %0d, EV_ACK_UNSENT %0d, IRQ_STATUS %03h",
             env.now, name, forged_ack[round], ahead, round, counts[round], events[round], irq_status[round]);
  endtask

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    while (!env.link_quiet()) @(stepped);
    wait_cycles(500);
    env.sb.stop_truth(0, "direction 1 acknowledges unsent flits on purpose");
    env.sb.shadow.stop_truth(0, "direction 1 acknowledges unsent flits on purpose");
    expect_write(RegIrqStatus, 32'hFFF);
    expect_write(RegCheckCtrl, (1 << CheckCreditEn) | (1 << CheckTagEn));
    forge(0, 20);
    expect_write(RegCheckCtrl, (1 << CheckCreditEn) | (1 << CheckTagEn) | (1 << CheckSeqEn));
    forge(1, 40);
    stop_steps();
  endtask

  virtual task check();
    print_events();
    if (counts[0] != 1 || counts[1] != 2) fail($sformatf("TRACK_ACK_UNSENT of dir 1 reads %0d and %0d, expected 1 and 2", counts[0], counts[1]));
    if (events[0] != 0) fail($sformatf("%0d EV_ACK_UNSENT with SEQ_EN clear", events[0]));
    if (events[1] != 1) fail($sformatf("%0d EV_ACK_UNSENT with SEQ_EN set, expected 1", events[1]));
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_ACK_UNSENT && (seen_events[k].ev.dir != 1 || seen_events[k].ev.seq != forged_ack[1])) begin
        fail($sformatf("EV_ACK_UNSENT names dir %0d seq %0d, expected dir 1 seq %0d", seen_events[k].ev.dir, seen_events[k].ev.seq,
                       forged_ack[1]));
      end
    end
    if (irq_status[0][IrqAckUnsent] !== 1'b0) fail($sformatf("IRQ_STATUS reads %03h after an unsent acknowledgement with SEQ_EN clear", irq_status[0]));
    if (irq_status[1][IrqAckUnsent] !== 1'b1) fail($sformatf("IRQ_STATUS reads %03h after an unsent acknowledgement with SEQ_EN set", irq_status[1]));
    if (irq_status[0][IrqSequence] !== 1'b0 || irq_status[1][IrqSequence] !== 1'b0) fail("an unsent acknowledgement set IRQ_STATUS.SEQUENCE");
  endtask

endclass

// A flush keeps every configuration register: alignment, matcher and checker settings, the
// interrupt enables, the comparators, sequencer states and filter, and the capture settings. Each
// is written with the link paused, read, read again after a flush, and set back.
class blm_test_flush_config extends blm_test_directed_base;

  logic [11:0] offsets[$];
  logic [31:0] values[$];
  logic [31:0] original[$];
  logic [31:0] before_flush[$];
  logic [31:0] after_flush[$];

  function new(virtual blm_tb_if vif);
    super.new("flush_config", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 600;
    cfg.density = 100;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 20;
    max_cycles = 100_000;
  endfunction

  function void add(logic [11:0] offset, logic [31:0] value);
    offsets.push_back(offset);
    values.push_back(value);
  endfunction

  virtual task body();
    logic [31:0] data;
    int kept = 0;

    // Values that differ from the reset values in every field
    add(RegAlignCfg, 32'h0000_0005);
    add(RegReseedCfg, 32'h0000_0C00);
    add(RegIrqEnable, 32'h0000_0000);
    add(12'h040, 32'h0000_5A5A);
    add(RegCplTick, 32'h0000_3000);
    add(RegCheckCtrl, 32'h0000_0005);
    add(RegCreditPoolPosted, 32'h1234_4321);
    add(RegCreditPoolNonposted, 32'h2345_5432);
    add(RegCreditPoolCompletion, 32'h3456_6543);
    for (int k = 0; k < NumComparators; k++) begin
      add(RegCmpSel0 + 12'(16 * k), blm_trig_model::select(trig_source_e'(k % 3), k % 3, k % 3));
      add(RegCmpSel0 + 12'(16 * k) + 12'h4, 32'hA5A5_A5A5 ^ 32'(k));
      add(RegCmpSel0 + 12'(16 * k) + 12'h8, 32'h0F0F_0F0F << k);
    end
    for (int st = 0; st < NumTrigStates; st++) begin
      add(RegStateCond0 + 12'(8 * st), blm_trig_model::condition(8'h11 << st, st % 2, (st + 1) % 4, 0));
      add(RegStateCond0 + 12'(8 * st) + 12'h4, 32'(100 + st));
    end
    add(RegFilter, 32'h0000_0115);
    add(RegCapPre, 32'h0000_0123);
    add(RegCapPost, 32'h0000_0045);
    add(RegCapWindowRow, 32'h0000_0077);

    start_steps();
    env.traffic_on = 1;
    wait_cycles(2000);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);

    // Write, read, flush and read again
    foreach (offsets[k]) begin
      blm_config_reads::register(this, offsets[k], data);
      original.push_back(data);
      expect_write(offsets[k], values[k]);
    end
    foreach (offsets[k]) begin
      blm_config_reads::register(this, offsets[k], data);
      before_flush.push_back(data);
    end
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    wait_cycles(10);
    foreach (offsets[k]) begin
      blm_config_reads::register(this, offsets[k], data);
      after_flush.push_back(data);
      if (data === before_flush[k]) kept++;
      else fail($sformatf("register 0x%03h reads %08h after the flush, %08h before", offsets[k], data, before_flush[k]));
    end
    $display("[%0d] %s: %0d of %0d configuration registers kept across the flush", env.now, name, kept, offsets.size());

    // Set them back, then resume behind ordered sets
    foreach (offsets[k]) expect_write(offsets[k], original[k]);
    for (int d = 0; d < NumDir; d++) env.drivers[d].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0 || env.drivers[1].os_while_paused > 0) @(stepped);
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    int changed = 0;
    foreach (before_flush[k]) if (before_flush[k] !== original[k]) changed++;
    $display("%s: %0d of %0d registers differ from their reset values before the flush", name, changed, offsets.size());
    if (changed < 30) fail("too few registers were changed before the flush");
    if (after_flush.size() != offsets.size()) fail("not every register was read after the flush");
  endtask

endclass
