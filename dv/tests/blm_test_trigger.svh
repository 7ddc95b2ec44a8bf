// Trigger sequencer tests

// Event comparators, multi-state sequences, re-arming and the pulse, cycle by cycle
class blm_test_trigger_events extends blm_test_trigger_base;

  localparam logic [31:0] CodeBadFlit = 32'h04;
  localparam logic [31:0] CodeBadMask = 32'h3E;

  function new(virtual blm_tb_if vif);
    super.new("trigger_events", vif);
  endfunction

  // Make `count` later new flits of direction d bad at the tap, `spacing` apart, starting at an odd
  // sequence number when asked
  function void tap_errors(int d, int count, int spacing, bit odd = 0);
    int next = env.partners[d].tx_next_abs + 8;
    if (odd && next % 2 == 0) next++;
    for (int k = 0; k < count; k++) env.channels[d].force_error(SEG_TAP, ERR_TWO, next + spacing * k);
  endfunction

  // Run until direction 0 sent `flits` more, then stop and compare the pulses
  task run_phase(string what, int flits);
    run_flits(0, flits);
    pause_all();
    if (pulses.size() != expected_pulses.size()) begin
      fail($sformatf("%s: %0d pulses, the model expects %0d", what, pulses.size(), expected_pulses.size()));
    end else begin
      foreach (pulses[k]) begin
        if (pulses[k] != expected_pulses[k]) fail($sformatf("%s: pulse at %0d, expected at %0d", what, pulses[k], expected_pulses[k]));
      end
    end
    $display("[%0d] %s: %s: %0d pulses, %0d expected", env.now, name, what, pulses.size(), expected_pulses.size());
    expect_trig_status(what);
  endtask

  virtual task body();
    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    exact_events = 1;
    run_flits(0, 60);
    pause_all();

    // Fire on the third bad flit of direction 0, with the interrupt enabled
    clear_trigger();
    expect_trig_status("after reset");
    set_comparator(0, TRIG_EVENT, 0, 0, CodeBadFlit, CodeBadMask);
    set_state(0, 8'h01, 0, 0, 1, 3);
    expect_write(RegIrqEnable, 32'h100);
    arm_trigger();
    expect_trig_status("armed, one state");
    resume_all();
    tap_errors(0, 5, 16);
    tap_errors(1, 3, 16);
    run_phase("three bad flits", 120);
    if (expected_pulses.size() != 1) fail("the stimulus did not complete the one-state sequence");
    if (vif.lmon_host_irq !== 1'b1) fail("lmon_host_irq is low with TRIGGER_FIRED enabled");
    if (pulses.size() > 0 && irq_high_at != pulses[0] + 2) begin
      fail($sformatf("TRIGGER_FIRED raised lmon_host_irq at %0d, the pulse came at %0d (expected the second edge after it)",
                     irq_high_at, pulses[0]));
    end
    expect_irq("three bad flits", 1, 0);
    if (vif.lmon_host_irq !== 1'b0) fail("lmon_host_irq stays high after TRIGGER_FIRED is cleared");
    expect_write(RegIrqEnable, 32'h0);

    // Walk three states across both directions, with ANY, ALL and an unset count
    set_comparator(1, TRIG_EVENT, 1, 0, CodeBadFlit, CodeBadMask);
    set_comparator(2, TRIG_EVENT, 2, 2, 32'h1, 32'hFF);
    set_comparator(3, TRIG_EVENT, 2, 1, 32'h1, 32'h1);
    set_state(0, 8'h01, 0, 1, 0, 1);
    set_state(1, 8'h02, 0, 2, 0, 2);
    set_state(2, 8'h0C, 1, 0, 1, 0);
    arm_trigger();
    resume_all();
    tap_errors(0, 2, 20);
    tap_errors(1, 6, 12, 1);
    run_phase("three states", 160);
    if (expected_pulses.size() != 1) fail("the stimulus did not complete the three-state sequence");
    expect_irq("three states", 1, 0);

    // Delay state, then a state that restarts itself, read while armed and after DISARM
    set_state(0, 8'h00, 1, 1, 0, 40);
    set_state(1, 8'h01, 0, 1, 0, 2);
    arm_trigger();
    resume_all();
    tap_errors(0, 3, 16);
    run_phase("restarting state", 100);
    if (!trig.armed || trig.state != 1 || trig.count != 1) fail("the stimulus did not leave state 1 with one occurrence");
    expect_write(RegTrigCtrl, 32'(1 << TrigDisarm));
    trig.armed = 0;
    expect_trig_status("after DISARM");

    // Take DISARM over ARM in one write, then restart an armed sequencer with a second ARM
    set_state(0, 8'h01, 0, 1, 0, 2);
    set_state(1, 8'h01, 0, 1, 1, 2);
    arm_trigger();
    expect_write(RegTrigCtrl, 32'((1 << TrigArm) | (1 << TrigDisarm)));
    trig.armed = 0;
    expect_trig_status("ARM and DISARM in one write");
    arm_trigger();
    resume_all();
    tap_errors(0, 3, 16);
    run_phase("before the second ARM", 80);
    arm_trigger();
    expect_trig_status("ARM while armed");
    resume_all();
    tap_errors(0, 4, 16);
    run_phase("after the second ARM", 100);
    if (expected_pulses.size() != 1) fail("the stimulus did not complete the sequence after the second ARM");
    expect_irq("after the second ARM", 1, 0);

    // Lower COUNT while armed, so that the next occurrence completes the state
    set_state(0, 8'h01, 0, 0, 1, 5);
    arm_trigger();
    resume_all();
    tap_errors(0, 3, 16);
    run_phase("three of five", 80);
    set_state(0, 8'h01, 0, 0, 1, 2);
    resume_all();
    tap_errors(0, 2, 16);
    run_phase("COUNT lowered to 2 while armed", 80);
    if (expected_pulses.size() != 1) fail("the lowered count did not complete the state");
    expect_irq("COUNT lowered", 1, 0);

    // Move comparator 0 to direction 1 while armed
    set_state(0, 8'h01, 0, 0, 1, 3);
    arm_trigger();
    resume_all();
    tap_errors(0, 2, 16);
    run_phase("two of three in dir 0", 60);
    set_comparator(0, TRIG_EVENT, 1, 0, CodeBadFlit, CodeBadMask);
    resume_all();
    tap_errors(0, 2, 16);
    tap_errors(1, 2, 24);
    run_phase("comparator moved to dir 1 while armed", 80);
    if (expected_pulses.size() != 1) fail("the moved comparator did not complete the state");
    expect_irq("comparator moved", 1, 0);

    // Fire from a delay state alone, counted from the access phase of the ARM write
    exact_events = 0;
    set_state(0, 8'h00, 1, 0, 1, 200);
    expect_write(RegTrigCtrl, 32'(1 << TrigArm));
    trig.arm();
    pulses.delete();
    wait_cycles(260);
    if (pulses.size() != 1 || pulses[0] != env.apb.last_ts + 201) begin
      fail($sformatf("delay of 200: %0d pulses, first at %0d, ARM access phase at %0d, expected the pulse at %0d",
                     pulses.size(), pulses.size() > 0 ? pulses[0] : -1, env.apb.last_ts, env.apb.last_ts + 201));
    end else begin
      $display("[%0d] %s: delay of 200 fired at %0d, 201 cycles after the ARM access phase", env.now, name, pulses[0]);
    end
    trig.armed = 0;
    trig.fired = 1;
    trig.count = 0;
    expect_trig_status("delay state fired");
    expect_irq("delay state", 1, 0);

    resume_all();
    finish_traffic();
  endtask

endclass

// Every flit record field as a comparator source, checked against the capture's trigger record
class blm_test_trigger_flit_fields extends blm_test_capture_base;

  function new(virtual blm_tb_if vif);
    super.new("trigger_flit_fields", vif);
  endfunction

  // Arm a one-state trigger on one field and a small header-only capture, then run
  task field_phase(string what, int dir, int code, logic [31:0] value, logic [31:0] mask, int count, int d_run,
                   int flits, bit fires = 1, trig_source_e source = TRIG_FLIT);
    blm_cap_flit completing;
    pause_all();
    clear_trigger();
    set_comparator(0, source, dir, code, value, mask);
    set_state(0, 8'h01, 0, 0, 1, count);
    if (fires) arm_capture(FilterAll, 8, 4);
    arm_trigger();
    resume_all();
    run_flits(d_run, flits);
    pause_all();
    completing = check_flit_trigger(what);
    expect_trig_status(what);
    if (!fires) begin
      if (completing != null) fail($sformatf("%s: the model fires, the comparator must never match", what));
      expect_irq(what, 0, 0);
      expect_write(RegTrigCtrl, 32'(1 << TrigDisarm));
      trig.armed = 0;
      return;
    end
    if (completing == null) begin
      fail($sformatf("%s: the stimulus did not complete the trigger", what));
      return;
    end
    cap.collect(env.model.flit_log, cap_first);
    cap.trigger_after(completing);
    if (cap.trigger_index == 0 || cap.selected[cap.trigger_index-1] != completing) begin
      fail($sformatf("%s: the completing record is not the one before the trigger record", what));
    end
    check_ring(what, cap.written_by_trigger(), 1);
    expect_irq(what, 1, 1);
  endtask

  virtual task body();
    int lost;
    blm_ref_code_pkg::flit_t header_error;
    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 60);

    field_phase("ftype payload, dir 1, tenth", 1, 0, 32'h1, 32'h7, 10, 1, 30);
    field_phase("seq, dir 0", 0, 1, 32'((env.partners[0].tx_next_abs + 20) % SeqMod), 32'h3FF, 1, 0, 40);
    field_phase("ack, either direction", 2, 2, 32'((env.partners[0].tx_next_abs + 30) % SeqMod), 32'h3FF, 1, 0, 60);
    field_phase("start 0, either direction, third", 2, 7, 32'h0, 32'h3F, 3, 0, 200);

    // Lose one flit before the retimer, so that a selective NAK and its replay follow
    pause_all();
    lost = env.partners[0].tx_next_abs + 20;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    field_phase("nak selective, dir 1", 1, 3, 32'h1, 32'h3, 1, 0, 80);
    lost = env.partners[0].tx_next_abs + 20;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    field_phase("replay flag, dir 0", 0, 4, 32'h1, 32'h1, 1, 0, 120);
    lost = env.partners[0].tx_next_abs + 20;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    field_phase("replay class selective, dir 0", 0, 6, 32'(REPLAY_SELECTIVE), 32'h3, 1, 0, 120);

    // One symbol error at the tap in header byte 2, so that a flit is corrected and its record
    // shows the corrected header
    pause_all();
    header_error = '0;
    header_error[8*2+:8] = 8'h5A;
    env.channels[1].force_mask(SEG_TAP, header_error, env.partners[1].tx_next_abs + 20);
    field_phase("status corrected, dir 1", 1, 5, 32'(FLIT_CORRECTED), 32'h7, 1, 1, 40);

    // A value bit above the field's width is not kept, so the comparator matches on the field
    field_phase("seq with a value bit above its width", 2, 1,
                32'h400 | 32'((env.partners[0].tx_next_abs + 20) % SeqMod), 32'h7FF, 1, 0, 40);

    // A field code outside the table, SOURCE 3 and DIR 3 never match, even with a mask of zero
    field_phase("field code 9", 2, 9, 32'h0, 32'h0, 1, 0, 40, 0);
    field_phase("SOURCE 3", 2, 0, 32'h0, 32'h0, 1, 0, 40, 0, trig_source_e'(3));
    field_phase("DIR 3", 3, 0, 32'h0, 32'h0, 1, 0, 40, 0);

    resume_all();
    finish_traffic();
  endtask

endclass

// Transaction comparators, two items of one cycle (design review R13) and one occurrence a cycle
class blm_test_trigger_txn extends blm_test_trigger_base;

  localparam logic [31:0] WriteA = 32'h00A5_1234;
  localparam logic [31:0] WriteB = 32'h005A_BEEF;

  bit occurrence;

  function new(virtual blm_tb_if vif, bit occurrence);
    super.new(occurrence ? string'("trigger_txn_occurrence") : string'("trigger_txn"), vif);
    this.occurrence = occurrence;
  endfunction

  // Place posted writes of one data dword at the start of a later flit of direction d
  task place_writes(int d, logic [31:0] headers[$]);
    foreach (headers[k]) begin
      env.partners[d].txn.placed.push_back(headers[k]);
      env.partners[d].txn.placed.push_back(32'h0);
    end
  endtask

  task wait_placed(int d);
    longint waited = 0;
    while (env.partners[d].txn.placed.size() > 0 && waited++ < 50_000) @(stepped);
    if (env.partners[d].txn.placed.size() > 0) fail($sformatf("dir %0d never placed its writes", d));
  endtask

  // Compare the pulse with the presentations that can complete the trigger in the model. The
  // earliest one counts a cycle for each matching header where the checker may split the intake.
  function blm_trig_beat check_txn_trigger(string what, longint since, longint latest = 64);
    int matched_before;
    blm_trig_beat first = completing_beat(since, matched_before, 1);
    blm_trig_beat beat = completing_beat(since, matched_before);
    if (beat == null) begin
      fail($sformatf("%s: no presentation completes the trigger (%0d pulses)", what, pulses.size()));
      return null;
    end
    $display("%s: completed by dir %0d flit %0d, part %0d of the beat shown at %0d with %0d headers, %0d %s",
             what, beat.dir, beat.seq, beat.part, beat.shown_at, beat.headers.size(), matched_before,
             "matching presentations before it");
    if (first != beat) begin
      $display("%s: a split intake can complete it as early as dir %0d flit %0d, part %0d of the beat shown at %0d",
               what, first.dir, first.seq, first.part, first.shown_at);
    end
    if (pulses.size() != 1) begin
      fail($sformatf("%s: %0d pulses of lmon_host_trigger, expected 1", what, pulses.size()));
    end else if (pulses[0] < first.shown_at + 2 || pulses[0] > beat.shown_at + latest) begin
      fail($sformatf("%s: pulse at %0d, the completing presentation was shown at %0d (expected %0d to %0d)", what,
                     pulses[0], beat.shown_at, first.shown_at + 2, beat.shown_at + latest));
      print_matching(since, 6);
    end
    return beat;
  endfunction

  // List the presentations whose items match any comparator, for a failing phase
  function void print_matching(longint since, int limit);
    blm_trig_item items[$];
    foreach (beats[k]) begin
      if (beats[k].shown_at <= since || limit == 0) continue;
      items.delete();
      foreach (beats[k].headers[h]) items.push_back(blm_trig_item::of_header(beats[k].dir, beats[k].headers[h]));
      if (trig.match_bits(items) == 0) continue;
      limit--;
      $display("  matching presentation: dir %0d flit %0d part %0d shown at %0d, %0d headers, match bits %02h",
               beats[k].dir, beats[k].seq, beats[k].part, beats[k].shown_at, beats[k].headers.size(),
               trig.match_bits(items));
      foreach (beats[k].headers[h]) $display("    header %08h", beats[k].headers[h]);
    end
  endfunction

  task txn_phase(string what, int dir, int code, logic [31:0] value, logic [31:0] mask, int flits);
    longint since;
    pause_all();
    clear_trigger();
    set_comparator(0, TRIG_TXN, dir, code, value, mask);
    set_state(0, 8'h01, 0, 0, 1, 1);
    arm_trigger();
    since = env.now;
    resume_all();
    run_flits(0, flits);
    pause_all();
    void'(check_txn_trigger(what, since));
    expect_trig_status(what);
    expect_irq(what, 1, 0);
  endtask

  virtual task body();
    longint since;
    blm_trig_beat beat;
    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    frame_on = 1;
    run_flits(0, 60);
    if (occurrence) begin
      one_occurrence();
      resume_all();
      finish_traffic();
      return;
    end

    // One field a phase, the first matching header after ARM
    txn_phase("ttype completion, dir 1", 1, 0, 32'(TXN_COMPLETION), 32'h3, 100);
    txn_phase("len_m1 of 64 dwords, either direction", 2, 1, 32'd63, 32'h3F, 300);
    txn_phase("tag 0x3C, dir 0", 0, 2, 32'h3C, 32'hFF, 300);
    place_writes(1, '{WriteB});
    txn_phase("requester 0xBEEF, dir 1", 1, 3, 32'hBEEF, 32'hFFFF, 100);

    // Two comparators ANDed, each matching another write of one beat
    pause_all();
    clear_trigger();
    set_comparator(0, TRIG_TXN, 0, 4, WriteA, 32'h00FF_FFFF);
    set_comparator(1, TRIG_TXN, 2, 3, 32'hBEEF, 32'hFFFF);
    set_state(0, 8'h03, 1, 0, 1, 1);
    arm_trigger();
    since = env.now;
    resume_all();
    place_writes(0, '{WriteA});
    wait_placed(0);
    run_flits(0, 30);
    place_writes(0, '{WriteB});
    wait_placed(0);
    run_flits(0, 30);
    if (pulses.size() != 0) fail($sformatf("R13: pulse at %0d before the two writes shared a beat", pulses[0]));
    place_writes(0, '{WriteA, WriteB});
    wait_placed(0);
    run_flits(0, 30);
    pause_all();
    beat = check_txn_trigger("R13, two writes of one beat", since);
    if (beat != null && !(WriteA inside {beat.headers} && WriteB inside {beat.headers})) begin
      fail("R13: the completing beat does not hold both writes");
    end
    expect_irq("R13", 1, 0);

    resume_all();
    finish_traffic();
  endtask

  // One more matching write than a presentation holds, at the start of a flit, all in beat 0. The
  // checker presents them in two cycles, which is two occurrences, and a write in a later flit
  // completes a count of three. A count per header or per beat fires early or late.
  task one_occurrence();
    longint since;
    int matched_before;
    int writes = CheckSlots + 1;
    int spans = (writes + CheckSlots - 1) / CheckSlots;
    logic [31:0] burst[$];
    blm_trig_beat beat;
    repeat (writes) burst.push_back(WriteA);
    $display("one occurrence a cycle: %0d writes of beat 0 span %0d presentations of %0d headers", writes, spans,
             CheckSlots);
    pause_all();
    clear_trigger();
    set_comparator(0, TRIG_TXN, 0, 4, WriteA, 32'hFFFF_FFFF);
    set_state(0, 8'h01, 0, 0, 1, spans + 1);
    arm_trigger();
    since = env.now;
    resume_all();

    // Place the writes in one beat
    place_writes(0, burst);
    wait_placed(0);
    run_flits(0, 30);
    if (completing_beat(since, matched_before, 1) != null) begin
      fail("one occurrence a cycle: the model completes the trigger on the writes of one beat");
    end
    $display("one occurrence a cycle: %0d writes of one beat give %0d occurrences in the model", writes, trig.count);
    if (trig.count != spans) begin
      fail($sformatf("one occurrence a cycle: the writes span %0d presentations, expected %0d", trig.count, spans));
    end
    if (pulses.size() != 0) fail($sformatf("one occurrence a cycle: pulse at %0d after the writes of one beat", pulses[0]));

    // Complete the count with one more write
    place_writes(0, '{WriteA});
    wait_placed(0);
    run_flits(0, 30);
    pause_all();
    beat = check_txn_trigger("one occurrence a cycle", since);
    if (beat != null && beat.headers.size() == 0) fail("one occurrence a cycle: empty completing presentation");
    expect_irq("one occurrence a cycle", 1, 0);
  endtask

endclass
