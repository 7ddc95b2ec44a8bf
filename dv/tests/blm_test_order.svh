// Common-order checker tests

localparam logic [11:0] RegCreditPool = 12'h04C;

// Flit as the rebuilt stream showed it
class blm_order_flit;
  int seq;
  longint ts;
  longint first_at;
  longint last_at;
  int wait_max;
endclass

class blm_test_order_base extends blm_test_txn_base;

  // Flits shown on the stream of each direction
  blm_order_flit shown[NumDir][$];
  blm_order_flit building[NumDir];
  longint last_beat_at[NumDir];

  // Stops inside a flit
  bit stop_armed[NumDir];
  int stops_done[NumDir];

  // Directions told to send their credit updates again every update_every cycles
  bit updates_only[NumDir];
  longint update_every[NumDir];
  longint last_update_at[NumDir];

  // Pool that the far receiver of each direction grants with its first update, per class
  int unsigned pools[NumDir][3];
  bit pools_known;

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  // One-dword reads, their one-dword completions and writes of 1 to 15 dwords: about 14.8 headers a
  // flit, four for every 64-byte beat
  function void four_per_beat();
    cfg.density = 100;
    cfg.fill = 100;
    cfg.weight_read = 50;
    cfg.weight_write = 50;
    cfg.max_len = 15;
    cfg.long_percent = 0;
    cfg.credit_step = 64;
    cfg.initial_credit = '{8192, 512, 4096};
  endfunction

  // Tell the monitor the pools that the partners grant with their first updates. Nothing has been
  // received before the first call, so each partner's grant is still its pool.
  task write_credit_pools();
    bit slverr;
    bit refused = 0;
    if (!pools_known) begin
      foreach (pools[d, c]) pools[d][c] = engine(1-d).granted[c];
      pools_known = 1;
    end
    for (int c = 0; c < 3; c++) begin
      write_reg(RegCreditPool + 12'(4 * c), {16'(pools[1][c]), 16'(pools[0][c])}, slverr);
      refused |= slverr;
    end
    $display("[%0d] %s: CREDIT_POOL set to %0d, %0d and %0d credits for dir 0 and %0d, %0d and %0d for dir 1%s", env.now,
             name, pools[0][0], pools[0][1], pools[0][2], pools[1][0], pools[1][1], pools[1][2],
             pick(refused, " (pslverr)", ""));
    if (refused) fail("a CREDIT_POOL write completes with pslverr");
  endtask

  // End new traffic in both directions
  function void stop_new_traffic();
    for (int d = 0; d < NumDir; d++) engine(d).generate_new = 0;
  endfunction

  virtual task prepare();
  endtask

  virtual task body();
    env.txn_sb.required = 1;
    start_steps();
    prepare();
    write_credit_pools();
    env.traffic_on = 1;
    traffic();
    finish_traffic();
    stop_steps();
  endtask

  virtual function void on_cycle();
    for (int d = 0; d < NumDir; d++) begin
      watch_stream(d);
      run_stop(d);
      if (updates_only[d] && env.now - last_update_at[d] >= update_every[d]) begin
        for (int c = 0; c < 3; c++) engine(d).advertise_due[c] = 1;
        last_update_at[d] = env.now;
      end
    end
  endfunction

  // Note when each beat of a flit was shown, and the longest pause between two of its beats
  function void watch_stream(int d);
    stream_t beat = vif.lmon_host_stream[d];
    int pause;

    if (vif.released !== 1'b1 || beat.valid !== 1'b1 || beat.kind !== STREAM_FLIT) return;
    if (beat.idx == 0) begin
      building[d] = new();
      building[d].seq = beat.seq;
      building[d].ts = longint'(beat.ts);
      building[d].first_at = env.now;
    end else if (building[d] != null) begin
      pause = int'(env.now - last_beat_at[d]) - 1;
      if (pause > building[d].wait_max) building[d].wait_max = pause;
    end
    last_beat_at[d] = env.now;
    if (beat.idx == 3 && building[d] != null) begin
      building[d].last_at = env.now;
      shown[d].push_back(building[d]);
      building[d] = null;
    end
  endfunction

  // Stop a direction before beat stop_beat of a flit. The driver's rate credit is taken below zero,
  // so that it drives no valid beat for exactly stop_cycles cycles and then goes on with the flit.
  function void run_stop(int d);
    blm_pcs_driver driver = env.drivers[d];
    int step;

    if (!stop_armed[d] || driver.current == null || driver.beat != int'(cfg.stop_beat[d])) return;
    step = 5 * (int'(driver.rate) + 1);
    driver.credit = 16 - int'(cfg.stop_cycles[d]) * step;
    stop_armed[d] = 0;
    stops_done[d]++;
    if (cfg.verbose) begin
      $display("[%0d] %s: dir %0d stops before beat %0d of flit %0d for %0d cycles", env.now, name, d, cfg.stop_beat[d],
               driver.current.abs_seq % SeqMod, cfg.stop_cycles[d]);
    end
  endfunction

  // Stop a direction inside its next flit and wait until it sends again
  task stop_inside_flit(int d, int cycles);
    int stops_before = stops_done[d];
    cfg.stop_cycles[d] = cycles;
    stop_armed[d] = 1;
    while (stops_done[d] == stops_before) @(stepped);
    wait_cycles(cycles + 1);
  endtask

  // Figures of the shown flits whose arrival lies in a window
  function void stream_figures(int d, longint from, longint to, output int flits, output longint lag_max,
                               output int wait_max);
    flits = 0;
    lag_max = 0;
    wait_max = 0;
    foreach (shown[d][k]) begin
      if (shown[d][k].ts < from || shown[d][k].ts > to) continue;
      flits++;
      if (shown[d][k].last_at - shown[d][k].ts > lag_max) lag_max = shown[d][k].last_at - shown[d][k].ts;
      if (shown[d][k].wait_max > wait_max) wait_max = shown[d][k].wait_max;
    end
  endfunction

  // Worst reporting latency of checker events of a direction whose flit arrived in a window
  function longint worst_latency(int d, longint from, longint to, output int events, input int code = -1);
    longint worst = -1;
    events = 0;
    foreach (env.txn_sb.seen[k]) begin
      event_t ev = env.txn_sb.seen[k].ev;
      if (ev.dir != d || ev.code == EV_COMPLETION_TIMEOUT || ev.code == EV_FRAMING_ERROR) continue;
      if (code >= 0 && int'(ev.code) != code) continue;
      if (longint'(ev.ts) < from || longint'(ev.ts) > to) continue;
      events++;
      if (env.txn_sb.seen[k].at - longint'(ev.ts) > worst) worst = env.txn_sb.seen[k].at - longint'(ev.ts);
    end
    return worst;
  endfunction

  // Sum of the headers that overrun events of a direction report unchecked
  function longint overrun_headers(int d, output int events, output int saturated);
    longint total = 0;
    events = 0;
    saturated = 0;
    foreach (env.txn_sb.seen[k]) begin
      if (env.txn_sb.seen[k].ev.code != EV_CHECK_OVERRUN || env.txn_sb.seen[k].ev.dir != d) continue;
      events++;
      total += env.txn_sb.seen[k].ev.count;
      if (env.txn_sb.seen[k].ev.count == 255) saturated++;
      if (env.txn_sb.seen[k].ev.count == 0) fail($sformatf("EV_CHECK_OVERRUN dir %0d seq %0d counts no header", d,
                                                          env.txn_sb.seen[k].ev.seq));
    end
    return total;
  endfunction

  // Every unchecked header stands in exactly one overrun event, whose count saturates at 255
  function void expect_overruns_counted(int d);
    int events;
    int saturated;
    longint reported = overrun_headers(d, events, saturated);
    longint counted = env.txn_sb.dut_counters[d][TXC_UNCHECKED];
    $display("%s: dir %0d: %0d EV_CHECK_OVERRUN carry %0d unchecked headers, %0d of them saturated, UNCHECKED reads %0d",
             name, d, events, reported, saturated, counted);
    if (saturated == 0 ? reported != counted : reported > counted) begin
      fail($sformatf("dir %0d: overrun events carry %0d headers, UNCHECKED reads %0d", d, reported, counted));
    end
    if (env.event_lost != env.event_lost_at_log) fail("the merger lost events, so overruns cannot be counted from them");
  endfunction

  function void expect_no_overrun(int d);
    if (presented(EV_CHECK_OVERRUN, d) != 0 || env.txn_sb.dut_counters[d][TXC_UNCHECKED] != 0) begin
      fail($sformatf("dir %0d overran: %0d EV_CHECK_OVERRUN, UNCHECKED reads %0d", d, presented(EV_CHECK_OVERRUN, d),
                     env.txn_sb.dut_counters[d][TXC_UNCHECKED]));
    end
  endfunction

  function void expect_stream_intact();
    for (int d = 0; d < NumDir; d++) begin
      expect_no_gaps(d);
      expect_complete(d);
    end
  endfunction

endclass

// Both directions at full rate with four headers a beat
class blm_test_order_full_rate extends blm_test_order_base;

  localparam int Flits = 20_000;
  localparam real HeadersPerFlit = 14.0;

  function new(virtual blm_tb_if vif);
    super.new("order_full_rate", vif);
  endfunction

  virtual function void configure();
    super.configure();
    four_per_beat();
    cfg.new_flits = Flits;
    max_cycles = 400_000;
  endfunction

  virtual task prepare();
    for (int d = 0; d < NumDir; d++) engine(d).read_len = 1;
  endtask

  // Give the latency figure something to measure: one completion with a wrong requester in each
  // direction every 1,000 flits
  virtual task traffic();
    for (int round = 1; round < Flits / 1000; round++) begin
      wait_sent(0, 1000 * round);
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_REQUESTER);
      if (round % 5 == 0) $display("[%0d] %s: %0d flits sent in dir 0, %0d in dir 1", env.now, name,
                                   env.partners[0].new_payload_count, env.partners[1].new_payload_count);
    end
  endtask

  virtual task check();
    int flits;
    longint lag;
    int wait_max;
    int events;
    longint latency;
    longint headers;
    real per_flit;
    super.check();
    expect_stream_intact();
    for (int d = 0; d < NumDir; d++) begin
      headers = 0;
      for (int t = TXN_WRITE; t <= TXN_CREDIT; t++) headers += engine(d).sent_count[t];
      per_flit = real'(headers) / real'(env.partners[d].new_payload_count);
      stream_figures(d, 0, env.now, flits, lag, wait_max);
      latency = worst_latency(d, 0, env.now, events);
      $display("%s: dir %0d carried %.2f headers a flit (%.2f a beat), %0d flits shown, worst stream lag %0d cycles",
               name, d, per_flit, per_flit / 3.6875, flits, lag);
      $display("%s: dir %0d: longest wait of a beat for the other direction %0d cycles (limit %0d)", name, d, wait_max,
               cfg.order_wait_limit);
      $display("%s: dir %0d: %0d violation events, worst reporting latency %0d cycles (limit %0d)", name, d, events,
               latency, cfg.latency_limit);
      if (per_flit < HeadersPerFlit) fail($sformatf("dir %0d carried only %.2f headers a flit", d, per_flit));
      if (wait_max > int'(cfg.order_wait_limit)) fail($sformatf("dir %0d: a beat waited %0d cycles", d, wait_max));
      if (events == 0) fail($sformatf("dir %0d reported no violation", d));
      if (latency > longint'(cfg.latency_limit)) fail($sformatf("dir %0d reported a violation %0d cycles late", d, latency));
      expect_no_overrun(d);
      if (env.txn_sb.dut_counters[d][TXC_UNVERIFIABLE] != 0) begin
        fail($sformatf("dir %0d counted %0d checks unverifiable on a clean link", d, env.txn_sb.dut_counters[d][TXC_UNVERIFIABLE]));
      end
    end
    expect_broken(0, BREAK_REQUESTER, EV_LENGTH_ERROR, 2 * (Flits / 1000 - 1));
  endtask

endclass

// Both directions hold 32 flits behind a selective NAK, and their replays come 10 cycles apart
class blm_test_order_both_hold extends blm_test_order_base;

  localparam int Rounds = 3;
  localparam int ReplayApart = 10;
  int apart_seen[$];

  function new(virtual blm_tb_if vif);
    super.new("order_both_hold", vif);
  endfunction

  // Make the round trip longer than 32 flits, so that both transmitters must stop after E+32
  virtual function void configure();
    super.configure();
    four_per_beat();
    cfg.new_flits = 1600;
    cfg.far_delay[0] = 200;
    cfg.far_delay[1] = 200;
    cfg.initial_credit = '{16384, 512, 8192};
    max_cycles = 200_000;
    certain = 0;
  endfunction

  virtual task prepare();
    for (int d = 0; d < NumDir; d++) engine(d).read_len = 1;
    env.txn_sb.model.overrun_allowed = 1;
  endtask

  // Lose one flit of each direction before the far ends, stop both transmitters after E+32 until
  // their NAKs are in, then send the replay of dir 0 and, 10 cycles later, that of dir 1
  task both_hold(int round);
    int lost[NumDir];
    longint waited = 0;
    longint replay_end[NumDir];
    blm_flit_rec replay[NumDir] = '{null, null};

    for (int d = 0; d < NumDir; d++) begin
      lost[d] = env.partners[d].tx_next_abs + 2;
      env.channels[d].force_error(SEG_TX_RETIMER, ERR_TWO, lost[d]);
      hold_max[d] = 0;
    end
    $display("[%0d] %s: round %0d, flits %0d and %0d lost before the far ends", env.now, name, round,
             lost[0] % SeqMod, lost[1] % SeqMod);
    while (env.partners[0].tx_next_abs < lost[0] + 33 || env.partners[1].tx_next_abs < lost[1] + 33
           || !env.drivers[0].paused || !env.drivers[1].paused) begin
      for (int d = 0; d < NumDir; d++) begin
        if (env.partners[d].tx_next_abs >= lost[d] + 33) env.drivers[d].paused = 1;
      end
      @(stepped);
    end
    while (env.partners[0].replay_queue.size() == 0 || env.partners[1].replay_queue.size() == 0) begin
      @(stepped);
      if (++waited > 20_000) begin
        fail("no NAK reached both transmitters within 20,000 cycles");
        break;
      end
    end
    $display("[%0d] %s: far receivers hold %0d and %0d flits", env.now, name, env.partners[1].held.num(),
             env.partners[0].held.num());

    // Release dir 0, then dir 1, and note when each replay arrived
    replay_end = '{-1, -1};
    env.drivers[0].paused = 0;
    for (waited = 0; (replay_end[0] < 0 || replay_end[1] < 0) && waited < 2000; waited++) begin
      if (waited == ReplayApart) env.drivers[1].paused = 0;
      @(stepped);
      for (int d = 0; d < NumDir; d++) begin
        blm_flit_rec rec = env.drivers[d].current;
        if (rec != null && rec.abs_seq == lost[d] && rec.hdr.replay) replay[d] = rec;
        if (replay_end[d] < 0 && replay[d] != null && replay[d].arrived) replay_end[d] = replay[d].arrival_ts;
      end
    end
    apart_seen.push_back(int'(replay_end[1] - replay_end[0]));
    $display("[%0d] %s: replays arrived at %0d and %0d, %0d cycles apart", env.now, name, replay_end[0], replay_end[1],
             replay_end[1] - replay_end[0]);

    // Let the replays reach the far receivers, then check that both held 32 flits
    wait_cycles(cfg.far_delay[0] + cfg.far_delay[1]);
    for (int d = 0; d < NumDir; d++) begin
      if (hold_max[d] != 32) fail($sformatf("round %0d: the far receiver of dir %0d held %0d flits, the case needs 32", round,
                                            d, hold_max[d]));
    end
  endtask

  virtual task traffic();
    for (int round = 1; round <= Rounds; round++) begin
      wait_sent(0, 400 * round);
      both_hold(round);
    end
  endtask

  virtual task check();
    super.check();
    expect_stream_intact();
    for (int d = 0; d < NumDir; d++) expect_overruns_counted(d);
    foreach (apart_seen[k]) begin
      if (apart_seen[k] < ReplayApart - 3 || apart_seen[k] > ReplayApart + 3) begin
        fail($sformatf("replays of round %0d arrived %0d cycles apart, the case needs about %0d", k + 1, apart_seen[k],
                       ReplayApart));
      end
    end
    if (apart_seen.size() != Rounds) fail($sformatf("%0d of %0d rounds made", apart_seen.size(), Rounds));
  endtask

endclass

// Overrun rate at one flit in 1,000 NAKed, both directions at full rate
class blm_test_order_overrun_rate extends blm_test_order_base;

  localparam int Flits = 20_000;

  function new(virtual blm_tb_if vif);
    super.new("order_overrun_rate", vif);
  endfunction

  virtual function void configure();
    super.configure();
    four_per_beat();
    cfg.new_flits = Flits;

    // Draw only errors that the FEC cannot correct, so that every errored flit is NAKed
    cfg.kind_enable = '{0, 0, 1, 1, 0, 0};
    for (int d = 0; d < NumDir; d++) cfg.error_ppm[d][SEG_TX_RETIMER] = 1000;
    max_cycles = 400_000;
    certain = 0;
  endfunction

  virtual task prepare();
    for (int d = 0; d < NumDir; d++) engine(d).read_len = 1;
    env.txn_sb.model.overrun_allowed = 1;
  endtask

  virtual task traffic();
    for (int step = 1; step <= 4; step++) begin
      wait_sent(0, Flits / 5 * step);
      $display("[%0d] %s: %0d flits sent in dir 0, far ends sent %0d and %0d selective NAKs", env.now, name,
               env.partners[0].new_payload_count, env.partners[1].naks_sent[NAK_SELECTIVE],
               env.partners[0].naks_sent[NAK_SELECTIVE]);
    end
  endtask

  virtual task check();
    int events;
    int saturated;
    longint unchecked;
    longint headers;
    super.check();
    expect_stream_intact();
    for (int d = 0; d < NumDir; d++) begin
      void'(overrun_headers(d, events, saturated));
      unchecked = env.txn_sb.dut_counters[d][TXC_UNCHECKED];
      headers = env.txn_sb.dut_counters[d][TXC_HEADERS];
      $display("%s: dir %0d: %0d NAKs from its far end over %0d flits, %0d EV_CHECK_OVERRUN (%.3f per 1,000 flits), %0d of %0d headers unchecked (%.4f%%)",
               name, d, env.partners[1-d].naks_sent[NAK_SELECTIVE] + env.partners[1-d].naks_sent[NAK_GOBACK],
               env.sb.delivered[d], events, 1000.0 * events / env.sb.delivered[d], unchecked, headers,
               headers > 0 ? 100.0 * unchecked / headers : 0.0);
      if (env.partners[1-d].naks_sent[NAK_SELECTIVE] == 0) fail($sformatf("the far end of dir %0d sent no selective NAK", d));
      expect_overruns_counted(d);
    end
  endtask

endclass

// Reporting latency at every width and rate of dir 0 while dir 1 runs at x1 and 8 Gb/s, or stops
// inside a flit
class blm_test_order_latency_modes extends blm_test_order_base;

  localparam int PhaseCycles = 2500;
  localparam int StopCycles = 1200;

  typedef struct {
    string mode;
    string other;
    longint from;
    longint to;
  } phase_t;
  phase_t phases[$];

  function new(virtual blm_tb_if vif);
    super.new("order_latency_modes", vif);
  endfunction

  // The posted pool is small, so dir 0 waits for its posted credits at every rate and overdraws them
  // on request. The replay timer is kept longer than a stop, because a stopped dir 1 carries no ACK.
  virtual function void configure();
    super.configure();
    cfg.set_mode(1, WIDTH_X1, 0, RATE_8G);
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 20;
    cfg.weight_write = 80;
    cfg.initial_credit = '{40, 512, 4096};
    cfg.credit_step = 16;
    cfg.replay_timer = 20_000;
    max_cycles = 400_000;
  endfunction

  // Overdraw posted credits in dir 0 every 150 cycles for a while
  task violations(int cycles);
    for (int k = 0; k < cycles / 150; k++) begin
      engine(0).overdraw(CLASS_POSTED, 8);
      wait_cycles(150);
    end
  endtask

  function void phase(string mode, string other, longint from);
    phase_t entry;
    entry.mode = mode;
    entry.other = other;
    entry.from = from;
    entry.to = env.now;
    phases.push_back(entry);
  endfunction

  virtual task traffic();
    width_e widths[3] = '{WIDTH_X1, WIDTH_X2, WIDTH_X4};
    rate_e rates[3] = '{RATE_8G, RATE_16G, RATE_24G};
    longint from;
    int retrains;
    string mode;

    wait_sent(0, 100);
    foreach (widths[w]) begin
      foreach (rates[r]) begin
        mode = $sformatf("x%0d %0dG", 1 << widths[w], 8 * (rates[r] + 1));
        retrains = env.drivers[0].retrains;
        env.drivers[0].schedule_retrain(widths[w], 0, rates[r]);
        while (env.drivers[0].retrains == retrains) @(stepped);
        wait_cycles(500);
        $display("[%0d] %s: dir 0 at %s", env.now, name, mode);

        from = env.now;
        violations(PhaseCycles);
        phase(mode, "x1 8G", from);

        from = env.now;
        for (int k = 0; k < 2; k++) begin
          fork
            stop_inside_flit(1, StopCycles);
            violations(StopCycles);
          join
          wait_cycles(300);
        end
        phase(mode, "stopped", from);
      end
    end
    stop_new_traffic();
  endtask

  virtual task check();
    int events;
    longint latency;
    int late = 0;
    super.check();
    expect_stream_intact();
    $display("%s: mode of dir 0   dir 1      violations  worst latency", name);
    foreach (phases[k]) begin
      latency = worst_latency(0, phases[k].from, phases[k].to, events);
      $display("%s: %-13s %-9s %10d %14d", name, phases[k].mode, phases[k].other, events, latency);
      if (events == 0) fail($sformatf("dir 0 at %s with dir 1 %s reported no violation", phases[k].mode, phases[k].other));
      if (latency > longint'(cfg.latency_limit)) late++;
    end
    if (late > 0) fail($sformatf("%0d of %0d modes reported a violation beyond %0d cycles", late, phases.size(),
                                 cfg.latency_limit));
    if (stops_done[1] != phases.size()) fail($sformatf("dir 1 stopped %0d times", stops_done[1]));
    expect_broken(0, BREAK_CREDIT, EV_CREDIT_OVERFLOW, phases.size());
    for (int d = 0; d < NumDir; d++) expect_no_overrun(d);
  endtask

endclass

// A direction idle, or unaligned with ordered sets only, for more than 2^16 cycles while the other
// sends, then violations in both directions
class blm_test_order_quiet extends blm_test_order_base;

  localparam longint QuietCycles = 70_000;
  localparam int TickCycles = 256;
  bit unaligned;
  longint quiet_from;
  longint quiet_to;
  longint last_before;
  longint first_after;
  longint lag_before[NumDir];

  function new(string name, virtual blm_tb_if vif, bit unaligned);
    super.new(name, vif);
    this.unaligned = unaligned;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 40;
    cfg.weight_write = 40;
    cfg.initial_credit[CLASS_NONPOSTED] = 256;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 200;

    // Dir 0 gets no ACK while dir 1 sends ordered sets only, so no replay timer may run out
    if (unaligned) cfg.replay_timer = 1_000_000;
    max_cycles = 300_000;
    certain = !unaligned;
  endfunction

  // Wait until neither partner owes anything
  task settle();
    longint waited = 0;
    while (engine(0).work_pending() || engine(1).work_pending() || env.partners[0].unacked() > 0
           || env.partners[1].unacked() > 0) begin
      @(stepped);
      if (++waited > 20_000) begin
        fail("the partners did not settle within 20,000 cycles");
        break;
      end
    end
  endtask

  // Break one rule in each direction three times, 400 cycles apart
  task break_both();
    for (int k = 0; k < 3; k++) begin
      for (int d = 0; d < NumDir; d++) engine(d).break_rule(BREAK_REQUESTER);
      wait_cycles(400);
    end
  endtask

  virtual task traffic();
    set_cpl_tick(TickCycles);
    wait_sent(0, 300);
    break_both();

    // Let dir 1 fall quiet, and dir 0 carry nothing but credit updates
    for (int d = 0; d < NumDir; d++) engine(d).generate_new = 0;
    settle();
    lag_figures(lag_before);
    last_before = shown[1].size() > 0 ? shown[1][$].ts : 0;
    update_every[0] = unaligned ? 280 : 1;
    updates_only[0] = 1;
    quiet_from = env.now;
    $display("[%0d] %s: dir 1 %s for %0d cycles, dir 0 sends credit updates %s", env.now, name,
             pick(unaligned, "sends ordered sets only", "sends idle flits"), QuietCycles,
             pick(unaligned, "every 280 cycles", "in every flit"));
    if (unaligned) quiet_unaligned();
    else wait_cycles(QuietCycles);

    // Resume both directions
    updates_only[0] = 0;
    if (unaligned) begin
      env.drivers[1].os_while_paused = 0;
      env.drivers[1].paused = 0;
    end
    quiet_to = env.now;
    for (int d = 0; d < NumDir; d++) engine(d).generate_new = 1;
    $display("[%0d] %s: both directions send again", env.now, name);

    // Wait out the doubt of the realign gap, eight ticks
    wait_cycles(9 * TickCycles);
    break_both();
    wait_cycles(2000);
    stop_new_traffic();
  endtask

  // Cut a flit of dir 1 with a retrain, so that it loses alignment, and keep it in ordered sets
  task quiet_unaligned();
    int aborted = env.drivers[1].aborted;
    env.drivers[1].schedule_retrain(cfg.width[1], cfg.reverse[1], cfg.rate[1], 16, 16, 3);
    while (env.drivers[1].aborted == aborted) @(stepped);
    env.drivers[1].os_while_paused = 1 << 30;
    env.drivers[1].paused = 1;
    wait_cycles(QuietCycles);
  endtask

  function void lag_figures(output longint lag[NumDir]);
    int flits;
    int wait_max;
    for (int d = 0; d < NumDir; d++) stream_figures(d, 0, env.now, flits, lag[d], wait_max);
  endfunction

  virtual task check();
    int flits;
    longint lag;
    int wait_max;
    int events;
    longint latency;
    longint quiet_seen;
    super.check();

    foreach (shown[1][k]) begin
      if (shown[1][k].ts > quiet_from) begin
        first_after = shown[1][k].ts;
        break;
      end
    end
    quiet_seen = first_after - last_before;
    $display("%s: dir 1 showed no flit for %0d cycles (from %0d to %0d)", name, quiet_seen, last_before, first_after);
    if (first_after == 0 || quiet_seen <= 65_536) fail($sformatf("dir 1 was quiet for only %0d cycles", quiet_seen));

    for (int d = 0; d < NumDir; d++) begin
      stream_figures(d, quiet_to, env.now, flits, lag, wait_max);
      latency = worst_latency(d, quiet_to, env.now, events, EV_LENGTH_ERROR);
      $display("%s: dir %0d after the quiet period: %0d flits shown, worst stream lag %0d cycles (%0d before it)", name,
               d, flits, lag, lag_before[d]);
      $display("%s: dir %0d after the quiet period: %0d EV_LENGTH_ERROR, worst reporting latency %0d cycles", name, d,
               events, latency);
      if (flits < 100) fail($sformatf("dir %0d showed only %0d flits after the quiet period", d, flits));
      if (lag > 1000) fail($sformatf("dir %0d stalled: a flit was shown %0d cycles after it arrived", d, lag));
      if (events == 0) fail($sformatf("dir %0d reported no violation after the quiet period", d));
      if (latency > longint'(cfg.latency_limit)) fail($sformatf("dir %0d reported a violation %0d cycles late", d, latency));
      expect_no_overrun(d);
      expect_complete(d);
    end
    expect_broken(0, BREAK_REQUESTER, EV_LENGTH_ERROR, 6);
    expect_broken(1, BREAK_REQUESTER, EV_LENGTH_ERROR, 6);
  endtask

endclass

// Flits of dir 0 lost on the monitor tap only. Each carries a read and a credit update, and the dir 1
// flit that acknowledges it first carries the read's completion and a write on the new credits.
class blm_test_order_monitor_loss extends blm_test_order_base;

  localparam int Rounds = 6;
  localparam int CreditStep = 8;

  // Case in progress
  int lost = -1;
  int lost_tag;
  int unsigned limit_before;
  blm_flit_rec last_built;
  int made;

  function new(virtual blm_tb_if vif);
    super.new("order_monitor_loss", vif);
  endfunction

  // Dir 1 is starved of posted credits, so that it writes as soon as an update comes. Flits are
  // filled whenever credits allow, so that a write follows the completion in the acknowledging flit.
  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.fill = 100;
    cfg.weight_read = 0;
    cfg.weight_write = 100;
    cfg.max_len = 4;
    cfg.long_percent = 0;
    cfg.initial_credit = '{80, 96, 2048};
    cfg.credit_step = CreditStep;
    max_cycles = 200_000;
    certain = 0;
  endfunction

  // Headers of a payload from its start offset
  function void headers_of(input int unsigned dwords[PayloadDwords], input logic [5:0] start,
                           ref int unsigned headers[$]);
    int pos = start;
    headers.delete();
    if (start == StartNone) return;
    while (pos < PayloadDwords) begin
      int unsigned dword = dwords[pos++];
      if (dword == NopDwordInt) continue;
      headers.push_back(dword);
      if (dword[31:30] == TXN_WRITE || dword[31:30] == TXN_COMPLETION) pos += dword[29:24] + 1;
    end
  endfunction

  virtual function void on_cycle();
    blm_flit_rec rec;
    super.on_cycle();
    if (lost < 0) return;

    // Keep the grants of the flits before the lost one for its own update
    if (env.partners[0].tx_next_abs < lost) engine(0).advertise_due[CLASS_POSTED] = 0;
    if (env.partners[0].tx_next_abs == lost) begin
      engine(0).advertise_due[CLASS_POSTED] = 1;
      cfg.credit_step = CreditStep;
    end

    // Keep the limit dir 1 had before it accepted the lost flit
    if (env.partners[1].rx_expected_abs <= lost) limit_before = engine(1).limit[CLASS_POSTED];

    rec = env.drivers[1].current;
    if (rec == null || rec == last_built) return;
    last_built = rec;
    if (env.partners[1].rx_expected_abs > lost) acknowledging_flit(rec);
  endfunction

  // Check what the first flit of dir 1 that acknowledges the lost flit carries
  function void acknowledging_flit(blm_flit_rec rec);
    int unsigned headers[$];
    int unsigned update_limit = 0;
    bit update_in_lost = 0;
    bit completion = 0;
    bit write = 0;
    bit beyond;
    int seq = lost;

    headers_of(env.partners[0].sent_dwords[lost], env.partners[0].sent_start[lost], headers);
    foreach (headers[k]) begin
      if (headers[k][31:30] == TXN_READ) lost_tag = headers[k][23:16];
      if (headers[k][31:30] == TXN_CREDIT && headers[k][29:28] == CLASS_POSTED) begin
        update_in_lost = 1;
        update_limit = headers[k][15:0];
      end
    end
    if (rec.payload && !rec.hdr.replay) begin
      headers_of(env.partners[1].sent_dwords[rec.abs_seq], env.partners[1].sent_start[rec.abs_seq], headers);
      foreach (headers[k]) begin
        if (headers[k][31:30] == TXN_COMPLETION && headers[k][23:16] == lost_tag) completion = 1;
        if (headers[k][31:30] == TXN_WRITE) write = 1;
      end
    end
    beyond = int'(shortint'(16'(engine(1).consumed[CLASS_POSTED]) - 16'(limit_before))) > 0;
    lost = -1;
    $display("[%0d] %s: flit %0d of dir 0 (read tag %0d, posted limit %0d%s) is acknowledged first by flit %0d of dir 1: %s, %s, posted count %0d against %0d before the update",
             env.now, name, seq % SeqMod, lost_tag, update_limit, pick(update_in_lost, "", " missing"), rec.abs_seq % SeqMod,
             pick(completion, "with the completion", "no completion"), pick(write, "with a write", "no write"),
             16'(engine(1).consumed[CLASS_POSTED]), limit_before);
    if (update_in_lost && completion && write && beyond) made++;
  endfunction

  // Give dir 0 a large posted pool, so that it never waits for credits and its partner sends an
  // update only when credit_step asks for one. The pool and the first grant are raised together.
  virtual task prepare();
    engine(1).pool[CLASS_POSTED] += 8000;
    engine(1).granted[CLASS_POSTED] = engine(1).pool[CLASS_POSTED];
  endtask

  // Let grants of dir 1's writes wait at partner 0 from before the flit is chosen, so that the
  // update in the lost flit raises the limit
  virtual task traffic();
    int target;
    set_cpl_tick(256);
    wait_sent(0, 200);
    for (int round = 1; round <= Rounds; round++) begin
      cfg.credit_step = 1 << 20;
      engine(0).advertise_due[CLASS_POSTED] = 0;
      while (engine(0).granted[CLASS_POSTED] == engine(0).advertised[CLASS_POSTED]) @(stepped);
      target = env.partners[0].tx_next_abs + 2;
      env.partners[0].plan_flit(target).reads = 1;
      env.channels[0].force_error(SEG_TAP, ERR_TWO, target);
      last_built = env.drivers[1].current;
      lost = target;
      $display("[%0d] %s: round %0d, flit %0d of dir 0 will be lost on the monitor tap only", env.now, name, round,
               target % SeqMod);
      while (lost >= 0) @(stepped);

      // Let the doubt of the gap pass before the next round
      wait_cycles(12 * 256);
    end
    stop_new_traffic();
  endtask

  virtual task check();
    longint unverifiable[NumDir];
    super.check();
    for (int d = 0; d < NumDir; d++) unverifiable[d] = env.txn_sb.dut_counters[d][TXC_UNVERIFIABLE];
    $display("%s: %0d of %0d rounds made the case; dir 0 shows %0d lost gap positions", name, made, Rounds,
             env.sb.gap_seqs[0][GAP_LOST]);
    $display("%s: EV_UNEXPECTED_COMPLETION %0d and %0d, EV_CREDIT_OVERFLOW %0d and %0d, UNVERIFIABLE %0d and %0d", name,
             presented(EV_UNEXPECTED_COMPLETION, 0), presented(EV_UNEXPECTED_COMPLETION, 1),
             presented(EV_CREDIT_OVERFLOW, 0), presented(EV_CREDIT_OVERFLOW, 1), unverifiable[0], unverifiable[1]);
    if (made < Rounds) fail($sformatf("only %0d of %0d rounds made the case", made, Rounds));
    if (env.sb.gap_seqs[0][GAP_LOST] != Rounds) fail($sformatf("dir 0 shows %0d lost gap positions, expected %0d",
                                                                env.sb.gap_seqs[0][GAP_LOST], Rounds));
    for (int d = 0; d < NumDir; d++) begin
      if (presented(EV_UNEXPECTED_COMPLETION, d) + presented(EV_CREDIT_OVERFLOW, d) != 0) begin
        fail($sformatf("dir %0d reported a violation on a legal link", d));
      end
      expect_no_overrun(d);
    end
    if (unverifiable[1] < 2 * Rounds) fail($sformatf("dir 1 counted %0d checks unverifiable, at least %0d expected",
                                                     unverifiable[1], 2 * Rounds));
    expect_clean();
  endtask

endclass

// Flush or reset in mid-traffic with posted counts past 2^15, then a real overflow
class blm_test_order_edge extends blm_test_order_base;

  localparam int unsigned EdgeCredits = 40_000;
  localparam int unsigned ReturnHold = 600;
  bit use_reset;
  longint cut_at;
  longint overdraw_at;
  int unsigned count_at_cut[NumDir];
  int unsigned limit_at_cut[NumDir];

  function new(string name, virtual blm_tb_if vif, bit use_reset);
    super.new(name, vif);
    this.use_reset = use_reset;
  endfunction

  // Long writes at full rate, with a pool that just covers the round trip
  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.weight_read = 10;
    cfg.weight_write = 90;
    cfg.max_len = 64;
    cfg.long_percent = 0;
    cfg.initial_credit = '{1024, 128, 2048};
    cfg.credit_step = 32;
    for (int d = 0; d < NumDir; d++) begin
      cfg.far_delay[d] = 72;
      cfg.os_interval[d] = 40;
    end
    max_cycles = 200_000;
    certain = 0;
  endfunction

  task flush_now();
    bit slverr;
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr !== 1'b0) fail("the flush write completes with pslverr");
  endtask

  // Clear the counters with the link paused. The flush may drop the counts of the flits in its
  // pipeline, which the model does not follow.
  task clear_after_flush();
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    $display("[%0d] %s: counters cleared after the flush", env.now, name);
  endtask

  task reset_now();
    @(posedge vif.clk);
    #0.4;
    vif.rst_n = 0;
    repeat (4) @(negedge vif.clk);
    vif.rst_n = 1;
    while (vif.released !== 1'b1) @(stepped);
    wait_cycles(2);
    write_credit_pools();
  endtask

  virtual task traffic();
    string what = use_reset ? "reset" : "flush";

    while (engine(0).consumed[CLASS_POSTED] < EdgeCredits || engine(1).consumed[CLASS_POSTED] < EdgeCredits) begin
      wait_cycles(100);
    end
    for (int d = 0; d < NumDir; d++) begin
      count_at_cut[d] = engine(d).consumed[CLASS_POSTED];
      limit_at_cut[d] = engine(d).limit[CLASS_POSTED];
    end
    $display("[%0d] %s: %s with posted counts %0d and %0d against limits %0d and %0d", env.now, name, what,
             count_at_cut[0], count_at_cut[1], limit_at_cut[0], limit_at_cut[1]);
    if (use_reset) reset_now();
    else flush_now();
    cut_at = env.now;

    // Legal traffic across the edge, then a real overdraft in dir 0 of three pools
    wait_cycles(6000);
    if (!use_reset) clear_after_flush();
    overdraw_at = env.now;

    // Delay dir 0 on its way to the far receiver, so no posted credit comes back while dir 0
    // overdraws. After a cut the count is a lower bound up to one pool below the true count, and a
    // far end that keeps returning credits keeps the true count within the round trip of the
    // limit, so only an overdraft against a held limit can go beyond that bound.
    cfg.far_delay[0] += ReturnHold;
    engine(0).overdraw(CLASS_POSTED, 3 * pools[0][CLASS_POSTED]);
    $display("[%0d] %s: dir 0 overdraws %0d posted credits while its far receiver returns none", env.now, name,
             3 * pools[0][CLASS_POSTED]);
    while (engine(0).overdraw_left[CLASS_POSTED] > 0 && env.now - overdraw_at < ReturnHold) wait_cycles(10);
    cfg.far_delay[0] -= ReturnHold;
    $display("[%0d] %s: dir 0 has %0d posted credits left to overdraw, its flits reach the far end again", env.now, name,
             engine(0).overdraw_left[CLASS_POSTED]);
    wait_cycles(4000);
    stop_new_traffic();
  endtask

  // Count credit overflow events of a direction shown in a window
  function int overflows(int d, longint from, longint to);
    int found = 0;
    foreach (env.txn_sb.seen[k]) begin
      if (env.txn_sb.seen[k].ev.code == EV_CREDIT_OVERFLOW && env.txn_sb.seen[k].ev.dir == d
          && env.txn_sb.seen[k].at >= from && env.txn_sb.seen[k].at < to) begin
        found++;
      end
    end
    return found;
  endfunction

  virtual task check();
    int early;
    int after;
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      if (count_at_cut[d] < 32_768 || 16'(limit_at_cut[d]) < 16'd32_768) begin
        fail($sformatf("dir %0d reached only count %0d and limit %0d, the case needs both past 2^15", d, count_at_cut[d],
                       limit_at_cut[d]));
      end
      early = overflows(d, 0, overdraw_at);
      after = overflows(d, overdraw_at, env.now + 1);
      $display("%s: dir %0d: %0d EV_CREDIT_OVERFLOW before the overdraft, %0d after it; CREDIT_OVERFLOWS reads %0d", name,
               d, early, after, env.txn_sb.dut_counters[d][TXC_CREDIT]);
      if (early != 0) fail($sformatf("dir %0d reported %0d false credit overflows", d, early));
    end
    if (overflows(0, overdraw_at, env.now + 1) == 0) fail("the overdraft of dir 0 after the cut was not reported");
    if (overflows(1, overdraw_at, env.now + 1) != 0) fail("dir 1 reported a credit overflow it never made");
    expect_broken(0, BREAK_CREDIT, EV_CREDIT_OVERFLOW, 1);
  endtask

endclass

// Reporting latency of held flits and of flits of either direction that wait behind the drain
class blm_test_order_drain_latency extends blm_test_order_base;

  localparam int Behind = 8;
  int lost;
  longint replay_ts;
  longint drain_end;

  function new(virtual blm_tb_if vif);
    super.new("order_drain_latency", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 700;
    cfg.far_delay[0] = 200;
    cfg.far_delay[1] = 200;
    cfg.initial_credit = '{768, 160, 8192};
    cfg.long_percent = 0;
    cfg.weight_read = 40;
    cfg.weight_write = 40;
    max_cycles = 150_000;
    certain = 0;
  endfunction

  // Both partners owe completions of 12 dwords. Every held flit of dir 0 and the flits of dir 0
  // behind the drain carry a short completion. Dir 1 keeps its answers back until the replay, because
  // its far receiver accepts no read while it holds, and then sends them with a short completion
  // in each of its next 40 flits.
  virtual task traffic();
    longint waited = 0;
    blm_flit_rec replay;
    for (int d = 0; d < NumDir; d++) engine(d).read_len = 12;
    wait_sent(0, 150);
    for (int d = 0; d < NumDir; d++) engine(d).hold_answers = 1;
    while ((engine(0).owed_tag.size() < 150 || engine(1).owed_tag.size() < 150) && waited++ < 20_000) @(stepped);
    engine(0).hold_answers = 0;
    lost = env.partners[0].tx_next_abs + 4;
    for (int k = 1; k <= 32 + Behind; k++) env.partners[0].plan_flit(lost + k).short_completion = 1;
    fork
      hold32(0, lost);
      begin
        while (env.partners[0].replay_queue.size() == 0) @(stepped);
        for (int k = 0; k < 40; k++) env.partners[1].plan_flit(env.partners[1].tx_next_abs + k).short_completion = 1;
        engine(1).hold_answers = 0;
      end
    join
    replay = env.drivers[0].current;
    while (!replay.arrived) @(stepped);
    replay_ts = replay.arrival_ts;
    $display("[%0d] %s: replay of %0d arrived, 32 held flits follow", env.now, name, lost % SeqMod);
    for (int d = 0; d < NumDir; d++) engine(d).read_len = 0;
  endtask

  // Worst latency of the length errors of one flit, from its own arrival
  function longint flit_latency(int d, int seq, longint from, longint to, output longint ts);
    longint worst = -1;
    ts = -1;
    foreach (env.txn_sb.seen[k]) begin
      event_t ev = env.txn_sb.seen[k].ev;
      if (ev.code != EV_LENGTH_ERROR || ev.dir != d || ev.seq != seq) continue;
      if (longint'(ev.ts) < from || longint'(ev.ts) > to) continue;
      ts = longint'(ev.ts);
      if (env.txn_sb.seen[k].at - ts > worst) worst = env.txn_sb.seen[k].at - ts;
    end
    return worst;
  endfunction

  virtual task check();
    longint latency;
    longint ts;
    longint worst[3] = '{0, 0, 0};
    int late[3] = '{0, 0, 0};
    int measured[3] = '{0, 0, 0};
    string kinds[3] = '{"held in dir 0", "behind the drain in dir 0", "behind the drain in dir 1"};
    super.check();
    if (hold_max[0] != 32) fail($sformatf("the far receiver held %0d flits, the case needs 32", hold_max[0]));

    // Held flits and the flits of dir 0 behind them
    for (int k = 1; k <= 32 + Behind; k++) begin
      int kind = k <= 32 ? 0 : 1;
      latency = flit_latency(0, (lost + k) % SeqMod, replay_ts - 2000, replay_ts + 2000, ts);
      if (latency < 0) begin
        fail($sformatf("no violation of flit E+%0d of dir 0 was reported", k));
        continue;
      end
      $display("%s: dir 0 flit E+%0d (%s) reported %0d cycles after its last lane beat", name, k, kinds[kind], latency);
      measured[kind]++;
      if (latency > worst[kind]) worst[kind] = latency;
      if (latency > cfg.latency_limit) late[kind]++;
    end

    // Flits of dir 1 that arrived from the replay to the end of the drain
    foreach (shown[0][k]) if (shown[0][k].seq == (lost + 32) % SeqMod && shown[0][k].ts < replay_ts) drain_end = shown[0][k].last_at;
    $display("%s: dir 0 drained from %0d to %0d", name, replay_ts, drain_end);
    foreach (env.txn_sb.seen[k]) begin
      event_t ev = env.txn_sb.seen[k].ev;
      if (ev.code != EV_LENGTH_ERROR || ev.dir != 1) continue;
      if (longint'(ev.ts) < replay_ts - 2000 || longint'(ev.ts) > replay_ts + 2000) continue;
      latency = env.txn_sb.seen[k].at - longint'(ev.ts);
      $display("%s: dir 1 flit %0d, arrived %0d cycles after the replay, reported %0d cycles after its last lane beat",
               name, ev.seq, longint'(ev.ts) - replay_ts, latency);
      if (longint'(ev.ts) < replay_ts || longint'(ev.ts) > drain_end) continue;
      measured[2]++;
      if (latency > worst[2]) worst[2] = latency;
      if (latency > cfg.latency_limit) late[2]++;
    end

    foreach (kinds[k]) begin
      $display("%s: flits %s: %0d measured, worst %0d cycles, %0d beyond %0d", name, kinds[k], measured[k], worst[k],
               late[k], cfg.latency_limit);
    end
    if (measured[2] == 0) fail("no violation of dir 1 arrived during the drain");
    foreach (kinds[k]) begin
      if (late[k] > 0) fail($sformatf("%0d flits %s reported beyond %0d cycles, worst %0d", late[k], kinds[k],
                                      cfg.latency_limit, worst[k]));
    end
  endtask

endclass

function automatic blm_test_base make_order_test(string name, virtual blm_tb_if vif);
  case (name)
    "order_full_rate": begin
      blm_test_order_full_rate test = new(vif);
      return test;
    end
    "order_both_hold": begin
      blm_test_order_both_hold test = new(vif);
      return test;
    end
    "order_overrun_rate": begin
      blm_test_order_overrun_rate test = new(vif);
      return test;
    end
    "order_latency_modes": begin
      blm_test_order_latency_modes test = new(vif);
      return test;
    end
    "order_idle": begin
      blm_test_order_quiet test = new(name, vif, 0);
      return test;
    end
    "order_unaligned": begin
      blm_test_order_quiet test = new(name, vif, 1);
      return test;
    end
    "order_monitor_loss": begin
      blm_test_order_monitor_loss test = new(vif);
      return test;
    end
    "order_flush_edge": begin
      blm_test_order_edge test = new(name, vif, 0);
      return test;
    end
    "order_reset_edge": begin
      blm_test_order_edge test = new(name, vif, 1);
      return test;
    end
    "order_drain_latency": begin
      blm_test_order_drain_latency test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
