// Capture ring tests

class blm_test_capture_base extends blm_test_trigger_base;

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  // Check a window read while the ring records
  task expect_window_refused(string what);
    logic [31:0] data;
    bit slverr;
    read_reg(RegCapWindow0 + 12'h3C, data, slverr);
    if (slverr !== 1'b1 || data !== 32'h0) fail($sformatf("%s: window read while armed returns %08h pslverr %b", what, data, slverr));
  endtask

  task expect_armed(string what, bit full);
    logic [31:0] status;
    bit slverr;
    read_reg(RegCapStatus, status, slverr);
    if (status[3:0] !== {full, 3'b001}) fail($sformatf("%s: CAP_STATUS reads %08h while armed", what, status));
  endtask

  // Wait for CAP_STATUS.STOPPED, polling it
  task wait_stopped(string what, longint limit);
    logic [31:0] status;
    bit slverr;
    longint waited = 0;
    do begin
      wait_cycles(50);
      waited += 50;
      read_reg(RegCapStatus, status, slverr);
    end while (status[2] !== 1'b1 && waited < limit);
    if (status[2] !== 1'b1) fail($sformatf("%s: the ring did not stop within %0d cycles", what, limit));
  endtask

  // Trigger on one sequence number of direction d, as a flit record of any class
  task trigger_on_seq(int d, int seq);
    clear_trigger();
    set_comparator(0, TRIG_FLIT, d, 1, 32'(seq % SeqMod), 32'h3FF);
    set_state(0, 8'h01, 0, 0, 1, 1);
  endtask

  // Run a triggered capture: arm both, run until the ring stops, then check the ring
  task triggered_capture(string what, logic [31:0] filter, int pre, int post, int d, int ahead, int flits);
    blm_cap_flit completing;
    int seq;

    pause_all();
    seq = env.partners[d].tx_next_abs + ahead;
    trigger_on_seq(d, seq);
    arm_capture(filter, pre, post);
    arm_trigger();
    expect_write(RegIrqEnable, 32'h200);
    irq_rise = -1;
    expect_armed(what, filter[FilterFull]);
    expect_window_refused(what);
    resume_all();
    run_flits(d, ahead + flits);
    wait_stopped(what, 20_000);
    pause_all();

    completing = check_flit_trigger(what);
    cap.collect(env.model.flit_log, cap_first);
    if (completing == null) return;
    cap.trigger_after(completing);
    $display("%s: %0d records selected, trigger record %0d, %0d rows after the trigger (%0d records)", what,
             cap.selected.size(), cap.trigger_index, cap.post_rows(), cap.post_records());
    if (cap.selected.size() < cap.written_by_trigger()) fail($sformatf("%s: the stimulus gave too few records", what));
    if (cap.trigger_index > 0 && cap.selected[cap.trigger_index-1] != completing && cap.selects(completing)) begin
      fail($sformatf("%s: the record before the trigger record is not the completing one", what));
    end
    check_ring(what, cap.written_by_trigger(), 1);
    check_stop_time(what, completing);
    expect_irq(what, 1, 1);
    expect_write(RegIrqEnable, 32'h0);
  endtask

  // The ring stops at most eight cycles after recording ended, and its interrupt bit follows two
  // edges later. The delay from the decoder to the flit record is taken from the trigger, which
  // pulses two cycles after the completing record reaches it. The model's decoder may take a flit
  // a cycle before or after the design's, so the window is widened by two cycles each way.
  longint irq_rise;
  longint last_record_delay = -1;

  virtual function void on_cycle();
    super.on_cycle();
    if (irq_rise < 0 && vif.lmon_host_irq === 1'b1) irq_rise = env.now;
  endfunction

  function void check_stop_time(string what, blm_cap_flit completing);
    longint record_delay;
    longint ended;
    int last = cap.written_by_trigger() - 1;
    if (pulses.size() != 1) return;
    record_delay = pulses[0] - 2 - completing.decoded_at;
    last_record_delay = record_delay;
    ended = cap.post_records() == 0 ? pulses[0] : cap.selected[last].decoded_at + record_delay;
    $display("%s: flit records reach the trigger %0d cycles after the decoder takes the flit; recording ended at %0d, interrupt at %0d",
             what, record_delay, ended, irq_rise);
    if (irq_rise < ended - 2 || irq_rise > ended + 8 + 2 + 2) begin
      fail($sformatf("%s: CAPTURE_STOPPED raised lmon_host_irq at %0d, recording ended at %0d (expected %0d to %0d)",
                     what, irq_rise, ended, ended - 2, ended + 12));
    end
  endfunction

endclass

// Header-only records, pre- and post-trigger depth and a wrapped ring
class blm_test_capture_header extends blm_test_capture_base;

  function new(virtual blm_tb_if vif);
    super.new("capture_header", vif);
  endfunction

  // ARM an armed ring, change the filter while it records, then STOP twice
  task rearm_and_refilter();
    string what = "re-armed, filter changed while armed";
    logic [31:0] narrow = (2 << FilterDir0) | (1 << FilterGoodNew) | (1 << FilterDuplicate) | (1 << FilterFull);
    logic [31:0] status;
    bit slverr;
    int middle;

    pause_all();
    clear_trigger();
    arm_capture(FilterAll, 256, 255);
    resume_all();
    run_flits(0, 40);
    pause_all();
    expect_write(RegCapCtrl, 32'(1 << CapArm));
    cap.arm(FilterAll, 256, 255);
    cap_first = env.model.flit_log.size();
    resume_all();
    run_flits(0, 40);
    pause_all();

    // FULL is taken only at ARM, the direction and class bits act at once
    cap.collect(env.model.flit_log, cap_first);
    middle = env.model.flit_log.size();
    set_filter(narrow);
    cap.filter = narrow & ~(32'(1) << FilterFull);
    resume_all();
    run_flits(0, 40);
    pause_all();
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_stopped(what, 1000);
    cap.collect(env.model.flit_log, middle);
    check_ring(what, cap.selected.size(), 0);
    expect_irq(what, 0, 1);

    // STOP on a ring that is not armed changes nothing
    read_reg(RegCapStatus, status, slverr);
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_cycles(20);
    expect_read(RegCapStatus, status, "CAP_STATUS after STOP on a stopped ring");
    expect_irq("STOP on a stopped ring", 0, 0);
    set_filter(FilterAll);
  endtask

  virtual function void configure();
    super.configure();
    cfg.new_flits = 2400;
  endfunction

  virtual task body();
    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 60);

    // Wrap the ring before the trigger, then keep 128 rows after it
    triggered_capture("wrapped, 256 rows before and 128 after", FilterAll, 256, 128, 0, 700, 200);

    // Ask for more rows after the trigger than the ring leaves
    triggered_capture("300 rows before, 400 after", FilterAll, 300, 400, 1, 300, 300);

    // Keep nothing after the trigger record
    triggered_capture("all rows before", FilterAll, 512, 64, 0, 100, 20);

    rearm_and_refilter();

    resume_all();
    finish_traffic();
  endtask

endclass

// Full records of both directions at one beat a cycle
class blm_test_capture_full extends blm_test_capture_base;

  function new(virtual blm_tb_if vif);
    super.new("capture_full", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1200;
  endfunction

  // Arm full records while flits pass the decoder. Every selected flit whose record arrives after
  // the ARM write is either in the ring or counted in CAP_DROPPED. When a flit's beats leave the
  // decoder is not specified, so the boundary is taken from the flit records.
  task armed_in_traffic();
    string what = "full records armed in mid-traffic";
    logic [7:0] row_bytes[64];
    longint arm_at;
    longint ts;
    int first = -1;
    int candidates = 0;
    int dropped;
    logic [31:0] data;
    bit slverr;

    resume_all();
    run_flits(0, 10);
    arm_capture(FilterAll | (1 << FilterFull), 256, 255);
    arm_at = env.apb.last_ts;
    run_flits(0, 30);
    pause_all();
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_stopped(what, 1000);

    // Find the first record in the ring among the records around the ARM
    cap.collect(env.model.flit_log, cap_first - 8);
    read_row(3, row_bytes, 12, 15);
    for (int i = 0; i < 8; i++) ts[8*i+:8] = row_bytes[50+i];
    foreach (cap.selected[k]) begin
      if (cap.selected[k].ts == ts && cap.selected[k].dir == row_bytes[62][6]) first = k;
    end
    if (first < 0) begin
      fail($sformatf("%s: the first record in the ring (ts %0d) is no flit of the capture", what, ts));
      return;
    end
    for (int k = 0; k < first; k++) begin
      if (cap.selected[k].decoded_at + last_record_delay > arm_at) candidates++;
      if (cap.selected[k].decoded_at > arm_at + 1) fail($sformatf("%s: %s was decoded after the ARM write and is missing", what, cap.selected[k].describe()));
    end
    if (cap.selected[first].decoded_at + last_record_delay < arm_at) begin
      fail($sformatf("%s: the ring starts with %s, whose flit record came before the ARM write at %0d", what,
                     cap.selected[first].describe(), arm_at));
    end
    read_reg(RegCapDropped, data, slverr);
    dropped = data;
    $display("%s: ARM at %0d, ring starts with record %0d of those around it, %0d flits dropped, %0d expected", what, arm_at,
             first, dropped, candidates);
    if (dropped > candidates + 1 || dropped + 1 < candidates) fail($sformatf("%s: CAP_DROPPED reads %0d, expected %0d within 1", what, dropped, candidates));
    repeat (first) void'(cap.selected.pop_front());
    check_ring(what, cap.selected.size(), 0, dropped);
    expect_irq(what, 0, 1);
  endtask

  virtual task body();
    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 60);

    // Both directions at x4 and 24 Gb/s, then at one beat a cycle
    triggered_capture("full records at 24 Gb/s, wrapped, 200 rows before and 100 after",
                      FilterAll | (1 << FilterFull), 200, 100, 1, 150, 80);
    set_full_rate(0, 1);
    set_full_rate(1, 1);
    triggered_capture("full records at one beat a cycle, wrapped", FilterAll | (1 << FilterFull), 200, 100, 0, 150, 80);
    triggered_capture("full records, 450 rows before", FilterAll | (1 << FilterFull), 450, 100, 0, 40, 40);
    armed_in_traffic();

    set_full_rate(0, 0);
    set_full_rate(1, 0);
    resume_all();
    finish_traffic();
  endtask

endclass

// The filter by direction and class on a link with errors on every segment, ended by STOP
class blm_test_capture_filter extends blm_test_capture_base;

  function new(virtual blm_tb_if vif);
    super.new("capture_filter", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1600;
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TX_RETIMER] = 15_000;
      cfg.error_ppm[d][SEG_TAP] = 15_000;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 15_000;
    end
    settle_link = 1;
  endfunction

  // Record from a paused link, run, pause and stop, and compare every selected record
  int class_total[6];

  task stopped_capture(string what, logic [31:0] filter, int flits);
    int classes[6];
    pause_all();
    clear_trigger();
    arm_capture(filter, 256, 255);
    resume_all();
    run_flits(0, flits);
    pause_all();
    expect_write(RegCapCtrl, 32'((1 << CapStop) | (1 << CapArm)));
    wait_stopped(what, 1000);
    cap.collect(env.model.flit_log, cap_first);
    for (int k = cap_first; k < env.model.flit_log.size(); k++) classes[env.model.flit_log[k].rec_class]++;
    $display("%s: %0d new, %0d duplicate, %0d replay, %0d bad, %0d idle flit records; %0d selected", what,
             classes[REC_NEW], classes[REC_DUPLICATE], classes[REC_REPLAY], classes[REC_BAD], classes[REC_IDLE],
             cap.selected.size());
    for (int c = REC_NEW; c <= REC_BAD; c++) class_total[c] += classes[c];
    check_ring(what, cap.selected.size(), 0);
    expect_irq(what, 0, 1);
  endtask

  virtual task body();
    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 60);

    stopped_capture("direction 0, bad and replay", (1 << FilterDir0) | (1 << FilterBad) | (1 << FilterReplay), 300);
    stopped_capture("direction 1, new and duplicate", (2 << FilterDir0) | (1 << FilterGoodNew) | (1 << FilterDuplicate),
                    200);
    stopped_capture("both directions, every class", FilterAll, 200);
    stopped_capture("full records, every class", FilterAll | (1 << FilterFull), 40);

    // Check that the link errors gave every recorded class
    for (int c = REC_NEW; c <= REC_BAD; c++) begin
      rec_class_e rec_class = rec_class_e'(c);
      if (class_total[c] == 0) fail($sformatf("the stimulus gave no %s record", rec_class.name()));
    end

    resume_all();
    finish_traffic();
  endtask

endclass

// Flush and reset in mid-capture, with an access in the first cycle after each
class blm_test_capture_reset extends blm_test_capture_base;

  function new(virtual blm_tb_if vif);
    super.new("capture_reset", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1600;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 40;
  endfunction

  task expect_idle_after(string what, logic [31:0] status_expected, logic [31:0] trig_expected);
    expect_read(RegCapStatus, status_expected, $sformatf("CAP_STATUS after the %s", what));
    expect_read(RegCapTriggerRow, 32'h0, $sformatf("CAP_TRIGGER_ROW after the %s", what));
    expect_read(RegTrigStatus, trig_expected, $sformatf("TRIG_STATUS after the %s", what));
  endtask

  // Check a fresh capture after the flush or reset
  task capture_again(string what);
    pause_all();
    arm_capture(FilterAll, 256, 255);
    resume_all();
    run_flits(0, 100);
    pause_all();
    expect_write(RegCapCtrl, 32'(1 << CapStop));
    wait_stopped(what, 1000);
    cap.collect(env.model.flit_log, cap_first);
    check_ring(what, cap.selected.size(), 0);
    expect_irq(what, 0, 1);
  endtask

  virtual task body();
    logic [31:0] data;
    bit slverr;
    int low;

    env.model.keep_flit_log = 1;
    start_steps();
    env.traffic_on = 1;
    run_flits(0, 60);

    // Flush with full records armed and a trigger half way through its count
    pause_all();
    clear_trigger();
    set_comparator(0, TRIG_FLIT, 2, 0, 32'h1, 32'h7);
    set_state(0, 8'h01, 0, 0, 1, 1000);
    arm_capture(FilterAll | (1 << FilterFull), 256, 255);
    arm_trigger();
    resume_all();
    run_flits(0, 50);
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr, 4'hF, 0, 1);
    if (slverr !== 1'b0) fail("the flush write completes with pslverr");
    read_reg(RegCapPre, data, slverr, 1);
    if (data !== 32'd256 || slverr !== 1'b0) fail($sformatf("CAP_PRE reads %08h pslverr %b in the cycle after the flush", data, slverr));
    if (env.apb.last_waits != 0) fail($sformatf("the access after the flush waited %0d cycles", env.apb.last_waits));
    trig.flush();
    expect_idle_after("flush", 32'h8, trig.status_word());
    expect_read(RegFilter, FilterAll | (1 << FilterFull), "FILTER after the flush");
    expect_irq("flush", 0, 0);
    capture_again("capture after the flush");

    // Fire the trigger, then flush again: FIRED is kept
    set_state(0, 8'h01, 0, 0, 1, 1);
    arm_trigger();
    resume_all();
    wait_pulse(2000);
    if (pulses.size() != 1) fail("the one-flit trigger did not fire before the second flush");
    trig.armed = 0;
    trig.fired = 1;
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    trig.flush();
    expect_trig_status("TRIG_STATUS after a flush that follows a fired trigger");
    expect_irq("second flush", 1, 0);

    // Reset with a header-only capture and the trigger armed
    pause_all();
    set_state(0, 8'h01, 0, 0, 1, 1000);
    arm_capture(FilterAll, 256, 255);
    arm_trigger();
    resume_all();
    run_flits(0, 50);
    low = rng.range(3, 9);
    @(posedge vif.clk);
    #0.4;
    vif.rst_n = 0;
    repeat (low) @(negedge vif.clk);
    vif.rst_n = 1;
    read_reg(RegCapStatus, data, slverr, 1);
    if (data !== 32'h0 || slverr !== 1'b0) fail($sformatf("CAP_STATUS reads %08h pslverr %b in the first access after reset", data, slverr));
    if (env.apb.last_waits != 2) fail($sformatf("the first access after reset completed at edge %0d, expected 4", env.apb.last_waits + 2));
    trig = new();
    expect_idle_after("reset", 32'h0, 32'h0);
    expect_read(RegFilter, FilterAll, "FILTER after reset");
    expect_read(RegCapPre, 32'h100, "CAP_PRE after reset");
    expect_read(RegCapPost, 32'h0FF, "CAP_POST after reset");
    expect_read(RegCapDropped, 32'h0, "CAP_DROPPED after reset");
    expect_irq("reset", 0, 0);
    run_flits(0, 100);
    capture_again("capture after reset");

    resume_all();
    finish_traffic();
  endtask

endclass
