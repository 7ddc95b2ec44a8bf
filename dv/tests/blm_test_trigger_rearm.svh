// Trigger re-armed under an alignment flood

// Both directions send a data beat with a start-of-data marker in every cycle, so each aligner
// loses and acquires alignment in every beat and its one-entry merger queue stays full. Meanwhile
// TRIG_CTRL.ARM is written on back-to-back transfers while state 0 fires at once, so EV_TRIGGER
// repeats every two cycles and the trigger's queue overflows. Every ARM must give its own pulse
// two cycles after its access phase, every EV_TRIGGER shown must belong to its own pulse, and
// EVENT_LOST must count exactly the events lost by the log, the trigger and both aligners.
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

  // Hold each ARM write to its pulse
  function void check_pulses();
    int late = 0;
    int spread = 0;
    if (pulse_at.size() != arm_at.size()) begin
      fail($sformatf("%0d ARM writes gave %0d trigger pulses, one each expected", arm_at.size(), pulse_at.size()));
    end
    foreach (arm_at[k]) begin
      if (k > 0 && arm_at[k] - arm_at[k-1] != ArmSpacing && spread++ < 4) begin
        fail($sformatf("ARM writes %0d and %0d have access phases in %0d and %0d, back-to-back transfers are %0d apart",
                       k - 1, k, arm_at[k-1], arm_at[k], ArmSpacing));
      end
      if (k < pulse_at.size() && pulse_at[k] != arm_at[k] + PulseDelay && late++ < 4) begin
        fail($sformatf("pulse %0d in cycle %0d, its ARM access phase was in %0d, expected the pulse in %0d", k,
                       pulse_at[k], arm_at[k], arm_at[k] + PulseDelay));
      end
    end
  endfunction

  // Take the shown EV_TRIGGER in order, each with the pulse of its ts, and return how many follow
  // the previous one shown within one flit time
  function int check_triggers(output longint shown);
    int next_pulse = 0;
    int close = 0;
    int wrong = 0;
    longint previous = -1;

    shown = 0;
    foreach (seen_events[k]) begin
      event_t ev = seen_events[k].ev;
      longint ts = longint'(ev.ts);
      if (ev.code != EV_TRIGGER) continue;
      shown++;
      if ((ev.dir != 0 || ev.seq != 0 || ev.count != 1) && wrong++ < 4) begin
        fail($sformatf("EV_TRIGGER at %0d has dir %0d seq %0d count %0d, expected dir 0 seq 0 count 1", seen_events[k].at,
                       ev.dir, ev.seq, ev.count));
      end
      while (next_pulse < pulse_at.size() && pulse_at[next_pulse] < ts) next_pulse++;
      if (next_pulse == pulse_at.size() || pulse_at[next_pulse] != ts) begin
        if (wrong++ < 4) fail($sformatf("EV_TRIGGER with ts %0d at %0d has no pulse of its own after the previous one shown",
                                        ts, seen_events[k].at));
        continue;
      end
      if (seen_events[k].at < ts + PresentDelay && wrong++ < 4) begin
        fail($sformatf("EV_TRIGGER with ts %0d is presented at %0d, less than %0d cycles after its pulse", ts,
                       seen_events[k].at, PresentDelay));
      end
      if (previous >= 0 && ts - previous < FlitCycles) close++;
      previous = ts;
      next_pulse++;
    end
    return close;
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

  // The shadows hold the snapshot of the end checks, taken once the link was idle
  virtual task check();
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
    bit slverr;

    if (seen_events.size() != env.sb.presented) begin
      fail($sformatf("%0d events presented since reset, but %0d seen while the test watched", env.sb.presented,
                     seen_events.size()));
    end
    foreach (seen_events[k]) begin
      if (!(seen_events[k].ev.code inside {EV_ALIGN_LOST, EV_ALIGN_ACQUIRED, EV_TRIGGER})) begin
        fail($sformatf("event code %02h of dir %0d presented at %0d, only the aligners and the trigger may report",
                       seen_events[k].ev.code, seen_events[k].ev.dir, seen_events[k].at));
      end
    end

    // Trigger
    check_pulses();
    close = check_triggers(shown);
    trigger_lost = longint'(pulse_at.size()) - shown;
    $display("%s: %0d ARM writes, %0d pulses, %0d EV_TRIGGER shown (%0d within one flit time of the one before), %0d lost",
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
    read_reg(RegEventLost, event_lost, slverr);
    read_reg(RegIrqStatus, irq_status, slverr);
    $display("%s: %0d events presented, %0d refused by the log, %0d EV_TRIGGER and %0d + %0d aligner events lost", name,
             env.sb.presented, log_lost, trigger_lost, align_lost[0], align_lost[1]);
    $display("%s: EVENT_LOST reads %0d, expected %0d", name, event_lost, expected);
    if (slverr !== 1'b0 || longint'(event_lost) != expected) begin
      fail($sformatf("EVENT_LOST reads %0d, expected %0d", event_lost, expected));
    end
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

endclass
