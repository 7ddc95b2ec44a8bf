// Events lost in the shared queues

// The flood of event_lost_flit with checker violations throughout, and a run of bad flits at the
// shared decoder in each round. Two flits of each direction are lost at the far receiver alone,
// which answers with a selective and then a go-back NAK, and every replayed copy of a flit that
// the monitor already has gets a CRC error at the tap. A short window of broken starts in every
// fourth round adds both framers while the checkers are still busy.
class blm_test_event_lost_shared extends blm_test_event_lost_flit;

  localparam int FloodCycles = 24_000;
  localparam int FarLossAt = 300;
  localparam int BreakEvery = 4;
  localparam int BreakAt = 100;
  localparam int BreakCycles = 40;

  // Merger queues of the counted codes
  localparam int Queues = 9;
  localparam int QueueCrc = 0;
  localparam int QueueTracker = 1;
  localparam int QueueMatcher = 2;
  localparam int QueueFramer = 4;
  localparam int QueueTrigger = 6;
  localparam int QueueChecker = 7;
  string queue_names[Queues] = '{"CRC checker", "tracker", "matcher 0", "matcher 1", "framer 0", "framer 1", "trigger",
                                 "checker 0", "checker 1"};
  longint queue_lost[Queues];

  bit monitor_lost[NumDir][int];
  int spoiled[NumDir];
  int far_losses[NumDir];
  int break_windows;

  function new(virtual blm_tb_if vif);
    super.new(vif);
    name = "event_lost_shared";
  endfunction

  // Spoil the replayed copies that the monitor does not need. Only CRC errors are used, because a
  // run of uncorrectable flits as long as UNCORR_LIMIT would cost the direction its alignment.
  virtual function void shape(blm_flit_rec rec);
    int d = rec.dir;
    if (flooding && rec.payload && rec.hdr.replay && !monitor_lost[d].exists(rec.abs_seq)) begin
      env.channels[d].force_error(SEG_TAP, ERR_CODEWORD, 0, 0, rec.tx_index);
      spoiled[d]++;
      return;
    end
    super.shape(rec);
  endfunction

  // Run rounds of holds, far-end losses and broken starts. A framing error puts the tag tables in
  // doubt for up to eight ticks of 256 cycles and silences the checker, so the broken starts come
  // only once in 2,400 cycles.
  task run_rounds(longint end_at);
    int round = 0;
    while (env.now + HoldSpacing < end_at) begin
      // Lose a new flit of each direction before the monitor
      for (int d = 0; d < NumDir; d++) begin
        int abs_seq = env.partners[d].tx_next_abs + 2;
        env.channels[d].force_error(SEG_TX_RETIMER, ERR_TWO, abs_seq);
        monitor_lost[d][abs_seq] = 1;
        holds[d]++;
      end
      wait_cycles(FarLossAt);

      // Lose flits N and N+2 of each direction at the far receiver
      for (int d = 0; d < NumDir; d++) begin
        int first = env.partners[d].tx_next_abs + 2;
        env.channels[d].force_error(SEG_RETIMER_RX, ERR_TWO, first);
        env.channels[d].force_error(SEG_RETIMER_RX, ERR_TWO, first + 2);
        far_losses[d] += 2;
      end
      round++;

      // Break starts in every fourth round
      if (round % BreakEvery == 0) begin
        wait_cycles(BreakAt);
        start_breaks = 1;
        wait_cycles(BreakCycles);
        start_breaks = 0;
        break_windows++;
        wait_cycles(HoldSpacing - FarLossAt - BreakAt - BreakCycles);
      end else begin
        wait_cycles(HoldSpacing - FarLossAt);
      end
    end
  endtask

  virtual task body();
    env.txn_sb.required = 1;
    env.merger_loss_allowed = 1;
    shaper = new(this);
    env.shaper = shaper;
    start_steps();

    // Stop aging and fire the trigger at each ARM
    set_cpl_tick(0);
    expect_write(RegStateCond0, blm_trig_model::condition(8'h00, 1, 0, 1));
    expect_write(RegStateCount0, 32'h1);
    $display("[%0d] %s: trigger state 0 fires at once", env.now, name);

    // Warm up
    env.traffic_on = 1;
    wait_sent(0, WarmFlits);
    wait_sent(1, WarmFlits);
    for (int d = 0; d < NumDir; d++) replay_next[d] = env.partners[d].tx_next_abs - ReplayReach;

    // Flood
    flooding = 1;
    checker_breaks = 1;
    $display("[%0d] %s: flood starts for %0d cycles", env.now, name, FloodCycles);
    fork
      arm_until(env.now + FloodCycles);
      run_rounds(env.now + FloodCycles);
    join
    flooding = 0;
    checker_breaks = 0;
    for (int d = 0; d < NumDir; d++) engine(d).generate_new = 0;

    // Report the flood
    $display("[%0d] %s: flood ends after %0d ARM writes and %0d trigger pulses, at least %0d cycles apart", env.now, name,
             arms, pulses, pulse_gap);
    for (int d = 0; d < NumDir; d++) begin
      string line = $sformatf("%s: dir %0d lost %0d new flits before the monitor and %0d at the far receiver,", name, d,
                              holds[d], far_losses[d]);
      $display("%s %0d replayed copies spoiled at the tap, %0d starts broken", line, spoiled[d], starts_broken[d]);
    end
    $display("%s: %0d windows of broken starts", name, break_windows);
    if (pulses != arms) fail($sformatf("%0d ARM writes gave %0d trigger pulses, one each expected", arms, pulses));
    if (pulse_gap < ArmPeriod) begin
      fail($sformatf("trigger pulses came %0d cycles apart, the flood keeps %0d", pulse_gap, ArmPeriod));
    end

    // Drain
    finish_traffic();
    wait_cycles(QuietCycles);
    take_unpresented();
    stop_steps();
  endtask

  // Map a counted code and direction to its merger queue
  function int queue_of(int c, int d);
    case (codes[c])
      EV_FLIT_UNCORRECTABLE, EV_FLIT_MISCORRECTED, EV_FLIT_CRC_ERROR: return QueueCrc;
      EV_FLIT_RESERVED, EV_ACK_UNSENT: return QueueTracker;
      EV_REPLAY_MISMATCH, EV_REPLAY_UNSENT: return QueueMatcher + d;
      EV_FRAMING_ERROR: return QueueFramer + d;
      EV_TRIGGER: return QueueTrigger;
      default: return -1;
    endcase
  endfunction

  virtual task check();
    super.check();

    // Sum the losses of each queue
    queue_lost = '{default: 0};
    foreach (codes[c]) begin
      for (int d = 0; d < NumDir; d++) begin
        int queue = queue_of(c, d);
        if (queue >= 0) queue_lost[queue] += lost[c][d];
      end
    end
    foreach (checker_codes[c]) begin
      for (int d = 0; d < NumDir; d++) queue_lost[QueueChecker + d] += checker_lost[c][d];
    end
    foreach (queue_names[k]) $display("%s: %s lost %0d events", name, env.pad(queue_names[k], 12), queue_lost[k]);

    // Require a loss in the shared queues
    if (queue_lost[QueueCrc] == 0) fail("the CRC checker's queue lost no event");
    if (queue_lost[QueueTrigger] == 0) fail("the trigger's queue lost no event");
    for (int d = 0; d < NumDir; d++) begin
      if (spoiled[d] == 0 || far_losses[d] == 0) fail($sformatf("dir %0d had no spoiled replay", d));
    end
    if (break_windows == 0) fail("the flood broke no start");
  endtask

endclass
