// Reset and flush in mid-traffic

class blm_test_reset_alone extends blm_test_directed_base;

  bit use_flush;
  longint sod_before[NumDir];
  longint delivered_before[NumDir];
  longint reset_end;
  longint first_flit_after[NumDir];
  longint worst_reacquire[NumDir];
  int resets_done;

  function new(string name, virtual blm_tb_if vif, bit use_flush);
    super.new(name, vif);
    this.use_flush = use_flush;
  endfunction

  virtual function void configure();
    cfg.new_flits = 4000;
    cfg.density = 100;

    // Keep ordered sets frequent, so that re-acquisition does not wait long
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 40;
    max_cycles = 200_000;
  endfunction

  // Flits the model counted in the last cycles, to bound what a flush may discard
  longint arrivals[longint][NumDir];
  longint in_pipeline[NumDir];

  virtual function void on_cycle();
    for (int d = 0; d < NumDir; d++) arrivals[env.now][d] = env.model.stat(d, "align_flit");
    if (arrivals.exists(env.now - 256)) arrivals.delete(env.now - 256);
    for (int d = 0; d < NumDir; d++) begin
      if (reset_end >= 0 && first_flit_after[d] < 0 && env.sb.delivered[d] > delivered_before[d]) begin
        first_flit_after[d] = env.now;
      end
    end
  endfunction

  // Note the state before a reset, so that the stream after it can be measured
  function void mark_before();
    for (int d = 0; d < NumDir; d++) begin
      sod_before[d] = sod_beats[d];
      delivered_before[d] = env.sb.delivered[d];
      first_flit_after[d] = -1;
    end
    reset_end = -1;
  endfunction

  // Check that no start-of-data marker came and that both directions delivered again
  task check_after(string what);
    wait_cycles(3000);
    for (int d = 0; d < NumDir; d++) begin
      if (sod_beats[d] != sod_before[d]) fail($sformatf("dir %0d: %0d start-of-data beats after the %s", d, sod_beats[d] - sod_before[d], what));
      if (first_flit_after[d] < 0) begin
        fail($sformatf("dir %0d delivered nothing within 3,000 cycles of the %s", d, what));
      end else begin
        $display("[%0d] %s: dir %0d delivers again %0d cycles after the %s ends, with no start-of-data marker", vif.ts,
                 name, d, first_flit_after[d] - reset_end, what);
        if (first_flit_after[d] - reset_end > worst_reacquire[d]) worst_reacquire[d] = first_flit_after[d] - reset_end;
      end
    end
  endtask

  // Assert rst_n between edges, then access the port in the first cycle after it rises
  task reset_once(bit write_first);
    logic [31:0] data;
    bit slverr;
    int low = rng.range(3, 9);

    expect_write(RegIrqEnable, 32'h81);
    mark_before();
    @(posedge vif.clk);
    #0.4;
    vif.rst_n = 0;
    $display("[%0d] %s: rst_n asserted for %0d cycles", env.cycle, name, low);
    repeat (low) @(negedge vif.clk);
    vif.rst_n = 1;

    // Start the setup phase in the cycle that ends at edge 1; the access must complete at edge 4
    if (write_first) begin
      write_reg(RegIrqEnable, 32'h5A, slverr, 4'hF, 1);
    end else begin
      read_reg(RegIrqEnable, data, slverr, 1);
      if (data !== 32'h0) fail($sformatf("IRQ_ENABLE reads %08h in the first access after reset, expected 0", data));
    end
    reset_end = env.now;
    if (slverr !== 1'b0) fail("the first access after reset completes with pslverr");
    if (env.apb.last_waits != 2) begin
      fail($sformatf("the %s started with the reset release completed at edge %0d, expected edge 4",
                     write_first ? "write" : "read", env.apb.last_waits + 2));
    end
    $display("[%0d] %s: first %s after rst_n completed at edge %0d", vif.ts, name, write_first ? "write" : "read",
             env.apb.last_waits + 2);
    if (write_first) expect_read(RegIrqEnable, 32'h5A, "IRQ_ENABLE written in the first access after reset");
    expect_read(RegCtrl, 32'h1, "CTRL after reset");
    expect_read(RegAlignCfg, 32'h8, "ALIGN_CFG after reset");
    expect_write(RegIrqEnable, 32'h0);
    resets_done++;
    check_after("reset");
  endtask

  // Flush with a read of the kept configuration in the very next cycle
  task flush_once();
    logic [31:0] data;
    bit slverr;
    blm_count_set counts_before;
    blm_count_set counts_after;
    longint taken_at;

    expect_write(RegAlignCfg, 32'h9);
    snapshot(counts_before, taken_at);
    mark_before();
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr, 4'hF, 0, 1);
    if (slverr !== 1'b0) fail("the flush write completes with pslverr");
    reset_end = env.apb.last_ts + 1;
    read_reg(RegAlignCfg, data, slverr, 1);
    if (data !== 32'h9 || slverr !== 1'b0) fail($sformatf("ALIGN_CFG reads %08h pslverr %b right after the flush", data, slverr));
    if (env.apb.last_waits != 0) fail($sformatf("the access after the flush waited %0d cycles", env.apb.last_waits));
    $display("[%0d] %s: flush written at %0d, next access completed with %0d wait states", vif.ts, name, reset_end - 1,
             env.apb.last_waits);

    // The flush keeps the counters
    snapshot(counts_after, taken_at);
    for (int d = 0; d < NumDir; d++) begin
      foreach (counter_map.counters[k]) begin
        if (counts_after.count[d][k] < counts_before.count[d][k]) begin
          fail($sformatf("dir %0d %s went from %0d to %0d across the flush", d, counter_map.counters[k].name,
                         counts_before.count[d][k], counts_after.count[d][k]));
        end
      end
    end
    expect_write(RegAlignCfg, 32'h8);
    resets_done++;
    for (int d = 0; d < NumDir; d++) begin
      delivered_before[d] = env.sb.delivered[d];
      in_pipeline[d] = arrivals.exists(reset_end - 64) ? arrivals[reset_end][d] - arrivals[reset_end-64][d] : 8;
    end
    check_after("flush");
    compare_after_flush();
  endtask

  // Compare the counters with the model once the link is paused. The specification does not say
  // whether a flush keeps the counts of flits it discards in the pipeline, so the counters may
  // stay behind the model by the flits that arrived in the 64 cycles before the flush, never more,
  // and are then cleared to keep the end-of-test comparison exact.
  task compare_after_flush();
    blm_count_set values;
    longint taken_at;
    longint model_value;
    longint deficit;
    longint worst = 0;

    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    snapshot(values, taken_at);
    for (int d = 0; d < NumDir; d++) begin
      foreach (counter_map.counters[k]) begin
        model_value = env.model.stat(d, counter_map.counters[k].model_name);
        if (counter_map.counters[k].model_name == "rebuild_gap") model_value = env.sb.gap_marker_count[d];
        deficit = model_value - values.count[d][k];
        if (deficit > worst) worst = deficit;
        if (deficit < 0 || deficit > in_pipeline[d]) begin
          fail($sformatf("dir %0d %s reads %0d after the flush, the model counts %0d with %0d flits in the pipeline", d,
                         counter_map.counters[k].name, values.count[d][k], model_value, in_pipeline[d]));
        end
      end
    end
    $display("[%0d] %s: counters after the flush trail the model by at most %0d (flits in the pipeline %0d and %0d)",
             vif.ts, name, worst, in_pipeline[0], in_pipeline[1]);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    wait_cycles(rng.range(5000, 8000));
    if (use_flush) flush_once();
    else reset_once(0);
    wait_cycles(rng.range(3000, 6000));
    if (use_flush) flush_once();
    else reset_once(1);
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d delivered %0d flits, at most %0d cycles from the end of a %s to the next flit", name, d,
               env.sb.delivered[d], worst_reacquire[d], use_flush ? "flush" : "reset");
      if (env.sb.gap_seqs[d][GAP_LOST] + env.sb.gap_seqs[d][GAP_OVERFLOW] + env.sb.gap_seqs[d][GAP_REALIGN] != 0) begin
        fail($sformatf("dir %0d shows gaps after a %s", d, use_flush ? "flush" : "reset"));
      end
    end
    if (resets_done != 2) fail($sformatf("%0d of 2 resets done", resets_done));
  endtask

endclass

class blm_test_reset_mid_traffic extends blm_test_reset_alone;
  function new(virtual blm_tb_if vif);
    super.new("reset_mid_traffic", vif, 0);
  endfunction
endclass

class blm_test_flush_mid_traffic extends blm_test_reset_alone;
  function new(virtual blm_tb_if vif);
    super.new("flush_mid_traffic", vif, 1);
  endfunction
endclass
