// Link mode test

class blm_test_modes extends blm_test_base;

  int unsigned flits_per_mode = 24;
  blm_retrain plan[NumDir][$];

  function new(virtual blm_tb_if vif);
    super.new("modes", vif);
  endfunction

  function void add_step(int d, width_e width, bit reverse, rate_e rate, int abort_beat = -1);
    blm_retrain step = new();
    step.width = width;
    step.reverse = reverse;
    step.rate = rate;
    step.abort_beat = abort_beat;
    plan[d].push_back(step);
  endfunction

  virtual function void configure();
    width_e widths[3] = '{WIDTH_X1, WIDTH_X2, WIDTH_X4};
    rate_e rates[3] = '{RATE_8G, RATE_16G, RATE_24G};

    // Walk all 18 modes, in opposite orders on the two directions
    for (int k = 0; k < 18; k++) begin
      add_step(0, widths[k%3], (k / 3) % 2, rates[k/6]);
      add_step(1, widths[2-k%3], (k / 3) % 2 == 0, rates[2-k/6]);
    end

    // Downshift x4 to x2 to x1 at full rate, the last step cutting a flit short
    for (int d = 0; d < NumDir; d++) begin
      add_step(d, WIDTH_X4, 0, RATE_24G);
      add_step(d, WIDTH_X2, 0, RATE_24G);
      add_step(d, WIDTH_X1, 0, RATE_24G, 5);
      cfg.set_mode(d, plan[d][0].width, plan[d][0].reverse, plan[d][0].rate);
      void'(plan[d].pop_front());
    end

    cfg.new_flits = flits_per_mode * 22;
    cfg.density = 100;
    max_cycles = 600_000;
  endfunction

  virtual task body();
    int next_change[NumDir];
    longint begin_cycle;

    for (int d = 0; d < NumDir; d++) next_change[d] = flits_per_mode;
    env.traffic_on = 1;
    begin_cycle = env.cycle;

    // Retrain each direction after flits_per_mode flits
    while (plan[0].size() > 0 || plan[1].size() > 0) begin
      env.run_cycles(1);
      for (int d = 0; d < NumDir; d++) begin
        if (plan[d].size() > 0 && env.drivers[d].flits >= next_change[d] && env.drivers[d].pending.size() == 0
            && env.drivers[d].active == null) begin
          blm_retrain step = plan[d].pop_front();
          env.drivers[d].schedule_retrain(step.width, step.reverse, step.rate, 16, 16, step.abort_beat);
          next_change[d] = env.drivers[d].flits + flits_per_mode;
          $display("[%0d] modes: dir %0d retrains to x%0d%s %0dG%s", env.now, d, 1 << step.width,
                   pick(step.reverse, " reversed", ""), 8 * (step.rate + 1), pick(step.abort_beat >= 0, ", cutting a flit", ""));
        end
      end
      if (env.cycle - begin_cycle > max_cycles) begin
        fail("mode plan did not finish");
        break;
      end
    end
    env.run_traffic(max_cycles);
  endtask

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      $display("modes: dir %0d retrained %0d times, cut %0d flit, delivered %0d flits", d, env.drivers[d].retrains,
               env.drivers[d].aborted, env.sb.delivered[d]);
      if (env.drivers[d].retrains != 20) fail($sformatf("dir %0d retrained %0d times, planned 20", d, env.drivers[d].retrains));
      if (env.sb.gap_seqs[d][GAP_LOST] + env.sb.gap_seqs[d][GAP_OVERFLOW] != 0) fail($sformatf("dir %0d shows gaps", d));
      if (env.sb.delivered[d] != env.partners[1-d].accepted_count) begin
        fail($sformatf("dir %0d delivered %0d flits, the far end accepted %0d", d, env.sb.delivered[d],
                       env.partners[1-d].accepted_count));
      end
    end
  endtask

endclass
