// Link monitor environment

// Shapes each transmission after its partner builds it and before the channel applies it
virtual class blm_flit_shaper;
  pure virtual function void shape(blm_flit_rec rec);
endclass

class blm_env;

  // Matcher configuration and counters, at 0x88 onwards in each statistics block
  localparam logic [11:0] RegNakTimeout = 12'h040;
  localparam logic [11:0] MatchStatsOffset = 12'h088;
  localparam int MatchCounters = 7;
  string match_names[MatchCounters] = '{"MATCH_SELECTIVE", "MATCH_GOBACK", "MATCH_TIMEOUT", "MATCH_MISMATCH",
                                        "MATCH_UNSENT", "MATCH_NAK_NO_REPLAY", "MATCH_NAK_UNSEEN"};
  string match_model_names[MatchCounters] = '{"match_selective", "match_goback", "match_timeout", "match_mismatch",
                                              "match_unsent", "match_nak_no_replay", "match_nak_unseen"};

  blm_tb_cfg cfg;
  virtual blm_tb_if vif;
  blm_ref_code_pkg::blm_ref_code code;
  blm_partner partners[NumDir];
  blm_channel channels[NumDir];
  blm_pcs_driver drivers[NumDir];
  blm_ref_model model;
  blm_scoreboard sb;
  blm_txn_scoreboard txn_sb;
  blm_apb_driver apb;

  // Flits on their way to the far receivers
  blm_flit_rec in_flight[NumDir][$];
  longint last_flit_end[NumDir];

  // Keep a cycle count of our own, because a reset restarts the DUT timestamp
  longint now;
  longint cycle;
  longint start_cycle;
  longint flush_at = -1;
  bit was_released;

  // A flood test may lose events in full merger queues, which EVENT_LOST must then count on top
  // of the events the full log refused
  bit merger_loss_allowed;
  longint event_lost;
  longint event_lost_at_log;
  bit traffic_on;

  // Hook of a test on every transmission, which may force errors or masks on it by its index
  blm_flit_shaper shaper;

  function new(blm_tb_cfg cfg, virtual blm_tb_if vif);
    this.cfg = cfg;
    this.vif = vif;
    code = new();
    sb = new(cfg, "scoreboard");
    sb.shadow = new(cfg, "model truth");
    sb.shadow.compare_model = 0;
    model = new(cfg, code, sb);
    apb = new(vif);
    for (int d = 0; d < NumDir; d++) begin
      partners[d] = new(d, cfg, code);
      channels[d] = new(d, cfg, code);
      drivers[d] = new(d, cfg, vif, this);
      sb.partners[d] = partners[d];
      sb.shadow.partners[d] = partners[d];
      last_flit_end[d] = 0;
    end
    for (int d = 0; d < NumDir; d++) partners[d].txn.peer = partners[1-d].txn;
    txn_sb = new(cfg, partners);
    txn_sb.sb = sb;
    sb.txn = txn_sb;
  endfunction

  // Serve the PCS drivers

  function blm_flit_rec next_flit(int dir, longint at);
    blm_flit_rec rec = partners[dir].build(cycle);
    int copy = 0;
    if (rec.payload) begin
      copy = partners[dir].copies[rec.abs_seq]++;
    end
    if (shaper != null) shaper.shape(rec);
    channels[dir].acquiring = !model.aligned[dir] || !model.confirmed[dir];
    channels[dir].apply(rec, copy);
    sb.record_tx(rec);
    sb.shadow.record_tx(rec);
    if (cfg.verbose) begin
      $display("[%0d] tx %s tap %s far %s", at, rec.describe(), status_name(rec.tap_status),
               pick(rec.far_good, "good", "bad"));
    end
    return rec;
  endfunction

  function void flit_done(blm_flit_rec rec, longint at);
    in_flight[rec.dir].push_back(rec);
    sb.record_arrival(rec);
    sb.shadow.record_arrival(rec);
    txn_sb.flit_arrived(rec);
    last_flit_end[rec.dir] = cycle;
  endfunction

  function void flit_aborted(blm_flit_rec rec, longint at);
    if (cfg.verbose) $display("[%0d] aborted %s", at, rec.describe());
  endfunction

  // Keep the flits after a start-of-data marker clean
  function void acquisition_expected(int dir);
    channels[dir].guard_left = cfg.guard_flits;
    if (cycle - last_flit_end[dir] > longint'(cfg.reseed_cycles)) begin
      sb.allow_realign(dir);
      sb.shadow.allow_realign(dir);
    end
  endfunction

  // Reset the DUT

  task reset_dut(int cycles = 8);
    apb.idle();

    // Give rst_n a falling edge, as at power-up, so that asynchronous resets act at once
    vif.rst_n = 1;
    #0.5;
    vif.rst_n = 0;
    for (int d = 0; d < NumDir; d++) drivers[d].drive(0, 0, 0, '0);
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
    model.reset_all();
    for (int d = 0; d < NumDir; d++) begin
      sb.allow_realign(d);
      sb.shadow.allow_realign(d);
    end

    // Wait for the synchronized release
    while (vif.released !== 1'b1) @(negedge vif.clk);
    was_released = 1;
    now = vif.ts;
    start_cycle = cycle;
    if (cfg.program_pools) program_pools();
  endtask

  // Set every CREDIT_POOL field to the far end's pool. The link is not stepped meanwhile, as in the
  // rest of the reset, because the PCS inputs stay idle until the test starts, so the model takes
  // the pools from each write that completes without an error.
  task program_pools();
    logic [11:0] pool_regs[3] = '{RegCreditPoolPosted, RegCreditPoolNonposted, RegCreditPoolCompletion};
    logic [31:0] unused;
    bit slverr;
    for (int k = 0; k < 3; k++) begin
      logic [31:0] value = {16'(cfg.initial_credit[k]), 16'(cfg.initial_credit[k])};
      apb.transfer(1, pool_regs[k], value, 4'hF, unused, slverr);
      if (slverr !== 1'b0) begin
        sb.fail($sformatf("CREDIT_POOL write at 0x%03h completes with pslverr", pool_regs[k]));
        continue;
      end
      for (int d = 0; d < NumDir; d++) txn_sb.model.credit_pool[k][d] = cfg.initial_credit[k];
    end
    $display("CREDIT_POOL set to %0d, %0d and %0d credits in both directions", cfg.initial_credit[0], cfg.initial_credit[1],
             cfg.initial_credit[2]);
  endtask

  // Completion cycle of the last write the model followed
  longint apb_followed_ts = -1;

  // Watch the APB pins for writes that the model must follow. The driver idles the port at the
  // falling edge after a transfer completes, and this step may run before it, so the pins can
  // still show an access that completed at the last rising edge. Such a write is followed only
  // if its access phase was not seen, and its flush is then in the current cycle.
  function void watch_apb();
    bit completed;
    if (!(vif.psel && vif.penable && vif.pready === 1'b1 && vif.pwrite)) return;
    completed = apb.last_ts == now - 1;
    if (completed && apb_followed_ts == apb.last_ts) return;
    apb_followed_ts = completed ? now - 1 : now;
    if (vif.paddr[11:2] == RegNakTimeout[11:2] && vif.pslverr === 1'b0) begin
      for (int b = 0; b < 3; b++) begin
        if (vif.pstrb[b]) cfg.nak_timeout[8*b+:8] = vif.pwdata[8*b+:8];
      end
    end
    if (vif.paddr[11:2] == RegCheckCtrl[11:2] && vif.pslverr === 1'b0 && vif.pstrb[0]) begin
      cfg.seq_en = vif.pwdata[CheckSeqEn];
      txn_sb.model.credit_en = vif.pwdata[CheckCreditEn];
      txn_sb.model.tag_en = vif.pwdata[CheckTagEn];
    end
    if (vif.paddr[11:2] == RegCplTick[11:2] && vif.pslverr === 1'b0) begin
      for (int b = 0; b < 3; b++) begin
        if (vif.pstrb[b]) txn_sb.model.cpl_tick[8*b+:8] = vif.pwdata[8*b+:8];
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (vif.paddr[11:2] != 10'(RegCreditPoolPosted[11:2] + k) || vif.pslverr !== 1'b0) continue;
      for (int d = 0; d < NumDir; d++) begin
        if (vif.pstrb[2*d]) txn_sb.model.credit_pool[k][d][7:0] = vif.pwdata[16*d+:8];
        if (vif.pstrb[2*d+1]) txn_sb.model.credit_pool[k][d][15:8] = vif.pwdata[16*d+8+:8];
      end
    end
    if (vif.paddr[11:2] != RegCtrl[11:2] || !vif.pstrb[0]) return;
    if (vif.pwdata[CtrlEnable] != model.enabled) model.set_enable(vif.pwdata[CtrlEnable], now);
    if (vif.pwdata[CtrlFlush]) flush_at = apb_followed_ts + 1;
    if (vif.pwdata[CtrlClearStats]) model.clear_stats();
    if (vif.pwdata[CtrlClearStats]) txn_sb.clear_stats(now);
  endfunction

  // Step the link by one cycle at the falling edge
  function void cycle_step();
    cycle++;
    now = vif.ts;

    if (vif.released !== 1'b1) begin
      // Check that the outputs stay quiet in reset
      if (vif.lmon_host_stream[0].valid === 1'b1 || vif.lmon_host_stream[1].valid === 1'b1
          || vif.lmon_host_event.valid === 1'b1 || vif.lmon_host_replay.valid === 1'b1) begin
        sb.fail($sformatf("output valid during reset at cycle %0d", cycle));
      end
      if (was_released) begin
        model.reset_all();
        sb.on_reset("reset", now);
        sb.shadow.on_reset("reset", now);
        txn_sb.on_reset("reset", now);
        flush_at = -1;
      end
    end
    was_released = vif.released === 1'b1;

    // Sample the outputs
    if (was_released) begin
      // The transaction scoreboard reads the link model's expected gaps before the link scoreboard
      // takes them off its queue
      for (int d = 0; d < NumDir; d++) txn_sb.observe_stream(d, vif.lmon_host_stream[d], now);
      for (int d = 0; d < NumDir; d++) sb.observe_stream(d, vif.lmon_host_stream[d], now);
      for (int d = 0; d < NumDir; d++) txn_sb.observe_trig(d, $root.blm_tb_top.u_dut.check_trig_txn[d], now);
      for (int d = 0; d < NumDir; d++) begin
        txn_sb.observe_leave(d, $root.blm_tb_top.u_dut.frame_check_beat[d].valid, $root.blm_tb_top.u_dut.check_frame_take[d],
                             $root.blm_tb_top.u_dut.frame_check_evict[d], now);
      end
      sb.observe_event(vif.lmon_host_event, now);
      sb.observe_replay(vif.lmon_host_replay, now);
    end

    // Deliver flits to the far receivers
    for (int d = 0; d < NumDir; d++) begin
      while (in_flight[d].size() > 0 && in_flight[d][0].arrival_cycle + cfg.far_delay[d] <= cycle) begin
        partners[1-d].receive(in_flight[d].pop_front(), cycle);
      end
    end
    for (int d = 0; d < NumDir; d++) partners[d].tick(cycle);

    // Flush the model in the cycle after the write completes. The DUT ignores that cycle's beats,
    // so the model does not see them either. The write is followed first, because the pins may
    // show it only in the flush cycle itself.
    if (was_released) watch_apb();
    if (was_released && now == flush_at) begin
      model.flush();
      sb.on_reset("flush", now);
      sb.shadow.on_reset("flush", now);
      txn_sb.on_reset("flush", now);
    end

    // Drive the PCS beats and show them to the model
    for (int d = 0; d < NumDir; d++) begin
      mode_t mode;
      drivers[d].running = traffic_on;
      drivers[d].step(now);
      mode.width = width_e'(vif.pcs_lmon_width[d]);
      mode.reverse = vif.pcs_lmon_reverse[d];
      mode.rate = rate_e'(vif.pcs_lmon_rate[d]);
      if (was_released && now != flush_at) begin
        model.observe_pcs(d, now, vif.pcs_lmon_valid[d], vif.pcs_lmon_os[d], vif.pcs_lmon_sod[d],
                          vif.pcs_lmon_data[d], mode, drivers[d].current);
      end
    end
    if (was_released) begin
      model.serve_decoder(now);
      model.expire_timers(now);
    end
  endfunction

  task run_cycles(longint count);
    repeat (count) begin
      @(negedge vif.clk);
      cycle_step();
    end
  endtask

  function bit link_quiet();
    for (int d = 0; d < NumDir; d++) begin
      if (!partners[d].idle_link() || partners[d].rx_state != RX_NORMAL) return 0;
      if (partners[d].txn.generate_new) return 0;
    end
    return 1;
  endfunction

  // Run until every flit is sent and acknowledged
  task run_traffic(longint limit, longint report_every = 20000);
    longint begin_cycle = cycle;
    longint next_report = report_every;
    traffic_on = 1;
    while (!link_quiet()) begin
      @(negedge vif.clk);
      cycle_step();
      if (cycle - begin_cycle >= next_report) begin
        next_report += report_every;
        progress();
      end
      if (cycle - begin_cycle > limit) begin
        sb.fail($sformatf("traffic did not finish within %0d cycles", limit));
        break;
      end
    end
  endtask

  function void progress();
    $display("[%0d] progress: dir 0 sent %0d new, delivered %0d; dir 1 sent %0d new, delivered %0d; errors %0d",
             now, partners[0].new_payload_count, sb.delivered[0], partners[1].new_payload_count,
             sb.delivered[1], sb.errors);
  endfunction

  // Drain and pause the link, then run the end checks
  task drain();
    longint settle;
    run_cycles(cfg.drain_cycles);
    pause_link();
    $display("[%0d] drain: link paused, end checks", now);
    sb.shadow.final_checks();
    sb.final_checks();
    settle = txn_sb.settle_cycles(now);
    if (settle > 0) begin
      $display("[%0d] drain: %0d more cycles until the last outstanding read is due and swept", now, settle);
      run_cycles(settle);
    end
    $display("[%0d] drain: stream and replay checks done, transaction checks next", now);
    txn_sb.loss_allowed = merger_loss_allowed;
    txn_sb.final_checks(now);
  endtask

  function string pad(string text, int width);
    while (text.len() < width) text = {text, " "};
    return text;
  endfunction

  // Pause both directions at a flit boundary
  task pause_link(int settle = 300);
    for (int d = 0; d < NumDir; d++) drivers[d].paused = 1;
    while (drivers[0].current != null || drivers[1].current != null) run_cycles(1);
    run_cycles(settle);
  endtask

  function void resume_link();
    for (int d = 0; d < NumDir; d++) drivers[d].paused = 0;
  endfunction

  // Step the link while another task uses the APB port
  bit background_done;

  task background_steps();
    while (!background_done) begin
      @(negedge vif.clk);
      if (!background_done) cycle_step();
    end
  endtask

  // Compare the status and every counter with the model
  task check_registers();
    blm_counter_map map = new();
    logic [31:0] data;
    logic [31:0] high;
    longint value;
    longint expected;
    longint snapshot_ts;
    longint dropped_or_duplicate[NumDir] = '{0, 0};
    mode_t mode;

    background_done = 0;
    fork
      background_steps();
    join_none

    apb.read(RegId, data);
    if (data !== IdValue) sb.fail($sformatf("ID reads %08h, expected %08h", data, IdValue));

    // Check the alignment status
    apb.read(RegStatus, data);
    for (int d = 0; d < NumDir; d++) begin
      logic [7:0] field = data[8*d+:8];
      mode = model.sampled[d];
      if (field[0] !== model.aligned[d] || field[1] !== model.confirmed[d]
          || (model.aligned[d] && field[6:2] !== {mode.rate, mode.reverse, mode.width})) begin
        sb.fail($sformatf("STATUS dir %0d reads %02h, model: aligned %0d confirmed %0d mode %05b", d, field,
                          model.aligned[d], model.confirmed[d], {mode.rate, mode.reverse, mode.width}));
      end
    end

    // Take a snapshot with ENABLE kept set
    apb.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot));
    snapshot_ts = apb.last_ts;
    apb.read(RegSnapshotTimeLo, data);
    apb.read(RegSnapshotTimeHi, high);
    if ({high, data} !== 64'(snapshot_ts)) begin
      sb.fail($sformatf("SNAPSHOT_TIME reads %0d, the snapshot write completed in cycle %0d", {high, data}, snapshot_ts));
    end

    $display("counter                   dir 0 DUT    model      dir 1 DUT    model");
    foreach (map.counters[k]) begin
      string line = pad(map.counters[k].name, 24);
      for (int d = 0; d < NumDir; d++) begin
        logic [11:0] base = RegStatsDir + RegStatsStride * d + map.counters[k].offset;
        apb.read(base, data);
        high = 0;
        if (map.counters[k].wide) begin
          apb.read(base + 12'h4, high);
          if (high[31:16] !== 0) sb.fail($sformatf("%s dir %0d HI word reads %08h", map.counters[k].name, d, high));
        end
        value = {high[15:0], data};
        expected = model.stat(d, map.counters[k].model_name);

        // Count gaps as the stream's own markers, because a run of missing flits may be split
        if (map.counters[k].name == "REBUILD_GAP") expected = sb.gap_marker_count[d];
        line = {line, $sformatf("  %10d %10d", value, expected)};

        // Each flit whose fate depends on release timing moves one count among these three
        if (map.counters[k].name inside {"REBUILD_WINDOW_DROP", "REBUILD_DUPLICATE", "REBUILD_LATE_REPLAY"}) begin
          dropped_or_duplicate[d] += value;
          if (value > expected + model.ambiguous[d] || value + model.ambiguous[d] < expected) begin
            sb.fail($sformatf("counter %s dir %0d reads %0d, expected %0d within %0d", map.counters[k].name, d, value,
                              expected, model.ambiguous[d]));
          end
        end else if (map.counters[k].name == "TRACK_ACK_UNSENT" && model.ack_unsent_optional[d] > 0) begin
          if (value < expected || value > expected + model.ack_unsent_optional[d]) begin
            sb.fail($sformatf("counter %s dir %0d reads %0d, expected %0d to %0d", map.counters[k].name, d, value,
                              expected, expected + model.ack_unsent_optional[d]));
          end
        end else if (value !== expected) begin
          sb.fail($sformatf("counter %s dir %0d reads %0d, expected %0d", map.counters[k].name, d, value, expected));
        end
      end
      $display("%s", line);
    end

    check_match_counters();

    // Nothing pops the event log, so it holds the first EvlogDepth events and the rest count as lost
    for (int d = 0; d < NumDir; d++) begin
      expected = model.stat(d, "rebuild_window_drop") + model.stat(d, "rebuild_duplicate")
          + model.stat(d, "rebuild_late_replay");
      if (dropped_or_duplicate[d] != expected) begin
        sb.fail($sformatf("dir %0d window drops, duplicates and late replays add up to %0d, expected %0d", d,
                          dropped_or_duplicate[d], expected));
      end
    end

    apb.read(RegEventLost, data);
    expected = sb.presented > EvlogDepth ? sb.presented - EvlogDepth : 0;
    if (expected > 65535) expected = 65535;
    $display("EVENT_LOST               %10d %10d", data, expected);
    event_lost = data;
    event_lost_at_log = expected;
    if (data !== expected && !(merger_loss_allowed && data > expected)) begin
      sb.fail($sformatf("EVENT_LOST reads %0d, expected %0d", data, expected));
    end
    txn_sb.check_counters(apb, snapshot_ts);
    check_event_log();
    check_interrupts();

    background_done = 1;
    @(negedge vif.clk);
  endtask

  // Compare the matcher's counters with the model, within the slack of the rules the
  // specification leaves open. The snapshot was taken by check_registers.
  task check_match_counters();
    logic [31:0] data;
    bit slverr;
    longint expected;
    longint up;
    longint down;

    for (int k = 0; k < MatchCounters; k++) begin
      string line = pad(match_names[k], 24);
      for (int d = 0; d < NumDir; d++) begin
        apb.transfer(0, RegStatsDir + RegStatsStride * d + MatchStatsOffset + 12'(4 * k), '0, '0, data, slverr);
        expected = model.stat(d, match_model_names[k]);
        up = model.slack(d, match_model_names[k], 1);
        down = model.slack(d, match_model_names[k], 0);
        if (slverr !== 1'b0) begin
          sb.fail($sformatf("counter %s dir %0d is not in the register map (pslverr)", match_names[k], d));
          line = {line, $sformatf("  %10s %10d", "pslverr", expected)};
          continue;
        end
        line = {line, $sformatf("  %10d %10d", data, expected)};
        if (longint'(data) > expected + up || longint'(data) + down < expected) begin
          sb.fail($sformatf("counter %s dir %0d reads %0d, expected %0d%s", match_names[k], d, data, expected,
                            up + down > 0 ? $sformatf(" (-%0d/+%0d)", down, up) : ""));
        end
      end
      $display("%s", line);
    end
  endtask

  // Read the event log and compare it with the first events presented
  task check_event_log();
    logic [31:0] status;
    logic [31:0] entry;
    logic [31:0] low;
    logic [31:0] high;
    event_t ev;

    apb.read(RegEvlogStatus, status);
    if (status !== 32'(sb.logged.size())) sb.fail($sformatf("EVLOG_STATUS reads %0d, expected %0d", status, sb.logged.size()));
    foreach (sb.logged[k]) begin
      ev = sb.logged[k];
      apb.read(RegEvlogEvent, entry);
      apb.read(RegEvlogTsLo, low);
      apb.read(RegEvlogTsHi, high);
      if (entry[5:0] !== ev.code || entry[7] !== ev.dir || entry[17:8] !== 10'(ev.seq) || entry[31:24] !== ev.count
          || {high, low} !== 64'(ev.ts)) begin
        sb.fail($sformatf("event log entry %0d reads %08h ts %0d, presented %s dir %0d seq %0d count %0d ts %0d", k,
                          entry, {high, low}, ev.code.name(), ev.dir, ev.seq, ev.count, ev.ts));
      end
      apb.write(RegEvlogPop, 32'h0);
    end
    apb.read(RegEvlogStatus, status);
    if (status !== 0) sb.fail($sformatf("EVLOG_STATUS reads %0d after %0d pops", status, sb.logged.size()));
    sb.logged.delete();
  endtask

  // Compare the interrupt causes with what the monitor saw; every enable is off since reset.
  // The trigger, capture and protocol bits (8, 9 and 11) are left to the tests of those units.
  task check_interrupts();
    logic [31:0] status;
    logic [11:0] expected = '0;
    logic [11:0] either = '0;
    logic [11:0] checked = 12'h4FF;
    longint violations;
    longint violation_slack;

    expected[0] = sb.presented > 0;
    expected[1] = sb.presented > EvlogDepth;
    for (int d = 0; d < NumDir; d++) begin
      expected[2+d] = model.stat(d, "align_lost") > 0;
      expected[4+d] = sb.gap_marker_count[d] > 0;
      expected[6] |= model.stat(d, "crc_uncorrectable") + model.stat(d, "crc_miscorrected") > 0;
      expected[7] |= model.ack_unsent_irq[d] > 0;
      either[7] |= model.ack_unsent_irq_optional[d] > 0;
    end
    either[7] &= !expected[7];

    // Set the sequence bit from the matcher's violation counts
    violations = 0;
    violation_slack = 0;
    for (int d = 0; d < NumDir; d++) begin
      foreach (match_model_names[k]) begin
        if (!(match_model_names[k] inside {"match_mismatch", "match_unsent", "match_nak_no_replay"})) continue;
        violations += model.stat(d, match_model_names[k]);
        violation_slack += model.slack(d, match_model_names[k], 1) + model.slack(d, match_model_names[k], 0);
      end
    end
    expected[10] = violations > 0;
    either[10] = violation_slack > 0;

    // Take a bit whose cause the model leaves open as the DUT shows it
    apb.read(RegIrqStatus, status);
    $display("IRQ_STATUS reads %03h, expected %03h in bits %03h%s", status, expected, checked,
             pick(either != 0, $sformatf(" (%03h either)", either), ""));
    if ((status & 32'(checked) & ~32'(either)) !== (32'(expected) & ~32'(either))) begin
      sb.fail($sformatf("IRQ_STATUS reads %08h, expected %03h in bits %03h", status, expected, checked));
    end
    if (status[31:12] !== '0) sb.fail($sformatf("IRQ_STATUS reads %08h, bits 31:12 are reserved", status));
    if (vif.lmon_host_irq !== 1'b0) sb.fail("lmon_host_irq is set with every enable off");
  endtask

  function void report();
    $display("---- results ----");
    for (int d = 0; d < NumDir; d++) begin
      $display("dir %0d: %0d new flits, %0d transmissions, %0d replayed by NAK, %0d timer replays",
               d, partners[d].new_payload_count, partners[d].tx_count, partners[d].nak_replays,
               partners[d].timer_replays);
      $display("dir %0d: monitor saw %0d flits (%0d clean, %0d corrected, %0d uncorrectable, %0d miscorrected, %0d CRC errors)",
               d, model.stat(d, "align_flit"), model.stat(d, "crc_clean"), model.stat(d, "crc_corrected"),
               model.stat(d, "crc_uncorrectable"), model.stat(d, "crc_miscorrected"), model.stat(d, "crc_error"));
      $display("dir %0d: stream delivered %0d flits, gaps lost %0d, overflow %0d, realign %0d, %0d shown again after a realign; far end accepted %0d",
               d, sb.delivered[d], sb.gap_seqs[d][GAP_LOST], sb.gap_seqs[d][GAP_OVERFLOW],
               sb.gap_seqs[d][GAP_REALIGN], sb.repeated[d], partners[1-d].accepted_count);
      $display("dir %0d: model predicts %0d flits delivered, gaps lost %0d, overflow %0d, realign %0d; %0d duplicates, %0d window drops, %0d late replays",
               d, sb.shadow.delivered[d], sb.shadow.gap_seqs[d][GAP_LOST], sb.shadow.gap_seqs[d][GAP_OVERFLOW],
               sb.shadow.gap_seqs[d][GAP_REALIGN], model.stat(d, "rebuild_duplicate"), model.stat(d, "rebuild_window_drop"),
               model.stat(d, "rebuild_late_replay"));
      $display("dir %0d: errors injected: tx-retimer %0d, tap %0d, retimer-rx %0d; bad at tap %0d, bad at far end %0d",
               d, total_errors(d, SEG_TX_RETIMER), total_errors(d, SEG_TAP), total_errors(d, SEG_RETIMER_RX),
               channels[d].tap_bad_count, channels[d].far_bad_count);
    end
    foreach (sb.latency_max[code]) begin
      $display("event %s: %0d seen, maximum latency %0d cycles", code.name(), sb.events_seen[code],
               sb.latency_max[code]);
    end
    $display("gap events: %0d matched to their decision in code, position, count and ts", sb.gap_ts_exact);
    for (int d = 0; d < NumDir; d++) begin
      $display("dir %0d: %0d replay records, %0d selective, %0d go-back, %0d timeout", d, sb.replays_seen[d],
               sb.replays_by_class[d][REPLAY_SELECTIVE], sb.replays_by_class[d][REPLAY_GOBACK],
               sb.replays_by_class[d][REPLAY_TIMEOUT]);
    end
    txn_sb.report();
    $display("model truth: %0d errors; scoreboard: %0d checks, %0d errors", sb.shadow.errors, sb.checks, sb.errors);
  endfunction

  function int total_errors(int d, segment_e segment);
    int total = 0;
    for (int k = ERR_ONE; k <= ERR_CODEWORD; k++) total += channels[d].injected[segment][k];
    return total;
  endfunction

endclass
