// Replay corner cases

class blm_test_replay extends blm_test_base;

  int wrap_seq;
  int far_only_seq;
  int tap_only_seq;
  int held_seq;

  function new(virtual blm_tb_if vif);
    super.new("replay", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 1500;
    cfg.density = 100;
    cfg.start_seq[0] = 980;
    cfg.start_seq[1] = 300;
    max_cycles = 100_000;
  endfunction

  virtual task body();
    // Lose flit 1022 of direction 0, so that the selective hold wraps
    wrap_seq = 1022;
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, wrap_seq);

    // Lose a flit of direction 0 after the retimer
    far_only_seq = 1024 + 200;
    env.channels[0].force_error(SEG_RETIMER_RX, ERR_THREE, far_only_seq);

    // Lose a flit of direction 0 at the monitor only
    tap_only_seq = 1024 + 400;
    env.channels[0].force_error(SEG_TAP, ERR_TWO, tap_only_seq);

    // Lose two flits of direction 1, so that a go-back NAK meets a held selective replay
    held_seq = 700;
    env.channels[1].force_error(SEG_TX_RETIMER, ERR_TWO, held_seq);
    env.channels[1].force_error(SEG_TX_RETIMER, ERR_TWO, held_seq + 4);

    env.run_traffic(max_cycles);
  endtask

  function bit sent_twice(int d, int abs_seq);
    return env.sb.transmissions[d].exists(abs_seq) && env.sb.transmissions[d][abs_seq].size() >= 2;
  endfunction

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      if (env.channels[d].forced.size() != 0) fail($sformatf("dir %0d: %0d forced errors were not used", d, env.channels[d].forced.size()));
      if (env.sb.gap_seqs[d][GAP_OVERFLOW] != 0) fail($sformatf("dir %0d shows overflow gaps", d));
    end

    // Check the wrap inside a selective replay
    if (!sent_twice(0, wrap_seq)) fail("flit 1022 was not resent");
    if (env.partners[0].nak_replays == 0) fail("direction 0 saw no NAK");

    // Check the duplicate from the far-end loss
    if (!sent_twice(0, far_only_seq)) fail($sformatf("flit %0d was not resent", far_only_seq % SeqMod));
    if (env.model.stat(0, "rebuild_duplicate") == 0) fail("no duplicate was dropped on direction 0");

    // Check the single lost gap
    if (env.sb.gap_seqs[0][GAP_LOST] != 1) fail($sformatf("direction 0 shows %0d lost gaps, expected 1", env.sb.gap_seqs[0][GAP_LOST]));
    if (!env.sb.gap_markers.exists($sformatf("EV_GAP_LOST/0/%0d", tap_only_seq % SeqMod))) begin
      fail($sformatf("no lost gap marker at %0d", tap_only_seq % SeqMod));
    end
    if (sent_twice(0, tap_only_seq)) fail($sformatf("flit %0d was resent, the far end should not NAK it", tap_only_seq % SeqMod));

    // Check the go-back during a selective hold
    if (env.partners[0].naks_sent[NAK_GOBACK] == 0) fail("the receiver of direction 1 sent no go-back NAK");
    if (env.sb.gap_seqs[1][GAP_LOST] != 0) fail("direction 1 shows lost gaps");

    $display("replay: dir 0 duplicates %0d, lost gaps %0d; dir 1 go-back NAKs %0d, selective NAKs %0d",
             env.model.stat(0, "rebuild_duplicate"), env.sb.gap_seqs[0][GAP_LOST], env.partners[0].naks_sent[NAK_GOBACK],
             env.partners[0].naks_sent[NAK_SELECTIVE]);
  endtask

endclass
