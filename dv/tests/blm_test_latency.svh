// Reporting latency test

class blm_test_latency extends blm_test_base;

  function new(virtual blm_tb_if vif);
    super.new("latency", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 20_000;
    cfg.density = 100;
    cfg.kind_enable = '{0, 1, 1, 1, 1, 1};

    // Place the far end of direction 0 400 cycles away, so that flits pass the hold window before their ACK
    cfg.far_delay[0] = 400;

    // Inject errors at the tap only. Losses the far end also sees would start go-back replays
    // over the long round trip, whose overflow gaps depend on the release timing.
    for (int d = 0; d < NumDir; d++) cfg.error_ppm[d][SEG_TAP] = 4000;
    max_cycles = 400_000;
  endfunction

  virtual task body();
    env.run_traffic(max_cycles);

    // Acknowledge flits of direction 0 that were never sent
    env.run_cycles(1000);
    env.sb.check_coverage(0);
    env.sb.shadow.check_coverage(0);
    env.sb.stop_truth(0, "direction 1 acknowledges unsent flits on purpose");
    env.sb.shadow.stop_truth(0, "direction 1 acknowledges unsent flits on purpose");
    for (int k = 1; k <= 4; k++) begin
      env.partners[1].forge_ack_ahead = 20 * k;
      env.run_cycles(300);
    end
  endtask

  virtual task check();
    event_code_e codes[] = '{EV_FLIT_UNCORRECTABLE, EV_FLIT_MISCORRECTED, EV_FLIT_CRC_ERROR, EV_GAP_LOST,
                             EV_GAP_OVERFLOW, EV_ACK_UNSENT};
    longint worst = 0;

    foreach (codes[k]) begin
      if (!env.sb.latency_max.exists(codes[k])) begin
        fail($sformatf("no %s event was seen", codes[k].name()));
        continue;
      end
      $display("latency: %s maximum %0d cycles over %0d events", codes[k].name(), env.sb.latency_max[codes[k]],
               env.sb.events_seen[codes[k]]);
      if (env.sb.latency_max[codes[k]] > worst) worst = env.sb.latency_max[codes[k]];
    end
    $display("latency: worst link-level event %0d cycles (limit %0d)", worst, cfg.latency_limit);
    if (worst > cfg.latency_limit) fail($sformatf("worst latency %0d is above %0d", worst, cfg.latency_limit));
  endtask

endclass
