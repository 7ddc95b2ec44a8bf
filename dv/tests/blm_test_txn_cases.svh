// Transaction and checker cases

// NOP dwords between transactions and credit updates with bits 27:16 set. The framer skips every
// NOP, and every update sets its limit whatever bits 27:16 hold, so the legal traffic leaves no
// check unverifiable and the overdrawn posted credits are reported.
class blm_test_txn_fill extends blm_test_txn_base;

  localparam int NopPercent = 30;
  localparam int CreditReserved = 'hA5C;

  function new(virtual blm_tb_if vif);
    super.new("txn_fill", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1200;
    cfg.nop_percent = NopPercent;
    cfg.credit_reserved = CreditReserved;
    cfg.initial_credit[CLASS_POSTED] = 80;
    cfg.credit_step = 8;
  endfunction

  virtual task traffic();
    set_cpl_tick(65536);
    wait_sent(0, 700);
    for (int d = 0; d < NumDir; d++) engine(d).overdraw(CLASS_POSTED, 200);
    $display("[%0d] %s: both partners overdraw their posted credits", env.now, name);
  endtask

  virtual task check();
    super.check();
    $display("%s: %0d%% of the transactions follow a NOP, credit updates carry %03h in bits 27:16", name, NopPercent, CreditReserved);
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d presented %0d EV_CREDIT_OVERFLOW, %0d headers framed by the model", name, d,
               presented(EV_CREDIT_OVERFLOW, d), env.txn_sb.model.counters[d][TXC_HEADERS]);
      if (engine(d).sent_count[TXN_CREDIT] == 0) fail($sformatf("dir %0d sent no credit update", d));
      if (presented(EV_CREDIT_OVERFLOW, d) == 0) fail($sformatf("dir %0d reported none of its credit overflows", d));
    end
  endtask

endclass

// A start field changed at the tap to another offset from 0 to 58 in new flits of both directions.
// Each gives one EV_FRAMING_ERROR, the headers that the wrong start locates are counted unchecked
// and not framed, and the next flit is taken up from its own start with no second error.
class blm_test_framing_skip extends blm_test_txn_base;

  localparam int Rounds = 3;
  localparam int Shift = 7;
  localparam logic [11:0] CheckUnchecked = 12'h0AC;

  int forged_seq[NumDir][Rounds];
  int forged_start[NumDir][Rounds];
  int true_start[NumDir][Rounds];
  longint unchecked[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("framing_skip", vif);
  endfunction

  // A framing error is a cause of doubt
  virtual function void configure();
    super.configure();
    certain = 0;
    cfg.new_flits = 1400;
  endfunction

  function blm_ref_code_pkg::flit_t start_mask(int from, int to);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.start = 6'(from ^ to);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  // Pause at a flit boundary, where the next new flit's start is the data still owed
  task forge_round(int round);
    pause_direction(0);
    pause_direction(1);
    for (int d = 0; d < NumDir; d++) begin
      blm_partner tx = env.partners[d];
      true_start[d][round] = engine(d).carry.size();
      if (true_start[d][round] >= PayloadDwords) begin
        forged_seq[d][round] = -1;
        continue;
      end
      forged_start[d][round] = (true_start[d][round] + Shift) % PayloadDwords;
      forged_seq[d][round] = tx.tx_next_abs;
      env.channels[d].force_mask(SEG_TAP, start_mask(true_start[d][round], forged_start[d][round]), tx.tx_next_abs, 0);
    end
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    for (int d = 0; d < NumDir; d++) begin
      if (forged_seq[d][round] < 0) continue;
      while (env.drivers[d].current == null || env.drivers[d].current.abs_seq != forged_seq[d][round]) @(stepped);
      env.sb.forged_tx[d][env.drivers[d].current.tx_index] = 1;
      env.sb.shadow.forged_tx[d][env.drivers[d].current.tx_index] = 1;
      $display("[%0d] %s: flit %0d of dir %0d shows start %0d at the tap instead of %0d", env.now, name, forged_seq[d][round] % SeqMod, d,
               forged_start[d][round], true_start[d][round]);
    end
  endtask

  virtual task traffic();
    for (int round = 0; round < Rounds; round++) begin
      wait_sent(0, 300 * (round + 1));
      forge_round(round);
    end
  endtask

  virtual task check();
    int rounds_made = 0;
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      int expected_events = 0;
      for (int round = 0; round < Rounds; round++) begin
        if (forged_seq[d][round] < 0) continue;
        rounds_made++;
        expected_events++;
      end
      $display("%s: dir %0d presented %0d EV_FRAMING_ERROR for %0d forged starts; the model counts %0d framing errors, %0d unchecked headers",
               name, d, presented(EV_FRAMING_ERROR, d), expected_events, env.txn_sb.model.counters[d][TXC_FRAMING],
               env.txn_sb.model.counters[d][TXC_UNCHECKED]);
      if (presented(EV_FRAMING_ERROR, d) != expected_events) begin
        fail($sformatf("dir %0d presented %0d EV_FRAMING_ERROR, expected %0d", d, presented(EV_FRAMING_ERROR, d), expected_events));
      end
      foreach (env.txn_sb.seen[k]) begin
        event_t ev = env.txn_sb.seen[k].ev;
        bit known = 0;
        if (ev.code != EV_FRAMING_ERROR || ev.dir != d) continue;
        for (int round = 0; round < Rounds; round++) if (forged_seq[d][round] >= 0 && ev.seq == forged_seq[d][round] % SeqMod) known = 1;
        if (!known || ev.count != 1) fail($sformatf("EV_FRAMING_ERROR of dir %0d names flit %0d with count %0d", d, ev.seq, ev.count));
      end
      if (env.txn_sb.model.counters[d][TXC_UNCHECKED] == 0) fail($sformatf("no header of dir %0d was counted unchecked", d));
    end
    if (rounds_made < 4) fail($sformatf("only %0d starts were forged", rounds_made));
  endtask

endclass

// A flush clears the reads outstanding in the tables, so reads that are never answered and
// were applied before it never time out
class blm_test_flush_read_timer extends blm_test_txn_base;

  localparam int TickCycles = 1024;

  longint flushed_at = -1;
  longint abandoned_before[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("flush_read_timer", vif);
  endfunction

  // The flush is a cause of doubt
  virtual function void configure();
    super.configure();
    certain = 0;
    cfg.new_flits = 900;
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 20;
  endfunction

  virtual task traffic();
    set_cpl_tick(TickCycles);
    wait_sent(0, 300);
    for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_NO_ANSWER, 3);
    wait_sent(0, 400);

    // Flush about a period after the reads, well before they are due
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush));
    flushed_at = env.apb.last_ts + 1;
    for (int d = 0; d < NumDir; d++) abandoned_before[d] = engine(d).breaks_made[BREAK_NO_ANSWER];
    $display("[%0d] %s: flushed at %0d with %0d and %0d reads left unanswered", env.now, name, flushed_at, abandoned_before[0],
             abandoned_before[1]);
    for (int d = 0; d < NumDir; d++) env.drivers[d].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0 || env.drivers[1].os_while_paused > 0) @(stepped);
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
  endtask

  virtual task body();
    super.body();
    env.run_cycles(8 * TickCycles);
  endtask

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d left %0d reads unanswered before the flush, %0d EV_COMPLETION_TIMEOUT presented", name, d,
               abandoned_before[d], presented(EV_COMPLETION_TIMEOUT, d));
      if (abandoned_before[d] == 0) fail($sformatf("dir %0d answered every read before the flush", d));
      if (presented(EV_COMPLETION_TIMEOUT, d) != 0) fail($sformatf("dir %0d reported %0d completion timeouts of reads cleared by the flush", d,
                                                                   presented(EV_COMPLETION_TIMEOUT, d)));
    end
  endtask

endclass

// Completions whose requester ID differs from their read's only in bits 15:12, which the 12-bit
// fold of the tables still tells apart, and then in bits 12 and 0 together, which the fold
// cannot see. Only the first kind is a length error.
class blm_test_requester_fold extends blm_test_txn_base;

  localparam int Rounds = 3;

  int errors_first[NumDir];
  int breaks_first[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("requester_fold", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1400;
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
  endfunction

  virtual task traffic();
    cfg.requester_flip = 'h8000;
    for (int round = 1; round <= Rounds; round++) begin
      wait_sent(0, 200 * round);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_REQUESTER);
    end
    wait_sent(0, 200 * Rounds + 150);
    for (int d = 0; d < NumDir; d++) begin
      errors_first[d] = presented(EV_LENGTH_ERROR, d);
      breaks_first[d] = engine(d).breaks_made[BREAK_REQUESTER];
    end
    $display("[%0d] %s: requester bit 15 flipped in %0d and %0d completions, %0d and %0d EV_LENGTH_ERROR", env.now, name,
             breaks_first[0], breaks_first[1], errors_first[0], errors_first[1]);
    cfg.requester_flip = 'h1001;
    for (int round = 1; round <= Rounds; round++) begin
      wait_sent(0, 200 * (Rounds + round) + 150);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_REQUESTER);
    end
  endtask

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      int later = engine(d).breaks_made[BREAK_REQUESTER] - breaks_first[d];
      $display("%s: dir %0d sent %0d completions with bit 15 flipped and %0d with bits 12 and 0 flipped; %0d EV_LENGTH_ERROR in all",
               name, d, breaks_first[d], later, presented(EV_LENGTH_ERROR, d));
      if (breaks_first[d] == 0 || later == 0) fail($sformatf("dir %0d did not flip both kinds of requester", d));
      if (presented(EV_LENGTH_ERROR, d) != breaks_first[d]) begin
        fail($sformatf("dir %0d presented %0d EV_LENGTH_ERROR for %0d completions that the fold tells apart", d,
                       presented(EV_LENGTH_ERROR, d), breaks_first[d]));
      end
    end
  endtask

endclass

// The end of the doubt after a gap. A flit of direction 0 is lost at the tap only, which puts both
// tables in doubt up to the end of the seventh tick of 256 cycles after the gap. Direction 1
// sends an unexpected completion every 100 cycles from the loss on, so the completions before the
// end of the doubt are counted unverifiable and those after it are reported, each as the model
// places it against the common order.
class blm_test_doubt_edge extends blm_test_txn_base;

  localparam int TickCycles = 256;
  localparam int Completions = 30;
  localparam int Spacing = 100;

  int lost;
  longint lost_at = -1;
  int made;

  function new(virtual blm_tb_if vif);
    super.new("doubt_edge", vif);
  endfunction

  // The gap is a cause of doubt
  virtual function void configure();
    super.configure();
    certain = 0;
    cfg.new_flits = 900;
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
  endfunction

  virtual task traffic();
    set_cpl_tick(TickCycles);
    wait_sent(0, 300);
    lost = env.partners[0].tx_next_abs + 2;
    env.channels[0].force_error(SEG_TAP, ERR_TWO, lost);
    while (env.partners[0].tx_next_abs <= lost + 1) @(stepped);
    lost_at = env.now;
    for (int k = 0; k < Completions; k++) begin
      engine(1).break_rule(BREAK_UNEXPECTED);
      wait_cycles(Spacing);
    end
    made = engine(1).breaks_made[BREAK_UNEXPECTED];
    $display("[%0d] %s: flit %0d of dir 0 lost at the tap at %0d, dir 1 sent %0d unexpected completions since", env.now, name,
             lost % SeqMod, lost_at, made);
  endtask

  virtual task check();
    longint unverifiable = env.txn_sb.model.counters[1][TXC_UNVERIFIABLE];
    longint reported = env.txn_sb.model.counters[1][TXC_UNEXPECTED];
    super.check();
    $display("%s: dir 1 sent %0d unexpected completions; the model counts %0d unexpected and %0d unverifiable checks of dir 1, %0d presented",
             name, made, reported, unverifiable, presented(EV_UNEXPECTED_COMPLETION, 1));
    if (env.sb.gap_seqs[0][GAP_LOST] == 0) fail("no lost gap in dir 0");
    if (made < Completions / 2) fail($sformatf("dir 1 sent only %0d unexpected completions", made));
    if (unverifiable == 0 || reported == 0) fail("the completions did not straddle the end of the doubt");
  endtask

endclass
