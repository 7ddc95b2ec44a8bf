// Throughput test

class blm_test_throughput extends blm_test_base;

  function new(virtual blm_tb_if vif);
    super.new("throughput", vif);
  endfunction

  virtual function void configure();
    int unsigned flits = 100_000;

    // Split the flit count over both directions
    if ($value$plusargs("flits=%d", flits)) flits = flits / 2;
    else flits = 100_000;
    cfg.new_flits = flits;
    cfg.density = 100;
    cfg.fill = 95;

    // Inject errors that the far end also sees, so that every loss is replayed
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TX_RETIMER] = 700;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 300;
    end
    max_cycles = 12 * longint'(flits) + 100_000;
  endfunction

  virtual task check();
    longint cycles = env.cycle - env.start_cycle;
    real flits_per_cycle;

    for (int d = 0; d < NumDir; d++) begin
      if (env.sb.gap_seqs[d][GAP_LOST] + env.sb.gap_seqs[d][GAP_OVERFLOW] != 0) begin
        fail($sformatf("dir %0d shows %0d lost and %0d overflow gaps", d, env.sb.gap_seqs[d][GAP_LOST],
                       env.sb.gap_seqs[d][GAP_OVERFLOW]));
      end
      if (env.sb.delivered[d] != env.partners[1-d].accepted_count) begin
        fail($sformatf("dir %0d delivered %0d flits, the far end accepted %0d", d, env.sb.delivered[d],
                       env.partners[1-d].accepted_count));
      end
    end

    flits_per_cycle = real'(env.drivers[0].flits + env.drivers[1].flits) / real'(cycles);
    $display("throughput: %0d cycles, %0d + %0d flits on the link (%.3f flits a cycle over both directions)",
             cycles, env.drivers[0].flits, env.drivers[1].flits, flits_per_cycle);
    $display("throughput: delivered %0d + %0d flits, duplicates and losses: none found by the scoreboard",
             env.sb.delivered[0], env.sb.delivered[1]);
  endtask

endclass
