// Rebuilder park queue and seeding

// Direction 0 is hidden from the monitor for 100 flits while direction 1, which carries its
// acknowledgements, stays hidden for 200. The first flit of direction 0 after its outage is then
// 88 or more positions beyond E with no NAK pending, beyond the reach of the tags, so it waits in
// the park queue while E moves on with overflow gaps. At 8 Gb/s per lane a flit takes about 27 cycles, far longer than the
// markers that bring E within reach of the queue head, so no third flit finds the queue full.
// Every hidden position must become an overflow gap and every other flit must be delivered.
class blm_test_coverage_park extends blm_test_review_base;

  localparam int AckHiddenFlits = 200;
  localparam int ParkDistance = 88;

  int hidden_flits = 100;
  rate_e link_rate = RATE_8G;
  bit queue_overflows;
  bit copy_first;
  int copied_seq = -1;
  int hidden_payload;
  int overflow_events;

  function new(virtual blm_tb_if vif, string name = "coverage_park");
    super.new(name, vif);
  endfunction

  virtual function void configure();
    super.configure();
    for (int d = 0; d < NumDir; d++) cfg.set_mode(d, WIDTH_X4, 0, link_rate);
    cfg.new_flits = 900;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(200, next);

    // Hide both directions from the same cycle, the acknowledgements for longer
    fork
      begin
        monitor_outage(0, hidden_flits);
        if (copy_first) queue_copy();
      end
      monitor_outage(1, AckHiddenFlits);
    join
    $display("[%0d] %s: both outages are over", env.now, name);
    finish_traffic();
  endtask

  // Send the first flit after the outage twice, so that both copies wait in the queue
  task queue_copy();
    blm_replay_entry copy = new();
    while (env.drivers[0].current == null || !env.drivers[0].current.payload) @(stepped);
    copy.abs_seq = env.drivers[0].current.abs_seq;
    copy.cause = CAUSE_TIMER;
    env.partners[0].replay_queue.push_front(copy);
    copied_seq = copy.abs_seq;
    $display("[%0d] %s: dir 0 sends flit %0d again right after it", env.now, name, copied_seq % SeqMod);
  endtask

  // Count the payload flits of direction 0 that no good copy showed to the monitor
  function int count_hidden();
    int hidden = 0;
    foreach (env.sb.transmissions[0][abs_seq]) begin
      bit seen = 0;
      foreach (env.sb.transmissions[0][abs_seq][k]) seen |= env.sb.transmissions[0][abs_seq][k].tap_good;
      if (!seen) hidden++;
    end
    return hidden;
  endfunction

  virtual task check();
    longint overflow = env.sb.gap_seqs[0][GAP_OVERFLOW];
    longint accepted = env.partners[1].accepted_count;

    hidden_payload = count_hidden();
    overflow_events = event_count(EV_GAP_OVERFLOW);
    $display("%s: dir 0 hid %0d payload flits; overflow positions %0d in %0d events, lost %0d, realign %0d",
             name, hidden_payload, overflow, overflow_events, env.sb.gap_seqs[0][GAP_LOST],
             env.sb.gap_seqs[0][GAP_REALIGN]);
    $display("%s: dir 0 delivered %0d, far end accepted %0d, window drops %0d (model)", name,
             env.sb.delivered[0], accepted, env.model.stat(0, "rebuild_window_drop"));

    // Check that the case was made
    if (copy_first && (copied_seq < 0 || env.sb.transmissions[0][copied_seq].size() != 2)) begin
      fail("the first flit after the outage was not sent twice");
    end
    if (hidden_payload < ParkDistance) begin
      fail($sformatf("only %0d payload flits were hidden, fewer than the %0d that reach the park queue",
                     hidden_payload, ParkDistance));
    end

    // Check the outcome. A flit that finds the queue full is dropped and later becomes a gap.
    if (queue_overflows ? overflow <= hidden_payload : overflow != hidden_payload) begin
      fail($sformatf("dir 0 shows %0d overflow positions with %0d hidden, expected %s", overflow, hidden_payload,
                     queue_overflows ? "more" : "as many"));
    end
    if (overflow_events == 0) fail("no EV_GAP_OVERFLOW was reported");
    if (env.sb.gap_seqs[0][GAP_LOST] != 0) fail("dir 0 shows lost gaps although no acknowledgement passed E");
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 0) fail("dir 0 shows a realign gap after a short outage");
    if (!queue_overflows && env.model.stat(0, "rebuild_window_drop") != 0) fail("dir 0 counts window drops");
    if (env.model.stat(0, "rebuild_duplicate") != copy_first) begin
      fail($sformatf("dir 0 counts %0d duplicates, expected %0d", env.model.stat(0, "rebuild_duplicate"), copy_first));
    end
    if (env.sb.delivered[0] + overflow != accepted) begin
      fail($sformatf("dir 0 delivered %0d and declared %0d, the far end accepted %0d", env.sb.delivered[0],
                     overflow, accepted));
    end
  endtask

endclass

// The same at 24 Gb/s, where a flit arrives every nine cycles, so that a third flit 88 or more
// positions beyond E may find the queue full. Such a flit is dropped, counted as a window drop, and
// declared a gap when later flits push E past it.
class blm_test_coverage_park_full extends blm_test_coverage_park;

  function new(virtual blm_tb_if vif);
    super.new(vif, "coverage_park_full");
    link_rate = RATE_24G;
    queue_overflows = 1;
  endfunction

endclass

// A copy of the first flit after a 100-flit outage follows it at once. The first waits in the queue,
// and whichever of the two is bound second is dropped as a duplicate.
class blm_test_coverage_park_copy extends blm_test_coverage_park;

  function new(virtual blm_tb_if vif);
    super.new(vif, "coverage_park_copy");
    hidden_flits = 100;
    copy_first = 1;
  endfunction

endclass

// The same at 16 Gb/s, where the copy arrives 14 cycles after the first, still beyond the reach of
// the tags, and waits in the queue behind it. The first binds when it leaves the queue, and the copy
// then finds its position held.
class blm_test_coverage_park_copy_fast extends blm_test_coverage_park;

  function new(virtual blm_tb_if vif);
    super.new(vif, "coverage_park_copy_fast");
    link_rate = RATE_16G;
    copy_first = 1;
  endfunction

endclass

// Both directions pause until the link is idle, the monitor is flushed, and direction 0 resumes
// behind an ordered set with a copy of its last flit. That copy is the first good payload flit
// after the flush. An old copy never seeds the rebuilder, so it is dropped as a duplicate and E is
// placed by the next new flit.
class blm_test_coverage_seed_copy extends blm_test_review_base;

  int os_wait = 4;
  longint os_at_flush[NumDir];
  int first_new;
  int tx_at_flush;
  longint delivered_before;
  longint duplicates_before;

  function new(virtual blm_tb_if vif, string name = "coverage_seed_copy");
    super.new(name, vif);
  endfunction

  // Count the ordered-set beats driven in the flush cycle
  virtual function void on_cycle();
    super.on_cycle();
    for (int d = 0; d < NumDir; d++) begin
      if (env.now == env.flush_at && vif.pcs_lmon_valid[d] === 1'b1 && vif.pcs_lmon_os[d] === 1'b1) os_at_flush[d]++;
    end
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 300;
    max_cycles = 60_000;
  endfunction

  virtual task body();
    blm_replay_entry copy = new();
    bit slverr;
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);

    // Stop the acknowledgements first, so that the last flit of direction 0 stays unacknowledged
    pause_direction(1);
    pause_direction(0);
    wait_cycles(300);
    delivered_before = env.sb.delivered[0];

    // Send ordered sets after the flush, so that the first data beat acquires, then the copy ahead
    // of new flits. Without a wait the write's setup phase starts in this cycle, so it completes
    // in the next one and the flush falls in the cycle after that, with the first ordered set,
    // which the full credit puts on a valid beat.
    if (os_wait == 0) begin
      fork
        begin
          @(stepped);
          for (int d = 0; d < NumDir; d++) begin
            env.drivers[d].os_while_paused = 2;
            env.drivers[d].credit = 17;
          end
        end
      join_none
      write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr, 4'hF, 1);
    end else begin
      write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    end
    if (slverr) fail("the flush write completes with pslverr");
    $display("[%0d] %s: both directions idle, monitor flushed", env.now, name);
    if (os_wait != 0) begin
      wait_cycles(os_wait);
      for (int d = 0; d < NumDir; d++) env.drivers[d].os_while_paused = 2;
    end
    while (env.drivers[0].os_while_paused != 0 || env.drivers[1].os_while_paused != 0) @(stepped);
    duplicates_before = env.model.stat(0, "rebuild_duplicate");
    first_new = env.partners[0].tx_next_abs;
    tx_at_flush = env.partners[0].tx_count;
    copy.abs_seq = first_new - 1;
    copy.cause = CAUSE_TIMER;
    env.partners[0].replay_queue.push_front(copy);
    $display("[%0d] %s: dir 0 resumes with a copy of %0d", env.now, name, copy.abs_seq % SeqMod);
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    int replays_first = 0;
    int first_copy_tx = -1;
    int first_tx = tx_at_flush;
    longint delivered_after = env.sb.delivered[0] - delivered_before;
    longint expected_after = env.partners[0].tx_next_abs - first_new;
    longint duplicates = env.model.stat(0, "rebuild_duplicate") - duplicates_before;

    // Count the copies sent after the flush ahead of the first new flit
    foreach (env.sb.transmissions[0][abs_seq]) begin
      foreach (env.sb.transmissions[0][abs_seq][k]) begin
        blm_flit_rec rec = env.sb.transmissions[0][abs_seq][k];
        if (rec.tx_index >= tx_at_flush && abs_seq < first_new) begin
          replays_first++;
          if (first_copy_tx < 0 || rec.tx_index < first_copy_tx) first_copy_tx = rec.tx_index;
        end
      end
    end
    if (env.sb.transmissions[0].exists(first_new)) first_tx = env.sb.transmissions[0][first_new][0].tx_index;
    $display("%s: %0d copies sent after the flush before new flit %0d (tx %0d); dir 0 delivered %0d after it, expected %0d; duplicates %0d (model)",
             name, replays_first, first_new % SeqMod, first_tx, delivered_after, expected_after, duplicates);

    // Check that the case was made
    if (replays_first == 0 || first_copy_tx > first_tx) begin
      fail("the first payload flit after the flush was not a copy");
    end

    // Check the outcome
    if (duplicates != replays_first) begin
      fail($sformatf("dir 0 counts %0d duplicates after the flush, expected %0d", duplicates, replays_first));
    end
    if (delivered_after != expected_after) begin
      fail($sformatf("dir 0 delivered %0d flits after the flush, expected %0d from flit %0d on", delivered_after,
                     expected_after, first_new % SeqMod));
    end
    expect_no_gaps(0);
    if (os_wait > 1 && (os_at_flush[0] != 0 || os_at_flush[1] != 0)) fail("an ordered set fell in the flush cycle");
  endtask

endclass

// The same with the first ordered set of each direction in the flush cycle, whose PCS beats are
// ignored. ALIGN_OS_BEAT must not count it, which the end-of-test counter comparison checks.
class blm_test_coverage_flush_os extends blm_test_coverage_seed_copy;

  function new(virtual blm_tb_if vif);
    super.new(vif, "coverage_flush_os");
    os_wait = 0;
  endfunction

  virtual task check();
    super.check();
    for (int d = 0; d < NumDir; d++) begin
      if (os_at_flush[d] != 1) fail($sformatf("dir %0d drove %0d ordered sets in the flush cycle, expected 1", d, os_at_flush[d]));
    end
  endtask

endclass

function automatic blm_test_base make_coverage_test(string name, virtual blm_tb_if vif);
  case (name)
    "coverage_park": begin
      blm_test_coverage_park test = new(vif);
      return test;
    end
    "coverage_park_full": begin
      blm_test_coverage_park_full test = new(vif);
      return test;
    end
    "coverage_park_copy_fast": begin
      blm_test_coverage_park_copy_fast test = new(vif);
      return test;
    end
    "coverage_park_copy": begin
      blm_test_coverage_park_copy test = new(vif);
      return test;
    end
    "coverage_seed_copy": begin
      blm_test_coverage_seed_copy test = new(vif);
      return test;
    end
    "coverage_flush_os": begin
      blm_test_coverage_flush_os test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
