// Trigger and capture cases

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

// A miscorrection into the link header. Two symbol errors in the payload of interleave 1 are
// chosen so that the decoder takes them for one error in flit byte 1, which holds bits 7:0 of
// seq, and changes that byte. The header arrives intact, but events and records are taken after
// the decoder, so EV_FLIT_MISCORRECTED must carry the sequence number after the wrong correction,
// and a header-only capture of the bad flits must hold the corrected header bytes.
class blm_test_miscorrected_seq extends blm_test_capture_base;

  localparam int HeaderByte = 1;
  localparam int FirstByte = 100;
  localparam int SecondByte = 160;
  localparam int Rounds = 3;

  int target[Rounds];
  int corrected_seq[Rounds];
  int reported_seq[Rounds];
  logic [7:0] corrected_header[Rounds][6];
  logic [7:0] recorded_header[Rounds][6];

  function new(virtual blm_tb_if vif);
    super.new("miscorrected_seq", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 500;
  endfunction

  // Solve e1 + e2 = v and e1 a^j1 + e2 a^j2 = v a^j0, so the syndromes show one error v at byte 1
  function blm_ref_code_pkg::flit_t header_mask(byte unsigned v, output byte unsigned applied);
    blm_ref_code_pkg::flit_t mask = '0;
    byte unsigned p0 = env.code.alpha_power(env.channels[0].degree_of(HeaderByte));
    byte unsigned p1 = env.code.alpha_power(env.channels[0].degree_of(FirstByte));
    byte unsigned p2 = env.code.alpha_power(env.channels[0].degree_of(SecondByte));
    byte unsigned e1 = env.code.gf_div(env.code.gf_mul(v, p0 ^ p2), p1 ^ p2);
    byte unsigned e2 = e1 ^ v;
    blm_ref_code_pkg::fec_decode_t decoded;
    mask[8*FirstByte+:8] = e1;
    mask[8*SecondByte+:8] = e2;
    decoded = env.code.fec_decode(mask);
    applied = decoded.flit[8*HeaderByte+:8];
    if (decoded.result != FEC_CORRECTED || e1 == 0 || e2 == 0) $fatal(1, "%s: the pattern for %02h is not one wrong correction", name, v);
    return mask;
  endfunction

  virtual task body();
    logic [7:0] row_bytes[64];
    int next;

    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 100);
    pause_all();
    clear_trigger();
    arm_capture((1 << FilterDir0) | (1 << FilterBad), 256, 255);
    for (int k = 0; k < Rounds; k++) begin
      byte unsigned v = 8'(1 << k);
      byte unsigned applied;
      int events_before = seen_events.size();
      pause_direction(0);
      target[k] = env.partners[0].tx_next_abs;
      env.channels[0].force_mask(SEG_TAP, header_mask(v, applied), target[k], 0);
      corrected_seq[k] = (target[k] ^ applied) % SeqMod;
      resume_all();
      while (env.partners[0].tx_next_abs <= target[k]) @(stepped);
      wait_cycles(200);
      reported_seq[k] = -1;
      for (int j = events_before; j < seen_events.size(); j++) begin
        if (seen_events[j].ev.code == EV_FLIT_MISCORRECTED && seen_events[j].ev.dir == 0) reported_seq[k] = seen_events[j].ev.seq;
      end
      for (int b = 0; b < 6; b++) corrected_header[k][b] = env.sb.transmissions[0][target[k]][0].sent[8*b+:8];
      corrected_header[k][HeaderByte] ^= applied;
      $display("[%0d] %s: flit %0d miscorrected into seq %0d, EV_FLIT_MISCORRECTED names %0d", env.now, name, target[k] % SeqMod,
               corrected_seq[k], reported_seq[k]);
      wait_cycles(300);
    end

    // Read the three header-only records of the bad flits
    pause_all();
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_stopped("capture of the miscorrected flits", 1000);
    for (int r = 0; r < 2; r++) begin
      row_bytes = '{default: '0};
      read_row(r, row_bytes);
      for (int half = 0; half < 2; half++) begin
        if (2 * r + half >= Rounds) continue;
        for (int b = 0; b < 6; b++) recorded_header[2*r+half][b] = row_bytes[32*half+b];
      end
    end
    cap.collect(env.model.flit_log, cap_first);
    check_ring("capture of the miscorrected flits", cap.selected.size(), 0);
    expect_irq("capture of the miscorrected flits", 0, 1);
    resume_all();
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    for (int k = 0; k < Rounds; k++) begin
      if (corrected_seq[k] == target[k] % SeqMod) fail($sformatf("round %0d: the wrong correction left seq %0d as it was", k, target[k] % SeqMod));
      if (reported_seq[k] != corrected_seq[k]) begin
        fail($sformatf("round %0d: EV_FLIT_MISCORRECTED names %0d, the miscorrected seq is %0d and the received one %0d", k,
                       reported_seq[k], corrected_seq[k], target[k] % SeqMod));
      end
      for (int b = 0; b < 6; b++) begin
        if (recorded_header[k][b] !== corrected_header[k][b]) begin
          fail($sformatf("round %0d: header-only record byte %0d reads %02h, %02h after the decoder", k, b, recorded_header[k][b],
                         corrected_header[k][b]));
        end
      end
    end
  endtask

endclass
