// Events lost in the merging queues

// Event code and the counter that its events carry, each issued with a count of 1
class blm_lost_pairing;
  event_code_e code;
  string counter;
  logic [11:0] offset;
  bit merging;

  function new(event_code_e code, string counter, logic [11:0] offset, bit merging);
    this.code = code;
    this.counter = counter;
    this.offset = offset;
    this.merging = merging;
  endfunction
endclass

// The checkers of both directions keep the merger busy while cuts, NAK timers, completion timeouts
// and gaps add events of the merging queues. EVENT_LOST must count every event a queue lost.
class blm_test_event_lost_merge extends blm_test_txn_base;

  localparam logic [11:0] RegNakTimeout = 12'h040;
  localparam logic [11:0] RegUnchecked = 12'h0AC;

  // Run every NAK timer out before its replay can return, which takes twice the far delay
  localparam int NakTimeout = 48;
  localparam int CplTick = 1024;
  localparam int WarmFlits = 200;
  localparam int FloodFlits = 3000;
  localparam int GapFlits = 400;
  localparam int RoundCycles = 600;
  localparam int RoundsPerBatch = 20;
  localparam int AbandonFlits = 4;
  localparam int AbandonReads = 15;
  localparam int AbandonBatches = 2;
  localparam int TapErrorPpm = 150_000;
  localparam int ReusesPerFlit = 2;

  // Let every write overdraw, because the far end's grants follow the writes it accepts
  localparam int OverdraftCredits = 200_000;

  bit flood;
  longint last_flit[NumDir];
  int cuts[NumDir];
  int far_losses[NumDir];
  int abandon_first[NumDir];
  longint trigger_pulses;

  blm_lost_pairing pairings[$];

  function new(virtual blm_tb_if vif);
    super.new("event_lost_merge", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = WarmFlits + FloodFlits + GapFlits;

    // Fill flits with short writes and few reads
    cfg.weight_write = 85;
    cfg.weight_read = 15;
    cfg.fill = 100;
    cfg.max_len = 16;
    cfg.long_percent = 0;
    cfg.initial_credit[CLASS_POSTED] = 80;
    cfg.initial_credit[CLASS_NONPOSTED] = 512;
    cfg.initial_credit[CLASS_COMPLETION] = 4096;
    cfg.credit_step = 8;

    // Send a beat every cycle, with the NAK round trip under the far receiver's hold
    for (int d = 0; d < NumDir; d++) begin
      cfg.beat_every_cycle[d] = 1;
      cfg.far_delay[d] = 72;
    end
    certain = 0;
    max_cycles = 300_000;
  endfunction

  // Keep rule breaks and tag reuses waiting in both partners
  virtual function void on_cycle();
    super.on_cycle();
    if (vif.released === 1'b1 && vif.lmon_host_trigger === 1'b1) trigger_pulses++;
    if (!flood) return;
    for (int d = 0; d < NumDir; d++) begin
      blm_txn_engine side = engine(d);
      if (env.partners[d].new_payload_count == last_flit[d]) continue;
      last_flit[d] = env.partners[d].new_payload_count;
      if (side.pending_break[BREAK_UNEXPECTED] < 2) side.break_rule(BREAK_UNEXPECTED);
      if (side.pending_break[BREAK_LONG] < 2) side.break_rule(BREAK_LONG);
      if (!env.partners[d].plans.exists(env.partners[d].tx_next_abs + 1)) begin
        blm_txn_plan plan = env.partners[d].plan_flit(env.partners[d].tx_next_abs + 1);
        plan.reads = ReusesPerFlit;
        plan.reuse = 1;
      end
    end
  endfunction

  task set_nak_timeout(int cycles);
    expect_write(RegNakTimeout, 32'(cycles));
    $display("[%0d] %s: NAK_TIMEOUT set to %0d cycles", env.now, name, cycles);
  endtask

  // Cut the next flit of a direction with the marker of the one after it
  task cut_flit(int d);
    env.drivers[d].marker_cut_beat = 3;
    while (env.drivers[d].marker_cut_beat >= 0) @(stepped);
    cuts[d]++;
    $display("[%0d] %s: a start-of-data marker cuts a flit of dir %0d", env.now, name, d);
  endtask

  // Lose flits N and N+2 at the far receiver alone, which sends a selective and then a go-back NAK
  // for N. The monitor sees both flits good, so it holds nothing.
  task lose_at_far_end(int d);
    int first = env.partners[d].tx_next_abs + 2;
    env.channels[d].force_error(SEG_RETIMER_RX, ERR_TWO, first);
    env.channels[d].force_error(SEG_RETIMER_RX, ERR_TWO, first + 2);
    far_losses[d] += 2;
    $display("[%0d] %s: flits %0d and %0d of dir %0d will be lost at the far receiver only", env.now, name,
             first % SeqMod, (first + 2) % SeqMod, d);
  endtask

  // Plan reads that the far side never answers, due three to four ticks later
  task abandon_reads(int d);
    abandon_first[d] = env.partners[d].tx_next_abs + 2;
    for (int k = 0; k < AbandonFlits; k++) begin
      blm_txn_plan plan = env.partners[d].plan_flit(abandon_first[d] + k);
      plan.reads = AbandonReads;
      plan.abandon = 1;
    end
    $display("[%0d] %s: flits %0d to %0d of dir %0d carry %0d reads that are never answered", env.now, name,
             abandon_first[d] % SeqMod, (abandon_first[d] + AbandonFlits - 1) % SeqMod, d, AbandonFlits * AbandonReads);
  endtask

  function void progress(string phase);
    $display("[%0d] %s: %s: %0d events presented, %0d + %0d new flits sent", env.now, name, phase, env.sb.presented,
             env.partners[0].new_payload_count, env.partners[1].new_payload_count);
  endfunction

  virtual task traffic();
    int round = 0;
    int batches = 0;

    set_nak_timeout(NakTimeout);
    set_cpl_tick(CplTick);
    wait_sent(0, WarmFlits);
    progress("warm-up done");

    // Start the flood
    for (int d = 0; d < NumDir; d++) begin
      last_flit[d] = env.partners[d].new_payload_count;
      engine(d).overdraw(CLASS_POSTED, OverdraftCredits);
    end
    flood = 1;
    while (env.partners[0].new_payload_count < WarmFlits + FloodFlits) begin
      int d = round % NumDir;

      // Abandon reads now and then
      if (round == RoundsPerBatch * batches && batches < AbandonBatches) begin
        for (int side = 0; side < NumDir; side++) abandon_reads(side);
        batches++;
      end

      // Cut a flit, or lose flits at the far end, in each direction in turn
      if ((round / NumDir) % 2 == 0) cut_flit(d);
      else lose_at_far_end(d);
      round++;
      wait_cycles(RoundCycles);
      if (round % 8 == 0) progress("flood");
    end
    progress("flood done");

    // Lose flits at the monitor alone
    for (int d = 0; d < NumDir; d++) cfg.error_ppm[d][SEG_TAP] = TapErrorPpm;
    while (env.partners[0].new_payload_count < WarmFlits + FloodFlits + GapFlits) @(stepped);

    // End the flood
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TAP] = 0;
      engine(d).overdraw_left[CLASS_POSTED] = 0;
      engine(d).pending_break[BREAK_CREDIT] = 0;
    end
    flood = 0;
    progress("gaps done");
  endtask

  virtual task body();
    env.merger_loss_allowed = 1;
    env.sb.loss_allowed = 1;
    env.sb.timer_wait_allowed = 1;
    super.body();
  endtask

  function void add_pairing(event_code_e code, string counter, logic [11:0] offset, bit merging);
    blm_lost_pairing pairing = new(code, counter, offset, merging);
    pairings.push_back(pairing);
  endfunction

  // Pair each count-1 code with its counter, at the offsets of dir 0
  function void add_pairings();
    pairings.delete();
    add_pairing(EV_ALIGN_LOST, "ALIGN_LOST", 12'h010, 1);
    add_pairing(EV_ALIGN_ACQUIRED, "ALIGN_ACQUIRED", 12'h00C, 1);
    add_pairing(EV_GEARBOX_OVERFLOW, "ALIGN_OVERFLOW", 12'h014, 1);
    add_pairing(EV_LATE_REPLAY, "REBUILD_LATE_REPLAY", 12'h084, 1);
    add_pairing(EV_NAK_NO_REPLAY, "MATCH_NAK_NO_REPLAY", 12'h09C, 1);
    add_pairing(EV_COMPLETION_TIMEOUT, "CHECK_TIMEOUT", 12'h0C0, 1);
    add_pairing(EV_FLIT_UNCORRECTABLE, "CRC_UNCORRECTABLE", 12'h02C, 0);
    add_pairing(EV_FLIT_MISCORRECTED, "CRC_MISCORRECTED", 12'h030, 0);
    add_pairing(EV_FLIT_CRC_ERROR, "CRC_ERROR", 12'h034, 0);
    add_pairing(EV_FLIT_RESERVED, "TRACK_RESERVED", 12'h054, 0);
    add_pairing(EV_ACK_UNSENT, "TRACK_ACK_UNSENT", 12'h064, 0);
    add_pairing(EV_REPLAY_MISMATCH, "MATCH_MISMATCH", 12'h094, 0);
    add_pairing(EV_REPLAY_UNSENT, "MATCH_UNSENT", 12'h098, 0);
    add_pairing(EV_FRAMING_ERROR, "FRAME_ERROR", 12'h0A8, 0);
  endfunction

  function longint shown(event_code_e code, int d, bit events = 0);
    if (!env.sb.counts_by_dir.exists(code)) return 0;
    return events ? env.sb.events_by_dir[code][d] : env.sb.counts_by_dir[code][d];
  endfunction

  // Events the models expected of a count-1 code that never came. The transaction model predicts
  // every completion timeout, the link model the rest.
  function longint missed(event_code_e code, int d);
    longint found = 0;
    if (code != EV_COMPLETION_TIMEOUT) return env.sb.missed_events.exists(code) ? env.sb.missed_events[code][d] : 0;
    foreach (env.txn_sb.model.timeouts[j]) begin
      if (env.txn_sb.model.timeouts[j].dir == d && env.txn_sb.model.timeouts[j].seen == 0) found++;
    end
    return found;
  endfunction

  virtual task check();
    event_code_e checker_codes[4] = '{EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR};
    logic [11:0] checker_offsets[4] = '{12'h0B0, 12'h0B4, 12'h0B8, 12'h0BC};
    event_code_e gap_codes[3] = '{EV_GAP_LOST, EV_GAP_OVERFLOW, EV_GAP_REALIGN};
    longint counter[event_code_e][NumDir];
    longint lost[event_code_e][NumDir];
    longint merging_lost = 0;
    longint merger_lost = 0;
    longint log_lost;
    longint expected;
    longint stable_presented;
    logic [31:0] data;
    logic [31:0] event_lost;
    logic [31:0] irq_status;
    longint unchecked[NumDir];
    bit slverr;

    super.check();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d: %0d cuts, %0d flits lost at the far receiver alone, %0d reads abandoned", name, d, cuts[d],
               far_losses[d], engine(d).abandoned_count);
      expect_broken(d, BREAK_CREDIT, EV_CREDIT_OVERFLOW);
      expect_broken(d, BREAK_TAG_REUSE, EV_TAG_REUSE);
      expect_broken(d, BREAK_UNEXPECTED, EV_UNEXPECTED_COMPLETION);
      expect_broken(d, BREAK_LONG, EV_LENGTH_ERROR);
    end

    // Snapshot the quiet link
    add_pairings();
    stable_presented = env.sb.presented;
    start_steps();
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));
    $display("[%0d] %s: snapshot taken with the link paused", env.now, name);
    for (int d = 0; d < NumDir; d++) begin
      foreach (pairings[k]) begin
        read_reg(RegStatsDir + RegStatsStride * d + pairings[k].offset, data, slverr);
        if (slverr) fail($sformatf("%s dir %0d read completes with pslverr", pairings[k].counter, d));
        counter[pairings[k].code][d] = data;
      end
      foreach (checker_codes[c]) begin
        read_reg(RegStatsDir + RegStatsStride * d + checker_offsets[c], data, slverr);
        if (slverr) fail($sformatf("checker counter at 0x%03h dir %0d read completes with pslverr", checker_offsets[c], d));
        counter[checker_codes[c]][d] = data;
      end
    end
    for (int d = 0; d < NumDir; d++) begin
      read_reg(RegStatsDir + RegStatsStride * d + RegUnchecked, data, slverr);
      unchecked[d] = data;
    end
    read_reg(RegEventLost, event_lost, slverr);
    read_reg(RegIrqStatus, irq_status, slverr);
    stop_steps();
    if (env.sb.presented != stable_presented) begin
      fail($sformatf("%0d events were presented after the link was paused", env.sb.presented - stable_presented));
    end

    // Count losses of count-1 codes
    $display("code                       dir  counter  presented  carried     lost  model");
    foreach (pairings[k]) begin
      event_code_e code = pairings[k].code;
      for (int d = 0; d < NumDir; d++) begin
        lost[code][d] = counter[code][d] - shown(code, d);
        show_line(code, d, counter[code][d], lost[code][d], missed(code, d));
        if (lost[code][d] < 0) begin
          fail($sformatf("%s dir %0d: presented events carry %0d, %s counts only %0d", code.name(), d, shown(code, d),
                         pairings[k].counter, counter[code][d]));
        end
      end
      if (code == EV_COMPLETION_TIMEOUT) begin
        for (int d = 0; d < NumDir; d++) begin
          if (lost[code][d] != missed(code, d)) begin
            fail($sformatf("%s dir %0d: %0d lost by the counter, the transaction model misses %0d", code.name(), d,
                           lost[code][d], missed(code, d)));
          end
        end
      end
      if (env.sb.count_peak.exists(code) && pairings[k].merging && env.sb.count_peak[code] >= 255) begin
        fail($sformatf("a presented %s carries a saturated count, so its losses cannot be told", code.name()));
      end
      if (env.sb.count_peak.exists(code) && !pairings[k].merging && env.sb.count_peak[code] != 1) begin
        fail($sformatf("a presented %s carries a count of %0d, its queue never merges", code.name(),
                       env.sb.count_peak[code]));
      end
    end

    // Count lost checker events, each presented whole or lost
    foreach (checker_codes[c]) begin
      event_code_e code = checker_codes[c];
      for (int d = 0; d < NumDir; d++) begin
        longint lost_count = 0;
        lost[code][d] = 0;
        foreach (env.txn_sb.model.expect_order[j]) begin
          blm_txn_expect entry = env.txn_sb.model.expect_order[j];
          if (entry.code != code || entry.dir != d || entry.seen != 0) continue;
          lost[code][d]++;
          lost_count += entry.count;
        end
        show_line(code, d, counter[code][d], lost[code][d]);
        if (counter[code][d] - shown(code, d) != lost_count) begin
          fail($sformatf("%s dir %0d: counter %0d less %0d presented leaves %0d, the %0d lost events carry %0d",
                         code.name(), d, counter[code][d], shown(code, d), counter[code][d] - shown(code, d),
                         lost[code][d], lost_count));
        end
      end
    end

    // Count lost gap events
    foreach (gap_codes[c]) begin
      event_code_e code = gap_codes[c];
      for (int d = 0; d < NumDir; d++) begin
        lost[code][d] = env.sb.missed_gap_events.exists(code) ? env.sb.missed_gap_events[code][d] : 0;
        show_line(code, d, -1, lost[code][d]);
      end
    end

    // Refuse saturated counters, overruns, realigns and triggers, which have no exact count here
    foreach (counter[code]) begin
      for (int d = 0; d < NumDir; d++) begin
        if (counter[code][d] == 65535) fail($sformatf("the counter of %s dir %0d is saturated", code.name(), d));
      end
    end
    for (int d = 0; d < NumDir; d++) begin
      if (env.sb.gap_seqs[d][GAP_REALIGN] != 0 || shown(EV_GAP_REALIGN, d, 1) != 0 || lost[EV_GAP_REALIGN][d] != 0) begin
        fail($sformatf("dir %0d lost its sequence state, and the flood is meant to keep it", d));
      end
      if (unchecked[d] != 0 || shown(EV_CHECK_OVERRUN, d, 1) != 0) begin
        fail($sformatf("dir %0d left %0d headers unchecked in %0d overrun events, which this test cannot account for",
                       d, unchecked[d], shown(EV_CHECK_OVERRUN, d, 1)));
      end
      if (shown(EV_TRIGGER, d, 1) != 0) fail($sformatf("%0d EV_TRIGGER presented, the trigger was never armed",
                                                       shown(EV_TRIGGER, d, 1)));
    end
    if (trigger_pulses != 0) fail($sformatf("the trigger fired %0d times, it was never armed", trigger_pulses));

    // Add up and compare
    foreach (lost[code]) begin
      for (int d = 0; d < NumDir; d++) begin
        merger_lost += lost[code][d];
        if (merging_code(code)) merging_lost += lost[code][d];
      end
    end
    log_lost = env.sb.presented > EvlogDepth ? env.sb.presented - EvlogDepth : 0;
    if (env.event_lost_at_log != (log_lost > 65535 ? 65535 : log_lost)) begin
      fail("events were presented after the end checks read EVENT_LOST and emptied the log");
    end
    expected = log_lost + merger_lost;
    if (expected > 65535) expected = 65535;
    $display("%s: %0d events presented, %0d refused by the full log, %0d lost in the merger (%0d of them in merging queues)",
             name, env.sb.presented, log_lost, merger_lost, merging_lost);
    $display("%s: EVENT_LOST reads %0d, expected %0d; IRQ_STATUS reads %03h", name, event_lost, expected, irq_status);

    if (event_lost !== 32'(expected)) fail($sformatf("EVENT_LOST reads %0d, expected %0d", event_lost, expected));
    if (env.event_lost != longint'(event_lost)) begin
      fail($sformatf("EVENT_LOST read %0d at the end checks and %0d now", env.event_lost, event_lost));
    end
    if (irq_status[1] !== 1'b1) fail("IRQ_STATUS.EVENT_LOST is clear");
    if (merging_lost == 0) fail("the merging queues lost no event, so the flood did not fill them");

    // Require a loss in each merging queue that the flood fills
    begin
      longint timer_lost = lost[EV_COMPLETION_TIMEOUT][0] + lost[EV_COMPLETION_TIMEOUT][1];
      for (int d = 0; d < NumDir; d++) begin
        longint align_lost = lost[EV_ALIGN_LOST][d] + lost[EV_ALIGN_ACQUIRED][d] + lost[EV_GEARBOX_OVERFLOW][d];
        longint checker_lost = 0;
        foreach (checker_codes[c]) checker_lost += lost[checker_codes[c]][d];
        if (align_lost == 0) fail($sformatf("the aligner queue of dir %0d lost no event", d));
        if (lost[EV_NAK_NO_REPLAY][d] == 0) fail($sformatf("no EV_NAK_NO_REPLAY of dir %0d was lost", d));
        if (checker_lost == 0) fail($sformatf("the checker queue of dir %0d lost no event", d));
      end
      if (timer_lost == 0) fail("the completion timer queue lost no event");
    end
  endtask

  function bit merging_code(event_code_e code);
    return code inside {EV_ALIGN_LOST, EV_ALIGN_ACQUIRED, EV_GEARBOX_OVERFLOW, EV_GAP_LOST, EV_GAP_OVERFLOW,
                        EV_GAP_REALIGN, EV_LATE_REPLAY, EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION,
                        EV_LENGTH_ERROR, EV_NAK_NO_REPLAY, EV_COMPLETION_TIMEOUT};
  endfunction

  // Print one code and direction: the counter (- where the code has none), the events presented, the
  // counts they carry, the events lost, and the events the link model expected that never came (-
  // where the transaction model or the gap prediction gives the losses itself)
  function void show_line(event_code_e code, int d, longint count, longint lost_events, longint model_missed = -1);
    string name_text = code.name();
    while (name_text.len() < 26) name_text = {name_text, " "};
    $display("%s %4d %8s %10d %8d %8d %6s", name_text, d, count < 0 ? "-" : $sformatf("%0d", count), shown(code, d, 1),
             shown(code, d), lost_events, model_missed < 0 ? "-" : $sformatf("%0d", model_missed));
  endfunction

endclass
