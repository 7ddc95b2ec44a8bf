// Doubt of a flush in the outstanding-read tables

class blm_test_flush_doubt extends blm_test_txn_base;

  localparam int unsigned TickCycles = 256;
  localparam int unsigned StatsFirst = 12'h0A4;
  localparam int Flushes = 6;

  // Cycles of held answers before a flush, and of the paused link after it
  localparam int HoldBefore = 150;
  localparam int PauseAfter = 300;

  // Flush times: the tick modulo 256 steps through both halves, the place inside the tick varies
  int unsigned flush_tick[Flushes] = '{8'h10, 8'h38, 8'h60, 8'h88, 8'hB0, 8'hD8};
  int unsigned flush_offset[Flushes] = '{8'h10, 8'h50, 8'h90, 8'hD0, 8'hF0, 8'h30};

  longint flush_cycle[Flushes];
  int unsigned outstanding_at[Flushes][NumDir];
  int unsigned answers_owed[Flushes][NumDir];
  longint unverifiable[Flushes][NumDir];
  longint unexpected[Flushes][NumDir];
  longint model_unverifiable[Flushes][NumDir];
  longint model_unexpected[Flushes][NumDir];
  int epochs_read;

  function new(virtual blm_tb_if vif);
    super.new("txn_flush_doubt", vif);
  endfunction

  // Short reads in both directions on a link with room to spare, so answers stay well inside the
  // timeout
  virtual function void configure();
    super.configure();
    cfg.new_flits = 1 << 30;
    cfg.density = 50;
    cfg.fill = 40;
    cfg.weight_read = 40;
    cfg.weight_write = 40;
    cfg.max_len = 4;
    cfg.long_percent = 0;
    cfg.initial_credit[CLASS_NONPOSTED] = 512;
    cfg.initial_credit[CLASS_COMPLETION] = 8192;
    for (int d = 0; d < NumDir; d++) begin
      cfg.far_delay[d] = 100;
      cfg.os_interval[d] = 40;
    end
    max_cycles = 200_000;
    certain = 0;
  endfunction

  task read_counter(int d, txn_counter_e counter, output longint value);
    logic [31:0] data;
    bit slverr;
    read_reg(RegStatsDir + RegStatsStride * d + 12'(StatsFirst + 4 * int'(counter)), data, slverr);
    if (slverr) fail($sformatf("counter %0d of dir %0d answers pslverr", int'(counter), d));
    value = longint'(data);
  endtask

  // Read the counts of the epoch that the last flush closed, before they are cleared. A flush
  // keeps the statistics, and the model closed the epoch at the flush.
  task read_epoch(int k);
    bit slverr;
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot), slverr);
    if (slverr) fail("the snapshot write completes with pslverr");
    for (int d = 0; d < NumDir; d++) begin
      read_counter(d, TXC_UNVERIFIABLE, unverifiable[k][d]);
      read_counter(d, TXC_UNEXPECTED, unexpected[k][d]);
      model_unverifiable[k][d] = env.txn_sb.model.counters[d][TXC_UNVERIFIABLE];
      model_unexpected[k][d] = env.txn_sb.model.counters[d][TXC_UNEXPECTED];
    end
    epochs_read++;
  endtask

  // Flush at the planned time with reads of both directions outstanding
  task flush_at(int k);
    longint target = longint'(flush_tick[k]) * TickCycles + flush_offset[k];
    bit slverr;

    // Keep the answers back for a while, so reads of both directions are outstanding at the flush
    while (env.now < target - HoldBefore) @(stepped);
    for (int d = 0; d < NumDir; d++) engine(d).hold_answers = 1;
    while (env.now < target - 4) @(stepped);
    for (int d = 0; d < NumDir; d++) outstanding_at[k][d] = engine(d).outstanding;
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
    if (slverr !== 1'b0) fail("the flush write completes with pslverr");
    flush_cycle[k] = env.txn_sb.model.flush_cause;
    $display("[%0d] %s: flush %0d at cycle %0d, tick 0x%02h modulo 256, reads outstanding %0d in dir 0 and %0d in dir 1",
             env.now, name, k, flush_cycle[k], (flush_cycle[k] / TickCycles) % 256, outstanding_at[k][0],
             outstanding_at[k][1]);

    // Pause the link, take the counts of the epoch before, and clear them
    pause_direction(0);
    pause_direction(1);
    wait_cycles(PauseAfter);
    if (k > 0) read_epoch(k - 1);
    restart_reporting();

    // Resume, and send the answers of the reads from before the flush once the monitor sees both
    // directions again
    for (int d = 0; d < NumDir; d++) env.drivers[d].paused = 0;
    wait_confirmed(k);
    for (int d = 0; d < NumDir; d++) begin
      answers_owed[k][d] = engine(d).owed_tag.size();
      engine(d).hold_answers = 0;
    end
    $display("[%0d] %s: dir 0 owes %0d answers and dir 1 owes %0d", env.now, name, answers_owed[k][0],
             answers_owed[k][1]);
  endtask

  // Wait until STATUS shows both directions confirmed
  task wait_confirmed(int k);
    logic [31:0] status;
    bit slverr;
    longint from = env.now;
    do begin
      wait_cycles(16);
      read_reg(RegStatus, status, slverr);
    end while (!(status[1] && status[9]) && env.now - from < 2000);
    if (!(status[1] && status[9])) fail($sformatf("flush %0d: STATUS reads %08h, alignment not confirmed", k, status));
  endtask

  // Every owed answer must have left its transmitter well inside the doubt, which lasts at least
  // seven ticks after the flush
  task answers_inside(int k);
    int unsigned sent_before[NumDir];
    for (int d = 0; d < NumDir; d++) sent_before[d] = engine(d).sent_count[TXN_COMPLETION];
    while (env.now < flush_cycle[k] + 5 * TickCycles) @(stepped);
    for (int d = 0; d < NumDir; d++) begin
      int unsigned sent = engine(d).sent_count[TXN_COMPLETION] - sent_before[d];
      if (sent < answers_owed[k][d]) begin
        fail($sformatf("flush %0d: dir %0d sent %0d of its %0d owed answers within five ticks", k, d, sent,
                       answers_owed[k][d]));
      end
    end
  endtask

  virtual task traffic();
    set_cpl_tick(TickCycles);
    expect_write(RegCheckCtrl, (1 << CheckTagEn) | (1 << CheckSeqEn));
    $display("[%0d] %s: credit checks off, so only tag checks count as unverifiable", env.now, name);
    for (int k = 0; k < Flushes; k++) begin
      flush_at(k);
      answers_inside(k);
    end
    wait_cycles(8 * TickCycles);
    snapshot_epoch(Flushes - 1);
    for (int d = 0; d < NumDir; d++) engine(d).generate_new = 0;
  endtask

  // Close the last epoch with a snapshot and the model's dry run of the streams so far
  task snapshot_epoch(int k);
    blm_txn_model shadow;
    bit slverr;
    pause_direction(0);
    pause_direction(1);
    wait_cycles(PauseAfter);
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot), slverr);
    if (slverr) fail("the snapshot write completes with pslverr");
    shadow = env.txn_sb.model.dry_run();
    for (int d = 0; d < NumDir; d++) begin
      read_counter(d, TXC_UNVERIFIABLE, unverifiable[k][d]);
      read_counter(d, TXC_UNEXPECTED, unexpected[k][d]);
      model_unverifiable[k][d] = shadow.counters[d][TXC_UNVERIFIABLE];
      model_unexpected[k][d] = shadow.counters[d][TXC_UNEXPECTED];
      env.drivers[d].paused = 0;
    end
    epochs_read++;
  endtask

  virtual task check();
    bit low_half = 0;
    bit high_half = 0;
    super.check();
    expect_clean();

    for (int k = 0; k < Flushes; k++) begin
      int unsigned tick = int'((flush_cycle[k] / TickCycles) % 256);
      if (tick < 128) low_half = 1;
      else high_half = 1;
      for (int d = 0; d < NumDir; d++) begin
        if (outstanding_at[k][d] == 0) fail($sformatf("flush %0d: dir %0d had no read outstanding", k, d));
        if (answers_owed[k][d] == 0) fail($sformatf("flush %0d: dir %0d owed no answer after the flush", k, d));
      end
    end
    if (!low_half || !high_half) fail("the flush times do not cover both halves of the tick modulo 256");

    // Compare the epoch after each flush with the specification and the model. Every answer to a
    // read from before the flush comes inside the flush's doubt, so it is counted as unverifiable
    // and never reported.
    $display("flush  cycle   tick  dir  unverifiable (model)  unexpected (model)");
    for (int k = 0; k < Flushes; k++) begin
      for (int d = 0; d < NumDir; d++) begin
        $display("%5d %7d  0x%02h  %3d  %12d %7d  %10d %7d", k, flush_cycle[k], (flush_cycle[k] / TickCycles) % 256, d,
                 unverifiable[k][d], model_unverifiable[k][d], unexpected[k][d], model_unexpected[k][d]);
        if (unexpected[k][d] != 0) begin
          fail($sformatf("flush %0d at tick 0x%02h: dir %0d counted %0d unexpected completions on a legal link", k,
                         (flush_cycle[k] / TickCycles) % 256, d, unexpected[k][d]));
        end
        if (unverifiable[k][d] == 0) begin
          fail($sformatf("flush %0d: dir %0d counted no answer of a read from before the flush as unverifiable", k, d));
        end
        if (unverifiable[k][d] != model_unverifiable[k][d] || unexpected[k][d] != model_unexpected[k][d]) begin
          fail($sformatf("flush %0d: dir %0d counts %0d unverifiable and %0d unexpected, the model %0d and %0d", k, d,
                         unverifiable[k][d], unexpected[k][d], model_unverifiable[k][d], model_unexpected[k][d]));
        end
      end
    end
    if (epochs_read != Flushes) fail($sformatf("%0d of %0d epochs read", epochs_read, Flushes));
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d presented %0d EV_UNEXPECTED_COMPLETION", name, d, presented(EV_UNEXPECTED_COMPLETION, d));
      if (presented(EV_UNEXPECTED_COMPLETION, d) != 0) fail($sformatf("dir %0d reported unexpected completions", d));
    end
  endtask

endclass

function automatic blm_test_base make_flush_doubt_test(string name, virtual blm_tb_if vif);
  if (name == "txn_flush_doubt") begin
    blm_test_flush_doubt test = new(vif);
    return test;
  end
  return null;
endfunction
