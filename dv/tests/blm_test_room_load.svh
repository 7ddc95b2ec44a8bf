// Hold slots and gap event times under long holds

// Back-to-back traffic that keeps the hold slots full, run at full size and in the reduced build
class blm_test_room_load extends blm_test_base;

  int unsigned flits = 12_000;

  // Require every flit of a direction that the monitor saw good to be delivered
  bit every_good_delivered[NumDir] = '{0, 0};

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    void'($value$plusargs("flits=%d", flits));
    cfg.new_flits = flits;
    cfg.density = 100;
    cfg.fill = 95;

    // Give credits to spare, so that a slow return direction does not idle the link
    cfg.initial_credit = '{16000, 2000, 16000};

    // Inject only errors that make a flit bad where they land
    cfg.kind_enable = '{0, 0, 1, 1, 0, 0};
    max_cycles = 40 * longint'(flits) + 100_000;
  endfunction

  virtual task body();
    $display("%s: hold window %0d positions, %0d slots, replay table %0d entries, capture ring %0d rows", name, HoldWindow,
             HoldSlots, ReplayEntries, CaptureRows);
    env.run_traffic(max_cycles);
  endtask

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      int missing = 0;
      int first = -1;

      $display("%s: dir %0d delivered %0d flits, far end accepted %0d, gap positions lost %0d overflow %0d", name, d,
               env.sb.delivered[d], env.partners[1-d].accepted_count, env.sb.gap_seqs[d][GAP_LOST],
               env.sb.gap_seqs[d][GAP_OVERFLOW]);
      if (env.sb.delivered[d] == 0) fail($sformatf("dir %0d delivered nothing", d));
      if (!every_good_delivered[d]) continue;

      // Check each accepted flit that reached the monitor good
      foreach (env.partners[1-d].accepted[abs_seq]) begin
        bit seen_good = 0;
        foreach (env.sb.transmissions[d][abs_seq][t]) begin
          if (env.sb.transmissions[d][abs_seq][t].arrived && env.sb.transmissions[d][abs_seq][t].tap_good) seen_good = 1;
        end
        if (!seen_good || env.sb.delivered_abs[d].exists(abs_seq)) continue;
        if (first < 0) first = abs_seq;
        missing++;
      end
      if (missing > 0) begin
        fail($sformatf("dir %0d: %0d flits the monitor saw good and the far end accepted are not delivered, first %0d (abs %0d)",
                       d, missing, first % SeqMod, first));
      end
    end
  endtask

endclass

// Direction 0 back to back at one beat a cycle with 2% of its flits bad at the monitor only, and
// its acknowledgements carried by a slow direction 1 after a far turnaround of 200 to 400 cycles
class blm_test_room_slow_acks extends blm_test_room_load;

  function new(virtual blm_tb_if vif);
    super.new("room_slow_acks", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.set_mode(1, rng.range(1) ? WIDTH_X1 : WIDTH_X2, 0, RATE_24G);
    cfg.beat_every_cycle[0] = 1;
    cfg.far_delay[0] = rng.range(400, 200);
    cfg.error_ppm[0][SEG_TAP] = 20_000;
    cfg.kind_enable = '{0, 0, 1, 0, 0, 0};
    every_good_delivered[0] = 1;
  endfunction

endclass

// Both directions back to back at one beat a cycle, with flits lost before both ends, at the far
// ends only and at the monitor only, and a NAK round trip of about 30 flit times
class blm_test_room_both_lossy extends blm_test_room_load;

  function new(virtual blm_tb_if vif);
    super.new("room_both_lossy", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) begin
      cfg.beat_every_cycle[d] = 1;
      cfg.far_delay[d] = rng.range(125, 105);
      cfg.error_ppm[d][SEG_TX_RETIMER] = 6000;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 6000;
      cfg.error_ppm[d][SEG_TAP] = 6000;
    end
  endfunction

endclass

// Both directions at x4 and 24 Gb/s, 3% of flits bad at the monitor only, and in direction 1 pairs
// of flits N and N+7 lost at the monitor only every 40 flits, so that the far end's ACK declares
// N+7 while N+1 to N+6 still wait to be released
class blm_test_gap_event_time extends blm_test_room_load;

  localparam int PairEvery = 40;
  localparam int PairSpan = 7;

  function new(virtual blm_tb_if vif);
    super.new("gap_event_time", vif);
  endfunction

  virtual function void configure();
    flits = 3000;
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.error_ppm[d][SEG_TAP] = 30_000;
  endfunction

  virtual task body();
    int pairs = 0;

    // Place the pairs ahead of the transmitter, on the first copy of each sequence
    for (int abs_seq = cfg.start_seq[1] + 20; abs_seq + PairSpan < cfg.start_seq[1] + flits; abs_seq += PairEvery) begin
      env.channels[1].force_error(SEG_TAP, ERR_TWO, abs_seq);
      env.channels[1].force_error(SEG_TAP, ERR_THREE, abs_seq + PairSpan);
      pairs++;
    end
    $display("%s: %0d pairs of flits lost at the monitor only in dir 1", name, pairs);
    super.body();
  endtask

  virtual task check();
    super.check();
    if (env.sb.gap_ts_exact < 2 * 20) begin
      fail($sformatf("only %0d gap events were held to their declaration window", env.sb.gap_ts_exact));
    end
  endtask

endclass

function automatic blm_test_base make_room_load_test(string name, virtual blm_tb_if vif);
  case (name)
    "room_slow_acks": begin
      blm_test_room_slow_acks test = new(vif);
      return test;
    end
    "room_both_lossy": begin
      blm_test_room_both_lossy test = new(vif);
      return test;
    end
    "gap_event_time": begin
      blm_test_gap_event_time test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
