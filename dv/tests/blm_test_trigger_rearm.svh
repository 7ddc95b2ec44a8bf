// Trigger re-armed under an alignment flood

// Both directions send a data beat with a start-of-data marker in every cycle, so each aligner
// loses and acquires alignment in every beat and its one-entry merger queue stays full. Meanwhile
// TRIG_CTRL.ARM is written on back-to-back transfers while state 0 fires at once, so EV_TRIGGER
// repeats every two cycles and the trigger's queue overflows. Every ARM must give its own pulse
// two cycles after its access phase, each pulse must show its own EV_TRIGGER or lose it as the
// queue rules give, and EVENT_LOST must count exactly the events lost by the log, the trigger and
// both aligners. Short trials follow, in which two ARM writes lose an EV_TRIGGER while the log
// refuses nothing, so that the trigger's loss alone must raise IRQ_STATUS.EVENT_LOST.
class blm_test_trigger_rearm_flood extends blm_test_directed_base;

  localparam logic [11:0] RegStateCount0 = 12'h194;
  localparam logic [11:0] AlignAcquiredOffset = 12'h00C;
  localparam logic [11:0] AlignLostOffset = 12'h010;
  localparam int IrqEventLost = 1;

  localparam int LeadCycles = 16;
  localparam int FloodBeforeArm = 24;
  localparam int ArmWrites = 220;
  localparam int FloodAfterArm = 24;
  localparam int QuietCycles = 200;
  localparam int ReportEvery = 50;

  // Trials of two ARM writes, each with one marker beat in both directions at its own lead
  localparam int TrialLeads[6] = '{0, 1, 2, 3, 4, 5};
  localparam int TrialArms = 2;
  localparam int TrialSettle = 16;

  // Access phases of back-to-back writes are two cycles apart, and a state that holds at once
  // fires two cycles after the access phase of its ARM
  localparam int ArmSpacing = 2;
  localparam int PulseDelay = 2;

  // An event is presented two cycles after it is issued at the earliest
  localparam int PresentDelay = 2;

  // A repeat within one flit time follows its previous event by one to three cycles
  localparam int FlitCycles = 4;

  // Each issued EV_ALIGN_LOST carries a count of 1, so a presented one carries at most the opening
  // event and the repeats of the next three cycles
  localparam int AlignLostMaxCount = 4;

  // Acquisition events issued per direction: the lead beat's and the one that waits behind the
  // losses of the flood until its first cycle without one
  localparam int AcquisitionsIssued = 2;
  localparam int MaxCount = 255;

  longint arm_at[$];
  longint pulse_at[$];
  longint lead_at[NumDir] = '{-1, -1};
  longint flood_first[NumDir] = '{-1, -1};
  longint flood_last[NumDir] = '{-1, -1};
  longint marker_beats[NumDir];
  bit flooding;

  // Trials
  bit in_trial;
  longint trial_beat[NumDir];
  int trial_beats[NumDir];
  int trigger_only_trials;

  // Pulse-by-pulse walk of the trigger's queue
  int walked_pulses;
  int walked_events;
  longint kept_at = -1;

  function new(virtual blm_tb_if vif);
    super.new("trigger_rearm_flood", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.beat_every_cycle = '{1, 1};
    max_cycles = 20_000;
  endfunction

  // Note the marker beats and the trigger pulses, and expect the EV_TRIGGER of each pulse
  virtual function void on_cycle();
    super.on_cycle();
    if (vif.released !== 1'b1) return;
    for (int d = 0; d < NumDir; d++) begin
      if (vif.pcs_lmon_valid[d] !== 1'b1 || vif.pcs_lmon_sod[d] !== 1'b1) continue;
      if (in_trial) begin
        trial_beat[d] = env.now;
        trial_beats[d]++;
        continue;
      end
      marker_beats[d]++;
      if (!flooding) begin
        lead_at[d] = env.now;
        continue;
      end
      if (flood_first[d] < 0) flood_first[d] = env.now;
      flood_last[d] = env.now;
    end
    if (vif.lmon_host_trigger === 1'b1) begin
      pulse_at.push_back(env.now);
      env.sb.expect_event(EV_TRIGGER, 0, 0, env.now);
    end else if (vif.lmon_host_trigger !== 1'b0) begin
      fail($sformatf("lmon_host_trigger is %b at %0d", vif.lmon_host_trigger, env.now));
    end
  endfunction

  function void set_markers(bit on);
    for (int d = 0; d < NumDir; d++) env.drivers[d].marker_flood = on;
  endfunction

  function int shown_triggers();
    int found = 0;
    foreach (seen_events[k]) if (seen_events[k].ev.code == EV_TRIGGER) found++;
    return found;
  endfunction

  virtual task body();
    bit slverr;

    env.merger_loss_allowed = 1;
    env.sb.loss_allowed = 1;
    for (int d = 0; d < NumDir; d++) env.drivers[d].paused = 1;
    start_steps();

    // Fire at once on every ARM
    expect_write(RegStateCond0, blm_trig_model::condition(8'h00, 1, 0, 1));
    expect_write(RegStateCount0, 32'h0);
    $display("[%0d] %s: trigger state 0 fires two cycles after each ARM", env.now, name);

    // Acquire alignment with one marker beat while the merger is idle. The flood then loses
    // alignment at its first beat, so its only acquisition event waits behind the losses.
    @(stepped);
    set_markers(1);
    @(stepped);
    set_markers(0);
    wait_cycles(LeadCycles);
    $display("[%0d] %s: both directions acquired at %0d and %0d", env.now, name, lead_at[0], lead_at[1]);

    // Flood both aligners
    flooding = 1;
    set_markers(1);
    wait_cycles(FloodBeforeArm);
    $display("[%0d] %s: marker beats in every cycle of both directions, %0d ARM writes follow back to back", env.now,
             name, ArmWrites);

    // Arm on back-to-back transfers, each setup phase right after the access phase before it
    for (int k = 0; k < ArmWrites; k++) begin
      write_reg(RegTrigCtrl, 32'(1 << TrigArm), slverr, 4'hF, k > 0, k < ArmWrites - 1);
      if (slverr !== 1'b0) fail($sformatf("ARM write %0d completes with pslverr", k));
      arm_at.push_back(env.apb.last_ts);
      if ((k + 1) % ReportEvery == 0 || k == ArmWrites - 1) begin
        $display("[%0d] %s: %0d ARM writes, %0d pulses, %0d EV_TRIGGER shown", env.now, name, k + 1, pulse_at.size(),
                 shown_triggers());
      end
    end

    // End the flood with the link idle
    wait_cycles(FloodAfterArm);
    set_markers(0);
    wait_cycles(QuietCycles);
    $display("[%0d] %s: flood ended, %0d and %0d marker beats, %0d pulses, %0d EV_TRIGGER shown", env.now, name,
             marker_beats[0], marker_beats[1], pulse_at.size(), shown_triggers());
    check_flood();

    // Trials of two ARM writes
    foreach (TrialLeads[k]) run_trial(k, TrialLeads[k]);
    $display("[%0d] %s: %0d of %0d trials lost an EV_TRIGGER and nothing else", env.now, name, trigger_only_trials,
             $size(TrialLeads));
    if (trigger_only_trials == 0) fail("no trial lost an EV_TRIGGER without another loss");

    // Clear the last trial's EVENT_LOST cause, because the end checks expect it only from the log
    expect_write(RegIrqStatus, 32'(1 << IrqEventLost));
    stop_steps();
  endtask

  task read_counter(int d, logic [11:0] offset, output longint value);
    logic [31:0] data;
    bit slverr;
    read_reg(RegStatsDir + RegStatsStride * d + offset, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("statistics read at 0x%03h completes with pslverr", RegStatsDir
                                        + RegStatsStride * d + offset));
    value = data;
  endtask

  // Hold each ARM write of a range to its pulse
  function void check_pulses(int first, int count);
    int late = 0;
    int spread = 0;
    if (pulse_at.size() != arm_at.size()) begin
      fail($sformatf("%0d ARM writes gave %0d trigger pulses, one each expected", arm_at.size(), pulse_at.size()));
    end
    for (int k = first; k < first + count && k < arm_at.size(); k++) begin
      if (k > first && arm_at[k] - arm_at[k-1] != ArmSpacing && spread++ < 4) begin
        fail($sformatf("ARM writes %0d and %0d have access phases in %0d and %0d, back-to-back transfers are %0d apart",
                       k - 1, k, arm_at[k-1], arm_at[k], ArmSpacing));
      end
      if (k < pulse_at.size() && pulse_at[k] != arm_at[k] + PulseDelay && late++ < 4) begin
        fail($sformatf("pulse %0d in cycle %0d, its ARM access phase was in %0d, expected the pulse in %0d", k,
                       pulse_at[k], arm_at[k], arm_at[k] + PulseDelay));
      end
    end
  endfunction

  // Walk the pulses up to upto against the EV_TRIGGER shown, in order. An entry presented in cycle
  // P left the one-entry queue at the edge that ends cycle P-1, and the EV_TRIGGER of a pulse in
  // cycle p arrives at the edge that ends cycle p, so it is lost exactly when the EV_TRIGGER kept
  // before it is presented after cycle p+1.
  longint kept_ts = -1;

  function void walk_triggers(int upto, output longint shown, output longint lost, output int close);
    int wrong = 0;

    shown = 0;
    lost = 0;
    close = 0;
    while (walked_pulses < upto && walked_pulses < pulse_at.size()) begin
      longint p = pulse_at[walked_pulses];
      blm_seen_event next = null;
      longint ts = -1;

      // Find the next EV_TRIGGER shown
      while (walked_events < seen_events.size() && seen_events[walked_events].ev.code != EV_TRIGGER) walked_events++;
      if (walked_events < seen_events.size()) begin
        next = seen_events[walked_events];
        ts = longint'(next.ev.ts);
      end

      // Skip one that belongs to no pulse
      if (next != null && ts < p) begin
        if (wrong++ < 4) fail($sformatf("EV_TRIGGER with ts %0d at %0d belongs to no pulse", ts, next.at));
        walked_events++;
        continue;
      end

      if (kept_at > p + 1) begin
        // The queue is still full, so the event is lost
        lost++;
        if (next != null && ts == p) begin
          if (wrong++ < 4) fail($sformatf("pulse in cycle %0d shows its EV_TRIGGER at %0d, but the one kept before it was presented at %0d, after cycle %0d, so it must be lost",
                                          p, next.at, kept_at, p + 1));
          shown++;
          kept_at = next.at;
          kept_ts = p;
          walked_events++;
        end
      end else if (next == null || ts != p) begin
        // The queue has room, so the event must be shown
        lost++;
        if (wrong++ < 4) fail($sformatf("pulse in cycle %0d shows no EV_TRIGGER, but the one kept before it was presented at %0d, by cycle %0d",
                                        p, kept_at, p + 1));
      end else begin
        shown++;
        if ((next.ev.dir != 0 || next.ev.seq != 0 || next.ev.count != 1) && wrong++ < 4) begin
          fail($sformatf("EV_TRIGGER at %0d has dir %0d seq %0d count %0d, expected dir 0 seq 0 count 1", next.at,
                         next.ev.dir, next.ev.seq, next.ev.count));
        end
        if (next.at < p + PresentDelay && wrong++ < 4) begin
          fail($sformatf("EV_TRIGGER with ts %0d is presented at %0d, less than %0d cycles after its pulse", p, next.at,
                         PresentDelay));
        end
        if (kept_ts >= 0 && p - kept_ts < FlitCycles) close++;
        kept_at = next.at;
        kept_ts = p;
        walked_events++;
      end
      walked_pulses++;
    end
  endfunction

  // Find the events each aligner lost from its counters and the alignment events shown
  function longint aligner_lost(int d, longint lost_counter, longint acquired_counter);
    longint losses = 0;
    longint loss_counts = 0;
    longint acquisitions = 0;
    longint lost;

    // The waiting acquisition counts every flood beat, saturating
    longint waited_count = marker_beats[d] - 1 > MaxCount ? MaxCount : marker_beats[d] - 1;

    foreach (seen_events[k]) begin
      event_t ev = seen_events[k].ev;
      longint ts = longint'(ev.ts);
      if (ev.dir != d) continue;
      if (ev.code == EV_ALIGN_LOST) begin
        losses++;
        loss_counts += ev.count;
        if (ev.count > AlignLostMaxCount || ts < flood_first[d] || ts > flood_last[d]) begin
          fail($sformatf("EV_ALIGN_LOST of dir %0d at %0d has count %0d and ts %0d, expected at most %0d and a flood beat",
                         d, seen_events[k].at, ev.count, ts, AlignLostMaxCount));
        end
      end
      if (ev.code == EV_ALIGN_ACQUIRED) begin
        acquisitions++;
        if (acquisitions == 1 && (ts != lead_at[d] || ev.count != 1)) begin
          fail($sformatf("first EV_ALIGN_ACQUIRED of dir %0d has ts %0d count %0d, expected the lead beat %0d and 1", d,
                         ts, ev.count, lead_at[d]));
        end
        if (acquisitions > 1 && (ts != flood_last[d] || ev.count != waited_count)) begin
          fail($sformatf("EV_ALIGN_ACQUIRED of dir %0d after the flood has ts %0d count %0d, expected the last loss %0d and %0d",
                         d, ts, ev.count, flood_last[d], waited_count));
        end
      end
    end

    // Every marker beat acquires, and every one after the lead beat loses alignment first
    if (acquired_counter != marker_beats[d] || lost_counter != marker_beats[d] - 1) begin
      fail($sformatf("dir %0d: ALIGN_ACQUIRED %0d and ALIGN_LOST %0d after %0d marker beats, expected %0d and %0d", d,
                     acquired_counter, lost_counter, marker_beats[d], marker_beats[d], marker_beats[d] - 1));
    end
    if (loss_counts > lost_counter || acquisitions > AcquisitionsIssued) begin
      fail($sformatf("dir %0d shows EV_ALIGN_LOST counts of %0d for %0d losses and %0d acquisitions of %0d issued", d,
                     loss_counts, lost_counter, acquisitions, AcquisitionsIssued));
    end
    lost = lost_counter - loss_counts + AcquisitionsIssued - acquisitions;
    $display("%s: dir %0d: ALIGN_LOST %0d, %0d EV_ALIGN_LOST shown with counts adding up to %0d, %0d of %0d acquisitions shown, %0d events lost",
             name, d, lost_counter, losses, loss_counts, acquisitions, AcquisitionsIssued, lost);
    return lost;
  endfunction

  task read_checked(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    read_reg(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("read at 0x%03h completes with pslverr", addr));
  endtask

  // Check the flood from a snapshot taken once the link was idle
  task check_flood();
    longint lost_counter[NumDir];
    longint acquired_counter[NumDir];
    longint align_lost[NumDir];
    longint shown;
    longint trigger_lost;
    longint log_lost;
    longint expected;
    int close;
    logic [31:0] event_lost;
    logic [31:0] irq_status;

    if (seen_events.size() != env.sb.presented) begin
      fail($sformatf("%0d events presented since reset, but %0d seen while the test watched", env.sb.presented,
                     seen_events.size()));
    end
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));

    // Trigger
    check_pulses(0, arm_at.size());
    walk_triggers(pulse_at.size(), shown, trigger_lost, close);
    $display("%s: flood: %0d ARM writes, %0d pulses, %0d EV_TRIGGER shown (%0d within one flit time of the one before), %0d lost as the one-entry queue gives",
             name, arm_at.size(), pulse_at.size(), shown, close, trigger_lost);

    // Aligners
    for (int d = 0; d < NumDir; d++) begin
      read_counter(d, AlignLostOffset, lost_counter[d]);
      read_counter(d, AlignAcquiredOffset, acquired_counter[d]);
      align_lost[d] = aligner_lost(d, lost_counter[d], acquired_counter[d]);
    end

    // EVENT_LOST counts the log's, the trigger's and the aligners' losses
    log_lost = env.sb.presented > EvlogDepth ? env.sb.presented - EvlogDepth : 0;
    expected = log_lost + trigger_lost + align_lost[0] + align_lost[1];
    if (expected > 65535) expected = 65535;
    read_checked(RegEventLost, event_lost);
    read_checked(RegIrqStatus, irq_status);
    $display("%s: flood: %0d events presented, %0d refused by the log, %0d EV_TRIGGER and %0d + %0d aligner events lost",
             name, env.sb.presented, log_lost, trigger_lost, align_lost[0], align_lost[1]);
    $display("%s: flood: EVENT_LOST reads %0d, expected %0d", name, event_lost, expected);
    if (longint'(event_lost) != expected) fail($sformatf("EVENT_LOST reads %0d, expected %0d", event_lost, expected));
    if (irq_status[IrqEventLost] !== 1'b1) fail($sformatf("IRQ_STATUS reads %03h, EVENT_LOST must be set", irq_status));

    // Require the flood to have done its work
    if (trigger_lost == 0) fail("no EV_TRIGGER was lost, so the trigger's queue never overflowed");
    if (close == 0) fail("no EV_TRIGGER was shown within one flit time of the one before");
    for (int d = 0; d < NumDir; d++) begin
      if (!env.sb.events_by_dir.exists(EV_ALIGN_LOST)
          || env.sb.counts_by_dir[EV_ALIGN_LOST][d] <= env.sb.events_by_dir[EV_ALIGN_LOST][d]) begin
        fail($sformatf("no EV_ALIGN_LOST of dir %0d took in a repeat, so its queue was not kept full", d));
      end
    end
  endtask

  // One trial: both directions unaligned, a marker beat in each lead cycles after the first ARM
  // write starts, and a second ARM write right behind the first. Its events must fit the log.
  task run_trial(int index, int lead);
    int first = arm_at.size();
    int first_event = seen_events.size();
    longint lost_counter[NumDir];
    longint acquired_counter[NumDir];
    longint align_lost = 0;
    longint shown;
    longint trigger_lost;
    longint log_refused;
    longint expected;
    int close;
    logic [31:0] event_lost;
    logic [31:0] irq_status;
    logic [31:0] log_count;
    bit slverr;

    // Unalign both directions without a report, then empty the log and clear the causes and counters
    expect_write(RegCtrl, 32'h0);
    restart_reporting();
    read_checked(RegIrqStatus, irq_status);
    if (irq_status[IrqEventLost] !== 1'b0) fail($sformatf("trial %0d: IRQ_STATUS reads %03h after its W1C", index, irq_status));
    trial_beat = '{-1, -1};
    trial_beats = '{0, 0};
    in_trial = 1;

    // Arm twice back to back while both directions acquire
    fork
      begin
        for (int k = 0; k < TrialArms; k++) begin
          write_reg(RegTrigCtrl, 32'(1 << TrigArm), slverr, 4'hF, k > 0, k < TrialArms - 1);
          if (slverr !== 1'b0) fail($sformatf("trial %0d: ARM write %0d completes with pslverr", index, k));
          arm_at.push_back(env.apb.last_ts);
        end
      end
      begin
        wait_cycles(lead);
        set_markers(1);
        @(stepped);
        set_markers(0);
      end
    join
    wait_cycles(TrialSettle);
    in_trial = 0;

    // Read the counters and the log
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));
    read_checked(RegEventLost, event_lost);
    read_checked(RegEvlogStatus, log_count);
    read_checked(RegIrqStatus, irq_status);
    for (int d = 0; d < NumDir; d++) begin
      read_counter(d, AlignLostOffset, lost_counter[d]);
      read_counter(d, AlignAcquiredOffset, acquired_counter[d]);
    end

    // Trigger
    check_pulses(first, TrialArms);
    walk_triggers(first + TrialArms, shown, trigger_lost, close);

    // Aligners, each acquiring once from unaligned
    for (int d = 0; d < NumDir; d++) begin
      longint loss_counts = 0;
      longint acquisitions = 0;
      for (int k = first_event; k < seen_events.size(); k++) begin
        event_t ev = seen_events[k].ev;
        if (ev.dir != d) continue;
        if (ev.code == EV_ALIGN_LOST) loss_counts += ev.count;
        if (ev.code == EV_ALIGN_ACQUIRED) begin
          acquisitions++;
          if (longint'(ev.ts) != trial_beat[d] || ev.count != 1) begin
            fail($sformatf("trial %0d: EV_ALIGN_ACQUIRED of dir %0d has ts %0d count %0d, expected the marker beat %0d and 1",
                           index, d, ev.ts, ev.count, trial_beat[d]));
          end
        end
      end
      if (trial_beats[d] != 1 || acquired_counter[d] != 1 || lost_counter[d] != 0) begin
        fail($sformatf("trial %0d: dir %0d: ALIGN_ACQUIRED %0d and ALIGN_LOST %0d after %0d marker beats from unaligned, expected 1 and 0",
                       index, d, acquired_counter[d], lost_counter[d], trial_beats[d]));
      end
      align_lost += lost_counter[d] - loss_counts + acquired_counter[d] - acquisitions;
    end

    // The log refuses only what finds it full, and EVENT_LOST adds every loss
    log_refused = env.sb.presented > EvlogDepth ? env.sb.presented - EvlogDepth : 0;
    expected = log_refused + trigger_lost + align_lost;
    $display("[%0d] %s: trial %0d: marker beat %0d cycles after the first pulse, %0d pulses, %0d EV_TRIGGER shown, %0d lost, last kept presented %0d cycles after its pulse",
             env.now, name, index, trial_beat[0] - pulse_at[first], TrialArms, shown, trigger_lost, kept_at - kept_ts);
    $display("[%0d] %s: trial %0d: %0d aligner events lost, %0d events presented, log holds %0d", env.now, name, index,
             align_lost, env.sb.presented, log_count);
    $display("[%0d] %s: trial %0d: EVENT_LOST reads %0d, expected %0d, IRQ_STATUS.EVENT_LOST reads %0d", env.now, name,
             index, event_lost, expected, irq_status[IrqEventLost]);
    if (log_count != (log_refused > 0 ? EvlogDepth : env.sb.presented)) begin
      fail($sformatf("trial %0d: EVLOG_STATUS reads %0d after %0d events presented to an empty log", index, log_count,
                     env.sb.presented));
    end
    if (longint'(event_lost) != expected) begin
      fail($sformatf("trial %0d: EVENT_LOST reads %0d, expected %0d", index, event_lost, expected));
    end
    if (irq_status[IrqEventLost] !== (expected > 0)) begin
      fail($sformatf("trial %0d: IRQ_STATUS reads %03h with %0d events lost", index, irq_status, expected));
    end
    if (trigger_lost > 0 && align_lost == 0 && log_refused == 0) trigger_only_trials++;
  endtask

  // Every EV_TRIGGER shown must have been walked with its pulse
  virtual task check();
    foreach (seen_events[k]) begin
      if (!(seen_events[k].ev.code inside {EV_ALIGN_LOST, EV_ALIGN_ACQUIRED, EV_TRIGGER})) begin
        fail($sformatf("event code %02h of dir %0d presented at %0d, only the aligners and the trigger may report",
                       seen_events[k].ev.code, seen_events[k].ev.dir, seen_events[k].at));
      end
      if (k >= walked_events && seen_events[k].ev.code == EV_TRIGGER) begin
        fail($sformatf("EV_TRIGGER with ts %0d at %0d follows the last pulse", seen_events[k].ev.ts, seen_events[k].at));
      end
    end
    if (walked_pulses != pulse_at.size()) fail($sformatf("%0d of %0d pulses walked", walked_pulses, pulse_at.size()));
  endtask

endclass
