// Transaction and protocol checker tests

class blm_test_txn_base extends blm_test_directed_base;

  int new_flits = 1500;

  // Set where the stimulus is meant to overrun the checker
  bit overruns_expected;

  // Set where the link shows no gap, framing error, overrun or flush, so that no check may be
  // unverifiable once the pools are programmed
  bit certain;

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = new_flits;
    cfg.density = 100;
    max_cycles = 200_000;
    certain = 1;
  endfunction

  function blm_txn_engine engine(int d);
    return env.partners[d].txn;
  endfunction

  // Wait until a direction has sent `count` new flits
  task wait_sent(int d, int count);
    while (env.partners[d].new_payload_count < count) @(stepped);
  endtask

  task finish_traffic();
    longint waited = 0;
    while (!env.link_quiet()) begin
      @(stepped);
      if (++waited > max_cycles) begin
        fail($sformatf("traffic did not finish within %0d cycles", max_cycles));
        break;
      end
    end
  endtask

  // Set the aging tick of the outstanding-read tables
  task set_cpl_tick(int unsigned cycles);
    expect_write(RegCplTick, cycles);
    $display("[%0d] %s: CPL_TICK set to %0d cycles", env.now, name, cycles);
  endtask

  virtual task traffic();
  endtask

  virtual task body();
    env.txn_sb.required = 1;
    start_steps();
    env.traffic_on = 1;
    traffic();
    finish_traffic();
    stop_steps();
  endtask

  function int predicted(event_code_e code);
    return env.txn_sb.model.predicted.exists(code) ? env.txn_sb.model.predicted[code] : 0;
  endfunction

  // Check that the partners broke a rule and the model expects the check to report it
  function void expect_broken(int d, txn_break_e rule, event_code_e code, int at_least = 1);
    int made = engine(d).breaks_made[rule];
    $display("%s: dir %0d broke %s %0d times, the model predicts %0d %s", name, d, rule.name(), made, predicted(code),
             code.name());
    if (made == 0) fail($sformatf("dir %0d never broke %s", d, rule.name()));
    if (predicted(code) < at_least) fail($sformatf("the model predicts %0d %s, at least %0d needed", predicted(code),
                                                   code.name(), at_least));
  endfunction

  // Count the events of one code and direction that the framer and checker presented
  function int presented(event_code_e code, int d);
    int found = 0;
    foreach (env.txn_sb.seen[k]) if (env.txn_sb.seen[k].ev.code == code && env.txn_sb.seen[k].ev.dir == d) found++;
    return found;
  endfunction

  // Predicted violations of flits that waited in the hold, and how many of them were reported
  function int held_reported();
    int found = 0;
    foreach (env.txn_sb.model.expect_order[k]) begin
      if (env.txn_sb.model.expect_order[k].held && env.txn_sb.model.expect_order[k].seen > 0) found++;
    end
    return found;
  endfunction

  // Latest flit of a direction shown with a sequence number
  function blm_txn_item shown_flit(int d, int seq);
    for (int k = env.txn_sb.shown[d].size() - 1; k >= 0; k--) begin
      if (env.txn_sb.shown[d][k].seq == seq) return env.txn_sb.shown[d][k];
    end
    return null;
  endfunction

  function void expect_clean();
    event_code_e codes[] = '{EV_FRAMING_ERROR, EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE,
                             EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR, EV_COMPLETION_TIMEOUT};
    foreach (codes[k]) begin
      if (predicted(codes[k]) != 0) fail($sformatf("the model predicts %0d %s on legal traffic", predicted(codes[k]), codes[k].name()));
    end
  endfunction

  // Show what the traffic carried
  function void show_traffic();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d sent %0d writes, %0d reads, %0d completions, %0d credit updates; %0d reads abandoned", name, d,
               engine(d).sent_count[TXN_WRITE], engine(d).sent_count[TXN_READ], engine(d).sent_count[TXN_COMPLETION],
               engine(d).sent_count[TXN_CREDIT], engine(d).abandoned_count);
    end
  endfunction

  virtual task check();
    int unpredicted = env.txn_sb.unpredicted();
    show_traffic();
    for (int d = 0; d < NumDir; d++) begin
      if (env.txn_sb.flits_seen[d] == 0) fail($sformatf("dir %0d showed no flit on the stream", d));
    end
    $display("%s: %0d checks not predicted by the model, %0d gap order times not predicted", name, unpredicted,
             env.txn_sb.model.gap_ot_unpredicted);
    if (unpredicted != 0) fail($sformatf("the model could not predict %0d checks", unpredicted));
    for (int d = 0; d < NumDir; d++) begin
      if (certain && env.txn_sb.model.counters[d][TXC_UNVERIFIABLE] != 0) begin
        fail($sformatf("the model counts %0d checks of dir %0d unverifiable on a link with no gap, overrun or flush",
                       env.txn_sb.model.counters[d][TXC_UNVERIFIABLE], d));
      end
    end
    if (!overruns_expected && !env.txn_sb.model.overrun_allowed) begin
      for (int d = 0; d < NumDir; d++) begin
        if (presented(EV_CHECK_OVERRUN, d) != 0) fail($sformatf("dir %0d presented %0d EV_CHECK_OVERRUN", d,
                                                                presented(EV_CHECK_OVERRUN, d)));
      end
      if (predicted(EV_CHECK_OVERRUN) != 0) fail($sformatf("the model predicts %0d overruns", predicted(EV_CHECK_OVERRUN)));
    end
  endtask

endclass

// Legal random traffic of every kind
class blm_test_txn_traffic extends blm_test_txn_base;

  function new(virtual blm_tb_if vif);
    super.new("txn_traffic", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.long_percent = 20;
  endfunction

  virtual task check();
    super.check();
    expect_clean();
    for (int d = 0; d < NumDir; d++) begin
      for (int t = TXN_WRITE; t <= TXN_CREDIT; t++) begin
        if (engine(d).sent_count[t] == 0) fail($sformatf("dir %0d sent no transaction of type %0d", d, t));
      end
    end
  endtask

endclass

// Legal traffic over a link with symbol errors on every segment, so that replays, holds and gaps
// meet the framer and the checker
class blm_test_txn_link_errors extends blm_test_txn_base;

  function new(virtual blm_tb_if vif);
    super.new("txn_link_errors", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 3000;
    certain = 0;
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TX_RETIMER] = 3000;
      cfg.error_ppm[d][SEG_TAP] = 2000;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 2000;
    end
    max_cycles = 300_000;
  endfunction

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d gaps lost %0d, overflow %0d; far end sent %0d selective and %0d go-back NAKs", name, d,
               env.sb.gap_seqs[d][GAP_LOST], env.sb.gap_seqs[d][GAP_OVERFLOW], env.partners[1-d].naks_sent[NAK_SELECTIVE],
               env.partners[1-d].naks_sent[NAK_GOBACK]);
    end
    if (predicted(EV_FRAMING_ERROR) != 0) fail("the model predicts framing errors on legal traffic");
  endtask

endclass

// Credit overdraft in one class by both partners
class blm_test_txn_credit extends blm_test_txn_base;

  int cls;

  function new(string name, virtual blm_tb_if vif, int cls);
    super.new(name, vif);
    this.cls = cls;
  endfunction

  // Starve the class, so that the partners wait for credit before they overdraw it
  virtual function void configure();
    super.configure();
    case (cls)
      CLASS_POSTED: cfg.initial_credit[CLASS_POSTED] = 80;
      CLASS_NONPOSTED: begin
        cfg.initial_credit[CLASS_NONPOSTED] = 6;
        cfg.weight_read = 70;
        cfg.weight_write = 10;
      end
      default: begin
        cfg.initial_credit[CLASS_COMPLETION] = 100;
        cfg.weight_read = 60;
        cfg.weight_write = 10;
        cfg.initial_credit[CLASS_NONPOSTED] = 128;
      end
    endcase
    cfg.credit_step = 8;
  endfunction

  // Age reads slowly, because completions wait for scarce credits and the test is not about timeouts
  virtual task traffic();
    set_cpl_tick(65536);
    for (int round = 1; round <= 3; round++) begin
      wait_sent(0, 300 * round);
      for (int d = 0; d < NumDir; d++) engine(d).overdraw(cls, cls == CLASS_NONPOSTED ? 20 : 200);
      $display("[%0d] %s: both partners may overdraw class %0d", env.now, name, cls);
    end
  endtask

  virtual task check();
    super.check();

    // An overflow that must wait for the other direction is unverifiable when the checker's
    // queue is not empty, so only some of them are certain to be reported
    for (int d = 0; d < NumDir; d++) begin
      expect_broken(d, BREAK_CREDIT, EV_CREDIT_OVERFLOW, 0);
      $display("%s: dir %0d presented %0d EV_CREDIT_OVERFLOW", name, d, presented(EV_CREDIT_OVERFLOW, d));
      if (presented(EV_CREDIT_OVERFLOW, d) == 0) fail($sformatf("dir %0d reported none of its credit overflows", d));
    end
  endtask

endclass

// Design review R11: a posted write that overdraws its credits, held behind a lost flit while the
// other direction raises the limit
class blm_test_txn_review_r11 extends blm_test_txn_base;

  function new(virtual blm_tb_if vif);
    super.new("txn_review_r11", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1200;
    cfg.initial_credit[CLASS_POSTED] = 80;
    cfg.credit_step = 8;
  endfunction

  virtual task traffic();
    int lost;
    for (int round = 1; round <= 3; round++) begin
      wait_sent(0, 300 * round);
      lost = env.partners[0].tx_next_abs + 1;
      env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
      engine(0).overdraw(CLASS_POSTED, 200);
      $display("[%0d] %s: flit %0d lost before the far end, dir 0 overdraws its posted credits behind it", env.now,
               name, lost % SeqMod);
    end
  endtask

  virtual task check();
    int held = 0;
    super.check();
    foreach (env.txn_sb.model.expects[key]) begin
      if (env.txn_sb.model.expects[key].code == EV_CREDIT_OVERFLOW && env.txn_sb.model.expects[key].held) held++;
    end
    $display("%s: %0d held flits carry a credit overflow", name, held);
    if (held == 0) fail("no credit overflow fell in a held flit");
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// One rule broken a few times by each partner
class blm_test_txn_break extends blm_test_txn_base;

  txn_break_e rule;
  event_code_e code;
  int times = 3;

  function new(string name, virtual blm_tb_if vif, txn_break_e rule, event_code_e code);
    super.new(name, vif);
    this.rule = rule;
    this.code = code;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.weight_read = 40;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
  endfunction

  virtual task traffic();
    if (rule == BREAK_NO_ANSWER) set_cpl_tick(2000);
    for (int round = 1; round <= times; round++) begin
      wait_sent(0, 350 * round);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(rule);
      $display("[%0d] %s: both partners break %s", env.now, name, rule.name());
    end
    if (rule == BREAK_TAG_REUSE) held_reuse();
  endtask

  // Reuse a tag in a flit that dir 0 holds behind a lost one, while dir 1 answers the older read of
  // the tag at once. The completion arrives after the reuse, but the held flit takes the order time
  // of the replay that frees it, so the completion frees the tag first and no reuse is reported.
  int race_flit = -1;
  longint race_from;

  task held_reuse();
    int lost;
    wait_sent(0, 350 * times + 100);
    engine(1).hold_answers = 1;
    wait_cycles(40);
    lost = env.partners[0].tx_next_abs + 2;
    env.partners[0].plan_flit(lost + 2).reads = 1;
    env.partners[0].plan_flit(lost + 2).reuse = 1;
    race_flit = (lost + 2) % SeqMod;
    race_from = env.now;
    fork
      hold32(0, lost, 0, 8);
      begin
        while (env.partners[0].tx_next_abs <= lost + 3) @(stepped);
        engine(1).hold_answers = 0;
        $display("[%0d] %s: flit %0d of dir 0 reuses a tag behind lost flit %0d, dir 1 answers its older read now", env.now,
                 name, race_flit, lost % SeqMod);
      end
    join
  endtask

  // Show when the reuse and the completion of the older read arrived and were shown
  function void check_race();
    blm_txn_model model = env.txn_sb.model;
    blm_txn_header reuse;
    blm_txn_header answer;
    int reported = 0;
    foreach (model.headers[0][k]) begin
      if (model.headers[0][k].seq == race_flit && model.headers[0][k].ts > race_from
          && model.headers[0][k].dword[31:30] == TXN_READ) begin
        reuse = model.headers[0][k];
        break;
      end
    end
    if (reuse == null) begin
      fail($sformatf("the model framed no read in flit %0d of dir 0", race_flit));
      return;
    end
    foreach (model.headers[1][k]) begin
      if (model.headers[1][k].dword[31:30] == TXN_COMPLETION && model.headers[1][k].dword[23:16] == reuse.dword[23:16]
          && model.headers[1][k].ts > reuse.ts) begin
        answer = model.headers[1][k];
        break;
      end
    end
    foreach (env.txn_sb.seen[k]) begin
      if (env.txn_sb.seen[k].ev.code == EV_TAG_REUSE && env.txn_sb.seen[k].ev.dir == 0 && env.txn_sb.seen[k].ev.seq == race_flit
          && longint'(env.txn_sb.seen[k].ev.ts) == reuse.ts) begin
        reported += env.txn_sb.seen[k].ev.count;
      end
    end
    if (answer == null) begin
      fail($sformatf("no completion of tag %0d arrived after the reuse in flit %0d", reuse.dword[23:16], race_flit));
      return;
    end
    $display("%s: reuse of tag %0d in flit %0d arrived at %0d, shown at %0d, order time %0d; the older read's completion arrived at %0d, shown at %0d, order time %0d; %0d EV_TAG_REUSE reported",
             name, reuse.dword[23:16], race_flit, reuse.ts, reuse.shown_at, reuse.ot, answer.ts, answer.shown_at, answer.ot,
             reported);
    if (answer.shown_at >= reuse.shown_at) fail("the completion of the older read was not shown before the reuse");
    if (answer.ot >= reuse.ot) fail("the completion of the older read does not come before the reuse in the common order");
    if (reported != 0) fail($sformatf("the read in held flit %0d was reported as a tag reuse %0d times, after the completion freed the tag",
                                      race_flit, reported));
  endfunction

  // Let the abandoned reads time out before the drain
  virtual task body();
    super.body();
    if (rule == BREAK_NO_ANSWER) begin
      $display("[%0d] %s: waiting four aging ticks for the abandoned reads", env.now, name);
      env.run_cycles(4 * env.txn_sb.model.period() + 1000);
    end
  endtask

  virtual task check();
    super.check();
    // A reuse or a spurious completion can cross the far side's answer on the link and pass
    for (int d = 0; d < NumDir; d++) expect_broken(d, rule, code, rule inside {BREAK_TAG_REUSE, BREAK_UNEXPECTED} ? 1 : times);
    if (rule == BREAK_TAG_REUSE) check_race();
  endtask

endclass

// Framing errors in new flits, and resynchronization after gaps the monitor alone sees
class blm_test_txn_framing extends blm_test_txn_base;

  bit with_gaps;

  function new(string name, virtual blm_tb_if vif, bit with_gaps);
    super.new(name, vif);
    this.with_gaps = with_gaps;
  endfunction

  // A framing error is a cause of doubt as a gap is
  virtual function void configure();
    super.configure();
    certain = 0;
  endfunction

  virtual task traffic();
    for (int round = 1; round <= 4; round++) begin
      wait_sent(0, 300 * round);
      if (with_gaps) begin
        // Lose a flit on the tap only, so the far end accepts it and the monitor declares a gap
        for (int d = 0; d < NumDir; d++) env.channels[d].force_error(SEG_TAP, ERR_TWO, env.partners[d].tx_next_abs + 2);
        $display("[%0d] %s: a flit of each direction is lost at the tap only", env.now, name);
      end else begin
        for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_START);
        $display("[%0d] %s: both partners send a wrong start", env.now, name);
      end
    end
  endtask

  virtual task check();
    super.check();
    if (with_gaps) begin
      for (int d = 0; d < NumDir; d++) begin
        if (env.sb.gap_seqs[d][GAP_LOST] == 0) fail($sformatf("dir %0d shows no lost gap", d));
      end
      if (predicted(EV_FRAMING_ERROR) != 0) fail("the model predicts framing errors after a gap");
    end else begin
      for (int d = 0; d < NumDir; d++) expect_broken(d, BREAK_START, EV_FRAMING_ERROR, 8);
    end
  endtask

endclass

// Second review S6: a read of 16 dwords answered with 8, and a read never answered
class blm_test_txn_review_s6 extends blm_test_txn_base;

  function new(virtual blm_tb_if vif);
    super.new("txn_review_s6", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.weight_read = 40;
    cfg.weight_write = 40;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
  endfunction

  virtual task traffic();
    set_cpl_tick(2000);
    wait_sent(0, 300);

    // Ask for 16 dwords on every read for a while, and let the far side answer one with 8
    engine(0).read_len = 16;
    wait_sent(0, 330);
    engine(1).break_rule(BREAK_SHORT);
    wait_sent(0, 360);
    engine(1).break_rule(BREAK_NO_ANSWER);
    wait_sent(0, 400);
    engine(0).read_len = 0;
    $display("[%0d] %s: reads of 16 dwords sent, one answered with 8 and one never answered", env.now, name);
  endtask

  virtual task body();
    super.body();
    env.run_cycles(4 * env.txn_sb.model.period() + 1000);
  endtask

  virtual task check();
    super.check();
    expect_broken(1, BREAK_SHORT, EV_LENGTH_ERROR);
    expect_broken(1, BREAK_NO_ANSWER, EV_COMPLETION_TIMEOUT);
  endtask

endclass

// Dense traffic at full rate: one-dword reads or one-dword posted writes, back to back
class blm_test_txn_dense extends blm_test_txn_base;

  bit reads;

  function new(string name, virtual blm_tb_if vif, bit reads);
    super.new(name, vif);
    this.reads = reads;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1200;
    cfg.fill = 100;
    cfg.max_len = 1;
    cfg.long_percent = 0;
    cfg.credit_step = 64;
    if (reads) begin
      cfg.weight_read = 100;
      cfg.weight_write = 0;
      cfg.initial_credit[CLASS_NONPOSTED] = 512;
      cfg.initial_credit[CLASS_COMPLETION] = 4096;
    end else begin
      cfg.weight_read = 0;
      cfg.weight_write = 100;
      cfg.initial_credit[CLASS_POSTED] = 8192;
    end
  endfunction

  // Send bursts of flits holding nothing but reads
  virtual task traffic();
    if (!reads) return;
    for (int round = 1; round <= 4; round++) begin
      wait_sent(0, 250 * round);
      for (int d = 0; d < NumDir; d++) begin
        for (int k = 0; k < 3; k++) env.partners[d].plan_flit(env.partners[d].tx_next_abs + 2 + k).reads = PayloadDwords;
      end
    end
  endtask

  virtual task check();
    super.check();
    expect_clean();
    for (int d = 0; d < NumDir; d++) begin
      longint framed = env.txn_sb.dut_counters[d][TXC_HEADERS];
      longint unchecked = env.txn_sb.dut_counters[d][TXC_UNCHECKED];
      longint unverifiable = env.txn_sb.dut_counters[d][TXC_UNVERIFIABLE];
      $display("%s: dir %0d framed %0d headers (model %0d), %0d unchecked, %0d unverifiable, %0d overrun events", name, d,
               framed, env.txn_sb.model.counters[d][TXC_HEADERS], unchecked, unverifiable,
               presented(EV_CHECK_OVERRUN, d));
      if (env.txn_sb.model.counters[d][TXC_HEADERS] < (reads ? 10_000 : 25_000)) begin
        fail($sformatf("dir %0d carried only %0d headers", d, env.txn_sb.model.counters[d][TXC_HEADERS]));
      end
      if (env.txn_sb.model.counters[d][TXC_UNCHECKED] != 0) fail($sformatf("dir %0d: the model predicts unchecked headers", d));
      if (unchecked != 0 || presented(EV_CHECK_OVERRUN, d) != 0) fail($sformatf("dir %0d left headers unchecked", d));
      if (unverifiable != 0) fail($sformatf("dir %0d counted %0d checks unverifiable on a clean link", d, unverifiable));
    end
  endtask

endclass

// Rate of one tag table: one-dword reads of dir 0 with the one-dword completions of dir 1, which
// need 59 table entries a flit time, or reads and writes of dir 0 with the completions of dir 1
// just under both rates. Dir 1 sends nothing but completions and credit updates.
class blm_test_txn_table_rate extends blm_test_txn_base;

  bit over;

  // Cycles per flit at x4 and 24 Gb/s, headers a direction takes in that time at eight a beat,
  // and the entries a table takes at four a cycle
  localparam real FlitCycles = 425.0 / 46.875;
  localparam real HeaderRate = 32.0;
  localparam real TableRate = 4.0 * FlitCycles;

  function new(string name, virtual blm_tb_if vif, bit over);
    super.new(name, vif);
    this.over = over;
  endfunction

  // Keep the round trip short, so that 256 tags cover every read in flight
  virtual function void configure();
    super.configure();
    cfg.new_flits = over ? 2000 : 1500;
    cfg.fill = 100;
    cfg.long_percent = 0;
    cfg.credit_step = 32;
    cfg.initial_credit[CLASS_NONPOSTED] = 512;
    cfg.initial_credit[CLASS_COMPLETION] = 8192;
    cfg.far_delay[0] = 24;
    cfg.far_delay[1] = 24;
    if (over) begin
      cfg.weight_read = 100;
      cfg.weight_write = 0;
      cfg.max_len = 1;
      certain = 0;
    end else begin
      // About 16 reads and 14 writes of two dwords on average a flit: 30 headers, 32 entries
      cfg.weight_read = 53;
      cfg.weight_write = 47;
      cfg.max_len = 3;
    end
    max_cycles = 300_000;
  endfunction

  virtual task traffic();
    engine(0).read_len = 1;
    engine(1).generate_new = 0;
    if (over) begin
      env.txn_sb.model.overrun_allowed = 1;
      overruns_expected = 1;
    end
    $display("[%0d] %s: dir 0 sends one-dword reads%s, dir 1 answers them", env.now, name, pick(over, "", " and writes"));
  endtask

  // Measure headers and table entries per flit time while new flits flow
  function void measure(output real headers[NumDir], output real entries[NumDir]);
    blm_txn_model model = env.txn_sb.model;
    longint first = model.headers[0][0].ts;
    longint last = model.headers[0][$].ts;
    real flit_times = real'(last - first) / FlitCycles;
    for (int d = 0; d < NumDir; d++) begin
      headers[d] = 0;
      entries[d] = 0;
    end
    for (int d = 0; d < NumDir; d++) begin
      foreach (model.headers[d][k]) begin
        blm_txn_header header = model.headers[d][k];
        if (header.ts < first || header.ts > last) continue;
        headers[d] += 1;
        if (header.dword[31:30] == TXN_READ) entries[d] += 1;
        if (header.dword[31:30] == TXN_COMPLETION) entries[1-d] += 1;
      end
    end
    for (int d = 0; d < NumDir; d++) begin
      headers[d] /= flit_times;
      entries[d] /= flit_times;
    end
  endfunction

  // Every unchecked header is reported in an overrun event and counted once
  function void check_overruns(int d);
    longint reported = 0;
    int events = 0;
    int saturated = 0;
    foreach (env.txn_sb.seen[k]) begin
      event_t ev = env.txn_sb.seen[k].ev;
      if (ev.code != EV_CHECK_OVERRUN || ev.dir != d) continue;
      events++;
      reported += ev.count;
      if (ev.count == 255) saturated++;
      if (ev.count == 0) fail($sformatf("EV_CHECK_OVERRUN dir %0d seq %0d ts %0d counts no header", d, ev.seq, ev.ts));
    end
    $display("%s: dir %0d: %0d overrun events carry %0d unchecked headers, UNCHECKED reads %0d", name, d, events, reported,
             env.txn_sb.dut_counters[d][TXC_UNCHECKED]);
    // A count saturated at 255 stands for at least that many
    if (saturated == 0 ? reported != env.txn_sb.dut_counters[d][TXC_UNCHECKED] :
        reported > env.txn_sb.dut_counters[d][TXC_UNCHECKED]) begin
      fail($sformatf("dir %0d: overrun events carry %0d unchecked headers, UNCHECKED reads %0d", d, reported,
                     env.txn_sb.dut_counters[d][TXC_UNCHECKED]));
    end
  endfunction

  virtual task check();
    real headers[NumDir];
    real entries[NumDir];
    super.check();
    measure(headers, entries);
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d carries %.1f headers a flit time (limit %.1f), table %0d takes %.1f reads and completions (limit %.1f)",
               name, d, headers[d], HeaderRate, d, entries[d], TableRate);
      expect_no_gaps(d);
      expect_complete(d);
      check_overruns(d);
    end
    if (env.event_lost != env.event_lost_at_log) fail("the merger lost events, so overruns cannot be counted from them");
    if (over) begin
      if (entries[0] < 50.0) fail($sformatf("table 0 took only %.1f entries a flit time, the case needs about 59", entries[0]));
      if (presented(EV_CHECK_OVERRUN, 0) == 0) fail("table 0 was overrun, but dir 0 reported no overrun");
    end else begin
      expect_clean();
      for (int d = 0; d < NumDir; d++) begin
        if (headers[d] > HeaderRate || entries[d] > TableRate) fail($sformatf("dir %0d is not under both rates", d));
        if (env.txn_sb.dut_counters[d][TXC_UNCHECKED] != 0) fail($sformatf("dir %0d left headers unchecked", d));
      end
      if (headers[0] < 0.85 * HeaderRate || entries[0] < 0.85 * TableRate) fail("dir 0 runs well below the rates");
    end
  endtask

endclass

// A full selective hold in dir 0 while dir 1 carries the completions of dir 0's reads
class blm_test_txn_hold_answers extends blm_test_txn_base;

  longint answers_from;
  int lost;

  function new(virtual blm_tb_if vif);
    super.new("txn_hold_answers", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 900;
    cfg.far_delay[0] = 200;
    cfg.far_delay[1] = 200;
    cfg.weight_read = 50;
    cfg.weight_write = 30;
    cfg.initial_credit[CLASS_NONPOSTED] = 512;
    cfg.initial_credit[CLASS_COMPLETION] = 8192;
  endfunction

  // Let dir 1 owe many answers, then lose a flit of dir 0 and let dir 1 answer during the hold. The
  // round trip is longer than 32 flits, so the NAK comes after the transmitter has stopped.
  virtual task traffic();
    longint waited = 0;
    engine(0).read_len = 8;
    wait_sent(0, 200);
    engine(1).hold_answers = 1;
    while (engine(1).owed_tag.size() < 150 && waited++ < 20_000) @(stepped);
    lost = env.partners[0].tx_next_abs + 4;
    fork
      hold32(0, lost);
      begin
        while (env.partners[0].tx_next_abs <= lost) @(stepped);
        engine(1).hold_answers = 0;
        answers_from = env.now;
        $display("[%0d] %s: dir 0 lost flit %0d, dir 1 starts %0d answers", env.now, name, lost % SeqMod,
                 engine(1).owed_tag.size());
      end
    join
    engine(0).read_len = 0;
  endtask

  virtual task check();
    int answers = 0;
    super.check();
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, the case needs 32", hold_max[0]));
    foreach (env.txn_sb.model.headers[1][k]) begin
      blm_txn_header header = env.txn_sb.model.headers[1][k];
      if (header.dword[31:30] == TXN_COMPLETION && header.shown_at >= answers_from && header.shown_at <= replay_shown_at) answers++;
    end
    $display("%s: dir 1 showed %0d completions of dir 0's reads during the hold", name, answers);
    if (answers < 50) fail("dir 1 carried too few completions during the hold");
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d: %0d overrun events, UNCHECKED %0d, UNVERIFIABLE %0d", name, d, presented(EV_CHECK_OVERRUN, d),
               env.txn_sb.dut_counters[d][TXC_UNCHECKED], env.txn_sb.dut_counters[d][TXC_UNVERIFIABLE]);
      expect_no_gaps(d);
      expect_complete(d);
    end
    if (presented(EV_CHECK_OVERRUN, 1) != 0 || env.txn_sb.dut_counters[1][TXC_UNCHECKED] != 0) fail("dir 1 overran");
    if (env.txn_sb.dut_counters[1][TXC_UNVERIFIABLE] != 0) fail("dir 1 counted checks unverifiable");
    expect_clean();
  endtask

endclass

// Posted credits granted up to the limit of the 16-bit comparison, 32,767 ahead of the count. Flits
// lost at the tap only make the monitor hold dir 0 until the far end acknowledges past them, while
// the far side keeps granting for what it received, and leave the count of dir 0 short of their
// credits. Writes are then judged against limits more than 32,767 credits above the count.
class blm_test_txn_credit_wrap extends blm_test_txn_base;

  function new(virtual blm_tb_if vif);
    super.new("txn_credit_wrap", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 900;
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.fill = 100;
    cfg.initial_credit[CLASS_POSTED] = 32767;
    cfg.credit_step = 8;
    cfg.far_delay[0] = 100;
    cfg.far_delay[1] = 100;
    certain = 0;
  endfunction

  // Lose three flits in a row, so that the count after the gap falls their credits short and the
  // later limits stand further ahead of it
  virtual task traffic();
    int lost;
    engine(1).generate_new = 0;
    for (int round = 1; round <= 4; round++) begin
      wait_sent(0, 200 * round);
      lost = env.partners[0].tx_next_abs + 2;
      for (int k = 0; k < 3; k++) env.channels[0].force_error(SEG_TAP, ERR_TWO, lost + k);
      $display("[%0d] %s: flits %0d to %0d of dir 0 are lost at the tap only", env.now, name, lost % SeqMod,
               (lost + 2) % SeqMod);
    end
  endtask

  virtual task check();
    longint reported = 0;
    int exposed = env.txn_sb.model.wrap_exposed[0];
    super.check();
    foreach (env.txn_sb.seen[k]) begin
      if (env.txn_sb.seen[k].ev.code == EV_CREDIT_OVERFLOW && env.txn_sb.seen[k].ev.dir == 0) reported += env.txn_sb.seen[k].ev.count;
    end
    $display("%s: dir 0 lost %0d flits at the tap, %0d posted checks met a limit near or over 32,767 credits ahead",
             name, env.sb.gap_seqs[0][GAP_LOST], exposed);
    $display("%s: dir 0 reported %0d credit overflows, CREDIT_OVERFLOWS reads %0d, none is legal", name, reported,
             env.txn_sb.dut_counters[0][TXC_CREDIT]);
    if (env.sb.gap_seqs[0][GAP_LOST] == 0) fail("no flit of dir 0 was lost at the tap");
    if (exposed == 0) fail("no write was judged against a limit near or over 32,767 credits ahead of its count");
    if (reported != 0 || env.txn_sb.dut_counters[0][TXC_CREDIT] != 0) fail("dir 0 reported a false credit overflow");
  endtask

endclass

// Second review S3: both directions hold flits behind a lost one at the same time
class blm_test_txn_review_s3 extends blm_test_txn_base;

  function new(virtual blm_tb_if vif);
    super.new("txn_review_s3", vif);
  endfunction

  // Keep the round trip below a 32-flit hold, so that the far ends stay with selective NAKs
  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 100;
    cfg.far_delay[1] = 100;
    cfg.initial_credit[CLASS_NONPOSTED] = 128;
  endfunction

  // Lose a flit of each direction before the far ends, and plan a tag reuse and a short
  // completion in held flits of both. A reuse in a held flit may pass, because the completion
  // of the older read can be checked first, but a length error never can.
  virtual task traffic();
    int lost[NumDir];
    for (int round = 1; round <= 3; round++) begin
      wait_sent(0, 400 * round);
      for (int d = 0; d < NumDir; d++) begin
        lost[d] = env.partners[d].tx_next_abs + 3;
        env.channels[d].force_error(SEG_TX_RETIMER, ERR_TWO, lost[d]);
        env.partners[d].plan_flit(lost[d] + 6).reuse = 1;
        env.partners[d].plan_flit(lost[d] + 6).reads = 1;
        env.partners[d].plan_flit(lost[d] + 8).short_completion = 1;
      end
      $display("[%0d] %s: flits %0d and %0d lost before both far ends, tag reuses and short completions planned in held flits",
               env.now, name, lost[0] % SeqMod, lost[1] % SeqMod);
    end
  endtask

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      expect_no_gaps(d);
      expect_complete(d);
      if (env.partners[1-d].naks_sent[NAK_SELECTIVE] == 0) fail($sformatf("the far end of dir %0d sent no selective NAK", d));
      expect_broken(d, BREAK_TAG_REUSE, EV_TAG_REUSE, 0);
      expect_broken(d, BREAK_SHORT, EV_LENGTH_ERROR, 6);
    end
    if (held_reported() == 0) fail("no violation was reported from a held flit");
  endtask

endclass

// Design review R5: a violation in each held flit E+k, k from 1 to 32
class blm_test_txn_review_r5 extends blm_test_txn_base;

  function new(virtual blm_tb_if vif);
    super.new("txn_review_r5", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 700;
    cfg.far_delay[0] = 200;
    cfg.far_delay[1] = 200;
    cfg.initial_credit[CLASS_NONPOSTED] = 160;
    cfg.long_percent = 0;
    cfg.weight_read = 40;
    cfg.weight_write = 40;
    cfg.initial_credit[CLASS_COMPLETION] = 8192;
    max_cycles = 150_000;
  endfunction

  // Every held flit carries a completion half the length of its read. A wrong start would serve
  // as well for the framer, but its gap flag puts both read tables in doubt for eight ticks, which
  // hides the length errors of the flits after it. Direction 0 keeps its answers back first, so
  // that every held flit has completions to carry.
  // Flits sent after the hold, which the rebuilder releases behind the drain
  localparam int Behind = 8;
  int lost;

  virtual task traffic();
    longint waited = 0;
    engine(1).read_len = 12;
    wait_sent(0, 150);
    engine(0).hold_answers = 1;
    while (engine(0).owed_tag.size() < 180 && waited++ < 20_000) @(stepped);
    $display("[%0d] %s: dir 0 owes %0d completions", env.now, name, engine(0).owed_tag.size());
    engine(0).hold_answers = 0;
    lost = env.partners[0].tx_next_abs + 4;
    for (int k = 1; k <= 32 + Behind; k++) env.partners[0].plan_flit(lost + k).short_completion = 1;
    hold32(0, lost);
    $display("[%0d] %s: replay of %0d shown, 32 held flits follow", env.now, name, lost % SeqMod);
    engine(1).read_len = 0;
  endtask

  // Check that the model requires a report from held flit E+k
  function bit model_requires(int k);
    int seq = (lost + k) % SeqMod;
    foreach (env.txn_sb.model.expect_order[j]) begin
      blm_txn_expect entry = env.txn_sb.model.expect_order[j];
      if (entry.dir == 0 && entry.seq == seq && entry.held && entry.count > 0) return 1;
    end
    return 0;
  endfunction

  // Cycles from the replay's last beat to the latest event of held flit E+k, -1 when none was shown
  function longint held_latency(int k);
    blm_txn_item replay = shown_flit(0, lost % SeqMod);
    int seq = (lost + k) % SeqMod;
    longint latency = -1;
    if (replay == null) return -1;
    foreach (env.txn_sb.seen[j]) begin
      event_t ev = env.txn_sb.seen[j].ev;
      if (ev.dir == 0 && ev.seq == seq && ev.code != EV_COMPLETION_TIMEOUT && env.txn_sb.seen[j].at - replay.ts > latency) begin
        latency = env.txn_sb.seen[j].at - replay.ts;
      end
    end
    return latency;
  endfunction

  virtual task check();
    longint worst = 0;
    int late = 0;
    int beyond_estimate = 0;
    super.check();
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, the case needs 32", hold_max[0]));
    for (int k = 1; k <= 32; k++) begin
      longint latency = held_latency(k);
      if (!model_requires(k)) fail($sformatf("the model requires no violation report from held flit E+%0d", k));
      if (latency < 0) begin
        fail($sformatf("no violation of held flit E+%0d was reported", k));
        continue;
      end
      if (latency > worst) worst = latency;
      if (latency > cfg.latency_limit) late++;
      if (latency > 37 + 4 * k) beyond_estimate++;
      $display("review R5: held flit E+%0d reported %0d cycles after the replay's last beat (about 37 + 4k = %0d)", k,
               latency, 37 + 4 * k);
    end
    $display("review R5: worst %0d cycles from the replay's last beat, %0d of 32 held flits beyond %0d cycles, %0d beyond 37 + 4k",
             worst, late, cfg.latency_limit, beyond_estimate);
    if (late > 0) begin
      fail($sformatf("%0d of 32 held flits reported beyond the required %0d cycles, worst %0d", late, cfg.latency_limit,
                     worst));
    end
    check_behind_drain();
  endtask

  // Flits that arrive during the drain are checked late too. Measure each from its own arrival.
  function void check_behind_drain();
    longint worst = 0;
    int late = 0;
    for (int k = 33; k <= 32 + Behind; k++) begin
      int seq = (lost + k) % SeqMod;
      longint latency = -1;
      foreach (env.txn_sb.seen[j]) begin
        event_t ev = env.txn_sb.seen[j].ev;
        if (ev.code == EV_LENGTH_ERROR && ev.dir == 0 && ev.seq == seq && env.txn_sb.seen[j].at - longint'(ev.ts) > latency) begin
          latency = env.txn_sb.seen[j].at - longint'(ev.ts);
        end
      end
      if (latency < 0) begin
        fail($sformatf("no violation of flit E+%0d, released behind the drain, was reported", k));
        continue;
      end
      $display("review R5: flit E+%0d behind the drain reported %0d cycles after its own arrival", k, latency);
      if (latency > worst) worst = latency;
      if (latency > cfg.latency_limit) late++;
    end
    $display("review R5: worst %0d cycles for flits behind the drain, %0d of %0d beyond %0d cycles", worst, late, Behind,
             cfg.latency_limit);
    if (late > 0) fail($sformatf("%0d of %0d flits behind the drain reported beyond %0d cycles, worst %0d", late, Behind,
                                 cfg.latency_limit, worst));
  endfunction

endclass

// Design review R6: one flit with 59 tag reuses, and many reads timing out at one tick beside
// flit-shown violations
class blm_test_txn_review_r6 extends blm_test_txn_base;

  int reuse_flit;

  function new(virtual blm_tb_if vif);
    super.new("txn_review_r6", vif);
  endfunction

  // Posted credits are scarce, so that an overdraft shows at once
  virtual function void configure();
    super.configure();
    cfg.new_flits = 3500;
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.initial_credit[CLASS_POSTED] = 80;
    cfg.credit_step = 8;
    cfg.initial_credit[CLASS_NONPOSTED] = 512;
    cfg.initial_credit[CLASS_COMPLETION] = 4096;
    max_cycles = 200_000;
  endfunction

  virtual task traffic();
    int first;
    longint seen_at;
    longint reuse_at;
    longint period;

    set_cpl_tick(1500);

    // A flit of 59 fresh reads, then a flit of 59 reads on busy tags
    wait_sent(0, 200);
    first = env.partners[0].tx_next_abs + 2;
    env.partners[0].plan_flit(first).reads = PayloadDwords;
    env.partners[0].plan_flit(first + 1).reads = PayloadDwords;
    env.partners[0].plan_flit(first + 1).reuse = 1;
    reuse_flit = (first + 1) % SeqMod;
    reuse_at = env.now;
    $display("[%0d] %s: flits %0d and %0d carry 59 reads, the second on busy tags", env.now, name, first % SeqMod,
             reuse_flit);

    // Four flits of reads from direction 0 that are never answered. A reuse that could not be
    // parked puts the table in doubt for eight ticks, so they are sent after that.
    period = env.txn_sb.model.period();
    while (env.now < reuse_at + 9 * period) @(stepped);
    first = env.partners[0].tx_next_abs + 2;
    for (int k = 0; k < 4; k++) begin
      env.partners[0].plan_flit(first + k).reads = PayloadDwords;
      env.partners[0].plan_flit(first + k).abandon = 1;
    end
    seen_at = env.now;
    $display("[%0d] %s: 236 reads of dir 0 will never be answered", env.now, name);

    // Let both partners overdraw their posted credits while the reads expire, 3 to 4 ticks later
    // of the rounded period. A framing error or a gap would put the read tables in doubt and hide
    // the timeouts.
    while (env.now < seen_at + 3 * period - 200) @(stepped);
    for (int k = 0; k < (period + 600) / 150; k++) begin
      for (int d = 0; d < NumDir; d++) engine(d).overdraw(CLASS_POSTED, 200);
      wait_cycles(150);
    end
    $display("[%0d] %s: both partners overdrew their posted credits every 150 cycles around the timeouts", env.now, name);
  endtask

  virtual task body();
    env.merger_loss_allowed = 1;
    super.body();
    env.run_cycles(4 * env.txn_sb.model.period() + 1000);
  endtask

  // Every violation that a counter holds and no presented event carries must sit in an event the
  // merger lost, and every event the merger lost must carry at least one of them
  function void check_merger_losses();
    event_code_e codes[5] = '{EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR,
                               EV_COMPLETION_TIMEOUT};
    txn_counter_e counters[5] = '{TXC_CREDIT, TXC_TAG_REUSE, TXC_UNEXPECTED, TXC_LENGTH, TXC_TIMEOUT};
    longint merger_lost = env.event_lost - env.event_lost_at_log;
    longint missing_total = 0;
    int missing_kinds = 0;
    foreach (codes[c]) begin
      for (int d = 0; d < NumDir; d++) begin
        longint shown = 0;
        longint missing;
        foreach (env.txn_sb.seen[k]) begin
          if (env.txn_sb.seen[k].ev.code == codes[c] && env.txn_sb.seen[k].ev.dir == d) shown += env.txn_sb.seen[k].ev.count;
        end
        missing = env.txn_sb.dut_counters[d][counters[c]] - shown;
        if (missing < 0) fail($sformatf("%s dir %0d: events carry %0d, the counter only %0d", codes[c].name(), d, shown,
                                        env.txn_sb.dut_counters[d][counters[c]]));
        if (missing > 0) begin
          missing_total += missing;
          missing_kinds++;
          $display("review R6: %s dir %0d: counter %0d, presented events carry %0d", codes[c].name(), d,
                   env.txn_sb.dut_counters[d][counters[c]], shown);
        end
      end
    end
    $display("review R6: %0d events lost in the merger queues, %0d counted violations in no presented event", merger_lost,
             missing_total);
    $display("review R6: %0d predicted checker events were never presented", env.txn_sb.missing_events);
    if (env.txn_sb.missing_events > merger_lost) begin
      fail($sformatf("%0d predicted events are missing, but the merger lost only %0d", env.txn_sb.missing_events, merger_lost));
    end
    if (merger_lost < missing_kinds || merger_lost > missing_total) begin
      fail($sformatf("%0d events lost in the merger cannot hold the %0d counted violations of %0d kinds that no event shows",
                     merger_lost, missing_total, missing_kinds));
    end
  endfunction

  virtual task check();
    longint reuses;
    longint unverifiable;
    longint timeouts_from;
    longint timeouts_to;
    int beside = 0;
    super.check();

    // Reuses that wait behind two parked checks put the table in doubt, which may hide them all
    expect_broken(0, BREAK_TAG_REUSE, EV_TAG_REUSE, 0);
    for (int d = 0; d < NumDir; d++) expect_broken(d, BREAK_CREDIT, EV_CREDIT_OVERFLOW, 0);
    if (engine(0).abandoned_count < 200) fail($sformatf("dir 0 abandoned only %0d reads", engine(0).abandoned_count));
    if (engine(0).breaks_made[BREAK_TAG_REUSE] < PayloadDwords) begin
      fail($sformatf("only %0d reads reused a tag, the flit needs %0d", engine(0).breaks_made[BREAK_TAG_REUSE], PayloadDwords));
    end
    if (predicted(EV_COMPLETION_TIMEOUT) < 200) fail($sformatf("the model predicts only %0d timeouts", predicted(EV_COMPLETION_TIMEOUT)));

    // Every reuse of the flit is counted, as a violation or as unverifiable
    reuses = env.txn_sb.dut_counters[0][TXC_TAG_REUSE];
    unverifiable = env.txn_sb.dut_counters[0][TXC_UNVERIFIABLE];
    $display("review R6: flit %0d with %0d reuses: TAG_REUSES dir 0 reads %0d, UNVERIFIABLE dir 0 reads %0d", reuse_flit,
             engine(0).breaks_made[BREAK_TAG_REUSE], reuses, unverifiable);
    if (reuses + unverifiable < engine(0).breaks_made[BREAK_TAG_REUSE]) begin
      fail($sformatf("%0d reuses, but only %0d counted as reuses or unverifiable checks",
                     engine(0).breaks_made[BREAK_TAG_REUSE], reuses + unverifiable));
    end
    $display("review R6: COMPLETION_TIMEOUTS dir 0 reads %0d for %0d abandoned reads, %0d timeout events presented",
             env.txn_sb.dut_counters[0][TXC_TIMEOUT], engine(0).abandoned_count,
             env.sb.events_seen.exists(EV_COMPLETION_TIMEOUT) ? env.sb.events_seen[EV_COMPLETION_TIMEOUT] : 0);
    if (env.txn_sb.dut_counters[0][TXC_TIMEOUT] < engine(0).abandoned_count) begin
      fail($sformatf("%0d reads abandoned, COMPLETION_TIMEOUTS dir 0 reads %0d", engine(0).abandoned_count,
                     env.txn_sb.dut_counters[0][TXC_TIMEOUT]));
    end

    // Flit-shown events must meet the timeouts in the merger
    timeouts_from = -1;
    timeouts_to = -1;
    foreach (env.txn_sb.seen[k]) begin
      if (env.txn_sb.seen[k].ev.code != EV_COMPLETION_TIMEOUT) continue;
      if (timeouts_from < 0) timeouts_from = env.txn_sb.seen[k].at;
      timeouts_to = env.txn_sb.seen[k].at;
    end
    foreach (env.txn_sb.seen[k]) begin
      if (env.txn_sb.seen[k].ev.code != EV_COMPLETION_TIMEOUT && env.txn_sb.seen[k].at >= timeouts_from
          && env.txn_sb.seen[k].at <= timeouts_to) begin
        beside++;
      end
    end
    $display("review R6: timeouts presented from %0d to %0d, with %0d flit-shown framer and checker events among them",
             timeouts_from, timeouts_to, beside);
    if (beside == 0) fail("no flit-shown violation was presented while the timeouts were");
    check_merger_losses();
  endtask

endclass

// Cases worked by hand from the specification, fed straight to the transaction model
class blm_test_txn_model_cases extends blm_test_base;

  blm_txn_model model;
  int checks;

  function new(virtual blm_tb_if vif);
    super.new("txn_model_cases", vif);
  endfunction

  // No traffic, and no register write beyond the reset values
  virtual function void configure();
    cfg.new_flits = 0;
    cfg.program_pools = 0;
  endfunction

  // The cases leave every beat two cycles after it reached the framer, as with the take always high,
  // and evict the beats that leave headers unchecked
  function void fresh(int unsigned pool = 16'h7FFF, int unsigned tick = 256);
    model = new();
    model.check_framer = 0;
    model.credit_pool = '{default: pool};
    model.cpl_tick = tick;
  endfunction

  function logic [31:0] write_hdr(int len_m1, int tag = 0, int requester = 0);
    return {2'(TXN_WRITE), 6'(len_m1), 8'(tag), 16'(requester)};
  endfunction

  function logic [31:0] read_hdr(int tag, int len_m1 = 0, int requester = 16'h0101);
    return {2'(TXN_READ), 6'(len_m1), 8'(tag), 16'(requester)};
  endfunction

  function logic [31:0] completion_hdr(int tag, int len_m1 = 0, int requester = 16'h0101);
    return {2'(TXN_COMPLETION), 6'(len_m1), 8'(tag), 16'(requester)};
  endfunction

  function logic [31:0] update_hdr(int cls, int limit);
    return {2'(TXN_CREDIT), 2'(cls), 12'd0, 16'(limit)};
  endfunction

  // Flit of direction d arriving at ts, with its headers from payload dword 0, shown 20 cycles
  // later and applied in full unless `applied` says how many of its headers the checker showed
  function blm_txn_item flit(int d, int seq, longint ts, logic [31:0] hdrs[$], int applied = -1, longint shown = -1);
    blm_txn_item item = new();
    longint last = 0;
    int pos = 0;
    item.dir = d;
    item.seq = seq;
    item.ts = ts;
    item.start = 0;
    if (shown < 0) shown = ts + 20;
    if (model.items[d].size() > 0 && shown <= model.items[d][$].shown_at) shown = model.items[d][$].shown_at + 1;
    for (int k = 0; k < PayloadDwords; k++) item.dwords[k] = NopDwordInt;
    foreach (hdrs[h]) begin
      item.dwords[pos++] = hdrs[h];
      if (hdrs[h][31:30] inside {TXN_WRITE, TXN_COMPLETION}) pos += hdrs[h][29:24] + 1;
      if (applied < 0 || h < applied) begin
        model.applied[d].push_back(hdrs[h]);
        model.applied_cycle[d].push_back(shown + 10);
      end
    end
    for (int n = model.items[d].size() - 1; n >= 0 && last == 0; n--) begin
      last = model.items[d][n].gap ? model.items[d][n].ot_seen[0] : model.items[d][n].ot_seen[3];
    end
    for (int k = 0; k < 4; k++) begin
      item.beat_shown[k] = shown + k;
      item.ot_seen[k] = ts - 2 * (3 - k) > last ? ts - 2 * (3 - k) : last;
      last = item.ot_seen[k];
      model.leave_cycle[d].push_back(shown + k + 2);
      model.leave_evict[d].push_back(k == 0 && applied >= 0 && applied < hdrs.size());
    end
    item.shown_at = shown + 3;
    model.items[d].push_back(item);
    return item;
  endfunction

  function blm_txn_item marker(int d, int seq, longint decided, longint shown);
    blm_txn_item item = new();
    longint last = 0;
    item.dir = d;
    item.gap = 1;
    item.seq = seq;
    item.count = 1;
    item.reason = GAP_LOST;
    item.ts = shown;
    item.shown_at = shown;
    item.decided_ts = decided;
    for (int n = model.items[d].size() - 1; n >= 0 && last == 0; n--) begin
      last = model.items[d][n].gap ? model.items[d][n].ot_seen[0] : model.items[d][n].ot_seen[3];
    end
    item.ot_seen[0] = decided - 7 > last ? decided - 7 : last;
    model.items[d].push_back(item);
    model.leave_cycle[d].push_back(shown + 2);
    model.leave_evict[d].push_back(0);
    return item;
  endfunction

  function int expected(event_code_e code, blm_txn_item item);
    string key = model.key_of(code, item.dir, item.seq, item.ts);
    return model.expects.exists(key) ? model.expects[key].count : 0;
  endfunction

  function void same(string what, longint seen, longint wanted);
    checks++;
    if (seen != wanted) fail($sformatf("%s: the model gives %0d, the specification %0d", what, seen, wanted));
  endfunction

  function void finish(string what);
    model.run_epoch(1_000_000);
    same({what, ": order errors"}, model.order_errors + model.ot_errors, 0);
    foreach (model.order_error_text[k]) $display("%s: %s", what, model.order_error_text[k]);
    foreach (model.ot_error_text[k]) $display("%s: %s", what, model.ot_error_text[k]);
    same({what, ": checks not predicted"}, model.unpredicted_total(), 0);
  endfunction

  // Order times of a held flit, a replay and gap markers
  function void order_times();
    blm_txn_item held;
    blm_txn_item replay;
    blm_txn_item late;
    blm_txn_item early;
    fresh();
    replay = flit(0, 10, 120, '{});
    held = flit(0, 11, 50, '{});
    late = marker(0, 12, 200, 230);
    early = marker(0, 13, 110, 231);
    finish("order times");
    same("replay beat 0", replay.ot[0], 114);
    same("replay beat 3", replay.ot[3], 120);
    same("held flit beat 0, raised to the replay", held.ot[0], 120);
    same("marker decided by arrival 200", late.ot[0], 193);
    same("marker decided by arrival 110, raised", early.ot[0], 193);
  endfunction

  // Exact count from the pool: 5-credit writes against a limit of 10
  function void credit_exact();
    blm_txn_item writes;
    fresh(10);
    void'(flit(1, 0, 100, '{update_hdr(CLASS_POSTED, 10)}));
    writes = flit(0, 0, 200, '{write_hdr(3), write_hdr(3), write_hdr(3)});
    finish("credit exact");
    same("overflows in the flit of three 5-credit writes", expected(EV_CREDIT_OVERFLOW, writes), 1);
    same("CREDIT_OVERFLOWS dir 0", model.counters[0][TXC_CREDIT], 1);
    same("UNVERIFIABLE dir 0", model.counters[0][TXC_UNVERIFIABLE], 0);
  endfunction

  // The update comes after the write in the common order, so the write finds no limit
  function void credit_order();
    fresh(10);
    void'(flit(0, 0, 100, '{write_hdr(0)}));
    void'(flit(1, 0, 104, '{update_hdr(CLASS_POSTED, 10)}));
    finish("credit order");
    same("UNVERIFIABLE dir 0", model.counters[0][TXC_UNVERIFIABLE], 1);
  endfunction

  // Equal order times: direction 0 first
  function void ties();
    blm_txn_item answer;
    fresh(10);
    void'(flit(1, 0, 100, '{update_hdr(CLASS_POSTED, 10)}));
    void'(flit(0, 0, 100, '{write_hdr(0)}));
    finish("tie, update of dir 1");
    same("UNVERIFIABLE dir 0", model.counters[0][TXC_UNVERIFIABLE], 1);

    fresh();
    void'(flit(1, 0, 100, '{read_hdr(7)}));
    answer = flit(0, 0, 100, '{completion_hdr(7)});
    finish("tie, read of dir 1");
    same("unexpected completion of dir 0 at the read's order time", expected(EV_UNEXPECTED_COMPLETION, answer), 1);
    same("TAG_REUSES dir 1", model.counters[1][TXC_TAG_REUSE], 0);
  endfunction

  // A limit above the pool gives a lower count: limit 15, pool 10, count from 5
  function void credit_lower();
    blm_txn_item over;
    fresh(10);
    void'(flit(1, 0, 100, '{update_hdr(CLASS_POSTED, 15)}));
    void'(flit(0, 0, 200, '{write_hdr(3)}));
    over = flit(0, 1, 300, '{write_hdr(4)});
    finish("credit lower");
    same("UNVERIFIABLE dir 0 (count 10 of 15, lower)", model.counters[0][TXC_UNVERIFIABLE], 1);
    same("overflow at 16 of 15", expected(EV_CREDIT_OVERFLOW, over), 1);
  endfunction

  // A gap in dir 0 takes the base of its counts and forgets the limits that its updates carried
  function void credit_gap();
    fresh(10);
    void'(flit(1, 0, 100, '{update_hdr(CLASS_POSTED, 10)}));
    void'(flit(0, 0, 150, '{update_hdr(CLASS_POSTED, 10), write_hdr(3)}));
    void'(marker(0, 1, 300, 320));
    void'(flit(1, 1, 400, '{write_hdr(0)}));
    void'(flit(0, 2, 500, '{update_hdr(CLASS_POSTED, 15), write_hdr(3)}));
    finish("credit gap");
    same("UNVERIFIABLE dir 1 (limit forgotten at the gap of dir 0)", model.counters[1][TXC_UNVERIFIABLE], 1);
    same("UNVERIFIABLE dir 0 (count seeded lower by the write after the gap)", model.counters[0][TXC_UNVERIFIABLE], 1);
    same("CREDIT_OVERFLOWS dir 0", model.counters[0][TXC_CREDIT], 0);
  endfunction

  // Completions against their reads, with the 12-bit requester fold
  function void lengths();
    blm_txn_item fold_same;
    blm_txn_item fold_differs;
    blm_txn_item short_answer;
    blm_txn_item again;
    fresh();
    void'(flit(0, 0, 100, '{read_hdr(1, 3, 16'h1234), read_hdr(2, 3, 16'h1234), read_hdr(3, 3)}));
    fold_same = flit(1, 0, 200, '{completion_hdr(1, 3, 16'h0235)});
    fold_differs = flit(1, 1, 300, '{completion_hdr(2, 3, 16'h2234)});
    short_answer = flit(1, 2, 400, '{completion_hdr(3, 1)});
    again = flit(1, 3, 500, '{completion_hdr(3, 1)});
    finish("lengths");
    same("requester 0x0235 folds like 0x1234", expected(EV_LENGTH_ERROR, fold_same), 0);
    same("requester 0x2234 folds apart from 0x1234", expected(EV_LENGTH_ERROR, fold_differs), 1);
    same("len_m1 1 for a read of len_m1 3", expected(EV_LENGTH_ERROR, short_answer), 1);
    same("second completion of a freed tag", expected(EV_UNEXPECTED_COMPLETION, again), 1);
    same("LENGTH_ERRORS dir 1", model.counters[1][TXC_LENGTH], 2);
  endfunction

  // Tag reuse, and timeouts at the due time (floor(r / P) + 4) P with P 256 for CPL_TICK 200.
  // Reads at group order time 997 are due at 1792, and the reused tag's read at 1107 at 2048. The
  // completions lie in different directions, so that no flit before them raises their groups.
  function void tags();
    blm_txn_item reuse;
    blm_txn_item before_due;
    blm_txn_item at_due;
    fresh(16'h7FFF, 200);
    model.credit_en = 0;
    void'(flit(0, 0, 1006, '{read_hdr(1)}));
    void'(flit(1, 0, 1006, '{read_hdr(3)}));
    void'(flit(0, 1, 1106, '{read_hdr(5)}));
    reuse = flit(0, 2, 1116, '{read_hdr(5)});
    before_due = flit(1, 1, 1800, '{completion_hdr(1)});
    at_due = flit(0, 3, 1801, '{completion_hdr(3)});
    finish("tags");
    same("tag reuse in flit 2", expected(EV_TAG_REUSE, reuse), 1);
    same("completion at group order time 1791, one before the due time", expected(EV_UNEXPECTED_COMPLETION, before_due), 0);
    same("completion at the due time 1792", expected(EV_UNEXPECTED_COMPLETION, at_due), 1);
    same("timeouts", model.timeouts.size(), 2);
    if (model.timeouts.size() == 2) begin
      same("first timeout due time", model.timeouts[0].due, 1792);
      same("first timeout direction", model.timeouts[0].dir, 1);
      same("first timeout flit", model.timeouts[0].seq, 0);
      same("second timeout due time", model.timeouts[1].due, 2048);
      same("second timeout flit", model.timeouts[1].seq, 2);
    end
    same("COMPLETION_TIMEOUTS dir 0", model.counters[0][TXC_TIMEOUT], 1);
    same("COMPLETION_TIMEOUTS dir 1", model.counters[1][TXC_TIMEOUT], 1);
    same("UNVERIFIABLE dir 0 with the credit checks off", model.counters[0][TXC_UNVERIFIABLE], 0);
  endfunction

  // Doubt from a gap marker at order time 2000, whose group lies at 1997, lasts with P 256 to the
  // end of tick 14, order time 3839. Both tables are in doubt, so the completions lie in different
  // directions to meet the end of the doubt exactly.
  function void doubt();
    blm_txn_item in_doubt;
    blm_txn_item past_doubt;
    fresh(16'h7FFF, 256);
    model.credit_en = 0;
    void'(marker(1, 0, 2007, 2030));
    in_doubt = flit(1, 1, 3848, '{completion_hdr(9)});
    past_doubt = flit(0, 0, 3849, '{completion_hdr(9)});
    finish("doubt");
    same("unexpected completion at 3839", expected(EV_UNEXPECTED_COMPLETION, in_doubt), 0);
    same("unexpected completion at 3840", expected(EV_UNEXPECTED_COMPLETION, past_doubt), 1);
    same("UNVERIFIABLE dir 1", model.counters[1][TXC_UNVERIFIABLE], 1);

    // A read due inside the doubt times out unverifiable, counted for its own direction
    fresh(16'h7FFF, 256);
    model.credit_en = 0;
    void'(flit(0, 0, 1006, '{read_hdr(4)}));
    void'(marker(1, 0, 1600, 1620));
    void'(flit(1, 1, 5000, '{}));
    finish("timeout in doubt");
    same("timeouts reported", model.timeouts.size(), 0);
    same("UNVERIFIABLE dir 0", model.counters[0][TXC_UNVERIFIABLE], 1);
  endfunction

  // Twelve reads due at one time all time out and are counted, and leave the timer port one a cycle
  function void timer_queue();
    logic [31:0] reads[$];
    int in_turn = 0;
    fresh(16'h7FFF, 256);
    model.credit_en = 0;
    for (int k = 0; k < 12; k++) reads.push_back(read_hdr(k));
    void'(flit(0, 0, 1006, reads));
    void'(flit(1, 0, 3000, '{}));
    finish("timer queue");
    same("timeouts reported", model.timeouts.size(), 12);
    same("COMPLETION_TIMEOUTS dir 0", model.counters[0][TXC_TIMEOUT], 12);
    foreach (model.timeouts[k]) if (k == 0 || model.timeouts[k].leave_by > model.timeouts[k-1].leave_by) in_turn++;
    same("timeouts that leave after the one before them", in_turn, 12);
  endfunction

  // Groups of four headers take their own order times: the example of "Applying the headers",
  // with a beat at 100 holding seven headers and one at 102 holding eight in dir 0, and beats at
  // 101 and 103 holding eight each in dir 1. A write whose data fills the rest of beat 0 puts the
  // next headers in beat 1. The common order alternates, and the group of the empty beat 2 of dir 0
  // at 101 comes before the last header group of dir 1 at 101.
  function void group_times();
    logic [31:0] first[$];
    logic [31:0] second[$];
    longint dir0[$] = '{97, 97, 97, 97, 98, 98, 98, 99, 99, 99, 99, 100, 100, 100, 100};
    longint dir1[$] = '{98, 98, 98, 98, 99, 99, 99, 99, 100, 100, 100, 100, 101, 101, 101, 101};
    int order_dirs[$] = '{0, 0, 1, 0, 1, 0, 1, 0, 1};
    fresh();
    model.credit_en = 0;
    for (int k = 0; k < 6; k++) first.push_back(read_hdr(k));
    first.push_back(write_hdr(6));
    for (int k = 0; k < 8; k++) first.push_back(read_hdr(16 + k));
    for (int k = 0; k < 7; k++) second.push_back(read_hdr(32 + k));
    second.push_back(write_hdr(5));
    for (int k = 0; k < 8; k++) second.push_back(read_hdr(48 + k));
    void'(flit(0, 0, 106, first));
    void'(flit(1, 0, 107, second));
    finish("group times");
    same("headers of dir 0", model.headers[0].size(), dir0.size());
    same("headers of dir 1", model.headers[1].size(), dir1.size());
    foreach (dir0[h]) if (h < model.headers[0].size()) same($sformatf("dir 0 header %0d group order time", h), model.headers[0][h].ot, dir0[h]);
    foreach (dir1[h]) if (h < model.headers[1].size()) same($sformatf("dir 1 header %0d group order time", h), model.headers[1][h].ot, dir1[h]);
    foreach (order_dirs[n]) begin
      if (n < model.order.size()) same($sformatf("direction of group %0d of the common order", n), model.order[n].dir, order_dirs[n]);
    end

    // The fifth header of a beat at 100 lies at 98, after a completion of the other direction at
    // 97, although both beats share order time 100 and a tie would go to dir 0
    fresh();
    model.credit_en = 0;
    begin
      blm_txn_item answer;
      void'(flit(0, 0, 106, '{read_hdr(10), read_hdr(11), read_hdr(12), read_hdr(13), read_hdr(7)}));
      answer = flit(1, 0, 106, '{completion_hdr(7)});
      finish("group before a tie");
      same("completion at group order time 97 before the read at 98", expected(EV_UNEXPECTED_COMPLETION, answer), 1);
    end
  endfunction

  // An overrun leaves the last two headers of a beat unchecked after its first group, and they are
  // a cause of doubt at the slot of the beat's second group
  function void overrun();
    blm_txn_item evicted;
    blm_txn_item answer;
    fresh(16'h7FFF, 256);
    model.credit_en = 0;
    model.overrun_allowed = 1;
    evicted = flit(0, 0, 1006, '{read_hdr(1), read_hdr(4), read_hdr(5), read_hdr(6), read_hdr(2), read_hdr(3)}, 4);
    answer = flit(1, 0, 1100, '{completion_hdr(2)});
    finish("overrun");
    same("EV_CHECK_OVERRUN count", expected(EV_CHECK_OVERRUN, evicted), 2);
    same("UNCHECKED dir 0", model.counters[0][TXC_UNCHECKED], 2);
    same("completion of an unchecked read", expected(EV_UNEXPECTED_COMPLETION, answer), 0);
    same("UNVERIFIABLE dir 1", model.counters[1][TXC_UNVERIFIABLE], 1);
  endfunction

  // The trigger port may show the headers of one cycle in any order
  function void trigger_order();
    blm_txn_item reads;
    fresh();
    model.credit_en = 0;
    reads = flit(0, 0, 1006, '{read_hdr(1), read_hdr(2), read_hdr(3)});
    model.applied[0].reverse();
    finish("trigger order");
    same("UNCHECKED dir 0 with the headers of one cycle reversed", model.counters[0][TXC_UNCHECKED], 0);
    same("EV_CHECK_OVERRUN", expected(EV_CHECK_OVERRUN, reads), 0);
  endfunction

  // Beats evicted behind a full group queue share one entry, reported in the event of the first
  function void merged_overrun();
    blm_txn_item first;
    blm_txn_item second;
    event_t ev = '0;
    fresh(16'h7FFF, 256);
    model.credit_en = 0;
    model.overrun_allowed = 1;
    first = flit(0, 0, 1006, '{read_hdr(1), read_hdr(6), read_hdr(7), read_hdr(8), read_hdr(2), read_hdr(3)}, 4);
    second = flit(0, 1, 1015, '{read_hdr(4), read_hdr(5)}, 0);
    ev.code = EV_CHECK_OVERRUN;
    ev.seq = 0;
    ev.ts = 1006;
    ev.count = 4;
    model.overruns[0].push_back(ev);
    finish("merged overrun");
    same("EV_CHECK_OVERRUN of the first flit", expected(EV_CHECK_OVERRUN, first), 4);
    same("EV_CHECK_OVERRUN of the second flit", expected(EV_CHECK_OVERRUN, second), 0);
    same("UNCHECKED dir 0", model.counters[0][TXC_UNCHECKED], 4);

    fresh(16'h7FFF, 256);
    model.credit_en = 0;
    model.overrun_allowed = 1;
    first = flit(0, 0, 1006, '{read_hdr(1), read_hdr(6), read_hdr(7), read_hdr(8), read_hdr(2), read_hdr(3)}, 4);
    second = flit(0, 1, 1015, '{read_hdr(4), read_hdr(5)}, 0);
    ev.count = 2;
    model.overruns[0].push_back(ev);
    ev.seq = 1;
    ev.ts = 1015;
    model.overruns[0].push_back(ev);
    finish("separate overruns");
    same("EV_CHECK_OVERRUN of the first flit", expected(EV_CHECK_OVERRUN, first), 2);
    same("EV_CHECK_OVERRUN of the second flit", expected(EV_CHECK_OVERRUN, second), 2);
  endfunction

  // Eight beats reach the framer on consecutive cycles while the checker takes nothing. The ready
  // falls after the second, the fourth to eighth are released without it and each evicts the held
  // output, and the framer then drains by takes.
  function void framer_timing(bit allowed);
    longint leaves[8] = '{103, 104, 105, 106, 107, 108, 109, 110};
    fresh();
    model.check_framer = 1;
    model.overrun_allowed = allowed;
    void'(flit(0, 0, 80, '{}, -1, 100));
    void'(flit(0, 1, 84, '{}, -1, 104));
    model.leave_cycle[0].delete();
    model.leave_evict[0].delete();
    foreach (leaves[k]) begin
      model.leave_cycle[0].push_back(leaves[k]);
      model.leave_evict[0].push_back(k < 5);
    end
    model.run_epoch(1_000_000);
    same($sformatf("releases without the ready judged as errors, overruns %s", allowed ? "allowed" : "not allowed"),
         model.order_errors, allowed ? 0 : 5);
    foreach (model.order_error_text[k]) $display("framer timing: %s", model.order_error_text[k]);
  endfunction

  // A wrong start in step is a framing error, and its flit loses transactions like a gap
  function void framing();
    blm_txn_item wrong;
    blm_txn_item answer;
    fresh(16'h7FFF, 256);
    void'(flit(0, 0, 1006, '{read_hdr(1)}));
    wrong = flit(0, 1, 1100, '{read_hdr(2)});
    wrong.start = 1;
    model.applied[0].pop_back();
    model.applied_cycle[0].pop_back();
    answer = flit(1, 0, 1200, '{completion_hdr(3)});
    finish("framing");
    same("EV_FRAMING_ERROR", expected(EV_FRAMING_ERROR, wrong), 1);
    same("unexpected completion in the doubt of the framing error", expected(EV_UNEXPECTED_COMPLETION, answer), 0);
  endfunction

  virtual task body();
    order_times();
    credit_exact();
    credit_order();
    ties();
    credit_lower();
    credit_gap();
    lengths();
    tags();
    doubt();
    overrun();
    merged_overrun();
    group_times();
    timer_queue();
    trigger_order();
    framer_timing(0);
    framer_timing(1);
    framing();
    $display("[%0d] %s: %0d hand-worked checks compared with the model", env.now, name, checks);
  endtask

endclass

function automatic blm_test_base make_txn_test(string name, virtual blm_tb_if vif);
  case (name)
    "txn_traffic": begin
      blm_test_txn_traffic test = new(vif);
      return test;
    end
    "txn_link_errors": begin
      blm_test_txn_link_errors test = new(vif);
      return test;
    end
    "txn_review_r11": begin
      blm_test_txn_review_r11 test = new(vif);
      return test;
    end
    "txn_credit_posted": begin
      blm_test_txn_credit test = new(name, vif, CLASS_POSTED);
      return test;
    end
    "txn_credit_nonposted": begin
      blm_test_txn_credit test = new(name, vif, CLASS_NONPOSTED);
      return test;
    end
    "txn_credit_completion": begin
      blm_test_txn_credit test = new(name, vif, CLASS_COMPLETION);
      return test;
    end
    "txn_tag_reuse": begin
      blm_test_txn_break test = new(name, vif, BREAK_TAG_REUSE, EV_TAG_REUSE);
      return test;
    end
    "txn_unexpected_completion": begin
      blm_test_txn_break test = new(name, vif, BREAK_UNEXPECTED, EV_UNEXPECTED_COMPLETION);
      return test;
    end
    "txn_short_completion": begin
      blm_test_txn_break test = new(name, vif, BREAK_SHORT, EV_LENGTH_ERROR);
      return test;
    end
    "txn_long_completion": begin
      blm_test_txn_break test = new(name, vif, BREAK_LONG, EV_LENGTH_ERROR);
      return test;
    end
    "txn_requester_mismatch": begin
      blm_test_txn_break test = new(name, vif, BREAK_REQUESTER, EV_LENGTH_ERROR);
      return test;
    end
    "txn_completion_timeout": begin
      blm_test_txn_break test = new(name, vif, BREAK_NO_ANSWER, EV_COMPLETION_TIMEOUT);
      return test;
    end
    "txn_framing_error": begin
      blm_test_txn_framing test = new(name, vif, 0);
      return test;
    end
    "txn_gap_resync": begin
      blm_test_txn_framing test = new(name, vif, 1);
      return test;
    end
    "txn_review_s3": begin
      blm_test_txn_review_s3 test = new(vif);
      return test;
    end
    "txn_dense_reads": begin
      blm_test_txn_dense test = new(name, vif, 1);
      return test;
    end
    "txn_dense_writes": begin
      blm_test_txn_dense test = new(name, vif, 0);
      return test;
    end
    "txn_table_rate": begin
      blm_test_txn_table_rate test = new(name, vif, 1);
      return test;
    end
    "txn_table_mix": begin
      blm_test_txn_table_rate test = new(name, vif, 0);
      return test;
    end
    "txn_hold_answers": begin
      blm_test_txn_hold_answers test = new(vif);
      return test;
    end
    "txn_credit_wrap": begin
      blm_test_txn_credit_wrap test = new(vif);
      return test;
    end
    "txn_review_s6": begin
      blm_test_txn_review_s6 test = new(vif);
      return test;
    end
    "txn_review_r5": begin
      blm_test_txn_review_r5 test = new(vif);
      return test;
    end
    "txn_model_cases": begin
      blm_test_txn_model_cases test = new(vif);
      return test;
    end
    "txn_review_r6": begin
      blm_test_txn_review_r6 test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
