// Constrained-random mixed traffic

class blm_test_mixed extends blm_test_reset_alone;

  // Cycles of new traffic, then the link drains
  longint traffic_cycles = 250_000;

  int flushes;
  int retrains[NumDir];
  int cuts[NumDir];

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
      cfg.set_mode(d, width_e'($urandom_range(WIDTH_X4, WIDTH_X1)), $urandom_range(1), rate_e'($urandom_range(RATE_24G, RATE_8G)));
      cfg.far_delay[d] = $urandom_range(72, 320);
      set_os_interval(d);

      cfg.error_ppm[d][SEG_TX_RETIMER] = $urandom_range(5000, 1000);
      cfg.error_ppm[d][SEG_TAP] = $urandom_range(3000, 0);
      cfg.error_ppm[d][SEG_RETIMER_RX] = $urandom_range(5000, 1000);
    end
    cfg.density = $urandom_range(100, 70);
    cfg.fill = $urandom_range(100, 50);
    cfg.new_flits = 1_000_000;
    max_cycles = traffic_cycles + 300_000;
  endfunction

  // Retrain one direction into a random mode, sometimes cutting the flit on the wire
  function void random_retrain(int d);
    blm_pcs_driver driver = env.drivers[d];
    width_e width = width_e'($urandom_range(WIDTH_X4, WIDTH_X1));
    bit reverse = $urandom_range(1);
    rate_e rate = rate_e'($urandom_range(RATE_24G, RATE_8G));
    int cut = $urandom_range(1) ? $urandom_range(driver.beats_per_flit() - 1) : -1;

    if (driver.pending.size() != 0 || driver.active != null) return;
    driver.schedule_retrain(width, reverse, rate, 16, 16, cut);
    cfg.set_mode(d, width, reverse, rate);
    set_os_interval(d);
    retrains[d]++;
    if (cut >= 0) cuts[d]++;
    $display("[%0d] mixed: dir %0d retrains to x%0d%s %0dG%s", env.now, d, 1 << width, pick(reverse, " reversed", ""),
             8 * (rate + 1), pick(cut >= 0, $sformatf(", cutting a flit at beat %0d", cut), ""));
  endfunction

  // Pause the link, compare every counter, the event log and the interrupts with the model, and
  // start the counts again from zero
  task checkpoint();
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    stop_steps();
    $display("[%0d] mixed: checkpoint", env.now);
    env.check_registers();
    start_steps();
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  // Flush in mid-traffic. The counts between the last checkpoint and the flush are not compared,
  // because the flits discarded in the pipeline may or may not have been counted.
  task random_flush();
    bit slverr;
    checkpoint();
    wait_cycles($urandom_range(2000, 200));
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr !== 1'b0) fail("the flush write completes with pslverr");
    flushes++;
    $display("[%0d] mixed: flush %0d", env.now, flushes);
    wait_cycles($urandom_range(6000, 2000));
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  virtual task body();
    longint begin_cycle;
    longint next_report = 50_000;
    int choice;

    start_steps();
    env.traffic_on = 1;
    begin_cycle = env.cycle;
    while (env.cycle - begin_cycle < traffic_cycles) begin
      wait_cycles($urandom_range(16_000, 4_000));
      choice = $urandom_range(9);
      if (choice < 5) random_retrain($urandom_range(NumDir - 1));
      else if (choice < 7) random_flush();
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
    $display("mixed: %0d flushes", flushes);

    // Check that the stimulus reached the cases it is meant to mix
    if (made[REPLAY_SELECTIVE] == 0 || made[REPLAY_GOBACK] == 0) fail("the run made no selective or no go-back replay");
    if (retrains[0] + retrains[1] == 0) fail("the run made no retrain");
  endtask

endclass
