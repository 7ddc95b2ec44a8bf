// Events lost in the merger queues

typedef class blm_test_event_lost_flit;

class blm_event_lost_shaper extends blm_flit_shaper;

  blm_test_event_lost_flit test;

  function new(blm_test_event_lost_flit test);
    this.test = test;
  endfunction

  virtual function void shape(blm_flit_rec rec);
    test.shape(rec);
  endfunction

endclass

// Both directions at one beat a cycle. Every idle flit is changed at the tap only, in turn into a
// CRC error, an FEC error, a reserved flit or a replay of an older flit with other content, and
// the trigger is armed every four cycles on a state that fires at once. Every 600 cycles a new
// flit of each direction is lost before the monitor, so the flits behind it drain back to back
// once its selective replay comes. In the first half every new flit also carries checker
// violations, because round robin serves the queues of one event per flit in time, and in the
// second half every second new flit claims that its payload continues a transaction. EVENT_LOST
// must count exactly the events that the merger lost and those that the full log refused.
class blm_test_event_lost_flit extends blm_test_txn_base;

  localparam int WarmFlits = 300;
  localparam int CheckerCycles = 12_000;
  localparam int FramingCycles = 12_000;
  localparam int Overdraft = 64;
  localparam int HoldSpacing = 600;
  localparam int QuietCycles = 1_000;
  localparam int ArmPeriod = 4;

  // Replays are forged of flits at least this far behind the newest one, and at most as far as
  // the reach, so that each original was seen good and still holds its table entry
  localparam int ReplayBehind = 64;
  localparam int ReplayReach = 200;

  localparam logic [11:0] RegStateCount0 = 12'h194;
  localparam int IrqEventLost = 1;

  // Ways of changing an idle flit at the tap, taken in turn per direction
  localparam int ForgeCrc = 0;
  localparam int ForgeReserved = 1;
  localparam int ForgeTwo = 2;
  localparam int ForgeReplay = 3;
  localparam int ForgeThree = 4;
  localparam int ForgeKinds = 5;
  string forge_names[ForgeKinds] = '{"CRC error", "reserved", "two symbol errors", "replay with other content",
                                     "three symbol errors"};

  // Codes whose every event has a count of 1 and whose queues never merge, with the counter of
  // each (offset in a direction's statistics block). The trigger has no counter, so its pulses
  // on lmon_host_trigger stand for it.
  localparam int Codes = 10;
  localparam int NakCode = 8;
  event_code_e codes[Codes] = '{EV_FLIT_UNCORRECTABLE, EV_FLIT_MISCORRECTED, EV_FLIT_CRC_ERROR, EV_FLIT_RESERVED,
                                EV_ACK_UNSENT, EV_REPLAY_MISMATCH, EV_REPLAY_UNSENT, EV_FRAMING_ERROR,
                                EV_NAK_NO_REPLAY, EV_TRIGGER};
  string counter_names[Codes] = '{"CRC_UNCORRECTABLE", "CRC_MISCORRECTED", "CRC_ERROR", "TRACK_RESERVED",
                                  "TRACK_ACK_UNSENT", "MATCH_MISMATCH", "MATCH_UNSENT", "FRAME_ERROR",
                                  "MATCH_NAK_NO_REPLAY", "trigger pulses"};
  logic [11:0] counter_offsets[Codes] = '{12'h02C, 12'h030, 12'h034, 12'h054, 12'h064, 12'h094, 12'h098, 12'h0A8,
                                          12'h09C, 12'h000};

  // Counters that must stay at 0, because their sources must issue nothing in this flood
  localparam int QuietCounters = 6;
  string quiet_names[QuietCounters] = '{"ALIGN_LOST", "ALIGN_OVERFLOW", "REBUILD_GAP", "REBUILD_LATE_REPLAY",
                                        "CHECK_UNCHECKED", "CHECK_TIMEOUT"};
  logic [11:0] quiet_offsets[QuietCounters] = '{12'h010, 12'h014, 12'h080, 12'h084, 12'h0AC, 12'h0C0};
  localparam logic [11:0] AlignAcquiredOffset = 12'h00C;

  // Checker codes, whose events carry the number of violations, so that their losses are taken
  // from the reference model's predictions and held to the counters by their counts
  localparam int CheckerCodes = 4;
  event_code_e checker_codes[CheckerCodes] = '{EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION,
                                               EV_LENGTH_ERROR};
  string checker_names[CheckerCodes] = '{"CHECK_CREDIT_OVERFLOW", "CHECK_TAG_REUSE", "CHECK_UNEXPECTED",
                                         "CHECK_LENGTH_ERROR"};
  logic [11:0] checker_offsets[CheckerCodes] = '{12'h0B0, 12'h0B4, 12'h0B8, 12'h0BC};
  localparam longint Saturated = 65535;

  blm_event_lost_shaper shaper;
  bit flooding;
  bit checker_breaks;
  bit start_breaks;
  int next_kind[NumDir];
  int forged[NumDir][ForgeKinds];
  int replay_next[NumDir];
  int reserved_turn[NumDir];
  int starts_broken[NumDir];
  int arms;
  int holds[NumDir];
  longint pulses;
  longint last_pulse;
  longint pulse_gap = 1_000_000;
  bit was_high;

  // Predictions of the reference model that no presented event carried, per code and direction
  longint unpresented[Codes][NumDir];

  // Losses in the merger found by the end checks, per code and direction
  longint lost[Codes][NumDir];
  longint checker_lost[CheckerCodes][NumDir];

  function new(virtual blm_tb_if vif);
    super.new("event_lost_flit", vif);
  endfunction

  // A framing error puts the tag tables in doubt, so checks may be unverifiable
  virtual function void configure();
    super.configure();
    certain = 0;
    cfg.new_flits = 100_000;
    cfg.density = 50;
    cfg.fill = 60;
    cfg.weight_write = 50;
    cfg.weight_read = 50;
    cfg.long_percent = 0;
    cfg.max_len = 4;
    cfg.initial_credit[CLASS_POSTED] = 32;
    cfg.credit_step = 8;
    cfg.beat_every_cycle = '{1, 1};
    cfg.far_delay = '{72, 72};
    max_cycles = 120_000;
  endfunction

  // Change one idle transmission at the tap, or break the start of a new one
  virtual function void shape(blm_flit_rec rec);
    int d = rec.dir;
    int kind;

    if (!flooding) return;

    if (rec.payload) begin
      if (!rec.hdr.replay) break_next(d, rec.abs_seq);
      return;
    end

    kind = next_kind[d];
    next_kind[d] = (kind + 1) % ForgeKinds;
    if (kind == ForgeReplay && !pick_replay(d, rec.abs_seq)) kind = ForgeCrc;
    case (kind)
      ForgeCrc: env.channels[d].force_error(SEG_TAP, ERR_CODEWORD, 0, 0, rec.tx_index);
      ForgeTwo: env.channels[d].force_error(SEG_TAP, ERR_TWO, 0, 0, rec.tx_index);
      ForgeThree: env.channels[d].force_error(SEG_TAP, ERR_THREE, 0, 0, rec.tx_index);
      ForgeReserved: begin
        mark_forged(d, rec.tx_index);
        env.channels[d].force_mask(SEG_TAP, reserved_mask(reserved_turn[d]), 0, 0, rec.tx_index);
        reserved_turn[d] = (reserved_turn[d] + 1) % 7;
      end
      default: begin
        mark_forged(d, rec.tx_index);
        env.channels[d].force_mask(SEG_TAP, replay_mask(rec.hdr.seq, replay_next[d] % SeqMod), 0, 0, rec.tx_index);
        replay_next[d]++;
      end
    endcase
    forged[d][kind]++;
  endfunction

  // Ask for the rule breaks of the next new flit. A broken start follows only a flit that kept its
  // own, because the framer compares no start while it is out of step.
  function void break_next(int d, int abs_seq);
    blm_txn_engine txn = engine(d);
    blm_txn_plan plan;
    if (txn.start_broken.exists(abs_seq)) starts_broken[d]++;
    if (start_breaks && !txn.start_broken.exists(abs_seq) && txn.pending_break[BREAK_START] == 0) begin
      txn.break_rule(BREAK_START);
    end
    if (!checker_breaks) return;
    plan = env.partners[d].plan_flit(env.partners[d].tx_next_abs);
    plan.reads = 1;
    plan.reuse = 1;
    plan.short_completion = 1;
    if (txn.overdraw_left[CLASS_POSTED] < Overdraft) txn.overdraw(CLASS_POSTED, Overdraft);
    if (txn.pending_break[BREAK_UNEXPECTED] == 0) txn.break_rule(BREAK_UNEXPECTED);
    if (txn.pending_break[BREAK_REQUESTER] == 0) txn.break_rule(BREAK_REQUESTER);
  endfunction

  // Take the next sequence to replay, never one replayed before
  function bit pick_replay(int d, int newest);
    if (replay_next[d] < newest - ReplayReach) replay_next[d] = newest - ReplayReach;
    return replay_next[d] <= newest - ReplayBehind;
  endfunction

  function void mark_forged(int d, int tx_index);
    env.sb.forged_tx[d][tx_index] = 1;
    env.sb.shadow.forged_tx[d][tx_index] = 1;
  endfunction

  // Give an idle flit one of the six reserved types, or the reserved NAK kind
  function blm_ref_code_pkg::flit_t reserved_mask(int turn);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    if (turn == 6) delta.nak = 2'(NAK_RSVD);
    else delta.ftype = 3'(2 + turn) ^ 3'(FTYPE_IDLE);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  // Turn an idle flit into a replay of an older flit, sealed so that it stays good. Its payload
  // of NOP dwords gives it another content signature than the original.
  function blm_ref_code_pkg::flit_t replay_mask(int idle_seq, int replay_seq);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.ftype = FTYPE_IDLE ^ FTYPE_PAYLOAD;
    delta.replay = 1'b1;
    delta.seq = WireSeqW'(idle_seq ^ replay_seq);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  // Count the trigger pulses and expect the EV_TRIGGER of each
  virtual function void on_cycle();
    super.on_cycle();
    if (vif.released !== 1'b1) return;
    if (vif.lmon_host_trigger === 1'b1) begin
      if (was_high) fail($sformatf("lmon_host_trigger is high in two cycles in a row at %0d", env.now));
      if (pulses > 0 && env.now - last_pulse < pulse_gap) pulse_gap = env.now - last_pulse;
      pulses++;
      last_pulse = env.now;
      env.sb.expect_event(EV_TRIGGER, 0, 0, env.now);
    end
    was_high = vif.lmon_host_trigger === 1'b1;
  endfunction

  // Keep the trigger firing until the flood ends. A write takes three cycles, and one more keeps
  // each EV_TRIGGER out of the repeat window of the one before.
  task arm_until(longint end_at);
    while (env.now < end_at) begin
      expect_write(RegTrigCtrl, 32'(1 << TrigArm));
      arms++;
      @(stepped);
    end
  endtask

  // Lose a new flit of each direction before the monitor and the far end
  task lose_flits(longint end_at);
    while (env.now + HoldSpacing < end_at) begin
      for (int d = 0; d < NumDir; d++) begin
        env.channels[d].force_error(SEG_TX_RETIMER, ERR_TWO, env.partners[d].tx_next_abs + 2);
        holds[d]++;
      end
      wait_cycles(HoldSpacing);
    end
  endtask

  // Take over the model's expected events of the counted codes that were never presented, so that
  // the end checks can hold them to the counters instead
  function void take_unpresented();
    foreach (codes[c]) begin
      for (int d = 0; d < NumDir; d++) begin
        string prefix = $sformatf("%s/%0d/", codes[c].name(), d);
        string keys[$];
        unpresented[c][d] = 0;
        foreach (env.sb.expected_events[key]) begin
          if (key.len() >= prefix.len() && key.substr(0, prefix.len() - 1) == prefix) keys.push_back(key);
        end

        // Empty the time queues outside the walk, which Verilator reads as constant
        foreach (keys[k]) begin
          unpresented[c][d] += env.sb.expected_events[keys[k]];
          env.sb.expected_events[keys[k]] = 0;
          env.sb.expected_event_ts[keys[k]] = {};
        end
      end
    end
  endfunction

  virtual task body();
    env.txn_sb.required = 1;
    env.merger_loss_allowed = 1;
    shaper = new(this);
    env.shaper = shaper;
    start_steps();

    // Stop aging, so that no read times out, and set a trigger state that fires in the cycle
    // after each ARM
    set_cpl_tick(0);
    expect_write(RegStateCond0, blm_trig_model::condition(8'h00, 1, 0, 1));
    expect_write(RegStateCount0, 32'h1);
    $display("[%0d] %s: trigger state 0 fires at once", env.now, name);

    env.traffic_on = 1;
    wait_sent(0, WarmFlits);
    wait_sent(1, WarmFlits);
    for (int d = 0; d < NumDir; d++) replay_next[d] = env.partners[d].tx_next_abs - ReplayReach;
    flooding = 1;
    checker_breaks = 1;
    $display("[%0d] %s: flood starts, with checker violations for %0d cycles", env.now, name, CheckerCycles);
    fork
      arm_until(env.now + CheckerCycles);
      lose_flits(env.now + CheckerCycles);
    join
    $display("[%0d] %s: %0d and %0d new flits of dir 0 and 1 lost before the monitor", env.now, name, holds[0], holds[1]);

    // A framing error puts the tag tables in doubt, so the broken starts follow the violations
    checker_breaks = 0;
    start_breaks = 1;
    $display("[%0d] %s: flood goes on, with broken starts for %0d cycles", env.now, name, FramingCycles);
    fork
      arm_until(env.now + FramingCycles);
      lose_flits(env.now + FramingCycles);
    join
    flooding = 0;
    start_breaks = 0;
    for (int d = 0; d < NumDir; d++) engine(d).generate_new = 0;
    $display("[%0d] %s: flood ends after %0d ARM writes and %0d trigger pulses, at least %0d cycles apart", env.now, name,
             arms, pulses, pulse_gap);
    if (pulses != arms) fail($sformatf("%0d ARM writes gave %0d trigger pulses, one each expected", arms, pulses));
    if (pulse_gap < ArmPeriod) begin
      fail($sformatf("trigger pulses came %0d cycles apart, the flood keeps %0d", pulse_gap, ArmPeriod));
    end
    for (int d = 0; d < NumDir; d++) begin
      string line = $sformatf("%s: dir %0d changed at the tap:", name, d);
      for (int k = 0; k < ForgeKinds; k++) line = {line, $sformatf(" %0d %s,", forged[d][k], forge_names[k])};
      $display("%s %0d starts broken", line, starts_broken[d]);
    end

    finish_traffic();
    wait_cycles(QuietCycles);
    take_unpresented();
    stop_steps();
  endtask

  task read_counter(int d, logic [11:0] offset, output longint value);
    logic [31:0] data;
    bit slverr;
    read_reg(RegStatsDir + RegStatsStride * d + offset, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("statistics read at 0x%03h completes with pslverr", RegStatsDir + RegStatsStride * d
                                        + offset));
    value = data;
  endtask

  function longint presented_of(event_code_e code, int d, output longint other_counts);
    longint found = 0;
    other_counts = 0;
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code != code || seen_events[k].ev.dir != d) continue;
      found++;
      if (seen_events[k].ev.count != 1) other_counts++;
    end
    return found;
  endfunction

  // The shadows still hold the snapshot that the end checks took once the link had stopped
  virtual task check();
    longint counter[Codes][NumDir];
    longint presented[Codes][NumDir];
    longint value;
    longint acquired;
    longint other_counts;
    longint merger_lost = 0;
    longint framing_lost = 0;
    longint framing_unseen = 0;
    longint checker_lost_count[CheckerCodes][NumDir] = '{default: 0};
    longint at_log;
    longint expected;
    logic [31:0] data;
    bit slverr;

    super.check();
    checker_lost = '{default: 0};
    if (seen_events.size() != env.sb.presented) begin
      fail($sformatf("%0d events presented since reset, but %0d seen while the test watched", env.sb.presented,
                     seen_events.size()));
    end

    // Hold every counted code to its presented events
    $display("%s: %s %s  %s", name, env.pad("code", 24), env.pad("counter", 20),
             "dir 0 counted presented  lost   dir 1 counted presented  lost");
    foreach (codes[c]) begin
      string line = {name, ": ", env.pad(codes[c].name(), 24), " ", env.pad(counter_names[c], 20)};
      for (int d = 0; d < NumDir; d++) begin
        if (codes[c] == EV_TRIGGER) counter[c][d] = d == 0 ? pulses : 0;
        else read_counter(d, counter_offsets[c], counter[c][d]);
        presented[c][d] = presented_of(codes[c], d, other_counts);
        lost[c][d] = counter[c][d] - presented[c][d];
        line = {line, $sformatf("  %10d %9d %5d", counter[c][d], presented[c][d], lost[c][d])};
        if (other_counts != 0) fail($sformatf("%0d %s events of dir %0d have a count other than 1", other_counts,
                                              codes[c].name(), d));
        if (counter[c][d] >= Saturated) fail($sformatf("%s dir %0d saturated", counter_names[c], d));
        if (lost[c][d] < 0) fail($sformatf("dir %0d presented %0d %s, but only %0d were counted", d, presented[c][d],
                                           codes[c].name(), counter[c][d]));
        if (codes[c] == EV_FRAMING_ERROR) framing_lost += lost[c][d];
        else if (lost[c][d] != unpresented[c][d]) begin
          fail($sformatf("%s dir %0d: %0d lost by the counter, but the model expected %0d more", codes[c].name(), d,
                         lost[c][d], unpresented[c][d]));
        end
        merger_lost += lost[c][d];
      end
      $display("%s", line);
    end

    // Take the checker's losses from the predicted events that never came, and hold the counts
    // of the presented and the lost events to the counters
    foreach (env.txn_sb.model.expect_order[k]) begin
      blm_txn_expect entry = env.txn_sb.model.expect_order[k];
      if (entry.seen != 0) continue;
      if (entry.code == EV_FRAMING_ERROR) framing_unseen++;
      foreach (checker_codes[c]) begin
        if (entry.code != checker_codes[c]) continue;
        checker_lost[c][entry.dir]++;
        checker_lost_count[c][entry.dir] += entry.count;
      end
    end
    if (framing_lost != framing_unseen) begin
      fail($sformatf("%0d framing errors lost by the counters, but the model expected %0d more", framing_lost,
                     framing_unseen));
    end
    $display("%s: %s %s  %s", name, env.pad("code", 24), env.pad("counter", 22),
             "dir 0 counted presented  lost (count)   dir 1 counted presented  lost (count)");
    foreach (checker_codes[c]) begin
      string line = {name, ": ", env.pad(checker_codes[c].name(), 24), " ", env.pad(checker_names[c], 22)};
      for (int d = 0; d < NumDir; d++) begin
        longint shown = 0;
        longint shown_count = 0;
        foreach (seen_events[k]) begin
          if (seen_events[k].ev.code != checker_codes[c] || seen_events[k].ev.dir != d) continue;
          shown++;
          shown_count += seen_events[k].ev.count;
        end
        read_counter(d, checker_offsets[c], value);
        line = {line, $sformatf("  %10d %9d %5d (%5d)", value, shown, checker_lost[c][d], checker_lost_count[c][d])};
        if (value >= Saturated) fail($sformatf("%s dir %0d saturated", checker_names[c], d));
        if (value != shown_count + checker_lost_count[c][d]) begin
          fail($sformatf("%s dir %0d reads %0d, the presented events carry %0d and the lost ones %0d", checker_names[c], d,
                         value, shown_count, checker_lost_count[c][d]));
        end
        merger_lost += checker_lost[c][d];
      end
      $display("%s", line);
    end

    // Timer NAK reports merge, so none may arise at all
    for (int d = 0; d < NumDir; d++) begin
      if (counter[NakCode][d] != 0 || presented[NakCode][d] != 0) begin
        fail($sformatf("dir %0d: %0d NAKs ran out of time, none may", d, counter[NakCode][d]));
      end
    end

    // Rule out losses in every other queue
    for (int d = 0; d < NumDir; d++) begin
      for (int k = 0; k < QuietCounters; k++) begin
        read_counter(d, quiet_offsets[k], value);
        if (value != 0) fail($sformatf("%s dir %0d reads %0d, the flood must leave it at 0", quiet_names[k], d, value));
      end
      read_counter(d, AlignAcquiredOffset, acquired);
      value = presented_of(EV_ALIGN_ACQUIRED, d, other_counts);
      $display("%s: dir %0d acquired alignment %0d times, %0d EV_ALIGN_ACQUIRED presented", name, d, acquired, value);
      if (value != acquired || other_counts != 0) fail($sformatf("dir %0d: ALIGN_ACQUIRED reads %0d, %0d events presented",
                                                                 d, acquired, value));
    end
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code inside {EV_ALIGN_LOST, EV_GEARBOX_OVERFLOW, EV_GAP_LOST, EV_GAP_OVERFLOW, EV_GAP_REALIGN,
                                         EV_LATE_REPLAY, EV_CHECK_OVERRUN, EV_COMPLETION_TIMEOUT}) begin
        event_code_e code = event_code_e'(seen_events[k].ev.code);
        fail($sformatf("%s of dir %0d presented at %0d, its source must stay quiet", code.name(), seen_events[k].ev.dir,
                       seen_events[k].at));
      end
    end

    // EVENT_LOST counts the merger's losses and the events the full log refused
    at_log = env.sb.presented > EvlogDepth ? env.sb.presented - EvlogDepth : 0;
    expected = at_log + merger_lost;
    if (expected > 65535) expected = 65535;
    read_reg(RegEventLost, data, slverr);
    $display("%s: %0d events presented, %0d refused by the log, %0d lost in the merger queues", name, env.sb.presented,
             at_log, merger_lost);
    $display("%s: EVENT_LOST reads %0d, expected %0d", name, data, expected);
    if (slverr !== 1'b0 || longint'(data) != expected) begin
      fail($sformatf("EVENT_LOST reads %0d, expected %0d", data, expected));
    end
    if (merger_lost == 0) fail("the merger lost no event, so the flood was too weak");
    for (int d = 0; d < NumDir; d++) begin
      longint lost_here = 0;
      foreach (checker_codes[c]) lost_here += checker_lost[c][d];
      if (lost_here == 0) fail($sformatf("the checker queue of dir %0d lost no event", d));
    end
    if (pulses == 0 || forged[0][ForgeReplay] == 0 || forged[1][ForgeReplay] == 0) fail("the flood missed a source");

    read_reg(RegIrqStatus, data, slverr);
    if (data[IrqEventLost] !== 1'b1) fail($sformatf("IRQ_STATUS reads %03h, EVENT_LOST must be set", data));
  endtask

endclass
