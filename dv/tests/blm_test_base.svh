// Common test flow

class blm_test_base;

  string name;
  virtual blm_tb_if vif;
  blm_tb_cfg cfg;
  blm_env env;
  blm_rng rng;
  longint max_cycles = 400_000;
  int test_errors;

  function new(string name, virtual blm_tb_if vif);
    this.name = name;
    this.vif = vif;
  endfunction

  // Adjust the configuration, which starts at x4 and 24 Gb/s both ways
  virtual function void configure();
  endfunction

  virtual task body();
    env.run_traffic(max_cycles);
  endtask

  virtual task check();
  endtask

  function void fail(string text);
    test_errors++;
    $error("%s: %s", name, text);
  endfunction

  task run();
    int total;

    // Seed every stimulus generator from the simulator's seed, before anything else draws
    cfg = new();
    cfg.seed = $urandom();
    cfg.srandom(int'(blm_rng::mix(cfg.seed, "configuration")));
    rng = new(cfg.seed, "test");
    if (!cfg.randomize() with {
          foreach (width[d]) width[d] == WIDTH_X4;
          foreach (rate[d]) rate[d] == RATE_24G;
          foreach (reverse[d]) reverse[d] == 0;
        }) begin
      $fatal(1, "%s: configuration does not solve", name);
    end
    configure();
    vif.watchdog_cycles = max_cycles + 200_000;

    $display("%s: %s", name, cfg.describe());
    env = new(cfg, vif);
    env.reset_dut();
    $display("[%0d] %s: reset released", env.now, name);

    body();
    $display("[%0d] %s: traffic done, draining", vif.ts, name);
    env.drain();
    env.check_registers();
    check();
    env.report();
    $display("stimulus hash: dir 0 %016h, dir 1 %016h over %0d cycles", vif.stimulus_hash[0], vif.stimulus_hash[1],
             vif.stimulus_cycles);

    total = env.sb.errors + env.sb.shadow.errors + env.apb.errors + test_errors;
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
  endtask

endclass
