// Constrained-random mixed traffic

class blm_test_mixed extends blm_test_reset_alone;

  // Cycles of new traffic, then the link drains
  longint traffic_cycles = 250_000;

  int flushes;
  int retrains[NumDir];
  int cuts[NumDir];
  int breaks[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("mixed", vif, 1);
  endfunction

  // Keep ordered sets within about 1,500 cycles, so that a flushed direction acquires soon
  function void set_os_interval(int d);
    int cycles_per_flit = (32 >> cfg.width[d]) * 17 / (5 * (cfg.rate[d] + 1));
    cfg.os_interval[d] = 1500 / cycles_per_flit;
    if (cfg.os_interval[d] < 8) cfg.os_interval[d] = 8;
    if (cfg.os_interval[d] > 60) cfg.os_interval[d] = 60;
  endfunction

  virtual function void configure();
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    for (int d = 0; d < NumDir; d++) begin
      cfg.set_mode(d, width_e'(rng.range(WIDTH_X4, WIDTH_X1)), rng.range(1), rate_e'(rng.range(RATE_24G, RATE_8G)));
      cfg.far_delay[d] = rng.range(72, 320);
      set_os_interval(d);

      cfg.error_ppm[d][SEG_TX_RETIMER] = rng.range(5000, 1000);
      cfg.error_ppm[d][SEG_TAP] = rng.range(3000, 0);
      cfg.error_ppm[d][SEG_RETIMER_RX] = rng.range(5000, 1000);
    end
    cfg.density = rng.range(100, 70);
    cfg.fill = rng.range(100, 50);
    cfg.new_flits = 1_000_000;
    max_cycles = traffic_cycles + 300_000;
  endfunction

  // Retrain one direction into a random mode, sometimes cutting the flit on the wire
  function void random_retrain(int d);
    blm_pcs_driver driver = env.drivers[d];
    width_e width = width_e'(rng.range(WIDTH_X4, WIDTH_X1));
    bit reverse = rng.range(1);
    rate_e rate = rate_e'(rng.range(RATE_24G, RATE_8G));
    int cut = rng.range(1) ? rng.range(driver.beats_per_flit() - 1) : -1;

    if (driver.pending.size() != 0 || driver.active != null) return;
    driver.schedule_retrain(width, reverse, rate, 16, 16, cut);
    cfg.set_mode(d, width, reverse, rate);
    set_os_interval(d);
    retrains[d]++;
    if (cut >= 0) cuts[d]++;
    $display("[%0d] mixed: dir %0d retrains to x%0d%s %0dG%s", env.now, d, 1 << width, pick(reverse, " reversed", ""),
             8 * (rate + 1), pick(cut >= 0, $sformatf(", cutting a flit at beat %0d", cut), ""));
  endfunction

  // Cycles that a checkpoint may take from the snapshot to the clear, and the reads due within them
  localparam longint CheckpointReach = 3000;

  // Wait until every completion timeout due within reach cycles has been found and shown. A
  // timeout found near a snapshot, clear or flush may land on either side of it, so the model
  // could not predict its count.
  task settle_timeouts(longint reach);
    longint more;
    if (!env.txn_sb.enabled) return;
    for (int round = 0; round < 8; round++) begin
      more = env.txn_sb.settle_cycles(env.now, reach);
      if (more == 0) return;
      $display("[%0d] mixed: %0d cycles until the timeouts due by %0d are shown", env.now, more, env.now + reach);
      wait_cycles(more);
    end
    fail($sformatf("completion timeouts due by %0d are still open after 8 rounds of waiting", env.now + reach));
  endtask

  // Have one partner break a transaction rule, or overdraw a credit class, so that the checker
  // has violations to find
  function void random_break(int d);
    blm_txn_engine engine = env.partners[d].txn;
    txn_break_e rule = txn_break_e'(rng.range(NumBreaks - 1, 0));
    int times = rng.range(3, 1);

    if (rule == BREAK_CREDIT) begin
      int cls = rng.range(2, 0);
      int amount = rng.range(400, 20);
      engine.overdraw(cls, amount);
      $display("[%0d] mixed: dir %0d overdraws credit class %0d by %0d", env.now, d, cls, amount);
    end else begin
      engine.break_rule(rule, times);
      $display("[%0d] mixed: dir %0d breaks %s %0d times", env.now, d, rule.name(), times);
    end
    breaks[d]++;
  endfunction

  // Pause the link, compare every counter, the event log and the interrupts with the model, and
  // start the counts again from zero
  task checkpoint();
    longint settled_at;

    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    settle_timeouts(CheckpointReach);
    settled_at = env.now;
    stop_steps();
    $display("[%0d] mixed: checkpoint", env.now);
    env.check_registers();
    start_steps();
    restart_reporting();
    if (env.txn_sb.enabled && env.now - settled_at > CheckpointReach) begin
      fail($sformatf("the checkpoint took %0d cycles, more than the %0d its timeouts were settled for", env.now - settled_at,
                     CheckpointReach));
    end
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  // Flush in mid-traffic. The counts between the last checkpoint and the flush are not compared,
  // because the flits discarded in the pipeline may or may not have been counted.
  task random_flush();
    bit slverr;
    checkpoint();
    wait_cycles(rng.range(2000, 200));
    settle_timeouts(100);
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr !== 1'b0) fail("the flush write completes with pslverr");
    flushes++;
    $display("[%0d] mixed: flush %0d", env.now, flushes);
    wait_cycles(rng.range(6000, 2000));
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    settle_timeouts(CheckpointReach);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  virtual task body();
    longint begin_cycle;
    longint next_report = 50_000;
    int choice;
    int unsigned tick;

    // Fail where the checker's counters cannot be read, when they are compared
    env.txn_sb.required = env.txn_sb.enabled;

    // Age reads in periods of 1,024 to 4,096 cycles unless +cpl_tick is given, set before any
    // traffic. Without the transaction checks the run draws exactly the traffic it always drew.
    start_steps();
    if (env.txn_sb.enabled) begin
      tick = 1024 << rng.range(2, 0);
      void'($value$plusargs("cpl_tick=%d", tick));
      expect_write(RegCplTick, tick);
      $display("[%0d] mixed: CPL_TICK set to %0d cycles", env.now, tick);
    end
    env.traffic_on = 1;
    begin_cycle = env.cycle;
    while (env.cycle - begin_cycle < traffic_cycles) begin
      wait_cycles(rng.range(16_000, 4_000));
      choice = env.txn_sb.enabled ? rng.range(13) : rng.range(9);
      if (choice < 5) random_retrain(rng.range(NumDir - 1));
      else if (choice < 7) random_flush();
      else if (choice < 11 && env.txn_sb.enabled) random_break(rng.range(NumDir - 1));
      if (env.cycle - begin_cycle >= next_report) begin
        next_report += 50_000;
        env.progress();
      end
    end

    // Stop new flits and let the link drain
    for (int d = 0; d < NumDir; d++) env.partners[d].txn.generate_new = 0;
    $display("[%0d] mixed: new traffic stops", env.now);
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    int made[4];
    foreach (made[k]) made[k] = 0;
    for (int d = 0; d < NumDir; d++) begin
      $display("mixed: dir %0d retrained %0d times (%0d cut a flit); %0d new flits sent, %0d delivered; gaps lost %0d, overflow %0d, realign %0d",
               d, retrains[d], cuts[d], env.partners[d].new_payload_count, env.sb.delivered[d], env.sb.gap_seqs[d][GAP_LOST],
               env.sb.gap_seqs[d][GAP_OVERFLOW], env.sb.gap_seqs[d][GAP_REALIGN]);
      $display("mixed: dir %0d replays predicted: %0d selective, %0d go-back, %0d timeout", d,
               env.sb.predicted_replays[d][REPLAY_SELECTIVE], env.sb.predicted_replays[d][REPLAY_GOBACK],
               env.sb.predicted_replays[d][REPLAY_TIMEOUT]);
      for (int k = 0; k < 3; k++) made[k] += env.sb.predicted_replays[d][k];
    end
    $display("mixed: %0d flushes, %0d and %0d transaction rule breaks asked of dir 0 and 1", flushes, breaks[0], breaks[1]);
    for (int d = 0; d < NumDir; d++) begin
      string line = $sformatf("mixed: dir %0d rule breaks made:", d);
      for (int k = 0; k < NumBreaks; k++) begin
        txn_break_e rule = txn_break_e'(k);
        line = {line, $sformatf(" %s %0d", rule.name(), env.partners[d].txn.breaks_made[k])};
      end
      $display("%s", line);
    end

    // Check that the model predicted every check of the framer and checker
    if (env.txn_sb.enabled) begin
      int unpredicted = env.txn_sb.unpredicted();
      $display("mixed: %0d framer and checker events, %0d checks not predicted by the model", env.txn_sb.seen.size(),
               unpredicted);
      if (unpredicted != 0) fail($sformatf("the model could not predict %0d checks", unpredicted));
    end

    // Check that the stimulus reached the cases it is meant to mix
    if (made[REPLAY_SELECTIVE] == 0 || made[REPLAY_GOBACK] == 0) fail("the run made no selective or no go-back replay");
    if (retrains[0] + retrains[1] == 0) fail("the run made no retrain");
  endtask

endclass

// Flushes early and late in the run, with the doubt of each compared with the model
class blm_test_mixed_late_flush extends blm_test_mixed;

  // Ticks of 1,024 cycles at which the two flushes are written
  localparam int EarlyTick = 30;
  localparam int LateTick = 130;

  function new(virtual blm_tb_if vif);
    super.new(vif);
    name = "mixed_late_flush";
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) begin
      cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
      set_os_interval(d);
      cfg.error_ppm[d][SEG_TX_RETIMER] = 0;
      cfg.error_ppm[d][SEG_TAP] = 0;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 0;
    end
    traffic_cycles = (LateTick + 12) * 1024;
    max_cycles = traffic_cycles + 300_000;
  endfunction

  // Flush at the start of the given tick, then clear the counts once the link is paused
  task flush_at_tick(int tick);
    bit slverr;
    checkpoint();
    while (env.now < longint'(tick) * 1024) @(stepped);
    settle_timeouts(100);
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr !== 1'b0) fail("the flush write completes with pslverr");
    flushes++;
    $display("[%0d] %s: flush %0d at tick %0d", env.now, name, flushes, env.now / 1024);
    wait_cycles(1000);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    settle_timeouts(CheckpointReach);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  virtual task body();
    env.txn_sb.required = env.txn_sb.enabled;

    // Age reads in periods of 1,024 cycles
    start_steps();
    expect_write(RegCplTick, 1024);
    env.traffic_on = 1;

    flush_at_tick(EarlyTick);
    flush_at_tick(LateTick);
    while (env.now < longint'(traffic_cycles)) @(stepped);

    // Stop new flits and let the link drain
    for (int d = 0; d < NumDir; d++) env.partners[d].txn.generate_new = 0;
    $display("[%0d] %s: new traffic stops", env.now, name);
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    int unpredicted = env.txn_sb.unpredicted();
    $display("%s: %0d flushes, %0d framer and checker events, %0d checks not predicted by the model", name, flushes,
             env.txn_sb.seen.size(), unpredicted);
    if (flushes != 2) fail($sformatf("%0d of 2 flushes done", flushes));
    if (unpredicted != 0) fail($sformatf("the model could not predict %0d checks", unpredicted));
  endtask

endclass
