// Event coalescing and timers that meet

// A selective and a go-back NAK of one flit, both unanswered, with NAK_TIMEOUT rewritten between
// them so that both timers run out in cycle R. With busy set, a flit of direction 1 with a CRC
// error has its event issued in R too, so the selective report waits and the go-back report is
// added to it.
class blm_test_nak_timers_meet extends blm_test_match_base;

  localparam int SelectiveTimeout = 3000;
  localparam int PausedAfter = 5;
  localparam int PcsBeatsX4 = 8;
  localparam int QuietCycles = 200;

  bit busy;
  int lost;
  int goback_timeout;
  longint goback_predicted;
  longint written_at;
  longint run_out;
  blm_flit_rec selective_nak;
  blm_flit_rec goback_nak;

  // Flits of direction 1 with a CRC error, one to measure the path and one aimed at R
  int probe_index = -1;
  int aimed_index = -1;
  longint probe_latency = -1;
  longint aimed_arrival = -1;

  // Pick the name in a function, because Verilator mistranslates a choice between string literals
  static function string run_name(bit busy);
    if (busy) return "nak_timers_meet_busy";
    return "nak_timers_meet";
  endfunction

  function new(virtual blm_tb_if vif, bit busy);
    super.new(run_name(busy), vif);
    this.busy = busy;
  endfunction

  // Keep the transmitter's own replay timer well clear of the NAK timers, and keep ordered sets
  // out of direction 1 so that a flit starts in the cycle after its driver is released
  virtual function void configure();
    super.configure();
    cfg.replay_timer = 8 * SelectiveTimeout;
    cfg.os_interval[1] = 1_000_000;
    max_cycles = 200_000;
  endfunction

  function blm_flit_rec sent_by_index(int d, int tx_index);
    foreach (sent_recs[d][k]) if (sent_recs[d][k].tx_index == tx_index) return sent_recs[d][k];
    return null;
  endfunction

  function blm_seen_event first_event(event_code_e code, int d, longint ts);
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == code && seen_events[k].ev.dir == d && longint'(seen_events[k].ev.ts) == ts) begin
        return seen_events[k];
      end
    end
    return null;
  endfunction

  // Release direction 1 for one flit whose CRC fails at the tap only, starting in the next cycle
  task send_bad_flit(output int tx_index);
    tx_index = env.partners[1].tx_count;
    env.channels[1].force_error(SEG_TAP, ERR_CODEWORD, 0, 0, tx_index);
    env.drivers[1].paused = 0;
    @(stepped);
    pause_direction(1);
  endtask

  // Measure the path of such a flit alone, then aim one so its event is issued in R
  task aim_flit_event();
    blm_flit_rec probe;
    blm_seen_event shown = null;
    longint release_at;

    pause_direction(1);
    wait_cycles(QuietCycles);
    send_bad_flit(probe_index);
    probe = sent_by_index(1, probe_index);
    if (probe == null) begin
      fail("the probe flit of dir 1 was not sent");
      env.drivers[1].paused = 0;
      return;
    end
    while (shown == null && env.now < probe.first_beat_ts + QuietCycles) begin
      @(stepped);
      if (probe.arrived) shown = first_event(EV_FLIT_CRC_ERROR, 1, probe.arrival_ts);
    end
    if (shown == null) begin
      fail("the probe flit of dir 1 shows no EV_FLIT_CRC_ERROR");
      env.drivers[1].paused = 0;
      return;
    end
    probe_latency = shown.at - probe.arrival_ts;
    aimed_arrival = run_out + 2 - probe_latency;
    $display("[%0d] %s: flit of dir 1 with a CRC error at %0d shown after %0d cycles, the next one is aimed at %0d",
             env.now, name, probe.arrival_ts, probe_latency, aimed_arrival);

    // Start the aimed flit so that its last beat arrives in aimed_arrival
    release_at = aimed_arrival - PcsBeatsX4;
    if (env.now >= release_at) fail("no time left to aim the flit of dir 1");
    while (env.now < release_at) @(stepped);
    send_bad_flit(aimed_index);
    env.drivers[1].paused = 0;
  endtask

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;

    start_steps();
    set_full_rate(1, 1);
    set_nak_timeout(SelectiveTimeout);
    env.traffic_on = 1;
    run_until_sent(100, next);
    lost = next + 4;

    // Lose one flit before the far end and drop its selective resend
    env.channels[0].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    stop_and_wait_replay(lost + PausedAfter);
    if (tx.replay_queue.size() == 0 || tx.replay_queue[0].cause != CAUSE_SELECTIVE) fail("no selective resend was queued");
    tx.replay_queue.delete();
    selective_nak = nak_flit(1, NAK_SELECTIVE, lost);
    if (selective_nak == null) begin
      fail($sformatf("no selective NAK for %0d reached the monitor", lost % SeqMod));
      finish_traffic();
      return;
    end
    $display("[%0d] %s: selective NAK for %0d arrived at %0d, its resend is dropped", env.now, name, lost % SeqMod,
             selective_nak.arrival_ts);

    // Send new flits until the far end's hold overflows and it falls back to go-back
    env.drivers[0].paused = 0;
    while (env.drivers[1].current == null || env.drivers[1].current.hdr.nak != NAK_GOBACK) @(stepped);
    goback_predicted = env.drivers[1].current.first_beat_ts + PcsBeatsX4 - 1;
    run_out = selective_nak.arrival_ts + SelectiveTimeout;
    goback_timeout = int'(run_out - goback_predicted);
    set_nak_timeout(goback_timeout);
    written_at = env.apb.last_ts;

    // Hold the go-back train back until both timers have run out
    pause_direction(0);
    if (busy) aim_flit_event();
    while (env.now < run_out + 300) @(stepped);
    goback_nak = nak_flit(1, NAK_GOBACK, lost);
    $display("[%0d] %s: go-back NAK for %0d arrived at %0d, NAK_TIMEOUT %0d written at %0d, both timers due at %0d",
             env.now, name, lost % SeqMod, goback_nak == null ? -1 : goback_nak.arrival_ts, goback_timeout, written_at,
             run_out);
    set_nak_timeout(SelectiveTimeout);
    env.drivers[0].paused = 0;
    finish_traffic();
  endtask

  // Confirm that the setup made both timers meet, and the flit event meet them when busy
  function bit setup_holds();
    blm_flit_rec aimed;
    bit holds = 1;
    if (goback_nak == null) begin
      fail($sformatf("no go-back NAK for %0d reached the monitor", lost % SeqMod));
      return 0;
    end
    if (goback_nak.arrival_ts != goback_predicted) begin
      fail($sformatf("the go-back NAK arrived at %0d, not at %0d as set up", goback_nak.arrival_ts, goback_predicted));
      holds = 0;
    end
    if (written_at >= goback_nak.arrival_ts) begin
      fail("NAK_TIMEOUT was written after the go-back NAK arrived");
      holds = 0;
    end
    if (goback_nak.arrival_ts + goback_timeout != run_out) begin
      fail("the two timers do not run out in one cycle");
      holds = 0;
    end
    if (busy) begin
      aimed = aimed_index >= 0 ? sent_by_index(1, aimed_index) : null;
      if (aimed == null || !aimed.arrived || aimed.arrival_ts != aimed_arrival || aimed.tap_status != FLIT_CRC_ERROR) begin
        fail($sformatf("the aimed flit of dir 1 did not arrive with a CRC error at %0d", aimed_arrival));
        holds = 0;
      end
    end
    return holds;
  endfunction

  virtual task check();
    blm_seen_event found[$];
    blm_seen_event flit_event;

    if (!setup_holds()) return;
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code == EV_NAK_NO_REPLAY && seen_events[k].ev.dir == 0
          && seen_events[k].ev.seq == lost % SeqMod) begin
        found.push_back(seen_events[k]);
        $display("%s: EV_NAK_NO_REPLAY dir 0 seq %0d count %0d ts %0d presented at %0d", name, lost % SeqMod,
                 seen_events[k].ev.count, seen_events[k].ev.ts, seen_events[k].at);
      end
    end

    if (!busy) begin
      // Expect two events of count 1, both with ts R, presented in R+2 and R+3
      if (found.size() != 2) begin
        fail($sformatf("%0d EV_NAK_NO_REPLAY for %0d, expected 2 of count 1 presented at %0d and %0d", found.size(),
                       lost % SeqMod, run_out + 2, run_out + 3));
      end
      foreach (found[k]) begin
        if (k >= 2) break;
        if (found[k].ev.count != 1 || longint'(found[k].ev.ts) != run_out || found[k].at != run_out + 2 + k) begin
          fail($sformatf("event %0d has count %0d, ts %0d, presented at %0d; expected count 1, ts %0d, at %0d", k,
                         found[k].ev.count, found[k].ev.ts, found[k].at, run_out, run_out + 2 + k));
        end
      end
    end else begin
      // Expect the flit event in R+2, then one event of count 2 with ts R in R+3
      flit_event = first_event(EV_FLIT_CRC_ERROR, 1, aimed_arrival);
      $display("%s: EV_FLIT_CRC_ERROR dir 1 ts %0d presented at %0d, expected at %0d", name, aimed_arrival,
               flit_event == null ? -1 : flit_event.at, run_out + 2);
      if (flit_event == null || flit_event.at != run_out + 2) begin
        fail($sformatf("the flit event of dir 1 was not presented at %0d", run_out + 2));
      end
      if (found.size() != 1) begin
        fail($sformatf("%0d EV_NAK_NO_REPLAY for %0d, expected one of count 2 presented at %0d", found.size(),
                       lost % SeqMod, run_out + 3));
      end
      if (found.size() >= 1 && (found[0].ev.count != 2 || longint'(found[0].ev.ts) != run_out || found[0].at != run_out + 3)) begin
        fail($sformatf("the event has count %0d, ts %0d, presented at %0d; expected count 2, ts %0d, at %0d",
                       found[0].ev.count, found[0].ev.ts, found[0].at, run_out, run_out + 3));
      end
    end

    if (env.model.stat(0, "match_nak_no_replay") != 2) begin
      fail($sformatf("the model counts %0d NAKs with no replay, expected 2", env.model.stat(0, "match_nak_no_replay")));
    end
  endtask

endclass

// Reads of one flit that are never answered time out in one tick. They leave the timer port one
// a cycle into an idle merger, where each entry is taken as the next timeout arrives, so every
// timeout is presented as an event of its own with a count of 1.
class blm_test_cpl_timeouts_apart extends blm_test_txn_base;

  localparam int Reads = 8;
  localparam int TickCycles = 300;
  localparam int FirstTag = 16;

  int read_abs = -1;

  function new(virtual blm_tb_if vif);
    super.new("cpl_timeouts_apart", vif);
  endfunction

  // Send writes only, so that the planned tags are free and no other event reaches the merger
  virtual function void configure();
    super.configure();
    cfg.weight_read = 0;
    cfg.weight_write = 100;
  endfunction

  // Take tags of two neighbouring sweep rows, so that the timeouts leave back to back
  virtual task traffic();
    blm_txn_plan plan;
    set_cpl_tick(TickCycles);
    wait_sent(0, 200);
    read_abs = env.partners[0].tx_next_abs + 2;
    plan = env.partners[0].plan_flit(read_abs);
    plan.reads = Reads;
    plan.abandon = 1;
    for (int k = 0; k < Reads; k++) plan.tags.push_back(FirstTag + k);
    $display("[%0d] %s: flit %0d of dir 0 carries %0d reads that are never answered", env.now, name,
             read_abs % SeqMod, Reads);
  endtask

  virtual task check();
    int found = 0;
    int merged = 0;
    int back_to_back = 0;
    longint last_at = -10;
    longint merger_lost = env.event_lost - env.event_lost_at_log;

    // Expect one event of count 1 per read
    foreach (seen_events[k]) begin
      event_t ev = seen_events[k].ev;
      if (ev.code != EV_COMPLETION_TIMEOUT) continue;
      $display("%s: EV_COMPLETION_TIMEOUT dir %0d seq %0d count %0d ts %0d presented at %0d", name, ev.dir, ev.seq,
               ev.count, ev.ts, seen_events[k].at);
      if (ev.dir != 0 || ev.seq != read_abs % SeqMod) begin
        fail($sformatf("a completion timeout of dir %0d seq %0d, expected only dir 0 seq %0d", ev.dir, ev.seq,
                       read_abs % SeqMod));
        continue;
      end
      found++;
      if (ev.count != 1) merged++;
      if (seen_events[k].at == last_at + 1) back_to_back++;
      last_at = seen_events[k].at;
    end
    $display("%s: %0d timeout events for %0d reads, %0d of them with a count above 1, %0d presented in the cycle after the one before, %0d events lost in the merger",
             name, found, Reads, merged, back_to_back, merger_lost);
    if (back_to_back == 0) fail("no two timeouts were presented in consecutive cycles, so no repeat met an entry");
    if (found != Reads || merged != 0) begin
      fail($sformatf("%0d EV_COMPLETION_TIMEOUT for the flit, %0d of them merged; expected %0d of count 1", found,
                     merged, Reads));
    end
    if (merger_lost != 0) fail($sformatf("the merger lost %0d events", merger_lost));
  endtask

endclass

// Selective NAKs of a flit of each direction, both unanswered, whose timers run out in one cycle
// R. Each direction's matcher has its own timer queue, so neither report merges into or waits
// for the other. They are presented in R+2 and R+3, in either order.
class blm_test_nak_timers_cross extends blm_test_match_base;

  localparam int FirstTimeout = 3000;
  localparam int PausedAfter = 5;
  localparam int PcsBeatsX4 = 8;
  localparam int WriteLead = 20;

  int lost[NumDir];
  int second_timeout;
  longint second_arrival;
  longint written_at;
  longint run_out;
  blm_flit_rec naks[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("nak_timers_cross", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.replay_timer = 8 * FirstTimeout;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 1_000_000;
    max_cycles = 200_000;
  endfunction

  // Lose a flit of direction d before the far end and stop d a few flits after it
  task lose_flit(int d);
    lost[d] = env.partners[d].tx_next_abs + 4;
    env.channels[d].force_error(SEG_TX_RETIMER, ERR_CODEWORD, lost[d]);
    while (env.partners[d].tx_next_abs <= lost[d] + PausedAfter) @(stepped);
    env.drivers[d].paused = 1;
  endtask

  // Drop the selective resend that the NAK of direction d's lost flit asks for
  task drop_resend(int d);
    blm_partner tx = env.partners[d];
    longint waited = 0;
    while (tx.replay_queue.size() == 0 && waited++ < 20_000) @(stepped);
    if (tx.replay_queue.size() == 0 || tx.replay_queue[0].cause != CAUSE_SELECTIVE) begin
      fail($sformatf("dir %0d queued no selective resend", d));
    end
    tx.replay_queue.delete();
    $display("[%0d] %s: dir %0d drops the selective resend of %0d", env.now, name, d, lost[d] % SeqMod);
  endtask

  virtual task body();
    blm_partner far_of_1 = env.partners[0];
    longint release_at;
    int next;

    start_steps();
    for (int d = 0; d < NumDir; d++) set_full_rate(d, 1);
    set_nak_timeout(FirstTimeout);
    env.traffic_on = 1;
    run_until_sent(100, next);

    // Direction 0 first, with its NAK carried by direction 1 under the first timeout
    lose_flit(0);
    drop_resend(0);
    naks[0] = nak_flit(1, NAK_SELECTIVE, lost[0]);
    if (naks[0] == null) begin
      fail($sformatf("no selective NAK for %0d of dir 0 reached the monitor", lost[0] % SeqMod));
      finish_traffic();
      return;
    end
    run_out = naks[0].arrival_ts + FirstTimeout;

    // Direction 1 next, its NAK held in the far end until direction 0 is released
    lose_flit(1);
    while (!(far_of_1.nak_pending && far_of_1.nak_kind == NAK_SELECTIVE && far_of_1.nak_target_abs == lost[1])) @(stepped);

    // Time the second NAK so that both timers run out in R
    release_at = env.now + WriteLead;
    second_arrival = release_at + PcsBeatsX4;
    second_timeout = int'(run_out - second_arrival);
    set_nak_timeout(second_timeout);
    written_at = env.apb.last_ts;
    if (env.now >= release_at) fail("NAK_TIMEOUT took too long to write");
    while (env.now < release_at) @(stepped);
    env.drivers[0].paused = 0;
    @(stepped);
    pause_direction(0);
    drop_resend(1);

    // Keep both directions quiet until both timers have run out
    while (env.now < run_out + 300) @(stepped);
    naks[1] = nak_flit(0, NAK_SELECTIVE, lost[1]);
    $display("[%0d] %s: NAKs for %0d of dir 0 at %0d and %0d of dir 1 at %0d, NAK_TIMEOUT %0d written at %0d, both due at %0d",
             env.now, name, lost[0] % SeqMod, naks[0].arrival_ts, lost[1] % SeqMod,
             naks[1] == null ? -1 : naks[1].arrival_ts, second_timeout, written_at, run_out);
    set_nak_timeout(FirstTimeout);
    for (int d = 0; d < NumDir; d++) env.drivers[d].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    bit shown_at[longint];
    int found[NumDir] = '{0, 0};
    longint merger_lost = env.event_lost - env.event_lost_at_log;

    // Confirm that both timers meet
    if (naks[1] == null || naks[1].arrival_ts != second_arrival) begin
      fail($sformatf("the NAK for dir 1 did not arrive at %0d as set up", second_arrival));
      return;
    end
    if (written_at >= second_arrival) fail("NAK_TIMEOUT was written after the second NAK arrived");

    // Expect one event of count 1 and ts R per direction, in R+2 and R+3
    foreach (seen_events[k]) begin
      event_t ev = seen_events[k].ev;
      if (seen_events[k].at == run_out + 2 || seen_events[k].at == run_out + 3) shown_at[seen_events[k].at] = 1;
      if (ev.code != EV_NAK_NO_REPLAY) continue;
      $display("%s: EV_NAK_NO_REPLAY dir %0d seq %0d count %0d ts %0d presented at %0d", name, ev.dir, ev.seq, ev.count,
               ev.ts, seen_events[k].at);
      if (ev.seq != lost[ev.dir] % SeqMod) begin
        fail($sformatf("EV_NAK_NO_REPLAY dir %0d names %0d, expected %0d", ev.dir, ev.seq, lost[ev.dir] % SeqMod));
        continue;
      end
      found[ev.dir]++;
      if (ev.count != 1 || longint'(ev.ts) != run_out || !(seen_events[k].at == run_out + 2 || seen_events[k].at == run_out + 3)) begin
        fail($sformatf("dir %0d: count %0d, ts %0d, presented at %0d; expected count 1, ts %0d, at %0d or %0d", ev.dir,
                       ev.count, ev.ts, seen_events[k].at, run_out, run_out + 2, run_out + 3));
      end
    end
    for (int d = 0; d < NumDir; d++) begin
      if (found[d] != 1) fail($sformatf("%0d EV_NAK_NO_REPLAY of dir %0d, expected 1", found[d], d));
    end
    if (shown_at.num() != 2) fail($sformatf("events were presented in %0d of cycles %0d and %0d", shown_at.num(), run_out + 2,
                                            run_out + 3));
    if (merger_lost != 0) fail($sformatf("the merger lost %0d events", merger_lost));
    for (int d = 0; d < NumDir; d++) begin
      if (env.model.stat(d, "match_nak_no_replay") != 1) begin
        fail($sformatf("the model counts %0d NAKs with no replay in dir %0d, expected 1", env.model.stat(d, "match_nak_no_replay"), d));
      end
    end
  endtask

endclass

// A flit of reads on the tags of the flit before it, whose reads are still outstanding. Every
// read is a tag reuse, and the checker reports the flit's reuses as one EV_TAG_REUSE whose count
// is the number of reads.
class blm_test_tag_reuse_one_event extends blm_test_txn_base;

  localparam int Reads = 6;
  localparam int FirstTag = 40;

  int reuse_abs = -1;

  function new(virtual blm_tb_if vif);
    super.new("tag_reuse_one_event", vif);
  endfunction

  // Send writes only, so that the planned tags are free until the first flit takes them
  virtual function void configure();
    super.configure();
    cfg.weight_read = 0;
    cfg.weight_write = 100;
  endfunction

  // Plan two neighbouring flits of reads on the same tags, neither answered
  virtual task traffic();
    int first;
    wait_sent(0, 200);
    first = env.partners[0].tx_next_abs + 2;
    for (int f = 0; f < 2; f++) begin
      blm_txn_plan plan = env.partners[0].plan_flit(first + f);
      plan.reads = Reads;
      plan.abandon = 1;
      plan.reuse = f;
      for (int k = 0; k < Reads; k++) plan.tags.push_back(FirstTag + k);
    end
    reuse_abs = first + 1;
    $display("[%0d] %s: flits %0d and %0d of dir 0 carry %0d reads each on tags %0d to %0d", env.now, name,
             first % SeqMod, reuse_abs % SeqMod, Reads, FirstTag, FirstTag + Reads - 1);
  endtask

  virtual task check();
    int events = 0;
    int total = 0;
    int count = -1;

    // Expect exactly one event for the second flit, with every reuse in its count
    foreach (seen_events[k]) begin
      event_t ev = seen_events[k].ev;
      if (ev.code != EV_TAG_REUSE) continue;
      $display("%s: EV_TAG_REUSE dir %0d seq %0d count %0d ts %0d presented at %0d", name, ev.dir, ev.seq, ev.count,
               ev.ts, seen_events[k].at);
      total++;
      if (ev.dir == 0 && ev.seq == reuse_abs % SeqMod) begin
        events++;
        count = ev.count;
      end
    end
    if (events != 1 || count != Reads || total != 1) begin
      fail($sformatf("%0d EV_TAG_REUSE in all, %0d for flit %0d with count %0d; expected one with count %0d", total,
                     events, reuse_abs % SeqMod, count, Reads));
    end
    if (predicted(EV_TAG_REUSE) != Reads) begin
      fail($sformatf("the model predicts %0d tag reuses, expected %0d", predicted(EV_TAG_REUSE), Reads));
    end
  endtask

endclass

// A start-of-data marker inside a flit of direction 0 loses alignment and acquires again in the
// same cycle, while no other event is raised. Both events carry the marker beat's cycle, and the
// acquisition is presented one cycle after the loss. The first acquisitions after reset carry the
// cycle of each direction's first data beat.
class blm_test_align_cut_events extends blm_test_model_base;

  localparam int CutBeat = 3;
  localparam int QuietCycles = 200;

  longint cut_at = -1;
  longint first_data_at[NumDir] = '{-1, -1};

  function new(virtual blm_tb_if vif);
    super.new("align_cut_events", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 600;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 1_000_000;
    max_cycles = 200_000;
  endfunction

  // Note the first data beat of each direction, which acquires after the ordered sets of the start
  virtual function void on_cycle();
    super.on_cycle();
    for (int d = 0; d < NumDir; d++) begin
      if (first_data_at[d] < 0 && vif.released === 1'b1 && vif.pcs_lmon_valid[d] === 1'b1 && vif.pcs_lmon_os[d] === 1'b0) begin
        first_data_at[d] = env.now;
      end
    end
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    while (!env.model.confirmed[0]) @(stepped);

    // Cut the next flit of direction 0 with the marker of the one after it
    pause_direction(0);
    wait_cycles(QuietCycles);
    env.drivers[0].marker_cut_beat = CutBeat;
    env.drivers[0].paused = 0;
    while (env.drivers[0].marker_cut_beat >= 0) @(stepped);
    cut_at = env.now;
    $display("[%0d] %s: a marker beat cuts a flit of dir 0", env.now, name);
    finish_traffic();
  endtask

  virtual task check();
    blm_seen_event first_acquired[NumDir] = '{null, null};
    blm_seen_event cut_events[$];
    longint merger_lost = env.event_lost - env.event_lost_at_log;

    foreach (seen_events[k]) begin
      event_t ev = seen_events[k].ev;
      event_code_e code = event_code_e'(ev.code);
      if (!(ev.code inside {EV_ALIGN_LOST, EV_ALIGN_ACQUIRED})) continue;
      $display("%s: %s dir %0d seq %0d count %0d ts %0d presented at %0d", name, code.name(), ev.dir,
               ev.seq, ev.count, ev.ts, seen_events[k].at);
      if (ev.code == EV_ALIGN_ACQUIRED && first_acquired[ev.dir] == null) first_acquired[ev.dir] = seen_events[k];
      else if (seen_events[k].at > cut_at) cut_events.push_back(seen_events[k]);
    end

    // Expect each first acquisition at its first data beat
    for (int d = 0; d < NumDir; d++) begin
      if (first_acquired[d] == null || longint'(first_acquired[d].ev.ts) != first_data_at[d]) begin
        fail($sformatf("dir %0d: the first EV_ALIGN_ACQUIRED has ts %0d, expected its first data beat %0d", d,
                       first_acquired[d] == null ? -1 : longint'(first_acquired[d].ev.ts), first_data_at[d]));
      end
    end

    // Expect the loss, then the acquisition one cycle later, both with the marker beat's cycle
    if (cut_events.size() != 2) begin
      fail($sformatf("%0d alignment events after the marker, expected 2", cut_events.size()));
      return;
    end
    if (cut_events[0].ev.code != EV_ALIGN_LOST || cut_events[1].ev.code != EV_ALIGN_ACQUIRED
        || cut_events[0].ev.dir != 0 || cut_events[1].ev.dir != 0) begin
      fail("the marker did not give EV_ALIGN_LOST and then EV_ALIGN_ACQUIRED of dir 0");
    end
    foreach (cut_events[k]) begin
      event_code_e code = event_code_e'(cut_events[k].ev.code);
      if (cut_events[k].ev.count != 1 || longint'(cut_events[k].ev.ts) != cut_at) begin
        fail($sformatf("%s has count %0d and ts %0d, expected count 1 and the marker beat's cycle %0d",
                       code.name(), cut_events[k].ev.count, cut_events[k].ev.ts, cut_at));
      end
    end
    if (cut_events[1].at != cut_events[0].at + 1) begin
      fail($sformatf("the acquisition is presented %0d cycles after the loss, expected 1", cut_events[1].at - cut_events[0].at));
    end
    if (merger_lost != 0) fail($sformatf("the merger lost %0d events", merger_lost));
  endtask

endclass

function automatic blm_test_base make_coalesce_test(string name, virtual blm_tb_if vif);
  case (name)
    "nak_timers_meet": begin
      blm_test_nak_timers_meet test = new(vif, 0);
      return test;
    end
    "nak_timers_meet_busy": begin
      blm_test_nak_timers_meet test = new(vif, 1);
      return test;
    end
    "cpl_timeouts_apart": begin
      blm_test_cpl_timeouts_apart test = new(vif);
      return test;
    end
    "nak_timers_cross": begin
      blm_test_nak_timers_cross test = new(vif);
      return test;
    end
    "tag_reuse_one_event": begin
      blm_test_tag_reuse_one_event test = new(vif);
      return test;
    end
    "align_cut_events": begin
      blm_test_align_cut_events test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
