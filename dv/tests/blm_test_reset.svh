// Reset and flush test

class blm_test_reset extends blm_test_base;

  function new(virtual blm_tb_if vif);
    super.new("reset", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 12_000;
    cfg.density = 100;

    // Keep the replay timer quiet through the long retrain. Replays sent during the outage would
    // reseed the monitor behind the far end's ACK, which the specification leaves timing-dependent.
    cfg.replay_timer = 8000;
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TX_RETIMER] = 1000;
      cfg.error_ppm[d][SEG_TAP] = 500;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 500;
      cfg.os_interval[d] = 300;
    end
    max_cycles = 300_000;
  endfunction

  // Run traffic in the background while the APB port is used
  task with_traffic_start();
    env.traffic_on = 1;
    env.background_done = 0;
    fork
      env.background_steps();
    join_none
  endtask

  task with_traffic_stop();
    env.background_done = 1;
    @(negedge vif.clk);
  endtask

  task flush_once();
    logic [31:0] data;

    // Flush, then read in the very next cycle
    with_traffic_start();
    env.apb.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), 4'hF, 0, 0, 1);
    $display("[%0d] reset: flush written", vif.ts);
    env.apb.read(RegId, data, 0, 1);
    if (data !== IdValue) fail($sformatf("ID right after the flush reads %08h", data));
    if (env.apb.last_waits != 0) fail($sformatf("the access after the flush waited %0d cycles", env.apb.last_waits));
    with_traffic_stop();
  endtask

  task reset_once();
    logic [31:0] data;
    int low = rng.range(3, 12);

    // Assert rst_n between clock edges
    with_traffic_start();
    @(posedge vif.clk);
    #0.4;
    vif.rst_n = 0;
    $display("[%0d] reset: rst_n asserted for %0d cycles", env.cycle, low);
    repeat (low) @(negedge vif.clk);

    // Release rst_n and start a read at once, which must complete at edge 4
    vif.rst_n = 1;
    env.apb.read(RegId, data, 0, 1);
    if (data !== IdValue) fail($sformatf("ID after reset reads %08h", data));
    if (env.apb.last_waits != 2) begin
      fail($sformatf("the access started with the reset release completed at edge %0d, expected edge 4",
                     env.apb.last_waits + 2));
    end
    with_traffic_stop();
  endtask

  virtual task body();
    env.run_cycles(1);
    env.traffic_on = 1;
    env.run_cycles(rng.range(20_000, 30_000));
    flush_once();
    env.run_cycles(rng.range(20_000, 30_000));
    reset_once();
    env.run_cycles(rng.range(20_000, 30_000));

    // Retrain for more cycles than RESEED_CFG.CYCLES. The ordered sets carry no data beat, so both
    // directions keep their sequence state.
    for (int d = 0; d < NumDir; d++) begin
      env.drivers[d].schedule_retrain(WIDTH_X4, 0, RATE_16G, 1300, 1300);
    end
    $display("[%0d] reset: long retrain of both directions", env.cycle);
    env.run_traffic(max_cycles);
  endtask

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      if (env.sb.gap_seqs[d][GAP_REALIGN] != 0) begin
        fail($sformatf("dir %0d shows %0d realign gaps after a retrain that hides no flit", d,
                       env.sb.gap_seqs[d][GAP_REALIGN]));
      end
      if (env.drivers[d].retrains != 1) fail($sformatf("dir %0d retrained %0d times", d, env.drivers[d].retrains));
    end
  endtask

endclass
