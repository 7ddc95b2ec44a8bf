// Transaction framer unit test

module blm_txn_frame_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;
  import blm_txn_frame_tb_pkg::*;

  localparam dir_t Dir = 1'b1;

  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  logic            flush = 1'b0;
  stream_t         stream = '0;
  ts_t             bound_in = '0;
  ts_t             order_next = '0;
  logic            take = 1'b1;
  logic            ready;
  frame_beat_t     beat;
  logic            evict;
  order_t          bound_out;
  frame_stat_t     stat;
  event_t          frame_event;

  longint unsigned cycle = 0;
  bit              checking = 1'b0;
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  int unsigned     seen_headers = 0;
  int unsigned     seen_skipped = 0;
  int unsigned     seen_errors = 0;
  frame_expect     held                  [$];
  longint unsigned held_arrival          [$];
  bit              head_shown = 1'b0;
  longint unsigned last_leave = 0;
  bit              ready_model = 1'b0;
  int unsigned     reset_hold = 0;
  int unsigned     bound_checks = 0;
  frame_expect     arriving = null;
  frame_expect     stat_expect           [longint unsigned];
  frame_model      model;
  frame_knobs      knobs;
  int unsigned     taken = 0;
  int unsigned     evicted = 0;
  int unsigned     forced = 0;
  bit              last_was_end = 1'b0;
  int unsigned     sent_transactions = 0;
  cover_e          release_case = COV_COUNT;

  always #(ClockPeriod / 2) clk = ~clk;

  // Assert the reset with an edge that the framer's reset stage sees
  initial #1 rst_n = 1'b0;

  always @(posedge clk) cycle++;

  blm_txn_frame #(
      .Dir(Dir)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .rebuild_frame_stream(stream),
      .rebuild_frame_bound (bound_in),
      .check_frame_take    (take),
      .frame_rebuild_ready (ready),
      .frame_check_beat    (beat),
      .frame_check_evict   (evict),
      .frame_check_bound   (bound_out),
      .frame_regs_stat     (stat),
      .frame_event         (frame_event)
  );

  // Stop a run that hangs outside the testbench's own checks
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("watchdog_cycles=%d", limit)) limit = 2_000_000;
    #(limit * ClockPeriod);
    $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= ErrorLimit) $fatal(1, "stopping after %0d errors", errors);
  endfunction

  //--------------------------------------------------------------------------------------------
  // Checks, in the middle of each cycle
  //--------------------------------------------------------------------------------------------

  // Compare the output with the head of the framer's contents. The head is shown at the later of
  // one cycle after its arrival and one cycle after the item before it left, and stays until it
  // is taken or evicted.
  function automatic void check_output();
    frame_expect     expected;
    longint unsigned due;
    bit              show;
    bit              arrives;
    bit              expect_evict;

    checks++;

    // The framer's own reset stage holds it for a few cycles after rst_n rises
    if (reset_hold > 0) begin
      reset_hold--;
      if (beat.valid || frame_event.valid || evict) fail("output while the framer is in reset");
      if (ready !== 1'b0) fail("ready while the framer is in reset");
      ready_model = 1'b0;
      return;
    end

    // A flush shows nothing and discards what is held
    if (flush) begin
      if (beat.valid || frame_event.valid || evict) fail("output in a flush cycle");
      if (ready !== ready_model) fail($sformatf("ready %0b, expected %0b", ready, ready_model));
      discard();
      return;
    end

    expected = null;
    show = 1'b0;
    if (held.size() > 0) begin
      expected = held[0];
      due = held_arrival[0] + Latency;
      if (last_leave + 1 > due) due = last_leave + 1;
      show = head_shown || cycle >= due;
      if (!head_shown && show && cycle != due) fail($sformatf("flit %0d shown late", expected.seq));
    end

    // Beat or marker
    if (!show) begin
      if (beat.valid || beat.hdr_valid != '0 || beat.flit_end || beat.gap) begin
        fail("output with nothing due");
      end
      if (frame_event.valid) fail("event with nothing due");
    end else if (!beat.valid) begin
      fail($sformatf("no output for the beat of flit %0d", expected.seq));
    end else begin
      if (beat.seq != expected.seq) begin
        fail($sformatf("seq %0d, expected %0d", beat.seq, expected.seq));
      end
      if (beat.gap != expected.gap) begin
        fail($sformatf("gap %0b, expected %0b", beat.gap, expected.gap));
      end
      if (beat.flit_end != expected.flit_end) begin
        fail($sformatf("flit_end %0b, expected %0b", beat.flit_end, expected.flit_end));
      end
      if (beat.ts != expected.ts) fail($sformatf("ts %0h, expected %0h", beat.ts, expected.ts));
      if (beat.ot != expected.ot) fail($sformatf("ot %0h, expected %0h", beat.ot, expected.ot));
      if (beat.hdr_valid != expected.hdr_valid) begin
        fail($sformatf(
             "flit %0d: hdr_valid %04h, expected %04h",
             expected.seq,
             beat.hdr_valid,
             expected.hdr_valid
             ));
      end
      for (int slot = 0; slot < FrameSlots; slot++) begin
        if (expected.hdr_valid[slot] && beat.hdr[slot] != expected.hdr[slot]) begin
          fail($sformatf(
               "flit %0d slot %0d: header %08h, expected %08h",
               expected.seq,
               slot,
               beat.hdr[slot],
               expected.hdr[slot]
               ));
        end
      end

      // Framing error, with the first showing of beat 3 only
      if (frame_event.valid != (expected.error && !head_shown)) begin
        fail($sformatf(
             "flit %0d: event %0b, expected %0b",
             expected.seq,
             frame_event.valid,
             expected.error && !head_shown
             ));
      end else if (frame_event.valid) begin
        if (frame_event.code != EV_FRAMING_ERROR || frame_event.dir != Dir ||
            frame_event.seq != expected.seq || frame_event.ts != expected.ts ||
            frame_event.count != 8'd1) begin
          fail($sformatf(
               "event code %0h dir %0d seq %0d ts %0h count %0d, expected flit %0d ts %0h",
               frame_event.code,
               frame_event.dir,
               frame_event.seq,
               frame_event.ts,
               frame_event.count,
               expected.seq,
               expected.ts
               ));
        end
      end
      if (!head_shown) stat_expect[cycle+1] = expected;
      if (head_shown) model.reached[COV_HELD]++;
      head_shown = 1'b1;
    end

    // The bound is the order time of the oldest item behind the output, else the rebuilder's
    begin
      order_t expected_bound;
      expected_bound = (held.size() >= 2) ? held[1].ot : bound_in[31:0];
      bound_checks++;
      if (bound_out !== expected_bound) begin
        fail($sformatf("bound %0h, expected %0h with %0d held", bound_out, expected_bound,
                       held.size()));
      end
    end

    // The registered ready follows the places held and the item that may be on its way
    if (ready !== ready_model) fail($sformatf("ready %0b, expected %0b", ready, ready_model));

    // An item that arrives while every place is held evicts the output
    arrives = stream.valid && !flush;
    expect_evict = arrives && held.size() == Places;
    if (evict !== expect_evict) fail($sformatf("evict %0b, expected %0b", evict, expect_evict));

    // Leave, then arrive
    if (show && (take || evict)) begin
      if (evict && !take) begin
        evicted++;
        model.reached[COV_EVICT]++;
      end else begin
        taken++;
      end
      void'(held.pop_front());
      void'(held_arrival.pop_front());
      head_shown = 1'b0;
      last_leave = cycle;
    end
    if (arrives) begin
      if (arriving == null) fail("an item arrived with no expectation");
      else begin
        arriving.ts = stream.ts;
        arriving.ot = stream.ot[31:0];
        held.push_back(arriving);
        held_arrival.push_back(cycle);
      end
    end
    if (held.size() > Places) fail($sformatf("%0d items held", held.size()));
    ready_model = (held.size() + ready_model) < Places;
  endfunction

  function automatic void check_stat();
    frame_expect expected;
    int unsigned headers;
    int unsigned skipped;
    bit          error;
    expected = stat_expect.exists(cycle) ? stat_expect[cycle] : null;
    stat_expect.delete(cycle);
    headers = (expected == null) ? 0 : expected.headers();
    skipped = (expected == null) ? 0 : expected.skipped;
    error   = (expected == null) ? 1'b0 : expected.error;
    if (stat.headers != headers || stat.skipped != skipped || stat.framing_error != error) begin
      fail($sformatf(
           "statistics %0d headers, %0d skipped, error %0b; expected %0d, %0d, %0b",
           stat.headers,
           stat.skipped,
           stat.framing_error,
           headers,
           skipped,
           error
           ));
    end
    seen_headers += stat.headers;
    seen_skipped += stat.skipped;
    seen_errors += stat.framing_error;
  endfunction

  always @(negedge clk) begin
    if (checking && rst_n) begin
      check_output();
      check_stat();
    end
  end

  //--------------------------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------------------------

  // Move the rebuilder's bound up now and then, never past the next item's order time
  task automatic next_cycle();
    ts_t lag;
    @(posedge clk);
    #1;
    release_case = COV_COUNT;
    take = $urandom_range(99) < knobs.take_percent;
    lag = ts_t'($urandom_range(3));
    if ($urandom_range(3) == 0 && order_next - lag > bound_in) bound_in = order_next - lag;
  endtask

  // Restart the order times lower, as the rebuilder does after a reset or a flush
  function automatic void restart_order();
    order_next = order_next - ts_t'($urandom_range(200));
    bound_in   = order_next - ts_t'($urandom_range(3));
  endfunction

  // Present one item when the framer is ready, or now on a forced release
  task automatic drive(stream_t item, frame_expect expected);
    bit force_now;
    bit out_of_reset;

    // Send nothing while the framer's reset stage holds it, as the rebuilder has nothing then.
    // Half the time, drive in its first cycle out of reset although the ready is still low.
    out_of_reset = reset_hold > 0;
    while (reset_hold > 0) begin
      next_cycle();
      last_was_end = 1'b0;
    end
    force_now = $urandom_range(99) < knobs.force_percent || (out_of_reset && $urandom_range(1));
    if (out_of_reset && !ready && force_now) release_case = COV_AFTER_RESET;
    while (!ready && !force_now) begin
      next_cycle();
      last_was_end = 1'b0;
    end
    if (!ready) begin
      forced++;
      model.reached[COV_FORCED]++;
    end
    if (item.valid && item.kind == STREAM_FLIT && item.idx == '0 && last_was_end) begin
      model.reached[COV_BACK_TO_BACK]++;
    end
    last_was_end = item.valid && item.kind == STREAM_FLIT && item.idx == 2'(BeatsPerFlit - 1);
    if (item.valid && release_case != COV_COUNT) model.reached[release_case]++;
    item.ot  = order_next;
    stream   = item;
    arriving = expected;
    next_cycle();
    stream   = '0;
    arriving = null;
    order_next += ts_t'(($urandom_range(9) == 0) ? $urandom_range(60) : $urandom_range(3));
  endtask

  task automatic idle(int unsigned cycles);
    if (cycles > 0) last_was_end = 1'b0;
    repeat (cycles) next_cycle();
  endtask

  // Drop what the framer holds, which a flush or a reset discards
  function automatic void discard();
    longint unsigned keys[$];
    held.delete();
    held_arrival.delete();
    head_shown = 1'b0;
    last_leave = cycle;
    ready_model = 1'b1;
    foreach (stat_expect[due]) if (due > cycle) keys.push_back(due);
    foreach (keys[i]) stat_expect.delete(keys[i]);
  endfunction

  // Flush for one cycle, sometimes with a beat that must be ignored
  task automatic flush_now(stream_t ignored);
    flush  = 1'b1;
    stream = ignored;
    restart_order();
    model.restart();
    model.reached[COV_FLUSH]++;
    next_cycle();
    flush = 1'b0;
    stream = '0;
    last_was_end = 1'b0;
    release_case = COV_AFTER_FLUSH;
  endtask

  // Reset for a few cycles and drive again in the first cycle after it
  task automatic reset_now(int unsigned cycles);
    rst_n  = 1'b0;
    stream = '0;
    discard();
    stat_expect.delete();
    model.restart();
    model.reached[COV_RESET]++;
    repeat (cycles) next_cycle();
    restart_order();
    rst_n = 1'b1;
    discard();
    reset_hold = ResetCycles;
    ready_model = 1'b0;
    last_was_end = 1'b0;
  endtask

  function automatic int unsigned wrong_start(int unsigned start);
    int unsigned pick;
    int unsigned value;
    pick = $urandom_range(3);
    do begin
      if (pick == 0) value = NoStart;
      else if (pick == 1) value = $urandom_range(NoStart - 1, PayloadDwords);
      else value = $urandom_range(PayloadDwords - 1);
      pick = $urandom_range(3);
    end while (value == start);
    return value;
  endfunction

  task automatic run_traffic(frame_knobs knobs);
    frame_source source;
    frame_flit   flit;
    frame_expect beats         [BeatsPerFlit];
    seq_t        seq;
    seq_t        first_missing;
    int unsigned missing;
    int unsigned flush_beat;
    int unsigned reset_beat;
    ts_t         ts_base;
    stream_t     item;

    source = new(knobs);
    seq = seq_t'($urandom());
    ts_base = {$urandom(), $urandom()} >> 2;

    for (int unsigned count = 0; count < knobs.flits; count++) begin
      // Leave out flits behind a marker, as the rebuilder does for a gap
      if ($urandom_range(99) < knobs.gap_percent) begin
        first_missing = seq;
        missing = $urandom_range(3, 1);
        repeat (missing) begin
          void'(source.next_flit(seq, '0));
          seq++;
        end
        item = '0;
        item.valid = 1'b1;
        item.kind = STREAM_GAP;
        item.seq = first_missing;
        item.count = (SeqW + 1)'(missing);
        item.reason = gap_reason_e'($urandom_range(3, 1));
        item.ts = ts_base + cycle;
        drive(item, model.marker(first_missing));
        idle($urandom_range(99) < knobs.flit_pause_percent ? $urandom_range(3) : 0);
      end

      // Build the flit, sometimes with a wrong start offset
      flit = source.next_flit(seq, ts_base + cycle);
      seq++;
      if ($urandom_range(99) < knobs.bad_start_percent) flit.start = wrong_start(flit.true_start);
      model.flit(flit, beats);

      flush_beat = ($urandom_range(99) < knobs.flush_percent) ? $urandom_range(BeatsPerFlit) : 99;
      reset_beat = ($urandom_range(99) < knobs.reset_percent) ? $urandom_range(BeatsPerFlit) : 99;

      for (int unsigned b = 0; b < BeatsPerFlit; b++) begin
        if (b == flush_beat) begin
          flush_now($urandom_range(1) ? flit.beat(b) : '0);
          break;
        end
        if (b == reset_beat) begin
          reset_now($urandom_range(4, 1));
          break;
        end
        if (b > 0 && $urandom_range(99) < knobs.spacing_percent) begin
          idle($urandom_range(3, 1));
          model.reached[COV_SPACED]++;
        end
        drive(flit.beat(b), beats[b]);
      end
      if (flush_beat == BeatsPerFlit) flush_now('0);
      if (reset_beat == BeatsPerFlit) reset_now($urandom_range(4, 1));

      idle($urandom_range(99) < knobs.flit_pause_percent ? $urandom_range(6, 1) : 0);

      sent_transactions = source.transactions;
      if ((count + 1) % 1000 == 0) begin
        $display("[frame] %0d flits, %0d headers framed, %0d framing errors, %0d skipped",
                 count + 1, model.emitted, model.errors, model.skipped);
      end
    end
  endtask

  //--------------------------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------------------------

  function automatic frame_knobs pick_test(string name);
    knobs = new();
    if (!$value$plusargs("flits=%d", knobs.flits)) knobs.flits = 3000;
    case (name)
      // Mixed traffic with a few faults
      "random": begin
        knobs.gap_percent = 3;
        knobs.bad_start_percent = 2;
        knobs.bad_length_percent = 1;
        foreach (knobs.must_reach[c]) knobs.must_reach[c] = 1'b1;
        knobs.must_reach[COV_FULL_BEAT] = 1'b0;
        knobs.must_reach[COV_FLUSH] = 1'b0;
        knobs.must_reach[COV_RESET] = 1'b0;
        knobs.must_reach[COV_AFTER_FLUSH] = 1'b0;
        knobs.must_reach[COV_AFTER_RESET] = 1'b0;
      end

      // One-dword reads and short writes, one beat per cycle
      "dense": begin
        knobs.weight_write = 10;
        knobs.weight_read = 90;
        knobs.weight_completion = 0;
        knobs.weight_credit = 0;
        knobs.weight_nop = 0;
        knobs.long_percent = 0;
        knobs.spacing_percent = 0;
        knobs.flit_pause_percent = 0;
        knobs.must_reach[COV_FULL_BEAT] = 1'b1;
        knobs.must_reach[COV_BACK_TO_BACK] = 1'b1;
        knobs.must_reach[COV_STRADDLE_1] = 1'b1;
        knobs.must_reach[COV_STRADDLE_2] = 1'b1;
        knobs.must_reach[COV_STRADDLE_3] = 1'b1;
      end

      // Transactions of up to 64 data dwords, so many flits hold no header
      "long": begin
        knobs.weight_write = 40;
        knobs.weight_read = 10;
        knobs.weight_completion = 40;
        knobs.weight_credit = 5;
        knobs.weight_nop = 5;
        knobs.long_percent = 100;
        knobs.must_reach[COV_START_NONE] = 1'b1;
        knobs.must_reach[COV_LONG_SPAN] = 1'b1;
      end

      // Wrong start offsets, wrong lengths and missing flits
      "errors": begin
        knobs.long_percent = 30;
        knobs.bad_start_percent = 15;
        knobs.bad_length_percent = 5;
        knobs.gap_percent = 10;
        knobs.must_reach[COV_MISMATCH] = 1'b1;
        knobs.must_reach[COV_MISMATCH_BLIND] = 1'b1;
        knobs.must_reach[COV_ILLEGAL_START] = 1'b1;
        knobs.must_reach[COV_LOST_BLIND] = 1'b1;
        knobs.must_reach[COV_MARKER] = 1'b1;
      end

      // Flushes and resets in mid-traffic
      "reset": begin
        knobs.bad_start_percent = 3;
        knobs.gap_percent = 3;
        knobs.flush_percent = 4;
        knobs.reset_percent = 3;
        knobs.must_reach[COV_FLUSH] = 1'b1;
        knobs.must_reach[COV_RESET] = 1'b1;
        knobs.must_reach[COV_AFTER_FLUSH] = 1'b1;
        knobs.must_reach[COV_AFTER_RESET] = 1'b1;
        knobs.must_reach[COV_MISMATCH] = 1'b1;
      end

      // Heavy backpressure, with releases that go ahead without the ready
      "backpressure": begin
        knobs.gap_percent = 3;
        knobs.bad_start_percent = 2;
        knobs.spacing_percent = 5;
        knobs.flit_pause_percent = 5;
        knobs.take_percent = 30;
        knobs.force_percent = 25;
        knobs.must_reach[COV_HELD] = 1'b1;
        knobs.must_reach[COV_FORCED] = 1'b1;
        knobs.must_reach[COV_EVICT] = 1'b1;
        knobs.must_reach[COV_MARKER] = 1'b1;
      end

      default: $fatal(1, "unknown test %s", name);
    endcase
    return knobs;
  endfunction

  initial begin
    string      name;
    cover_e     item;

    if (!$value$plusargs("test=%s", name)) name = "random";
    void'(pick_test(name));
    model = new();
    model.restart();
    $display("[frame] test %s, %0d flits", name, knobs.flits);

    // Leave reset and start checking, with order times that cross 2^32 during the run
    order_next = 64'hFFFF_C000 + ts_t'($urandom_range(4095));
    bound_in = order_next;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    reset_hold = ResetCycles;
    checking = 1'b1;
    next_cycle();

    run_traffic(knobs);
    for (int unsigned wait_cycles = 0; held.size() != 0 && wait_cycles < DrainLimit; wait_cycles++) begin
      next_cycle();
    end
    idle(2);

    // Every expected output must have been seen
    if (held.size() != 0) fail($sformatf("%0d outputs never seen", held.size()));
    if (stat_expect.size() != 0) fail($sformatf("%0d statistics never seen", stat_expect.size()));
    if (knobs.flush_percent == 0 && knobs.reset_percent == 0) begin
      if (seen_headers != model.emitted || seen_skipped != model.skipped ||
          seen_errors != model.errors) begin
        fail($sformatf(
             "totals %0d headers, %0d skipped, %0d errors; model %0d, %0d, %0d",
             seen_headers,
             seen_skipped,
             seen_errors,
             model.emitted,
             model.skipped,
             model.errors
             ));
      end
    end

    // The run must reach the cases its test is for
    for (int c = 0; c < COV_COUNT; c++) begin
      item = cover_e'(c);
      if (knobs.must_reach[c] && model.reached[c] == 0)
        fail($sformatf("%s never reached", item.name()));
    end

    $display("[frame] %0d flits and %0d markers delivered, %0d transactions sent", model.flits,
             model.markers, sent_transactions);
    $display("[frame] framer counted %0d headers, %0d skipped, %0d framing errors", seen_headers,
             seen_skipped, seen_errors);
    $display("[frame] %0d items taken, %0d evicted, %0d driven without the ready", taken, evicted,
             forced);
    for (int c = 0; c < COV_COUNT; c++) begin
      item = cover_e'(c);
      $display("[frame] reached %s %0d times", item.name(), model.reached[c]);
    end
    $display("[frame] %0d bound checks, order times ended at %0h", bound_checks, order_next);
    $display("%0d checks, %0d failed", checks, errors);
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
