// Review cases of the written common order

// Counts of presented framer and checker events of one flit
function automatic int flit_event_count(blm_txn_scoreboard txn_sb, event_code_e code, int d, int seq, longint ts = -1);
  int found = 0;
  foreach (txn_sb.seen[k]) begin
    event_t ev = txn_sb.seen[k].ev;
    if (ev.code != code || ev.dir != d || ev.seq != seq) continue;
    if (ts >= 0 && longint'(ev.ts) != ts) continue;
    found += ev.count;
  end
  return found;
endfunction

// Flit of a direction as a partner built it, kept by absolute sequence
class blm_review_watch;
  blm_flit_rec recs[int][$];

  function void note(blm_flit_rec rec);
    if (rec == null || !rec.payload) return;
    if (recs.exists(rec.abs_seq) && recs[rec.abs_seq][$] == rec) return;
    recs[rec.abs_seq].push_back(rec);
  endfunction

  function blm_flit_rec first(int abs_seq);
    return recs.exists(abs_seq) ? recs[abs_seq][0] : null;
  endfunction

  function blm_flit_rec last(int abs_seq);
    return recs.exists(abs_seq) ? recs[abs_seq][$] : null;
  endfunction
endclass

// N3: the flit lost at the tap is sent again by a timer replay as the far end's acknowledging flit
// is built, so the rebuilder waits for that copy and delivers it after the acknowledging flit
class blm_test_review_n3 extends blm_test_order_monitor_loss;

  blm_flit_rec acks[$];
  int copy_seqs[$];
  blm_review_watch watch[NumDir];

  function new(virtual blm_tb_if vif);
    super.new(vif);
    name = "review_n3_waited_copy";
    foreach (watch[d]) watch[d] = new();
  endfunction

  // Queue a timer copy of the lost flit in the cycle in which the first acknowledging flit is built,
  // so that it leaves right behind it
  virtual function void on_cycle();
    blm_flit_rec rec = env.drivers[1].current;
    blm_replay_entry entry;
    if (lost >= 0 && rec != null && rec != last_built && env.partners[1].rx_expected_abs > lost) begin
      entry = new();
      entry.abs_seq = lost;
      entry.cause = CAUSE_TIMER;
      env.partners[0].replay_queue.push_front(entry);
      acks.push_back(rec);
      copy_seqs.push_back(lost);
      $display("[%0d] %s: flit %0d of dir 1 acknowledges %0d, a timer copy of %0d is queued behind it", env.now, name,
               rec.abs_seq % SeqMod, lost % SeqMod, lost % SeqMod);
    end
    super.on_cycle();
    for (int d = 0; d < NumDir; d++) watch[d].note(env.drivers[d].current);
  endfunction

  virtual task check();
    int waited = 0;
    int unexpected;
    int overflows;
    blm_test_txn_base::check();
    foreach (copy_seqs[k]) begin
      blm_flit_rec copy = watch[0].last(copy_seqs[k]);
      bit delivered = !env.sb.gap_markers.exists($sformatf("EV_GAP_LOST/0/%0d", copy_seqs[k] % SeqMod));
      if (delivered) waited++;
      $display("%s: round %0d: acknowledging flit %0d of dir 1 arrived at %0d, the copy of %0d at %0d, %s", name, k + 1,
               acks[k].abs_seq % SeqMod, acks[k].arrival_ts, copy_seqs[k] % SeqMod,
               copy != null && copy.arrived ? copy.arrival_ts : -1,
               pick(delivered, "delivered from the copy", "not delivered from the copy"));
    end
    unexpected = presented(EV_UNEXPECTED_COMPLETION, 1);
    overflows = presented(EV_CREDIT_OVERFLOW, 1);
    $display("%s: %0d of %0d rounds made the case, %0d of them delivered from the waited copy", name, made, Rounds, waited);
    $display("%s: EV_UNEXPECTED_COMPLETION dir 1 %0d (model %0d), EV_CREDIT_OVERFLOW dir 1 %0d (model %0d), UNVERIFIABLE %0d and %0d",
             name, unexpected, predicted(EV_UNEXPECTED_COMPLETION), overflows, predicted(EV_CREDIT_OVERFLOW),
             env.txn_sb.dut_counters[0][TXC_UNVERIFIABLE], env.txn_sb.dut_counters[1][TXC_UNVERIFIABLE]);
    if (made < Rounds) fail($sformatf("only %0d of %0d rounds made the case", made, Rounds));
    if (waited == 0) fail("no lost flit was delivered from the copy that followed its acknowledgement");
    for (int d = 0; d < NumDir; d++) begin
      if (presented(EV_UNEXPECTED_COMPLETION, d) + presented(EV_CREDIT_OVERFLOW, d) != 0) begin
        fail($sformatf("dir %0d reported %0d unexpected completions and %0d credit overflows on a legal link", d,
                       presented(EV_UNEXPECTED_COMPLETION, d), presented(EV_CREDIT_OVERFLOW, d)));
      end
      expect_no_overrun(d);
    end
    expect_clean();
  endtask

endclass

// N4: reads of dir 0 sent while the monitor sees none of its flits, answered by dir 1 throughout
class blm_test_review_n4 extends blm_test_order_base;

  localparam int OutageFlits = 800;
  localparam int TickCycles = 256;
  longint outage_from;
  longint outage_to;

  function new(virtual blm_tb_if vif);
    super.new("review_n4_outage_answers", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.max_len = 8;
    cfg.initial_credit[CLASS_NONPOSTED] = 512;
    max_cycles = 200_000;
    certain = 0;
  endfunction

  // Age reads in short ticks, so that the doubt of the gaps declared early in the outage ends long
  // before the outage does
  virtual task traffic();
    int first;
    set_cpl_tick(TickCycles);
    wait_sent(0, 200);
    first = env.partners[0].tx_next_abs;
    for (int k = 2; k < OutageFlits; k++) env.partners[0].plan_flit(first + k).reads = 2;
    outage_from = env.now;
    monitor_outage(0, OutageFlits);
    outage_to = env.now;
    wait_cycles(3000);
    stop_new_traffic();
  endtask

  virtual task check();
    int events = 0;
    int reported = 0;
    int answers = 0;
    super.check();
    foreach (env.txn_sb.seen[k]) begin
      event_t ev = env.txn_sb.seen[k].ev;
      if (ev.code != EV_UNEXPECTED_COMPLETION || ev.dir != 1) continue;
      events++;
      reported += ev.count;
    end
    foreach (env.txn_sb.model.headers[1][k]) begin
      blm_txn_header header = env.txn_sb.model.headers[1][k];
      if (header.dword[31:30] == TXN_COMPLETION && header.ts > outage_from && header.ts < outage_to) answers++;
    end
    $display("%s: dir 0 sent %0d reads, dir 1 carried %0d completions in the %0d cycles of the outage", name,
             engine(0).sent_count[TXN_READ], answers, outage_to - outage_from);
    $display("%s: dir 0 shows %0d realign gaps; dir 1 reported %0d EV_UNEXPECTED_COMPLETION events for %0d completions (model %0d), UNVERIFIABLE %0d",
             name, env.sb.gap_seqs[0][GAP_REALIGN], events, reported, predicted(EV_UNEXPECTED_COMPLETION),
             env.txn_sb.dut_counters[1][TXC_UNVERIFIABLE]);
    if (env.sb.gap_seqs[0][GAP_REALIGN] == 0) fail("dir 0 never lost its sequence state");
    if (answers < 500) fail($sformatf("dir 1 carried only %0d completions during the outage", answers));
    if (events != 0) fail($sformatf("dir 1 reported %0d completions of unseen reads as unexpected on a legal link", reported));
    expect_clean();
  endtask

endclass

// N7: the completion of a read is lost at the tap just before the read's due time, and the gap
// that the far end's acknowledgement declares lies after it
class blm_test_review_n7 extends blm_test_order_base;

  localparam int Rounds = 3;
  localparam int TickCycles = 256;
  localparam int AnswerAhead = 40;

  int read_seqs[$];
  longint dues[$];
  int answer_seqs[$];
  blm_review_watch watch[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("review_n7_lost_answer", vif);
    foreach (watch[d]) watch[d] = new();
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.max_len = 4;
    cfg.long_percent = 0;
    cfg.far_delay[1] = 120;
    max_cycles = 200_000;
    certain = 0;
  endfunction

  virtual function void on_cycle();
    super.on_cycle();
    for (int d = 0; d < NumDir; d++) watch[d].note(env.drivers[d].current);
  endfunction

  virtual task traffic();
    set_cpl_tick(TickCycles);
    wait_sent(0, 200);
    for (int round = 1; round <= Rounds; round++) begin
      int read_seq;
      int answer;
      longint due;
      blm_flit_rec rec;

      // Send one read in the middle of a tick, and keep its completion back
      engine(1).hold_answers = 1;
      while (env.now % TickCycles < 100 || env.now % TickCycles > 140) @(stepped);
      read_seq = env.partners[0].tx_next_abs + 2;
      env.partners[0].plan_flit(read_seq).reads = 1;
      while (watch[0].first(read_seq) == null || !watch[0].first(read_seq).arrived) @(stepped);
      rec = watch[0].first(read_seq);
      due = ((rec.arrival_ts - 12) / TickCycles + 4) * TickCycles;
      if ((rec.arrival_ts - 12) / TickCycles != rec.arrival_ts / TickCycles) fail("the read arrived at a tick boundary");

      // Answer it in the next flit of dir 1, which the monitor loses
      while (env.now < due - AnswerAhead) @(stepped);
      answer = env.partners[1].tx_next_abs;
      env.channels[1].force_error(SEG_TAP, ERR_TWO, answer);
      engine(1).hold_answers = 0;
      read_seqs.push_back(read_seq);
      dues.push_back(due);
      answer_seqs.push_back(answer);
      $display("[%0d] %s: round %0d, the read in flit %0d of dir 0 is due at %0d, its completion goes in flit %0d of dir 1, lost at the tap",
               env.now, name, round, read_seq % SeqMod, due, answer % SeqMod);

      // Let the doubt of the gap pass
      wait_cycles(12 * TickCycles);
    end
    stop_new_traffic();
  endtask

  // Order time of the gap marker of a sequence of dir 1
  function longint marker_ot(int seq);
    foreach (env.txn_sb.model.beats[1][k]) begin
      blm_txn_beat beat = env.txn_sb.model.beats[1][k];
      if (beat.item.gap && beat.item.seq == seq) return beat.ot;
    end
    return -1;
  endfunction

  virtual task check();
    int made = 0;
    int false_timeouts = 0;
    super.check();
    foreach (read_seqs[k]) begin
      blm_flit_rec answer = watch[1].first(answer_seqs[k]);
      longint answer_ts = answer != null && answer.arrived ? answer.arrival_ts : -1;
      longint marker = marker_ot(answer_seqs[k] % SeqMod);
      int timeouts = flit_event_count(env.txn_sb, EV_COMPLETION_TIMEOUT, 0, read_seqs[k] % SeqMod);
      bit in_case = answer_ts >= 0 && answer_ts < dues[k] && marker > dues[k];
      if (in_case) made++;
      false_timeouts += timeouts;
      $display("%s: round %0d: read due at %0d, its completion arrived at %0d and was lost, gap marker at order time %0d; %0d EV_COMPLETION_TIMEOUT reported",
               name, k + 1, dues[k], answer_ts, marker, timeouts);
    end
    $display("%s: %0d of %0d rounds made the case, %0d timeouts reported, the model predicts %0d, UNVERIFIABLE dir 0 %0d",
             name, made, Rounds, false_timeouts, predicted(EV_COMPLETION_TIMEOUT), env.txn_sb.dut_counters[0][TXC_UNVERIFIABLE]);
    if (made < Rounds) fail($sformatf("only %0d of %0d rounds made the case", made, Rounds));
    if (env.sb.gap_seqs[1][GAP_LOST] != Rounds) fail($sformatf("dir 1 shows %0d lost gap positions, expected %0d",
                                                               env.sb.gap_seqs[1][GAP_LOST], Rounds));
    if (false_timeouts != 0) fail($sformatf("%0d reads answered before their due time reported as timed out", false_timeouts));
    expect_clean();
  endtask

endclass

// N11: 32 reads with tags in steps of four in one flit, reusing the tags of an earlier such flit
class blm_test_review_n11 extends blm_test_order_base;

  localparam int Rounds = 4;
  localparam int Reads = 32;
  int reuse_seqs[$];

  function new(virtual blm_tb_if vif);
    super.new("review_n11_tag_steps", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.max_len = 4;
    cfg.long_percent = 0;
    cfg.initial_credit[CLASS_NONPOSTED] = 256;
    max_cycles = 200_000;
  endfunction

  virtual task traffic();
    wait_sent(0, 200);
    for (int round = 0; round < Rounds; round++) begin
      int first;
      blm_txn_plan plan;

      // Keep the answers back until the second flit of reads has gone out
      engine(1).hold_answers = 1;
      first = env.partners[0].tx_next_abs + 2;
      for (int k = 0; k < 2; k++) begin
        plan = env.partners[0].plan_flit(first + 3 * k);
        plan.reads = Reads;
        plan.reuse = k;
        for (int t = 0; t < Reads; t++) plan.tags.push_back(round + 4 * t);
      end
      reuse_seqs.push_back(first + 3);
      $display("[%0d] %s: flits %0d and %0d of dir 0 carry %0d reads on tags %0d, %0d, ..., %0d", env.now, name,
               first % SeqMod, (first + 3) % SeqMod, Reads, round, round + 4, round + 4 * (Reads - 1));
      wait_sent(0, first + 4 - env.partners[0].tx_next_abs + env.partners[0].new_payload_count);
      wait_cycles(200);
      engine(1).hold_answers = 0;
      wait_cycles(1500);
    end
    stop_new_traffic();
  endtask

  virtual task check();
    int late = 0;
    longint worst = 0;
    super.check();
    foreach (reuse_seqs[k]) begin
      blm_txn_item flit = shown_flit(0, reuse_seqs[k] % SeqMod);
      int reuses = 0;
      longint latency = -1;
      foreach (env.txn_sb.seen[j]) begin
        event_t ev = env.txn_sb.seen[j].ev;
        if (ev.code != EV_TAG_REUSE || ev.dir != 0 || ev.seq != reuse_seqs[k] % SeqMod) continue;
        reuses += ev.count;
        if (env.txn_sb.seen[j].at - longint'(ev.ts) > latency) latency = env.txn_sb.seen[j].at - longint'(ev.ts);
      end
      $display("%s: flit %0d: %0d tag reuses reported %0d cycles after its last lane beat (limit %0d)", name,
               reuse_seqs[k] % SeqMod, reuses, latency, cfg.latency_limit);
      if (flit == null) fail($sformatf("flit %0d was not shown", reuse_seqs[k] % SeqMod));
      if (reuses != Reads) fail($sformatf("flit %0d: %0d tag reuses reported, %0d reads reuse a tag", reuse_seqs[k] % SeqMod,
                                          reuses, Reads));
      if (latency > worst) worst = latency;
      if (latency > longint'(cfg.latency_limit)) late++;
    end
    $display("%s: worst %0d cycles, %0d of %0d flits beyond %0d", name, worst, late, Rounds, cfg.latency_limit);
    if (late != 0) fail($sformatf("%0d flits reported beyond %0d cycles, worst %0d", late, cfg.latency_limit, worst));
  endtask

endclass

// N15: a write that overdraws its posted credits in a flit held behind a lost one, while the far
// side's updates raise the limit before the replay frees it
class blm_test_review_n15 extends blm_test_order_base;

  localparam int Rounds = 3;
  localparam int Overdraft = 4;

  int lost_seqs[$];
  int overdraft_seqs[$];
  int breaks_before;
  int watching = -1;

  function new(virtual blm_tb_if vif);
    super.new("review_n15_held_limit", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.max_len = 4;
    cfg.long_percent = 0;
    cfg.initial_credit[CLASS_POSTED] = 80;
    cfg.credit_step = 8;
    max_cycles = 200_000;
  endfunction

  // Note the flit in which dir 0 made its overdraft
  virtual function void on_cycle();
    super.on_cycle();
    if (watching >= 0 && engine(0).breaks_made[BREAK_CREDIT] != breaks_before) begin
      overdraft_seqs.push_back(env.partners[0].tx_next_abs - 1);
      watching = -1;
    end
  endfunction

  virtual task traffic();
    wait_sent(0, 200);
    for (int round = 1; round <= Rounds; round++) begin
      int lost = env.partners[0].tx_next_abs + 1;
      env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
      while (env.partners[0].tx_next_abs <= lost) @(stepped);
      breaks_before = engine(0).breaks_made[BREAK_CREDIT];
      watching = lost;
      engine(0).overdraw(CLASS_POSTED, Overdraft);
      lost_seqs.push_back(lost);
      $display("[%0d] %s: round %0d, flit %0d of dir 0 lost before the far end, dir 0 overdraws %0d posted credits behind it",
               env.now, name, round, lost % SeqMod, Overdraft);
      while (watching >= 0) @(stepped);
      wait_cycles(3000);
    end
    stop_new_traffic();
  endtask

  // Latest posted limit that dir 1 carried before an order time, with dir 0 first on a tie
  function longint limit_before(longint ot);
    longint found = -1;
    foreach (env.txn_sb.model.headers[1][k]) begin
      blm_txn_header header = env.txn_sb.model.headers[1][k];
      if (header.ot >= ot) break;
      if (header.dword[31:28] == {2'(TXN_CREDIT), 2'(CLASS_POSTED)}) found = header.dword[15:0];
    end
    return found;
  endfunction

  function bit exceeds(longint count, longint limit);
    int unsigned ahead = 16'(count - limit);
    return ahead >= 1 && ahead <= 32767;
  endfunction

  virtual task check();
    int made = 0;
    int wrong = 0;
    longint count = 0;
    super.check();
    if (overdraft_seqs.size() != Rounds) fail($sformatf("dir 0 overdrew in %0d of %0d rounds", overdraft_seqs.size(), Rounds));
    foreach (overdraft_seqs[r]) begin
      int seq = overdraft_seqs[r] % SeqMod;
      blm_txn_item flit = shown_flit(0, seq);
      int by_arrival = 0;
      int by_order = 0;
      int reported;
      count = 0;
      foreach (env.txn_sb.model.headers[0][k]) begin
        blm_txn_header header = env.txn_sb.model.headers[0][k];
        if (header.dword[31:30] != TXN_WRITE) continue;
        count += header.dword[29:24] + 2;
        if (header.seq != seq || flit == null || header.ts != flit.ts) continue;
        if (exceeds(count, limit_before(header.ts - 6))) by_arrival++;
        if (exceeds(count, limit_before(header.ot))) by_order++;
      end
      reported = flit == null ? 0 : flit_event_count(env.txn_sb, EV_CREDIT_OVERFLOW, 0, seq, flit.ts);
      $display("%s: round %0d: flit %0d (held behind %0d, shown %0d cycles after its arrival): %0d writes over the limit at their arrival, %0d over the limit at their order time; %0d EV_CREDIT_OVERFLOW reported",
               name, r + 1, seq, lost_seqs[r] % SeqMod, flit == null ? -1 : flit.beat_shown[0] - flit.ts, by_arrival, by_order,
               reported);
      if (flit == null || flit.beat_shown[0] - flit.ts <= OrderLag) fail($sformatf("the overdraft in flit %0d was not held", seq));
      if (by_arrival > 0 && by_order == 0) made++;
      if (reported != by_order) wrong++;
    end
    $display("%s: %0d of %0d rounds held an overdraft that the raised limit covers", name, made, Rounds);
    if (made == 0) fail("no round held an overdraft that a later limit covers");
    if (wrong != 0) fail($sformatf("%0d flits reported credit overflows other than the limit at their order time gives", wrong));
    expect_no_gaps(0);
    expect_complete(0);
  endtask

endclass

// N20: one flit of dir 1 with a credit overdraft, a tag reuse, an unexpected completion and a
// short completion in its first headers, replayed as the second of two 32-flit holds, so that
// the rest of its headers are left unchecked
class blm_test_review_n20 extends blm_test_order_both_hold;

  localparam int PostedPool = 16;
  int target = -1;
  bit armed;
  logic [31:0] irq_status;
  logic [31:0] lost_register;

  function new(virtual blm_tb_if vif);
    super.new(vif);
    name = "review_n20_five_codes";
  endfunction

  virtual function void configure();
    super.configure();
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.max_len = 2;
  endfunction

  // Starve dir 1 of posted credits, so that an overdraft shows at once
  virtual task prepare();
    super.prepare();
    engine(0).pool[CLASS_POSTED] = PostedPool;
    engine(0).granted[CLASS_POSTED] = PostedPool;
    env.merger_loss_allowed = 1;
  endtask

  // Release the completion and the faults of dir 1 just before the target flit is built
  virtual function void on_cycle();
    super.on_cycle();
    if (!armed || env.partners[1].tx_next_abs != target) return;
    armed = 0;
    engine(1).hold_answers = 0;
    engine(1).break_rule(BREAK_UNEXPECTED);
    engine(1).overdraw(CLASS_POSTED, 120);
  endfunction

  virtual task traffic();
    blm_txn_plan plan;
    wait_sent(0, 400);

    // A read of dir 1 that dir 0 leaves open, and a read of dir 0 that dir 1 answers in the target
    engine(0).hold_answers = 1;
    engine(1).hold_answers = 1;
    engine(0).read_len = 4;
    target = env.partners[1].tx_next_abs + 50;
    env.partners[1].plan_flit(target - 40).reads = 1;
    env.partners[0].plan_flit(env.partners[0].tx_next_abs + 3).reads = 1;
    plan = env.partners[1].plan_flit(target);
    plan.reads = 1;
    plan.reuse = 1;
    plan.short_completion = 1;
    armed = 1;
    $display("[%0d] %s: flit %0d of dir 1 will carry the four faults and be lost before the far end", env.now, name,
             target % SeqMod);
    while (env.partners[1].tx_next_abs < target - 2) @(stepped);
    both_hold(1);
    engine(0).hold_answers = 0;
    wait_cycles(2000);
    stop_new_traffic();
  endtask

  virtual task body();
    bit slverr;
    super.body();
    start_steps();
    wait_cycles(500);
    read_reg(RegEventLost, lost_register, slverr);
    read_reg(RegIrqStatus, irq_status, slverr);
    stop_steps();
  endtask

  virtual task check();
    event_code_e codes[5] = '{EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR};
    txn_counter_e counters[5] = '{TXC_UNCHECKED, TXC_CREDIT, TXC_TAG_REUSE, TXC_UNEXPECTED, TXC_LENGTH};
    blm_txn_item flit = null;
    int shown_codes = 0;
    int lost_codes = 0;
    longint merger_lost = env.event_lost - env.event_lost_at_log;
    blm_txn_model model = env.txn_sb.model;

    blm_test_txn_base::check();
    foreach (env.txn_sb.shown[1][k]) begin
      if (env.txn_sb.shown[1][k].seq == target % SeqMod) flit = env.txn_sb.shown[1][k];
    end
    if (flit == null) begin
      fail($sformatf("flit %0d of dir 1 was not shown", target % SeqMod));
      return;
    end
    foreach (codes[c]) begin
      string key = model.key_of(codes[c], 1, flit.seq, flit.ts);
      int wanted = model.expects.exists(key) ? model.expects[key].count : 0;
      int reported = flit_event_count(env.txn_sb, codes[c], 1, flit.seq, flit.ts);
      $display("%s: flit %0d of dir 1: %s model %0d, reported %0d; counter %0d (model %0d)", name, flit.seq, codes[c].name(),
               wanted, reported, env.txn_sb.dut_counters[1][counters[c]], model.counters[1][counters[c]]);
      if (wanted == 0) fail($sformatf("the model predicts no %s in flit %0d, the case needs all five codes", codes[c].name(),
                                      flit.seq));
      else if (reported == 0) lost_codes++;
      else shown_codes++;
      if (reported != 0 && reported != wanted) fail($sformatf("%s of flit %0d carries %0d, the model predicts %0d",
                                                              codes[c].name(), flit.seq, reported, wanted));
      if (env.txn_sb.dut_counters[1][counters[c]] != model.counters[1][counters[c]]) begin
        fail($sformatf("%s dir 1 is not counted as predicted", codes[c].name()));
      end
    end
    $display("%s: %0d events of the flit presented, %0d lost; EVENT_LOST %0d, of which %0d beyond the event log and %0d in the merger; predicted events never presented %0d; IRQ_STATUS %03h",
             name, shown_codes, lost_codes, env.event_lost, env.event_lost_at_log, merger_lost, env.txn_sb.missing_events,
             irq_status);
    if (merger_lost != env.txn_sb.missing_events) begin
      fail($sformatf("the merger lost %0d events, but %0d predicted events were never presented", merger_lost,
                     env.txn_sb.missing_events));
    end
    if (lost_register != 0 && irq_status[1] !== 1'b1) fail("EVENT_LOST counts events, but IRQ_STATUS.EVENT_LOST is clear");
    expect_stream_intact();
  endtask

endclass

// N21: credit updates of class 3 that are not NOPs, low and high, between legal traffic and a
// real overdraft
class blm_test_review_n21 extends blm_test_order_base;

  logic [31:0] updates[$];
  longint overdraw_at;

  function new(virtual blm_tb_if vif);
    super.new("review_n21_class3_update", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 30;
    cfg.weight_write = 50;
    cfg.max_len = 4;
    cfg.long_percent = 0;
    cfg.initial_credit = '{80, 96, 2048};
    cfg.credit_step = 8;
    max_cycles = 200_000;
  endfunction

  // Place one update dword at the start of a flit of dir 1, whose updates set the limits of dir 0
  task send_update(logic [31:0] dword);
    longint waited = 0;
    engine(1).placed.push_back(dword);
    while (engine(1).placed.size() > 0 && waited++ < 5000) @(stepped);
    if (engine(1).placed.size() > 0) fail($sformatf("update %08h was never placed", dword));
    updates.push_back(dword);
    $display("[%0d] %s: dir 1 sent update %08h (class 3, limit %0d)", env.now, name, dword, dword[15:0]);
    wait_cycles(600);
  endtask

  virtual task traffic();
    wait_sent(0, 200);

    // Low limits, which would stop the legal traffic of any class they reached
    send_update({2'(TXN_CREDIT), 2'd3, 12'h000, 16'h0000});
    send_update({2'(TXN_CREDIT), 2'd3, 12'hFFF, 16'h0001});
    send_update({2'(TXN_CREDIT), 2'd3, 12'h000, 16'(engine(0).consumed[CLASS_POSTED] - 100)});

    // A high limit, which would hide the overdraft that follows
    send_update({2'(TXN_CREDIT), 2'd3, 12'h000, 16'(engine(0).consumed[CLASS_POSTED] + 20_000)});
    overdraw_at = env.now;
    engine(0).overdraw(CLASS_POSTED, 300);
    $display("[%0d] %s: dir 0 overdraws 300 posted credits", env.now, name);
    wait_cycles(2000);
    stop_new_traffic();
  endtask

  virtual task check();
    int carried = 0;
    int early = 0;
    int late = 0;
    super.check();
    foreach (env.txn_sb.model.headers[1][k]) begin
      logic [31:0] dword = env.txn_sb.model.headers[1][k].dword;
      if (dword[31:28] == 4'hF && dword != 32'hFFFF_FFFF) carried++;
    end
    foreach (env.txn_sb.seen[k]) begin
      if (env.txn_sb.seen[k].ev.code != EV_CREDIT_OVERFLOW) continue;
      if (env.txn_sb.seen[k].ev.dir == 0 && longint'(env.txn_sb.seen[k].ev.ts) > overdraw_at) late++;
      else early++;
    end
    $display("%s: dir 1 carried %0d class-3 updates that are not NOPs; %0d EV_CREDIT_OVERFLOW before the overdraft, %0d after it (model %0d); UNVERIFIABLE %0d and %0d",
             name, carried, early, late, predicted(EV_CREDIT_OVERFLOW), env.txn_sb.dut_counters[0][TXC_UNVERIFIABLE],
             env.txn_sb.dut_counters[1][TXC_UNVERIFIABLE]);
    if (carried != updates.size()) fail($sformatf("dir 1 carried %0d class-3 updates, %0d were sent", carried, updates.size()));
    if (early != 0) fail($sformatf("%0d credit overflows reported on legal traffic around class-3 updates", early));
    if (late == 0) fail("the overdraft after a high class-3 update was not reported");
    expect_broken(0, BREAK_CREDIT, EV_CREDIT_OVERFLOW, 1);
    for (int d = 0; d < NumDir; d++) begin
      if (env.txn_sb.dut_counters[d][TXC_UNVERIFIABLE] != 0) fail($sformatf("dir %0d counted %0d checks unverifiable", d,
                                                                            env.txn_sb.dut_counters[d][TXC_UNVERIFIABLE]));
    end
  endtask

endclass

function automatic blm_test_base make_review_order_test(string name, virtual blm_tb_if vif);
  case (name)
    "review_n3_waited_copy": begin
      blm_test_review_n3 test = new(vif);
      return test;
    end
    "review_n4_outage_answers": begin
      blm_test_review_n4 test = new(vif);
      return test;
    end
    "review_n7_lost_answer": begin
      blm_test_review_n7 test = new(vif);
      return test;
    end
    "review_n11_tag_steps": begin
      blm_test_review_n11 test = new(vif);
      return test;
    end
    "review_n15_held_limit": begin
      blm_test_review_n15 test = new(vif);
      return test;
    end
    "review_n20_five_codes": begin
      blm_test_review_n20 test = new(vif);
      return test;
    end
    "review_n21_class3_update": begin
      blm_test_review_n21 test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
