// Configuration registers under traffic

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
// report and count nothing and set no PROTOCOL interrupt, and the tables and counts behind them
// stay up to date, so the same violations are found once the bits are set again.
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

  // Break the tag and credit rules in both directions
  task break_rules(int count);
    for (int d = 0; d < NumDir; d++) begin
      engine(d).break_rule(BREAK_TAG_REUSE);
      engine(d).break_rule(BREAK_UNEXPECTED);
      engine(d).break_rule(BREAK_SHORT);
      engine(d).overdraw(CLASS_POSTED, 200);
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

// ALIGN_CFG.UNCORR_LIMIT at 3 and at 0. A run of two uncorrectable flits keeps a confirmed
// alignment and a run of three loses it, and with the rule disabled a run of ten keeps it.
class blm_test_uncorr_limit extends blm_test_align_loss;

  int runs_done;
  longint lost_counts[3];
  logic [31:0] status_after[3];
  int run_lengths[3] = '{2, 3, 10};
  int limits[3] = '{3, 3, 0};

  function new(virtual blm_tb_if vif);
    super.new(vif);
    name = "uncorr_limit";
  endfunction

  task set_limit(int limit);
    expect_write(RegAlignCfg, 32'(limit));
    cfg.uncorrectable_limit = limit;
    $display("[%0d] %s: ALIGN_CFG.UNCORR_LIMIT set to %0d", env.now, name, limit);
  endtask

  // Send a run of uncorrectable flits at the tap, pause after it and read the results
  task uncorrectable_run(int index);
    blm_partner tx = env.partners[0];
    int first;
    int last;

    while (!env.model.confirmed[0]) @(stepped);
    first = tx.tx_count + 1;
    last = first + run_lengths[index] - 1;
    for (int k = first; k <= last; k++) env.channels[0].force_mask(SEG_TAP, uncorrectable_mask(), 0, 0, k);
    while (env.drivers[0].current == null || env.drivers[0].current.tx_index != last) @(stepped);
    env.drivers[0].paused = 1;
    while (env.drivers[0].current != null) @(stepped);
    wait_cycles(200);
    blm_config_reads::counter(this, 0, 12'h010, lost_counts[index]);
    blm_config_reads::register(this, RegStatus, status_after[index]);
    $display("[%0d] %s: run of %0d uncorrectable flits with limit %0d: ALIGN_LOST %0d, STATUS %04h", env.now, name,
             run_lengths[index], limits[index], lost_counts[index], status_after[index][15:0]);
    env.drivers[0].sod_next = status_after[index][0] === 1'b0;
    env.drivers[0].paused = 0;
    settle();
    runs_done++;
  endtask

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    set_limit(limits[0]);
    uncorrectable_run(0);
    uncorrectable_run(1);
    set_limit(limits[2]);
    uncorrectable_run(2);
    set_limit(8);
    finish_traffic();
  endtask

  virtual task check();
    longint expected[3] = '{0, 1, 1};
    bit aligned[3] = '{1, 0, 1};
    print_events();
    if (runs_done != 3) fail($sformatf("%0d of 3 runs done", runs_done));
    for (int k = 0; k < 3; k++) begin
      if (lost_counts[k] != expected[k]) begin
        fail($sformatf("after a run of %0d with UNCORR_LIMIT %0d ALIGN_LOST reads %0d, expected %0d", run_lengths[k], limits[k],
                       lost_counts[k], expected[k]));
      end
      if (status_after[k][0] !== aligned[k]) begin
        fail($sformatf("after a run of %0d with UNCORR_LIMIT %0d STATUS.ALIGNED0 reads %b, expected %b", run_lengths[k], limits[k],
                       status_after[k][0], aligned[k]));
      end
    end
    if (event_count(EV_ALIGN_LOST) != 1) fail($sformatf("%0d EV_ALIGN_LOST, expected 1", event_count(EV_ALIGN_LOST)));
  endtask

endclass

// Mode inputs that change while direction 0 is aligned with no ordered set: the rate alone and the
// reversal alone between flits, and the rate alone inside a flit. Each change loses alignment, is
// reported and counted, and the next marker acquires in the new mode, which STATUS then shows.
class blm_test_mode_pins extends blm_test_model_base;

  localparam int CutBeat = 2;
  localparam logic [11:0] AlignLost = 12'h010;

  bit cut_request;
  rate_e cut_rate;
  longint cut_at = -1;
  int changes;
  logic [31:0] status_lost[3];
  logic [31:0] status_back[3];
  longint lost_counts[3];
  longint events_before[3];
  longint events_after[3];
  string what[3] = '{"rate between flits", "reversal between flits", "rate inside a flit"};

  function new(virtual blm_tb_if vif);
    super.new("mode_pins", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 800;
    max_cycles = 200_000;
  endfunction

  // Cut the flit in progress after CutBeat beats and change the rate pin in the next cycle
  virtual function void on_cycle();
    blm_flit_rec rec = env.drivers[0].current;
    super.on_cycle();
    if (cut_request && rec != null && env.drivers[0].beat == CutBeat) begin
      rec.aborted = 1;
      env.drivers[0].aborted++;
      env.flit_aborted(rec, env.now);
      env.drivers[0].current = null;
      env.drivers[0].paused = 1;
      env.drivers[0].rate = cut_rate;
      cut_request = 0;
      cut_at = env.now;
    end
  endfunction

  task settle();
    wait_cycles(3000);
    while (env.partners[0].rx_state != RX_NORMAL || env.partners[1].rx_state != RX_NORMAL) @(stepped);
  endtask

  // Read the results of one change, then resume at a marker and read STATUS again
  task finish_change(int index);
    wait_cycles(50);
    blm_config_reads::register(this, RegStatus, status_lost[index]);
    blm_config_reads::counter(this, 0, AlignLost, lost_counts[index]);
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    wait_cycles(400);
    blm_config_reads::register(this, RegStatus, status_back[index]);
    events_after[index] = event_count(EV_ALIGN_LOST);
    $display("[%0d] %s: %s: STATUS %02h after the change, %02h after the marker, ALIGN_LOST %0d, EV_ALIGN_LOST %0d", env.now,
             name, what[index], status_lost[index][7:0], status_back[index][7:0], lost_counts[index],
             events_after[index] - events_before[index]);
    changes++;
    settle();
  endtask

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);

    // Change the rate pin alone between flits
    while (!env.model.confirmed[0]) @(stepped);
    events_before[0] = event_count(EV_ALIGN_LOST);
    pause_direction(0);
    wait_cycles(50);
    env.drivers[0].rate = RATE_16G;
    finish_change(0);

    // Change the reversal pin alone between flits
    while (!env.model.confirmed[0]) @(stepped);
    events_before[1] = event_count(EV_ALIGN_LOST);
    pause_direction(0);
    wait_cycles(50);
    env.drivers[0].reverse = 1;
    finish_change(1);

    // Change the rate pin alone inside a flit
    while (!env.model.confirmed[0]) @(stepped);
    events_before[2] = event_count(EV_ALIGN_LOST);
    cut_rate = RATE_24G;
    cut_request = 1;
    while (cut_request) @(stepped);
    finish_change(2);
    finish_traffic();
  endtask

  virtual task check();
    logic [4:0] modes[3] = '{{2'(RATE_16G), 1'b0, 2'(WIDTH_X4)}, {2'(RATE_16G), 1'b1, 2'(WIDTH_X4)},
                             {2'(RATE_24G), 1'b1, 2'(WIDTH_X4)}};
    print_events();
    if (changes != 3) fail($sformatf("%0d of 3 mode changes made", changes));
    if (cut_at < 0) fail("no flit was cut for the change inside a flit");
    for (int k = 0; k < 3; k++) begin
      if (status_lost[k][0] !== 1'b0) fail($sformatf("%s: STATUS reads %02h, dir 0 must be unaligned", what[k], status_lost[k][7:0]));
      if (lost_counts[k] != k + 1) fail($sformatf("%s: ALIGN_LOST reads %0d, expected %0d", what[k], lost_counts[k], k + 1));
      if (events_after[k] - events_before[k] != 1) begin
        fail($sformatf("%s: %0d EV_ALIGN_LOST, expected 1", what[k], events_after[k] - events_before[k]));
      end
      if (status_back[k][0] !== 1'b1 || status_back[k][6:2] !== modes[k]) begin
        fail($sformatf("%s: STATUS reads %02h after the marker, expected aligned in mode %05b", what[k], status_back[k][7:0], modes[k]));
      end
    end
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

// A verdict other than good before confirmation loses alignment. Direction 0 cuts a flit with the
// marker of the next one, which loses alignment and acquires again at once. The first flit of that
// acquisition fails its CRC at the tap, and in a second round the second flit carries three symbol
// errors in one interleave. Each bad verdict loses alignment again and is reported, and STATUS
// shows the confirmation only after two good flits.
class blm_test_unconfirmed_loss extends blm_test_model_base;

  localparam int CutBeat = 3;

  longint lost[2];
  logic [31:0] status_lost[2];
  logic [31:0] status_confirmed;
  int bad_index[2];

  function new(virtual blm_tb_if vif);
    super.new("unconfirmed_loss", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 600;
    max_cycles = 200_000;
  endfunction

  // Cut the next flit with a marker and make flit `which` of the new acquisition bad at the tap
  task acquisition(int index, int which, error_kind_e kind);
    blm_partner tx = env.partners[0];
    longint lost_before = env.model.stat(0, "align_lost");
    longint events_before = event_count(EV_ALIGN_LOST);

    while (!env.model.confirmed[0]) @(stepped);
    pause_direction(0);
    wait_cycles(100);
    bad_index[index] = tx.tx_count + 1 + which;
    env.channels[0].force_error(SEG_TAP, kind, 0, 0, bad_index[index]);
    env.drivers[0].marker_cut_beat = CutBeat;
    env.drivers[0].paused = 0;
    while (env.drivers[0].current == null || env.drivers[0].current.tx_index != bad_index[index]) @(stepped);
    env.drivers[0].paused = 1;
    while (env.drivers[0].current != null) @(stepped);
    wait_cycles(100);
    blm_config_reads::register(this, RegStatus, status_lost[index]);
    blm_config_reads::counter(this, 0, 12'h010, lost[index]);
    $display("[%0d] %s: flit %0d of the acquisition has %s at the tap: STATUS %02h, ALIGN_LOST %0d, %0d more EV_ALIGN_LOST", env.now,
             name, which + 1, kind.name(), status_lost[index][7:0], lost[index], event_count(EV_ALIGN_LOST) - events_before);
    if (env.drivers[0].marker_cut_beat >= 0) fail($sformatf("round %0d: no flit was cut by a marker", index));
    if (env.model.stat(0, "align_lost") != lost_before + 2) fail($sformatf("the model counts %0d losses in round %0d, expected 2",
                                                                      env.model.stat(0, "align_lost") - lost_before, index));
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    wait_cycles(3000);
  endtask

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    acquisition(0, 0, ERR_CODEWORD);
    acquisition(1, 1, ERR_THREE);

    // Two good flits confirm
    while (!env.model.confirmed[0]) @(stepped);
    wait_cycles(10);
    blm_config_reads::register(this, RegStatus, status_confirmed);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    for (int k = 0; k < 2; k++) begin
      if (status_lost[k][1:0] !== 2'b00) fail($sformatf("round %0d: STATUS reads %02h after a bad flit before confirmation", k,
                                                        status_lost[k][7:0]));
      if (lost[k] != 2 * (k + 1)) fail($sformatf("round %0d: ALIGN_LOST reads %0d, expected %0d", k, lost[k], 2 * (k + 1)));
    end
    if (status_confirmed[1:0] !== 2'b11) fail($sformatf("STATUS reads %02h after two good flits", status_confirmed[7:0]));
    if (event_count(EV_ALIGN_LOST) != 4) fail($sformatf("%0d EV_ALIGN_LOST, expected 4", event_count(EV_ALIGN_LOST)));
  endtask

endclass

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
  // cycles, so that it can still replay a flit that the monitor has long declared a gap
  virtual function void configure();
    super.configure();
    cfg.new_flits = 500;
    cfg.far_delay[1] = 3000;
    cfg.replay_timer = 100_000;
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

    // Send one timer replay of G alone
    queue_replays(0, lost[index], lost[index]);
    env.drivers[0].paused = 0;
    while (!is_sending(0, lost[index], 1)) @(stepped);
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

// Width code 3 is reserved and never acquires, neither at a marker nor after ordered sets. The
// change to it loses alignment, and the direction acquires again once the width is x4.
class blm_test_width_reserved extends blm_test_model_base;

  localparam int HiddenFlits = 6;

  logic [31:0] status_reserved;
  logic [31:0] status_back;
  longint acquired_before;
  longint acquired_during;
  longint acquired_after;
  longint lost_count;
  longint hidden_from;
  longint hidden_to;

  function new(virtual blm_tb_if vif);
    super.new("width_reserved", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 600;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    int next;
    longint flits_before;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    while (!env.model.confirmed[0]) @(stepped);

    // Change the width pin to the reserved code between flits
    pause_direction(0);
    wait_cycles(50);
    blm_config_reads::counter(this, 0, 12'h00C, acquired_before);
    env.drivers[0].width = WIDTH_RSVD;
    wait_cycles(20);

    // Send ordered sets, then flits whose first beat carries a marker
    env.drivers[0].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0) @(stepped);
    hidden_from = env.now;
    flits_before = env.drivers[0].flits;
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    while (env.drivers[0].flits < flits_before + HiddenFlits) @(stepped);
    pause_direction(0);
    hidden_to = env.now;
    env.sb.note_lost_window(0, hidden_from, hidden_to);
    wait_cycles(50);
    blm_config_reads::register(this, RegStatus, status_reserved);
    blm_config_reads::counter(this, 0, 12'h00C, acquired_during);
    blm_config_reads::counter(this, 0, 12'h010, lost_count);
    $display("[%0d] %s: %0d flits sent at width code 3: STATUS %02h, ALIGN_ACQUIRED %0d then %0d, ALIGN_LOST %0d", env.now, name,
             HiddenFlits, status_reserved[7:0], acquired_before, acquired_during, lost_count);

    // Back to x4 at a marker
    env.drivers[0].width = WIDTH_X4;
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    wait_cycles(300);
    blm_config_reads::register(this, RegStatus, status_back);
    blm_config_reads::counter(this, 0, 12'h00C, acquired_after);
    $display("[%0d] %s: back at x4: STATUS %02h, ALIGN_ACQUIRED %0d", env.now, name, status_back[7:0], acquired_after);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (status_reserved[0] !== 1'b0) fail($sformatf("STATUS reads %02h with width code 3, dir 0 must be unaligned", status_reserved[7:0]));
    if (acquired_during != acquired_before) fail($sformatf("ALIGN_ACQUIRED went from %0d to %0d with width code 3", acquired_before, acquired_during));
    if (lost_count != 1) fail($sformatf("ALIGN_LOST reads %0d, expected 1 for the change to width code 3", lost_count));
    if (status_back[0] !== 1'b1 || status_back[3:2] !== 2'(WIDTH_X4)) fail($sformatf("STATUS reads %02h back at x4", status_back[7:0]));
    if (acquired_after != acquired_before + 1) fail($sformatf("ALIGN_ACQUIRED reads %0d back at x4, expected %0d", acquired_after, acquired_before + 1));
  endtask

endclass

// An APB access whose setup phase starts while rst_n is low waits and completes at the fourth
// clock edge after rst_n rises, a write with its effect and a read with the reset value
class blm_test_reset_access extends blm_test_directed_base;

  int completed_edge[2];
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
  logic [31:0] status_after;

  function new(virtual blm_tb_if vif);
    super.new("flush_keeps", vif);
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
    if (status_after[0] !== 1'b0 || status_after[8] !== 1'b0) fail($sformatf("STATUS reads %04h after the flush", status_after[15:0]));
    if ({time_after[1], time_after[0]} !== 64'(snapshot_after)) begin
      fail($sformatf("SNAPSHOT_TIME reads %0d after the flush, the snapshot completed at %0d", {time_after[1], time_after[0]}, snapshot_after));
    end
  endtask

endclass

// A long outage of both directions with CTRL.ENABLE clear while the link runs on. Each far end is
// 800 flits ahead when the monitor sees the link again, which reads as behind the highest sequence,
// so only the rule that a long outage always takes the far end's acknowledgement places the
// streams. Both must deliver again after one realign gap each.
class blm_test_long_outage extends blm_test_model_base;

  localparam int OutageFlits = 800;

  int outage_start[NumDir];
  int outage_end[NumDir];
  longint delivered_at_enable[NumDir];
  longint delivered_after[NumDir];
  longint realign_events[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("long_outage", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1500;
    max_cycles = 300_000;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(150, next);
    while (!env.model.confirmed[0] || !env.model.confirmed[1]) @(stepped);

    // Clear the enable with the link paused, then let both directions run on unseen
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    expect_write(RegCtrl, 32'h0);
    for (int d = 0; d < NumDir; d++) begin
      outage_start[d] = env.partners[d].tx_next_abs;
      env.drivers[d].paused = 0;
    end
    while (env.partners[0].tx_next_abs < outage_start[0] + OutageFlits || env.partners[1].tx_next_abs < outage_start[1] + OutageFlits) begin
      @(stepped);
    end
    pause_direction(0);
    pause_direction(1);
    for (int d = 0; d < NumDir; d++) outage_end[d] = env.partners[d].tx_next_abs;
    wait_cycles(300);

    // Set it again and resume at a marker
    expect_write(RegCtrl, 32'h1 << CtrlEnable);
    for (int d = 0; d < NumDir; d++) begin
      delivered_at_enable[d] = env.sb.delivered[d];
      env.drivers[d].sod_next = 1;
      env.drivers[d].paused = 0;
    end
    $display("[%0d] %s: CTRL.ENABLE set again after dir 0 sent %0d to %0d and dir 1 sent %0d to %0d unseen", env.now, name,
             outage_start[0] % SeqMod, (outage_end[0] - 1) % SeqMod, outage_start[1] % SeqMod, (outage_end[1] - 1) % SeqMod);
    run_until_sent(outage_end[0] - env.partners[0].tx_next_abs + env.partners[0].new_payload_count + 200, next);
    for (int d = 0; d < NumDir; d++) delivered_after[d] = env.sb.delivered[d] - delivered_at_enable[d];
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    for (int d = 0; d < NumDir; d++) begin
      realign_events[d] = 0;
      foreach (seen_events[k]) if (seen_events[k].ev.code == EV_GAP_REALIGN && seen_events[k].ev.dir == d) realign_events[d]++;
      $display("%s: dir %0d delivered %0d flits in the 200 after the outage, %0d EV_GAP_REALIGN", name, d, delivered_after[d],
               realign_events[d]);
      if (outage_end[d] - outage_start[d] < OutageFlits) fail($sformatf("dir %0d sent only %0d flits unseen", d, outage_end[d] - outage_start[d]));
      if (delivered_after[d] < 150) fail($sformatf("dir %0d delivered %0d flits in the 200 after the outage", d, delivered_after[d]));
      if (realign_events[d] != 1) fail($sformatf("dir %0d reported %0d EV_GAP_REALIGN, expected 1", d, realign_events[d]));
    end
  endtask

endclass

// NOP dwords between transactions and credit updates with bits 27:16 set. The framer skips every
// NOP, and every update sets its limit whatever bits 27:16 hold, so the legal traffic leaves no
// check unverifiable and the overdrawn posted credits are reported.
class blm_test_txn_fill extends blm_test_txn_base;

  localparam int NopPercent = 30;
  localparam int CreditReserved = 'hA5C;

  function new(virtual blm_tb_if vif);
    super.new("txn_fill", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1200;
    cfg.nop_percent = NopPercent;
    cfg.credit_reserved = CreditReserved;
    cfg.initial_credit[CLASS_POSTED] = 80;
    cfg.credit_step = 8;
  endfunction

  virtual task traffic();
    set_cpl_tick(65536);
    wait_sent(0, 700);
    for (int d = 0; d < NumDir; d++) engine(d).overdraw(CLASS_POSTED, 200);
    $display("[%0d] %s: both partners overdraw their posted credits", env.now, name);
  endtask

  virtual task check();
    super.check();
    $display("%s: %0d%% of the transactions follow a NOP, credit updates carry %03h in bits 27:16", name, NopPercent, CreditReserved);
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d presented %0d EV_CREDIT_OVERFLOW, %0d headers framed by the model", name, d,
               presented(EV_CREDIT_OVERFLOW, d), env.txn_sb.model.counters[d][TXC_HEADERS]);
      if (engine(d).sent_count[TXN_CREDIT] == 0) fail($sformatf("dir %0d sent no credit update", d));
      if (presented(EV_CREDIT_OVERFLOW, d) == 0) fail($sformatf("dir %0d reported none of its credit overflows", d));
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

// A start field changed at the tap to another offset from 0 to 58 in new flits of both directions.
// Each gives one EV_FRAMING_ERROR, the headers that the wrong start locates are counted unchecked
// and not framed, and the next flit is taken up from its own start with no second error.
class blm_test_framing_skip extends blm_test_txn_base;

  localparam int Rounds = 3;
  localparam int Shift = 7;
  localparam logic [11:0] CheckUnchecked = 12'h0AC;

  int forged_seq[NumDir][Rounds];
  int forged_start[NumDir][Rounds];
  int true_start[NumDir][Rounds];
  longint unchecked[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("framing_skip", vif);
  endfunction

  // A framing error is a cause of doubt
  virtual function void configure();
    super.configure();
    certain = 0;
    cfg.new_flits = 1400;
  endfunction

  function blm_ref_code_pkg::flit_t start_mask(int from, int to);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.start = 6'(from ^ to);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  // Pause at a flit boundary, where the next new flit's start is the data still owed
  task forge_round(int round);
    pause_direction(0);
    pause_direction(1);
    for (int d = 0; d < NumDir; d++) begin
      blm_partner tx = env.partners[d];
      true_start[d][round] = engine(d).carry.size();
      if (true_start[d][round] >= PayloadDwords) begin
        forged_seq[d][round] = -1;
        continue;
      end
      forged_start[d][round] = (true_start[d][round] + Shift) % PayloadDwords;
      forged_seq[d][round] = tx.tx_next_abs;
      env.channels[d].force_mask(SEG_TAP, start_mask(true_start[d][round], forged_start[d][round]), tx.tx_next_abs, 0);
    end
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    for (int d = 0; d < NumDir; d++) begin
      if (forged_seq[d][round] < 0) continue;
      while (env.drivers[d].current == null || env.drivers[d].current.abs_seq != forged_seq[d][round]) @(stepped);
      env.sb.forged_tx[d][env.drivers[d].current.tx_index] = 1;
      env.sb.shadow.forged_tx[d][env.drivers[d].current.tx_index] = 1;
      $display("[%0d] %s: flit %0d of dir %0d shows start %0d at the tap instead of %0d", env.now, name, forged_seq[d][round] % SeqMod, d,
               forged_start[d][round], true_start[d][round]);
    end
  endtask

  virtual task traffic();
    for (int round = 0; round < Rounds; round++) begin
      wait_sent(0, 300 * (round + 1));
      forge_round(round);
    end
  endtask

  virtual task check();
    int rounds_made = 0;
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      int expected_events = 0;
      for (int round = 0; round < Rounds; round++) begin
        if (forged_seq[d][round] < 0) continue;
        rounds_made++;
        expected_events++;
      end
      $display("%s: dir %0d presented %0d EV_FRAMING_ERROR for %0d forged starts; the model counts %0d framing errors, %0d unchecked headers",
               name, d, presented(EV_FRAMING_ERROR, d), expected_events, env.txn_sb.model.counters[d][TXC_FRAMING],
               env.txn_sb.model.counters[d][TXC_UNCHECKED]);
      if (presented(EV_FRAMING_ERROR, d) != expected_events) begin
        fail($sformatf("dir %0d presented %0d EV_FRAMING_ERROR, expected %0d", d, presented(EV_FRAMING_ERROR, d), expected_events));
      end
      foreach (env.txn_sb.seen[k]) begin
        event_t ev = env.txn_sb.seen[k].ev;
        bit known = 0;
        if (ev.code != EV_FRAMING_ERROR || ev.dir != d) continue;
        for (int round = 0; round < Rounds; round++) if (forged_seq[d][round] >= 0 && ev.seq == forged_seq[d][round] % SeqMod) known = 1;
        if (!known || ev.count != 1) fail($sformatf("EV_FRAMING_ERROR of dir %0d names flit %0d with count %0d", d, ev.seq, ev.count));
      end
      if (env.txn_sb.model.counters[d][TXC_UNCHECKED] == 0) fail($sformatf("no header of dir %0d was counted unchecked", d));
    end
    if (rounds_made < 4) fail($sformatf("only %0d starts were forged", rounds_made));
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

// FILTER written while a header-only capture records. The direction and class bits act from the
// next record on, and FULL waits for the next ARM, which then records full records.
class blm_test_capture_filter_change extends blm_test_capture_base;

  function new(virtual blm_tb_if vif);
    super.new("capture_filter_change", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 700;
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TX_RETIMER] = 15_000;
      cfg.error_ppm[d][SEG_TAP] = 15_000;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 15_000;
    end
    settle_link = 1;
  endfunction

  virtual task body();
    logic [31:0] changed = (1 << FilterDir0) | (1 << FilterGoodNew) | (1 << FilterBad) | (1 << FilterFull);
    logic [31:0] status;
    bit slverr;
    int split;
    int first_part;

    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 60);

    // Header-only capture of everything, then only new and bad flits of direction 0
    pause_all();
    clear_trigger();
    arm_capture(FilterAll, 256, 255);
    resume_all();
    run_flits(0, 100);
    pause_all();
    split = env.model.flit_log.size();
    cap.collect(env.model.flit_log, cap_first, split - 1);
    first_part = cap.selected.size();
    set_filter(changed);
    cap.filter = changed;
    read_reg(RegCapStatus, status, slverr);
    if (status[3] !== 1'b0) fail($sformatf("CAP_STATUS reads %08h after FILTER.FULL was set while armed", status));
    $display("[%0d] %s: FILTER set to %03h while recording, after %0d records", env.now, name, changed, first_part);
    resume_all();
    run_flits(0, 100);
    pause_all();
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_stopped("capture with FILTER changed", 1000);
    cap.collect(env.model.flit_log, split);
    $display("[%0d] %s: %0d records after the change", env.now, name, cap.selected.size() - first_part);
    if (cap.selected.size() - first_part == 0 || first_part == 0) fail("the stimulus gave no record on one side of the change");
    check_ring("capture with FILTER changed", cap.selected.size(), 0);
    expect_irq("capture with FILTER changed", 0, 1);

    // The next ARM takes FULL
    arm_capture(changed, 256, 255);
    resume_all();
    run_flits(0, 30);
    pause_all();
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_stopped("full capture after the change", 1000);
    cap.collect(env.model.flit_log, cap_first);
    check_ring("full capture after the change", cap.selected.size(), 0);
    expect_irq("full capture after the change", 0, 1);

    resume_all();
    finish_traffic();
  endtask

endclass

// Comparators that never match: DIR 3, SOURCE 3 and a field code outside the table, each with a
// mask of 0 that would otherwise match every item. A comparator on every flit record of either
// direction then fires the trigger within a few cycles of its ARM.
class blm_test_trigger_never extends blm_test_trigger_base;

  localparam int WatchCycles = 2000;

  string cases[4] = '{"DIR 3", "SOURCE 3", "flit field code 9", "event field code 3"};
  int pulses_seen[4];
  longint fired_after = -1;

  function new(virtual blm_tb_if vif);
    super.new("trigger_never", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 800;
  endfunction

  // Arm on comparator k alone and count the pulses while traffic runs, with two flits of
  // direction 0 bad at the tap so that events are presented as well
  task watch(int index, int k);
    int events_before = seen_events.size();
    set_state(0, 8'(1 << k), 0, 0, 1, 1);
    arm_trigger();
    for (int j = 0; j < 2; j++) env.channels[0].force_error(SEG_TAP, ERR_CODEWORD, env.partners[0].tx_next_abs + 20 + 40 * j);
    wait_cycles(WatchCycles);
    pulses_seen[index] = pulses.size();
    events_seen[index] = seen_events.size() - events_before;
    expect_write(RegTrigCtrl, 32'(1 << TrigDisarm));
    trig.armed = 0;
    $display("[%0d] %s: %s: %0d pulses in %0d cycles of traffic with %0d events", env.now, name, cases[index], pulses_seen[index],
             WatchCycles, events_seen[index]);
  endtask

  int events_seen[4];

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 50);
    clear_trigger();
    set_comparator(0, TRIG_FLIT, 3, 0, 32'h0, 32'h0);
    set_comparator(1, trig_source_e'(3), 2, 0, 32'h0, 32'h0);
    set_comparator(2, TRIG_FLIT, 2, 9, 32'h0, 32'h0);
    set_comparator(3, trig_source_e'(2), 2, 3, 32'h0, 32'h0);
    set_comparator(4, TRIG_FLIT, 2, 0, 32'h0, 32'h0);
    for (int k = 0; k < 4; k++) watch(k, k);

    // Every flit record matches comparator 4
    set_state(0, 8'h10, 0, 0, 1, 1);
    arm_trigger();
    wait_pulse(200);
    if (pulses.size() > 0) fired_after = pulses[0] - trig_armed_at;
    $display("[%0d] %s: a comparator on every flit record fired %0d cycles after its ARM", env.now, name, fired_after);
    expect_write(RegIrqStatus, 32'h100);
    finish_traffic();
  endtask

  task finish_traffic();
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    foreach (cases[k]) begin
      if (pulses_seen[k] != 0) fail($sformatf("a comparator with %s fired the trigger %0d times", cases[k], pulses_seen[k]));
      if (events_seen[k] == 0) fail($sformatf("no event was presented while the comparator with %s was watched", cases[k]));
    end
    if (fired_after < 0) fail("a comparator on every flit record did not fire within 200 cycles");
  endtask

endclass

// Beat 0 of a flit, with its start-of-data marker, driven in the flush cycle. PCS beats in the
// flush cycle are ignored, so the marker does not acquire and the flit is not seen. Direction 0
// acquires at its next ordered set instead.
class blm_test_flush_sod_beat extends blm_test_model_base;

  longint sod_in_flush;
  int cut_seq = -1;
  int acquired_near[$];
  longint first_acquired = -1;

  function new(virtual blm_tb_if vif);
    super.new("flush_sod_beat", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 300;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 8;
    max_cycles = 60_000;
  endfunction

  virtual function void on_cycle();
    super.on_cycle();
    if (env.now == env.flush_at && vif.pcs_lmon_valid[0] === 1'b1 && vif.pcs_lmon_sod[0] === 1'b1) begin
      sod_in_flush++;
      if (env.drivers[0].current != null) cut_seq = env.drivers[0].current.abs_seq;
    end
  endfunction

  virtual task body();
    bit slverr;
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    pause_direction(1);
    pause_direction(0);
    wait_cycles(300);

    // The write's setup phase starts in this cycle, so the flush falls two cycles later, where the
    // full credit puts beat 0 of the next flit
    fork
      begin
        @(stepped);
        env.drivers[0].sod_next = 1;
        env.drivers[0].credit = 17;
        env.drivers[0].paused = 0;
      end
    join_none
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr, 4'hF, 1);
    if (slverr) fail("the flush write completes with pslverr");
    wait_cycles(400);
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code != EV_ALIGN_ACQUIRED || seen_events[k].ev.dir != 0 || longint'(seen_events[k].ev.ts) < env.flush_at) continue;
      if (first_acquired < 0) first_acquired = seen_events[k].ev.ts;
    end
    $display("[%0d] %s: flush at %0d with %0d marker beats of dir 0 (flit %0d); first EV_ALIGN_ACQUIRED of dir 0 after it at %0d", env.now,
             name, env.flush_at, sod_in_flush, cut_seq % SeqMod, first_acquired);
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (sod_in_flush != 1) fail($sformatf("%0d marker beats of dir 0 in the flush cycle, expected 1", sod_in_flush));
    if (first_acquired >= 0 && first_acquired <= env.flush_at + 2) begin
      fail($sformatf("dir 0 acquired at %0d on the marker of the flush cycle %0d", first_acquired, env.flush_at));
    end
  endtask

endclass

// Start-of-data markers and ordered sets at flit boundaries while direction 0 is aligned and
// confirmed. Neither is inside a flit, so alignment is kept and no acquisition is counted.
class blm_test_sod_aligned extends blm_test_model_base;

  localparam int Rounds = 4;

  longint acquired[2];
  longint lost[2];
  logic [31:0] status_after[Rounds];

  function new(virtual blm_tb_if vif);
    super.new("sod_aligned", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 500;
    max_cycles = 100_000;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    while (!env.model.confirmed[0]) @(stepped);
    blm_config_reads::counter(this, 0, 12'h00C, acquired[0]);
    blm_config_reads::counter(this, 0, 12'h010, lost[0]);

    // Resume after each pause at a marker, every second time behind ordered sets
    for (int round = 0; round < Rounds; round++) begin
      pause_direction(0);
      wait_cycles(20);
      if (round % 2 == 1) begin
        env.drivers[0].os_while_paused = 2;
        while (env.drivers[0].os_while_paused > 0) @(stepped);
      end
      env.drivers[0].sod_next = 1;
      env.drivers[0].paused = 0;
      wait_cycles(200);
      blm_config_reads::register(this, RegStatus, status_after[round]);
    end
    blm_config_reads::counter(this, 0, 12'h00C, acquired[1]);
    blm_config_reads::counter(this, 0, 12'h010, lost[1]);
    $display("[%0d] %s: %0d markers at flit boundaries: ALIGN_ACQUIRED %0d to %0d, ALIGN_LOST %0d to %0d", env.now, name, Rounds,
             acquired[0], acquired[1], lost[0], lost[1]);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (acquired[1] != acquired[0]) fail($sformatf("ALIGN_ACQUIRED went from %0d to %0d at markers between flits", acquired[0], acquired[1]));
    if (lost[1] != lost[0]) fail($sformatf("ALIGN_LOST went from %0d to %0d at markers between flits", lost[0], lost[1]));
    foreach (status_after[k]) begin
      if (status_after[k][1:0] !== 2'b11) fail($sformatf("STATUS reads %02h after marker %0d between flits", status_after[k][7:0], k));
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

// A flush clears the reads outstanding in the tables, so reads that are never answered and
// were applied before it never time out
class blm_test_flush_read_timer extends blm_test_txn_base;

  localparam int TickCycles = 1024;

  longint flushed_at = -1;
  longint abandoned_before[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("flush_read_timer", vif);
  endfunction

  // The flush is a cause of doubt
  virtual function void configure();
    super.configure();
    certain = 0;
    cfg.new_flits = 900;
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 20;
  endfunction

  virtual task traffic();
    set_cpl_tick(TickCycles);
    wait_sent(0, 300);
    for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_NO_ANSWER, 3);
    wait_sent(0, 400);

    // Flush about a period after the reads, well before they are due
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    flushed_at = env.apb.last_ts + 1;
    for (int d = 0; d < NumDir; d++) abandoned_before[d] = engine(d).breaks_made[BREAK_NO_ANSWER];
    $display("[%0d] %s: flushed at %0d with %0d and %0d reads left unanswered", env.now, name, flushed_at, abandoned_before[0],
             abandoned_before[1]);
    for (int d = 0; d < NumDir; d++) env.drivers[d].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0 || env.drivers[1].os_while_paused > 0) @(stepped);
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  virtual task body();
    super.body();
    env.run_cycles(8 * TickCycles);
  endtask

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d left %0d reads unanswered before the flush, %0d EV_COMPLETION_TIMEOUT presented", name, d,
               abandoned_before[d], presented(EV_COMPLETION_TIMEOUT, d));
      if (abandoned_before[d] == 0) fail($sformatf("dir %0d answered every read before the flush", d));
      if (presented(EV_COMPLETION_TIMEOUT, d) != 0) fail($sformatf("dir %0d reported %0d completion timeouts of reads cleared by the flush", d,
                                                                   presented(EV_COMPLETION_TIMEOUT, d)));
    end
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

// Completions whose requester ID differs from their read's only in bits 15:12, which the 12-bit
// fold of the tables still tells apart, and then in bits 12 and 0 together, which the fold
// cannot see. Only the first kind is a length error.
class blm_test_requester_fold extends blm_test_txn_base;

  localparam int Rounds = 3;

  int errors_first[NumDir];
  int breaks_first[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("requester_fold", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1400;
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
  endfunction

  virtual task traffic();
    cfg.requester_flip = 'h8000;
    for (int round = 1; round <= Rounds; round++) begin
      wait_sent(0, 200 * round);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_REQUESTER);
    end
    wait_sent(0, 200 * Rounds + 150);
    for (int d = 0; d < NumDir; d++) begin
      errors_first[d] = presented(EV_LENGTH_ERROR, d);
      breaks_first[d] = engine(d).breaks_made[BREAK_REQUESTER];
    end
    $display("[%0d] %s: requester bit 15 flipped in %0d and %0d completions, %0d and %0d EV_LENGTH_ERROR", env.now, name,
             breaks_first[0], breaks_first[1], errors_first[0], errors_first[1]);
    cfg.requester_flip = 'h1001;
    for (int round = 1; round <= Rounds; round++) begin
      wait_sent(0, 200 * (Rounds + round) + 150);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_REQUESTER);
    end
  endtask

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      int later = engine(d).breaks_made[BREAK_REQUESTER] - breaks_first[d];
      $display("%s: dir %0d sent %0d completions with bit 15 flipped and %0d with bits 12 and 0 flipped; %0d EV_LENGTH_ERROR in all",
               name, d, breaks_first[d], later, presented(EV_LENGTH_ERROR, d));
      if (breaks_first[d] == 0 || later == 0) fail($sformatf("dir %0d did not flip both kinds of requester", d));
      if (presented(EV_LENGTH_ERROR, d) != breaks_first[d]) begin
        fail($sformatf("dir %0d presented %0d EV_LENGTH_ERROR for %0d completions that the fold tells apart", d,
                       presented(EV_LENGTH_ERROR, d), breaks_first[d]));
      end
    end
  endtask

endclass

// The trigger's own EV_TRIGGER matching an event comparator after a later ARM. The sequencer
// fires on one flit record, is armed again in the cycle of the pulse, and then fires on the
// EV_TRIGGER of the first pulse, two cycles after that event is presented.
class blm_test_trigger_on_trigger extends blm_test_trigger_base;

  longint first_pulse = -1;
  longint second_pulse = -1;
  longint trigger_event_at = -1;

  function new(virtual blm_tb_if vif);
    super.new("trigger_on_trigger", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 400;
  endfunction

  virtual task body();
    bit slverr;
    int seq;
    longint waited = 0;

    start_steps();
    env.traffic_on = 1;
    run_flits(0, 50);
    pause_all();
    seq = env.partners[0].tx_next_abs + 30;
    clear_trigger();
    set_comparator(0, TRIG_EVENT, 0, 0, 32'(EV_TRIGGER), 32'h3F);
    set_comparator(1, TRIG_FLIT, 0, 1, 32'(seq % SeqMod), 32'h3FF);
    set_state(0, 8'h03, 0, 0, 1, 1);
    arm_trigger();
    resume_all();

    // Arm again in the cycle of the first pulse
    while (pulses.size() == 0 && waited++ < 5000) @(stepped);
    if (pulses.size() == 0) begin
      fail($sformatf("no pulse on the record of flit %0d", seq % SeqMod));
      return;
    end
    first_pulse = pulses[0];
    write_reg(RegTrigCtrl, 32'(1 << TrigArm), slverr, 4'hF, 1);
    waited = 0;
    while (pulses.size() < 2 && waited++ < 100) @(stepped);
    if (pulses.size() > 1) second_pulse = pulses[1];
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_TRIGGER && seen_events[k].at >= first_pulse && trigger_event_at < 0) trigger_event_at = seen_events[k].at;
    end
    $display("[%0d] %s: first pulse at %0d on flit %0d, its EV_TRIGGER presented at %0d, second pulse at %0d", env.now, name, first_pulse,
             seq % SeqMod, trigger_event_at, second_pulse);
    expect_write(RegIrqStatus, 32'h100);
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    if (trigger_event_at < 0) fail("the first pulse presented no EV_TRIGGER");
    if (second_pulse < 0) fail("the EV_TRIGGER of the first pulse did not fire the sequencer armed again");
    else if (second_pulse != trigger_event_at + 2) begin
      fail($sformatf("the second pulse came at %0d, expected two cycles after the EV_TRIGGER at %0d", second_pulse, trigger_event_at));
    end
  endtask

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

function automatic blm_test_base make_config_test(string name, virtual blm_tb_if vif);
  case (name)
    "seq_en_off": begin
      blm_test_seq_en_off test = new(vif);
      return test;
    end
    "check_en_off": begin
      blm_test_check_en_off test = new(vif);
      return test;
    end
    "reseed_cfg": begin
      blm_test_reseed_cfg test = new(vif);
      return test;
    end
    "uncorr_limit": begin
      blm_test_uncorr_limit test = new(vif);
      return test;
    end
    "mode_pins": begin
      blm_test_mode_pins test = new(vif);
      return test;
    end
    "nak_timeout_change": begin
      blm_test_nak_timeout_change test = new(vif);
      return test;
    end
    "cpl_tick_round": begin
      blm_test_cpl_tick_round test = new(vif);
      return test;
    end
    "cpl_tick_zero": begin
      blm_test_cpl_tick_zero test = new(vif);
      return test;
    end
    "regs_actions": begin
      blm_test_regs_actions test = new(vif);
      return test;
    end
    "unconfirmed_loss": begin
      blm_test_unconfirmed_loss test = new(vif);
      return test;
    end
    "late_window": begin
      blm_test_late_window test = new(vif);
      return test;
    end
    "width_reserved": begin
      blm_test_width_reserved test = new(vif);
      return test;
    end
    "reset_access": begin
      blm_test_reset_access test = new(vif);
      return test;
    end
    "flush_keeps": begin
      blm_test_flush_keeps test = new(vif);
      return test;
    end
    "long_outage": begin
      blm_test_long_outage test = new(vif);
      return test;
    end
    "txn_fill": begin
      blm_test_txn_fill test = new(vif);
      return test;
    end
    "unsent_boundary": begin
      blm_test_unsent_boundary test = new(vif);
      return test;
    end
    "framing_skip": begin
      blm_test_framing_skip test = new(vif);
      return test;
    end
    "idle_seq": begin
      blm_test_idle_seq test = new(vif);
      return test;
    end
    "capture_filter_change": begin
      blm_test_capture_filter_change test = new(vif);
      return test;
    end
    "trigger_never": begin
      blm_test_trigger_never test = new(vif);
      return test;
    end
    "flush_sod_beat": begin
      blm_test_flush_sod_beat test = new(vif);
      return test;
    end
    "sod_aligned": begin
      blm_test_sod_aligned test = new(vif);
      return test;
    end
    "nak_repeat": begin
      blm_test_nak_repeat test = new(vif);
      return test;
    end
    "flush_nak_timer": begin
      blm_test_flush_nak_timer test = new(vif);
      return test;
    end
    "flush_read_timer": begin
      blm_test_flush_read_timer test = new(vif);
      return test;
    end
    "nak_retire": begin
      blm_test_nak_retire test = new(vif);
      return test;
    end
    "requester_fold": begin
      blm_test_requester_fold test = new(vif);
      return test;
    end
    "trigger_on_trigger": begin
      blm_test_trigger_on_trigger test = new(vif);
      return test;
    end
    "ack_unsent_seq_off": begin
      blm_test_ack_unsent_seq_off test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
