// Go-back cover after the train

// Direction 0 at one beat a cycle, with the far end's acknowledgements about 480 cycles behind its
// flits. Flits L and L+2 are lost before the monitor, so the far receiver sends a selective NAK for
// L and then a go-back NAK for L, and the transmitter resends L and then the whole range. The far
// receiver takes every replay. In the base case every replay is good at the monitor as well, and
// the first new flit X after the train is bad at the monitor alone, so P stays at X past the end
// of the train. With +train_bad, flit Y sent just after the far end's go-back NAK is bad at the
// monitor alone, and so are the train's copies of Y to the end of the train, so P stays at Y
// inside the train. Either way the far receiver accepts every later flit as a first copy, which
// the monitor must store behind one overflow gap.
class blm_test_goback_train_end extends blm_test_match_base;

  localparam int SecondLoss = 2;

  bit train_bad;
  int lost;
  int stuck = -1;
  int train_last = -1;
  gap_reason_e gap_at[int];

  function new(virtual blm_tb_if vif);
    super.new("goback_train_end", vif);
  endfunction

  virtual function void configure();
    super.configure();
    train_bad = $test$plusargs("train_bad");
    cfg.set_mode(0, WIDTH_X4, 0, RATE_24G);
    cfg.set_mode(1, WIDTH_X4, 0, RATE_24G);
    cfg.beat_every_cycle[0] = 1;
    cfg.far_delay[0] = 420;
    cfg.far_delay[1] = 72;
    cfg.new_flits = 600;
    max_cycles = 200_000;
  endfunction

  // Note every gap position of direction 0 by its absolute sequence
  virtual function void on_cycle();
    stream_t item = vif.lmon_host_stream[0];
    super.on_cycle();
    if (item.valid === 1'b1 && item.kind == STREAM_GAP && item.reason != GAP_REALIGN) begin
      int last = env.partners[0].tx_next_abs - 1;
      int first = last - seq_dist(last, item.seq);
      for (int k = 0; k < int'(item.count); k++) gap_at[first+k] = gap_reason_e'(item.reason);
    end
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;
    bit queued;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost + SecondLoss);
    $display("[%0d] %s: dir 0 flits %0d and %0d lost before the monitor", env.now, name, lost % SeqMod,
             (lost + SecondLoss) % SeqMod);

    // Pick Y as the far end sends its go-back NAK, ahead of the train
    if (train_bad) begin
      while (env.partners[1].naks_sent[NAK_GOBACK] == 0) @(stepped);
      stuck = tx.tx_next_abs + 2;
      env.channels[0].force_error(SEG_TAP, ERR_TWO, stuck);
      $display("[%0d] %s: far end sends its go-back NAK, dir 0 flit %0d bad at the monitor alone", env.now, name,
               stuck % SeqMod);
    end

    // Wait for the transmitter to queue the go-back train
    do begin
      @(stepped);
      queued = 0;
      foreach (tx.replay_queue[k]) if (tx.replay_queue[k].cause == CAUSE_GOBACK) queued = 1;
    end while (!queued);
    train_last = tx.tx_next_abs - 1;
    if (train_bad) begin
      // Use CRC errors the decoder cannot see, so the train does not cost alignment
      for (int abs_seq = stuck; abs_seq <= train_last; abs_seq++) begin
        env.channels[0].force_error(SEG_TAP, ERR_CODEWORD, abs_seq, tx.copies[abs_seq]);
      end
    end else begin
      stuck = train_last + 1;
      env.channels[0].force_error(SEG_TAP, ERR_TWO, stuck);
    end
    $display("[%0d] %s: go-back train of %0d to %0d queued, P expected to stop at %0d", env.now, name,
             tx.replay_queue[0].abs_seq % SeqMod, train_last % SeqMod, stuck % SeqMod);
    finish_traffic();
  endtask

  // Whether any copy of a flit reached the monitor good
  function bit seen_good(int abs_seq);
    if (!env.sb.transmissions[0].exists(abs_seq)) return 0;
    foreach (env.sb.transmissions[0][abs_seq][k]) begin
      if (env.sb.transmissions[0][abs_seq][k].arrived && env.sb.transmissions[0][abs_seq][k].tap_good) return 1;
    end
    return 0;
  endfunction

  virtual task check();
    blm_flit_rec goback = nak_flit(1, NAK_GOBACK, lost);
    blm_flit_rec selective = nak_flit(1, NAK_SELECTIVE, lost);
    int expected[$] = '{lost, lost + SecondLoss, stuck};
    int missing = 0;
    int first_missing = -1;
    int last_missing = -1;

    $display("%s: selective NAK for %0d at %s, go-back NAK at %s, train ends at %0d, P stops at %0d", name,
             lost % SeqMod, selective == null ? "never" : $sformatf("%0d", selective.arrival_ts),
             goback == null ? "never" : $sformatf("%0d", goback.arrival_ts), train_last % SeqMod, stuck % SeqMod);

    // Check that the stimulus made the case
    if (selective == null || goback == null) fail("the monitor did not see a selective and a go-back NAK for L");
    if (train_last < 0 || stuck < lost) begin
      fail("no go-back train was queued");
      return;
    end
    if (seen_good(stuck)) fail($sformatf("flit %0d reached the monitor good", stuck % SeqMod));
    if (!env.partners[1].accepted.exists(stuck)) fail($sformatf("the far end did not accept %0d", stuck % SeqMod));
    for (int abs_seq = lost; abs_seq <= train_last; abs_seq++) begin
      blm_flit_rec last_copy = env.sb.transmissions[0][abs_seq][$];
      if (last_copy.cause != CAUSE_GOBACK) fail($sformatf("flit %0d was not resent in the train", abs_seq % SeqMod));
      else if (last_copy.tap_good == (train_bad && abs_seq >= stuck)) begin
        fail($sformatf("the train copy of %0d is %s at the monitor", abs_seq % SeqMod, pick(last_copy.tap_good, "good", "bad")));
      end
    end

    // Expect overflow gaps at L, L+2 and the stuck flit, and every other accepted flit delivered
    foreach (gap_at[abs_seq]) begin
      if (!(abs_seq inside {expected})) begin
        if (missing++ == 0) first_missing = abs_seq;
        last_missing = abs_seq;
      end else if (gap_at[abs_seq] != GAP_OVERFLOW) begin
        fail($sformatf("flit %0d is gapped as %s, expected overflow", abs_seq % SeqMod, reason_name(gap_at[abs_seq])));
      end
    end
    foreach (expected[k]) begin
      if (!gap_at.exists(expected[k])) fail($sformatf("flit %0d is not gapped", expected[k] % SeqMod));
    end
    $display("%s: dir 0 gapped %0d positions, %0d of them beyond the three expected", name, gap_at.num(), missing);
    if (missing > 0) begin
      fail($sformatf("%0d more positions from %0d to %0d are gapped, the first one arriving at %0d %s and gapped as %s, although the far end accepted them",
                     missing, first_missing % SeqMod, last_missing % SeqMod, arrival(first_missing),
                     pick(seen_good(first_missing), "good", "bad"), reason_name(gap_at[first_missing])));
    end
    if (env.sb.delivered[0] + expected.size() != env.partners[1].accepted_count) begin
      fail($sformatf("dir 0 delivered %0d flits and gapped %0d, the far end accepted %0d", env.sb.delivered[0],
                     expected.size(), env.partners[1].accepted_count));
    end
    expect_no_gaps(1);
  endtask

endclass

function automatic blm_test_base make_goback_end_test(string name, virtual blm_tb_if vif);
  case (name)
    "goback_train_end": begin
      blm_test_goback_train_end test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
