// Hold slots behind long owed runs

// Direction 0 at one beat a cycle, with the far end's acknowledgements later than the window and
// the run behind it. In each round flit Q is lost at the monitor alone, Q+1 to Q+W-1 fill the
// window behind it, and the R flits after them are lost at the monitor alone as well. The first
// flit beyond the run declares Q and the run up to W positions before it in one decision, and
// moves P past the held flits. Every later arrival declares one more position of the run, while
// the release drains the held flits and steps through the run with new flits arriving behind it.
// The longest round puts that flit just short of the park queue.
class blm_test_room_owed_run extends blm_test_room_load;

  int runs[$];

  function new(virtual blm_tb_if vif);
    super.new("room_owed_run", vif);
  endfunction

  virtual function void configure();
    int longest;

    flits = 2000;
    super.configure();
    runs = '{StoreReach - HoldWindow - 1, OwedGapReach - 6, OwedGapReach / 2 + 4, 20};
    longest = runs[0];
    cfg.set_mode(0, WIDTH_X4, 0, RATE_24G);
    cfg.set_mode(1, WIDTH_X4, 0, RATE_24G);
    cfg.beat_every_cycle[0] = 1;

    // Return each acknowledgement only after the longest round has reached its last flit
    cfg.far_delay[0] = 8 * (HoldWindow + longest) + 100;
    cfg.far_delay[1] = 100;
    every_good_delivered[0] = 1;
  endfunction

  virtual task body();
    for (int r = 0; r < runs.size(); r++) begin
      int q = cfg.start_seq[0] + 100 + 400 * r;
      env.channels[0].force_error(SEG_TAP, ERR_TWO, q);

      // Use CRC errors the decoder cannot see, so the run does not cost alignment
      for (int k = 0; k < runs[r]; k++) env.channels[0].force_error(SEG_TAP, ERR_CODEWORD, q + HoldWindow + k);
      $display("%s: round %0d loses %0d and %0d to %0d at the monitor alone", name, r, q % SeqMod,
               (q + HoldWindow) % SeqMod, (q + HoldWindow + runs[r] - 1) % SeqMod);
    end
    super.body();
  endtask

  virtual task check();
    int expected = 0;

    super.check();
    foreach (runs[r]) expected += 1 + runs[r];
    $display("%s: dir 0 shows %0d overflow and %0d lost positions, %0d overflow expected", name,
             env.sb.gap_seqs[0][GAP_OVERFLOW], env.sb.gap_seqs[0][GAP_LOST], expected);
    if (env.partners[1].naks_sent[NAK_SELECTIVE] + env.partners[1].naks_sent[NAK_GOBACK] != 0) fail("the far receiver sent a NAK");
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] != expected || env.sb.gap_seqs[0][GAP_LOST] != 0) begin
      fail($sformatf("expected %0d overflow positions and none lost, saw %0d and %0d", expected,
                     env.sb.gap_seqs[0][GAP_OVERFLOW], env.sb.gap_seqs[0][GAP_LOST]));
    end
  endtask

endclass

// Both directions at one beat a cycle, with 0.8% of flits hit by two or three symbol errors before
// the monitor, so both ends lose them, and a far turnaround of 100 to 220 cycles
class blm_test_room_owed_random extends blm_test_room_load;

  function new(virtual blm_tb_if vif);
    super.new("room_owed_random", vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) begin
      cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
      cfg.beat_every_cycle[d] = 1;
      cfg.far_delay[d] = rng.range(220, 100);
      cfg.error_ppm[d][SEG_TX_RETIMER] = 8_000;
    end
    cfg.kind_enable = '{0, 0, 1, 1, 0, 0};
  endfunction

endclass

function automatic blm_test_base make_room_owed_test(string name, virtual blm_tb_if vif);
  case (name)
    "room_owed_run": begin
      blm_test_room_owed_run test = new(vif);
      return test;
    end
    "room_owed_random": begin
      blm_test_room_owed_random test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
