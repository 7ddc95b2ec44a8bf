// Hold slot room tests

// Two flits of direction 0 are lost on the monitor tap alone, k positions apart, and the far end's
// ACKs come back later than two windows of flits. The first flit beyond the window declares an
// overflow gap for L and moves P to L+k, and a window later a second one declares L+k and moves P
// a window past E. The held flits then drain while both directions keep arriving back to back, and
// every beat 0 must still find a free slot. Each round uses another k, so the drain meets the
// arrivals in several phases.
class blm_test_hold_room_drain extends blm_test_review_base;

  int offsets[$];
  int lost_first[$];

  function new(virtual blm_tb_if vif);
    super.new("hold_room_drain", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
    offsets = '{1, 2, 3, HoldWindow / 2, HoldWindow - 1};

    // Return the ACKs of direction 0 only after two windows of flits have passed the monitor
    cfg.far_delay[0] = 20 * HoldWindow + 200;
    cfg.new_flits = 200 + offsets.size() * (3 * HoldWindow + 60);
    max_cycles = 400_000;
  endfunction

  virtual task body();
    int lost;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, lost);

    foreach (offsets[r]) begin
      lost = env.partners[0].tx_next_abs + 4;
      lost_first.push_back(lost);
      env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);
      env.channels[0].force_error(SEG_TAP, ERR_TWO, lost + offsets[r]);
      $display("[%0d] %s: round %0d, dir 0 flits %0d and %0d bad at the tap", env.now, name, r,
               lost % SeqMod, (lost + offsets[r]) % SeqMod);

      // Wait until the ACKs have passed both losses
      while (env.partners[0].tx_acked_abs < lost + offsets[r] + HoldWindow) @(stepped);
      $display("[%0d] %s: round %0d, ACKs have passed %0d", env.now, name, r,
               (lost + offsets[r] + HoldWindow) % SeqMod);
    end
    finish_traffic();
  endtask

  function bit lost_at_tap(int abs_seq);
    if (!env.sb.transmissions[0].exists(abs_seq)) return 0;
    foreach (env.sb.transmissions[0][abs_seq][k]) begin
      blm_flit_rec rec = env.sb.transmissions[0][abs_seq][k];
      if (rec.arrived && !rec.tap_good && rec.far_good) return 1;
    end
    return 0;
  endfunction

  virtual task check();
    int expected_gaps;

    $display("%s: dir 0 delivered %0d, far end accepted %0d, overflow %0d, lost %0d positions", name,
             env.sb.delivered[0], env.partners[1].accepted_count, env.sb.gap_seqs[0][GAP_OVERFLOW],
             env.sb.gap_seqs[0][GAP_LOST]);

    // Check that the stimulus made the case
    foreach (lost_first[r]) begin
      if (!lost_at_tap(lost_first[r]) || !lost_at_tap(lost_first[r] + offsets[r])) begin
        fail($sformatf("round %0d: flits %0d and %0d were not lost on the tap alone", r,
                       lost_first[r] % SeqMod, (lost_first[r] + offsets[r]) % SeqMod));
      end
    end
    if (env.partners[1].naks_sent[NAK_SELECTIVE] + env.partners[1].naks_sent[NAK_GOBACK] != 0) begin
      fail("the far receiver sent a NAK");
    end

    // Check that only the two lost flits of each round are gapped, as overflow
    expected_gaps = 2 * offsets.size();
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] != expected_gaps) begin
      fail($sformatf("expected %0d overflow positions, saw %0d", expected_gaps, env.sb.gap_seqs[0][GAP_OVERFLOW]));
    end
    if (env.sb.gap_seqs[0][GAP_LOST] != 0) fail($sformatf("expected no lost position, saw %0d", env.sb.gap_seqs[0][GAP_LOST]));
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 0) fail("direction 0 shows a realign gap");
    if (env.sb.delivered[0] + expected_gaps != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits and gapped %0d, the far end accepted %0d", env.sb.delivered[0],
                     expected_gaps, env.partners[1].accepted_count));
    end
    expect_no_gaps(1);
  endtask

endclass

// Direction 0 at full rate with 2% of its flits uncorrectable on the monitor tap alone, and the far
// end's ACKs on a slow direction 1 after a turnaround of 200 to 400 cycles, so overflow decisions
// come in runs and drains meet back-to-back arrivals. The stream checks of the scoreboard decide
// the outcome, and the counts below confirm that the case was made.
class blm_test_hold_room_random extends blm_test_review_base;

  function new(virtual blm_tb_if vif);
    super.new("hold_room_random", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.set_mode(0, WIDTH_X4, 0, RATE_24G);
    cfg.set_mode(1, WIDTH_X1, 0, RATE_24G);
    cfg.far_delay[0] = rng.range(200, 400);
    cfg.error_ppm[0][SEG_TAP] = 20_000;
    cfg.kind_enable = '{0, 0, 1, 0, 0, 0};

    // With +both, both directions run at full rate and lose flits at the far ends as well, with a
    // NAK round trip of about 30 flit times
    if ($test$plusargs("both")) begin
      cfg.set_mode(1, WIDTH_X4, 0, RATE_24G);
      for (int d = 0; d < NumDir; d++) begin
        cfg.far_delay[d] = 270;
        cfg.error_ppm[d][SEG_TAP] = 20_000;
        cfg.error_ppm[d][SEG_TX_RETIMER] = 5_000;
        cfg.error_ppm[d][SEG_RETIMER_RX] = 5_000;
      end
    end
    cfg.new_flits = 3000;
    max_cycles = 400_000;
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    finish_traffic();
  endtask

  // Count the positions whose every copy was bad on the tap alone
  function int tap_only_losses();
    int count = 0;
    foreach (env.sb.transmissions[0][abs_seq]) begin
      bit seen_good = 0;
      bit far_good = 0;
      foreach (env.sb.transmissions[0][abs_seq][k]) begin
        blm_flit_rec rec = env.sb.transmissions[0][abs_seq][k];
        if (rec.arrived && rec.tap_good) seen_good = 1;
        if (rec.far_good) far_good = 1;
      end
      if (far_good && !seen_good) count++;
    end
    return count;
  endfunction

  virtual task check();
    int losses = tap_only_losses();
    int gapped = env.sb.gap_seqs[0][GAP_OVERFLOW] + env.sb.gap_seqs[0][GAP_LOST];

    $display("%s: dir 0 delivered %0d, far end accepted %0d, %0d lost on the tap alone, overflow %0d, lost %0d positions",
             name, env.sb.delivered[0], env.partners[1].accepted_count, losses,
             env.sb.gap_seqs[0][GAP_OVERFLOW], env.sb.gap_seqs[0][GAP_LOST]);
    if (losses == 0) fail("no flit was lost on the tap alone");
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] == 0) fail("no overflow gap was declared");
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 0) fail("direction 0 shows a realign gap");
    if (env.sb.delivered[0] + gapped != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits and gapped %0d, the far end accepted %0d", env.sb.delivered[0],
                     gapped, env.partners[1].accepted_count));
    end
  endtask

endclass

function automatic blm_test_base make_hold_room_test(string name, virtual blm_tb_if vif);
  case (name)
    "hold_room_drain": begin
      blm_test_hold_room_drain test = new(vif);
      return test;
    end
    "hold_room_random": begin
      blm_test_hold_room_random test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
