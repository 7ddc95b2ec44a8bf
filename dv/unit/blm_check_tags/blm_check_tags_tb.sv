// Outstanding-read table unit test

module blm_check_tags_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;
  import blm_check_pkg::*;

  localparam int unsigned Tags = 256;
  localparam int unsigned SweepDeadline = 100;
  localparam int unsigned AccessDeadline = 8;
  localparam int unsigned SpanSpacing = 8;

  typedef struct {
    bit cpl;
    int unsigned tag;
    int unsigned len_m1;
    int unsigned requester;
  } op_t;

  typedef struct {
    bit          valid;
    longint      read_time;
    int unsigned len_m1;
    int unsigned fold;
    int unsigned seq;
  } model_entry_t;

  typedef struct {
    int unsigned seq;
    longint      due;
    longint      deadline;
  } expected_timeout_t;

  // Table under test
  logic                                         clk = 1'b0;
  logic                                         rst_n = 1'b0;
  logic                                         clear = 1'b0;
  order_t                                       clear_ot = '0;
  logic                                         tag_en = 1'b1;
  logic                                         aging_on = 1'b1;
  logic          [         4:0]                 tick_shift = 5'd8;
  logic          [TagBanks-1:0]                 access_valid = '0;
  logic          [TagBanks-1:0]                 access_cpl = '0;
  tag_access_t   [TagBanks-1:0]       access = '0;
  wire_seq_t     [TagBanks-1:0]                 access_seq = '0;
  order_t        [TagBanks-1:0]                 access_ot = '0;
  logic                                         cause_valid = 1'b0;
  order_t                                       cause_ot = '0;
  order_t                                       sweep_bound = '0;
  logic                                         timer_taken = 1'b1;
  logic          [TagBanks-1:0]                 service_reserve;
  logic                                         timer_full;
  check_result_e [TagBanks-1:0]                 access_result;
  logic          [TagBanks-1:0]                 length_valid;
  check_result_e [TagBanks-1:0]                 length_result;
  late_event_t                                  timer_event;
  wide_tick_t                                   timer_due_tick;
  order_t                                       timer_due;
  logic                                         timer_unverifiable;
  logic                                         timer_found;

  // Ticks and doubt that the checker shares between its tables, here with one source per bank
  logic                                         aging;
  tick_shift_t                                  shift;
  tick_t                                        bound_tick;
  tick_high_t                                   bound_high;
  tick_t         [TagBanks-1:0]                 access_tick;
  logic          [TagBanks-1:0]                 access_doubt;
  doubt_span_t                                  span_new;
  doubt_span_t                                  span_old;
  logic                                         sweep_advanced;

  // The checker turns a due tick into a time as the timeout leaves
  assign timer_due = tick_start(timer_due_tick, shift);

  blm_check_ticks #(
      .Sources(TagBanks)
  ) u_ticks (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .clear_ot      (clear_ot),
      .aging_on      (aging_on),
      .tick_shift    (tick_shift),
      .cause_valid   (cause_valid),
      .cause_ot      (cause_ot),
      .sweep_bound   (sweep_bound),
      .sweep_advanced(sweep_advanced),
      .source_ot     (access_ot),
      .aging         (aging),
      .shift         (shift),
      .bound_tick    (bound_tick),
      .bound_high    (bound_high),
      .source_tick   (access_tick),
      .source_doubt  (access_doubt),
      .span_new      (span_new),
      .span_old      (span_old)
  );

  blm_check_tags #(
      .Dir(1'b1)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .sweep_stop        (1'b0),
      .tag_en            (tag_en),
      .aging             (aging),
      .bound_tick        (bound_tick),
      .bound_high        (bound_high),
      .span_new          (span_new),
      .span_old          (span_old),
      .access_valid      (access_valid),
      .access_cpl        (access_cpl),
      .access            (access),
      .access_seq        (access_seq),
      .access_tick       (access_tick),
      .access_doubt      (access_doubt),
      .timer_taken       (timer_taken),
      .sweep_advanced    (sweep_advanced),
      .service_reserve   (service_reserve),
      .timer_full        (timer_full),
      .access_result     (access_result),
      .length_valid      (length_valid),
      .length_result     (length_result),
      .timer_event       (timer_event),
      .timer_due_tick    (timer_due_tick),
      .timer_unverifiable(timer_unverifiable),
      .timer_found       (timer_found)
  );

  always #1.176 clk = ~clk;

  // Stimulus state
  longint                           cycle;
  longint                           now_ot;
  longint                           bound_ot;
  int unsigned                      bound_lag;
  int unsigned                      ot_step_max;
  int unsigned                      max_per_cycle;
  int unsigned                      taken_percent;
  int unsigned                      next_seq;
  op_t                              pending               [       $];
  logic              [TagBanks-1:0] reserved_last;
  bit                               full_last;
  longint                           slack_extra;
  int unsigned                      presented_last;

  // Reference model
  model_entry_t                     model                 [    Tags];
  longint                           causes                [       $];
  expected_timeout_t                expected              [       $];
  longint                           doubtful              [       $];
  bit                               length_due            [TagBanks];
  check_result_e                    length_expected       [TagBanks];
  bit                               length_next           [TagBanks];
  check_result_e                    length_next_result    [TagBanks];
  int unsigned                      expected_unverifiable;
  int unsigned                      expected_events;
  int unsigned                      expected_found;

  // Observed
  int unsigned                      seen_events;
  int unsigned                      seen_unverifiable;
  int unsigned                      seen_found;
  int unsigned                      full_cycles;
  int unsigned reuse_fail, reuse_unverifiable;
  int unsigned unexpected_fail, unexpected_unverifiable;
  int unsigned length_fail, length_unverifiable, length_pass;
  int unsigned reserve_seen;
  int          errors;

  function automatic int unsigned doubt_shift();
    return aging_on ? int'(tick_shift) : 8;
  endfunction

  function automatic longint tick_of(longint time_value);
    return time_value >>> doubt_shift();
  endfunction

  function automatic int unsigned fold_of(int unsigned requester);
    return (requester & 12'hFFF) ^ ((requester >> 12) & 4'hF);
  endfunction

  // The latest cause puts every later check up to the end of its seventh tick in doubt
  function automatic bit access_in_doubt(longint t);
    if (causes.size() == 0) return 1'b0;
    return tick_of(t) <= tick_of(causes[$]) + 7;
  endfunction

  // A due time is in doubt when a cause before it covers it
  function automatic bit due_in_doubt(longint due);
    foreach (causes[index]) begin
      if (causes[index] < due && tick_of(due) <= tick_of(causes[index]) + 7) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic check_result_e violation(bit doubt);
    if (!tag_en) return CHECK_PASS;
    return doubt ? CHECK_UNVERIFIABLE : CHECK_FAIL;
  endfunction

  function automatic void expect_timeout(int unsigned tag, longint deadline);
    longint due;
    due = (tick_of(model[tag].read_time) + 4) << doubt_shift();
    model[tag].valid = 1'b0;
    if (!tag_en) return;
    if (due_in_doubt(due)) begin
      expected_unverifiable++;
      doubtful.push_back(deadline);
    end else begin
      expected_events++;
      expected_found++;
      expected.push_back('{seq: model[tag].seq, due: due, deadline: deadline});
    end
  endfunction

  // Apply one access to the model and give the result expected at once
  function automatic check_result_e model_access(op_t op, int unsigned seq, longint t,
                                                 output bit timed_out);
    bit live;
    bit doubt;
    check_result_e result;
    timed_out = aging_on && model[op.tag].valid &&
        tick_of(t) - tick_of(model[op.tag].read_time) >= 4;
    if (timed_out) expect_timeout(op.tag, cycle + AccessDeadline + queue_slack());
    live  = model[op.tag].valid;
    doubt = access_in_doubt(t);
    if (!op.cpl) begin
      result = live ? violation(doubt) : CHECK_PASS;
      model[op.tag] = '{
          valid: 1'b1,
          read_time: t,
          len_m1: op.len_m1,
          fold: fold_of(op.requester),
          seq: seq
      };
    end else begin
      result = live ? CHECK_PASS : violation(doubt);
      if (live) begin
        length_next[tag_bank(8'(op.tag))] = 1'b1;
        length_next_result[tag_bank(8'(op.tag))] =
            (model[op.tag].len_m1 != op.len_m1 || model[op.tag].fold != fold_of(op.requester)) ?
            violation(doubt) : CHECK_PASS;
      end
      model[op.tag].valid = 1'b0;
    end
    return result;
  endfunction

  // Reads whose due time the bound has passed are the sweep's
  function automatic void model_sweep();
    if (!aging_on) return;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      if (model[tag].valid && tick_of(bound_ot) - tick_of(model[tag].read_time) >= 4) begin
        expect_timeout(tag, cycle + SweepDeadline + queue_slack());
      end
    end
  endfunction

  // Time that a timeout may wait behind a slow timer port or a run of pulses
  function automatic longint queue_slack();
    return longint'(doubtful.size()) + ((taken_percent < 100) ? 300 : 0) + slack_extra;
  endfunction

  function automatic logic [31:0] header_of(op_t op);
    return {op.cpl ? 2'd2 : 2'd1, 6'(op.len_m1), 8'(op.tag), 16'(op.requester)};
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Run one cycle: present accesses, then check the outputs before the edge
  task automatic step(bit with_cause = 1'b0, longint cause_time = 0);
    check_result_e                expected_result [TagBanks];
    bit                           expected_reserve[TagBanks];
    logic          [TagBanks-1:0] used;
    bit                           timed_out;
    int unsigned                  bank;

    used = '0;
    access_valid = '0;
    access_cpl = '0;
    for (int index = 0; index < TagBanks; index++) expected_reserve[index] = 1'b0;

    // A full table takes nothing, as the checker holds its reads and completions
    if (full_last && pending.size() > 0) full_cycles++;
    while (pending.size() > 0 && !full_last && $countones(
        used
    ) < max_per_cycle) begin
      bank = tag_bank(8'(pending[0].tag));
      if (used[bank] || reserved_last[bank]) break;
      used[bank] = 1'b1;
      access_valid[bank] = 1'b1;
      access_cpl[bank] = pending[0].cpl;
      access[bank] = tag_access_of(header_of(pending[0]));
      access_seq[bank] = wire_seq_t'(next_seq);
      access_ot[bank] = order_t'(now_ot);
      expected_result[bank] = model_access(pending[0], next_seq % 1024, now_ot, timed_out);
      expected_reserve[bank] = timed_out && tag_en && !pending[0].cpl;
      if (!pending[0].cpl) next_seq++;
      void'(pending.pop_front());
    end

    cause_valid = with_cause;
    cause_ot = order_t'(cause_time);
    if (with_cause) causes.push_back(cause_time);
    sweep_bound = order_t'(bound_ot);
    timer_taken = ($urandom_range(99) < taken_percent);
    model_sweep();

    #0.5;
    for (int index = 0; index < TagBanks; index++) begin
      if (access_valid[index]) begin
        if (access_result[index] !== expected_result[index]) begin
          fail($sformatf(
               "bank %0d %s tag %0d: result %s, expected %s",
               index,
               access_cpl[index] ? "completion" : "read",
               {access[index].row, bank_t'(index)},
               access_result[index].name(),
               expected_result[index].name()
               ));
        end
        if (access_result[index] == CHECK_FAIL) begin
          if (access_cpl[index]) unexpected_fail++;
          else reuse_fail++;
        end
        if (access_result[index] == CHECK_UNVERIFIABLE) begin
          if (access_cpl[index]) unexpected_unverifiable++;
          else reuse_unverifiable++;
        end
        if (expected_reserve[index] && !service_reserve[index]) begin
          fail($sformatf("bank %0d: a read that found a timeout did not reserve its bank", index));
        end
        if (expected_reserve[index]) reserve_seen++;
      end
      if (length_valid[index] !== length_due[index]) begin
        fail($sformatf(
             "bank %0d: length_valid %0b, expected %0b",
             index,
             length_valid[index],
             length_due[index]
             ));
      end else if (length_due[index]) begin
        if (length_result[index] !== length_expected[index]) begin
          fail($sformatf(
               "bank %0d: length result %s, expected %s",
               index,
               length_result[index].name(),
               length_expected[index].name()
               ));
        end
        case (length_result[index])
          CHECK_FAIL: length_fail++;
          CHECK_UNVERIFIABLE: length_unverifiable++;
          default: length_pass++;
        endcase
      end
    end
    check_timer();
    reserved_last  = service_reserve;
    full_last      = timer_full;
    presented_last = $countones(access_valid);

    @(posedge clk);
    #0.1;
    cycle++;
    cause_valid  = 1'b0;
    access_valid = '0;

    // Completions of this cycle are compared in the next one
    for (int index = 0; index < TagBanks; index++) begin
      length_due[index] = length_next[index];
      length_expected[index] = length_next_result[index];
      length_next[index] = 1'b0;
    end
  endtask

  // Match the timer port against the expected timeouts
  task automatic check_timer();
    int found;
    // Pulses carry no identity, so each one settles the most urgent expectation
    if (timer_unverifiable) begin
      seen_unverifiable++;
      if (doubtful.size() == 0) begin
        fail("unverifiable timeout not expected");
      end else begin
        found = 0;
        foreach (doubtful[index]) if (doubtful[index] < doubtful[found]) found = index;
        doubtful.delete(found);
      end
    end
    for (int index = doubtful.size() - 1; index >= 0; index--) begin
      if (doubtful[index] < cycle) begin
        fail("unverifiable timeout not counted");
        doubtful.delete(index);
      end
    end
    if (timer_found) seen_found++;
    if (timer_event.valid && timer_taken) begin
      found = -1;
      foreach (expected[index]) begin
        if (found < 0 && expected[index].seq == 32'(timer_event.seq) &&
            order_t'(expected[index].due) == timer_due) begin
          found = index;
        end
      end
      if (timer_event.code != EV_COMPLETION_TIMEOUT || timer_event.dir != 1'b1) begin
        fail($sformatf("timer event code %s dir %0d", timer_event.code.name(), timer_event.dir));
      end
      if (found < 0) begin
        fail($sformatf("timeout seq %0d due 0x%08h not expected", timer_event.seq, timer_due));
      end else begin
        expected.delete(found);
        seen_events++;
      end
    end
    for (int index = expected.size() - 1; index >= 0; index--) begin
      if (expected[index].deadline < cycle) begin
        fail($sformatf(
             "timeout seq %0d due 0x%08h not reported",
             expected[index].seq,
             order_t'(expected[index].due)
             ));
        expected.delete(index);
      end
    end
  endtask

  // Advance order time and the bound by one cycle
  task automatic tick_time(int unsigned cycles = 1);
    longint bound_next;
    repeat (cycles) begin
      now_ot += (ot_step_max > 1) ? $urandom_range(ot_step_max, 1) : 1;
      bound_next = now_ot - bound_lag;
      if (bound_next > bound_ot) bound_ot = bound_next;
      step();
    end
  endtask

  task automatic issue(bit cpl, int unsigned tag, int unsigned len_m1 = 0,
                       int unsigned requester = 16'h0100);
    pending.push_back('{cpl: cpl, tag: tag, len_m1: len_m1, requester: requester});
  endtask

  // Present every pending access, a cycle of order time each
  task automatic drain();
    while (pending.size() > 0) tick_time();
  endtask

  task automatic cause_at_now();
    now_ot += 1;
    if (now_ot - bound_lag > bound_ot) bound_ot = now_ot - bound_lag;
    step(1'b1, now_ot);
  endtask

  // Wait until every expected timeout and pulse has left
  task automatic settle();
    int unsigned guard;
    guard = 0;
    while ((expected.size() > 0 || doubtful.size() > 0 || seen_found < expected_found) &&
           guard < 4000) begin
      tick_time();
      guard++;
    end
    if (guard >= 4000) fail("timeouts did not settle");
  endtask

  task automatic flush();
    settle();
    clear = 1'b1;
    clear_ot = order_t'(now_ot);
    for (int unsigned tag = 0; tag < Tags; tag++) model[tag].valid = 1'b0;
    causes.push_back(now_ot);
    step();
    clear = 1'b0;
  endtask

  task automatic reset_all(int unsigned shift, longint start_ot);
    rst_n = 1'b0;
    clear = 1'b0;
    tick_shift = 5'(shift);
    aging_on = 1'b1;
    tag_en = 1'b1;
    now_ot = start_ot;
    bound_ot = start_ot;
    bound_lag = 0;
    ot_step_max = 1;
    max_per_cycle = TagBanks;
    taken_percent = 100;
    slack_extra = 0;
    reserved_last = '0;
    full_last = 1'b0;
    pending.delete();
    causes.delete();
    expected.delete();
    doubtful.delete();
    for (int unsigned tag = 0; tag < Tags; tag++) model[tag] = '{default: 0};
    for (int index = 0; index < TagBanks; index++) begin
      length_due[index]  = 1'b0;
      length_next[index] = 1'b0;
    end
    sweep_bound = order_t'(bound_ot);
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1;
  endtask

  task automatic expect_count(string what, int unsigned seen, int unsigned wanted);
    if (seen != wanted) fail($sformatf("%s: %0d, expected %0d", what, seen, wanted));
    else $display("check: %s %0d as expected", what, seen);
  endtask

  function automatic void clear_counts();
    reuse_fail = 0;
    reuse_unverifiable = 0;
    unexpected_fail = 0;
    unexpected_unverifiable = 0;
    length_fail = 0;
    length_unverifiable = 0;
    length_pass = 0;
    seen_events = 0;
    seen_unverifiable = 0;
    seen_found = 0;
    full_cycles = 0;
    expected_events = 0;
    expected_found = 0;
    expected_unverifiable = 0;
    reserve_seen = 0;
  endfunction

  // Reuse, unexpected completions and length errors, back to back on one tag
  task automatic test_basic();
    $display("basic: reuse, unexpected completion and length checks");
    reset_all(8, 64'h1000);
    clear_counts();
    issue(0, 5, 3);
    issue(0, 5, 3);
    issue(1, 5, 3);
    issue(1, 5, 3);
    issue(1, 9, 0);
    issue(0, 10, 3, 16'h1234);
    issue(1, 10, 4, 16'h1234);
    issue(0, 11, 7, 16'h1234);
    issue(1, 11, 7, 16'h0235);
    issue(0, 15, 7, 16'h1234);
    issue(1, 15, 7, 16'h1235);
    for (int unsigned tag = 32; tag < 36; tag++) issue(0, tag, tag % 64);
    for (int unsigned tag = 32; tag < 36; tag++) issue(1, tag, tag % 64);
    for (int unsigned tag = 40; tag < 44; tag++) issue(0, tag, 1);
    for (int unsigned tag = 40; tag < 44; tag++) issue(0, tag, 2);
    for (int unsigned tag = 40; tag < 44; tag++) issue(1, tag, 2);
    drain();
    tick_time(4);
    expect_count("reuse failures", reuse_fail, 5);
    expect_count("unexpected completions", unexpected_fail, 2);
    expect_count("length errors", length_fail, 2);
    expect_count("length passes", length_pass, 10);
  endtask

  // Reads left without completions time out through the sweep
  task automatic test_sweep();
    $display("sweep: timeouts found by the sweep");
    reset_all(8, 64'h2345);
    clear_counts();
    for (int unsigned tag = 0; tag < 8; tag++) issue(0, tag * 29 % 256, 1);
    drain();
    tick_time(4 * 256 + SweepDeadline);
    settle();
    expect_count("timeouts reported", seen_events, 8);
    expect_count("unverifiable timeouts", seen_unverifiable, 0);
  endtask

  // Accesses ahead of the bound find timeouts before the sweep does
  task automatic test_access_timeout();
    $display("access: timeouts found by reads and completions");
    reset_all(8, 64'h4000);
    clear_counts();
    bound_lag = 400;
    issue(0, 20, 1);
    issue(0, 21, 1);
    issue(0, 22, 1);
    drain();
    tick_time(4 * 256 - 2);

    // Reads written two ticks ahead of the bound are not timed out by the sweep
    issue(0, 23, 1);
    issue(0, 27, 1);
    issue(1, 20, 1);
    issue(0, 21, 2);
    issue(1, 21, 2);
    drain();
    bound_lag = 0;
    tick_time(4 * 256 + SweepDeadline);
    settle();
    expect_count("unexpected completions", unexpected_fail, 1);
    expect_count("reservations of reads that found a timeout", reserve_seen, 1);
    expect_count("timeouts reported", seen_events, 5);
    expect_count("length passes", length_pass, 1);
  endtask

  // Doubt windows of causes and of a flush
  task automatic test_doubt();
    longint cause_time;
    $display("doubt: windows of causes, timeouts due in and out of them");
    reset_all(8, 64'h10000);
    clear_counts();
    cause_at_now();
    cause_time = now_ot;
    issue(1, 1, 0);
    drain();
    tick_time(256 * 8 - (cause_time % 256) - 4);
    issue(1, 2, 0);
    drain();
    tick_time(8);
    issue(1, 3, 0);
    drain();
    expect_count("unverifiable unexpected completions", unexpected_unverifiable, 2);
    expect_count("unexpected completions", unexpected_fail, 1);

    // A read due exactly at a cause is not in its doubt, one due a cycle after it is
    while (now_ot % 256 != 255) tick_time();
    issue(0, 50, 0);
    drain();
    while (now_ot % 256 != 255) tick_time();
    issue(0, 51, 0);
    drain();
    tick_time(3 * 256 - 1);
    cause_at_now();
    if (now_ot % 256 != 0) fail("the cause is not at a tick boundary");
    tick_time(SweepDeadline + 300);
    settle();
    expect_count("timeouts reported", seen_events, 1);
    expect_count("unverifiable timeouts", seen_unverifiable, 1);

    // Reuse and length in doubt
    cause_at_now();
    issue(0, 60, 1);
    issue(0, 60, 1);
    issue(1, 60, 2);
    drain();
    tick_time(2);
    expect_count("unverifiable reuses", reuse_unverifiable, 1);
    expect_count("unverifiable length errors", length_unverifiable, 1);
  endtask

  // A flush empties the table and puts what follows in doubt
  task automatic test_flush();
    $display("flush: table cleared, later checks in doubt");
    reset_all(9, 64'h20000);
    clear_counts();
    for (int unsigned tag = 100; tag < 110; tag++) issue(0, tag, 1);
    drain();
    tick_time(5);
    flush();
    issue(1, 100, 1);
    issue(0, 101, 1);
    issue(1, 101, 1);
    drain();
    tick_time(512 * 9);
    issue(1, 102, 1);
    issue(0, 103, 1);
    issue(0, 103, 1);
    drain();
    tick_time(512 * 5 + SweepDeadline);
    settle();
    expect_count("unverifiable unexpected completions", unexpected_unverifiable, 1);
    expect_count("unexpected completions", unexpected_fail, 1);
    expect_count("reuse failures", reuse_fail, 1);
    expect_count("timeouts reported", seen_events, 1);
  endtask

  // Disabled checks pass and count nothing, and the table keeps up
  task automatic test_disabled();
    $display("disabled: tag checks off, table kept up to date");
    reset_all(8, 64'h30000);
    clear_counts();
    tag_en = 1'b0;
    issue(0, 7, 1);
    issue(0, 7, 2);
    issue(1, 8, 1);
    issue(0, 9, 1);
    drain();
    tick_time(256 * 5 + SweepDeadline);
    issue(0, 12, 4);
    drain();
    tag_en = 1'b1;
    issue(1, 7, 1);
    issue(1, 12, 4);
    drain();
    tick_time(3);
    settle();
    expect_count("reuse failures", reuse_fail, 0);
    expect_count("unexpected completions", unexpected_fail, 1);
    expect_count("length passes", length_pass, 1);
    expect_count("timeouts reported", seen_events, 0);
  endtask

  // A blocked timer port fills the queue of four, and the sweep waits for room
  task automatic test_blocked();
    $display("blocked: timer queue full, the sweep waits and no timeout is lost");
    reset_all(8, 64'h40000);
    clear_counts();
    for (int unsigned tag = 0; tag < 24; tag += 4) issue(0, tag, 1);
    drain();
    taken_percent = 0;
    tick_time(4 * 256 + SweepDeadline - 10);
    expect_count("timer event waiting", timer_event.valid, 1);
    expect_count("timeouts counted while the port is blocked", seen_found, 4);
    taken_percent = 100;
    tick_time(20);
    settle();
    expect_count("timeouts reported", seen_events, 6);
    expect_count("timeouts counted", seen_found, 6);
  endtask

  // Consecutive tags lie in four banks and are taken four a cycle. Tags in steps of four share
  // one bank and are taken one a cycle.
  task automatic test_steps();
    int unsigned cycles;
    $display("steps: consecutive tags, four a cycle");
    reset_all(8, 64'h90000);
    clear_counts();
    for (int unsigned tag = 0; tag < 32; tag++) issue(0, tag, tag % 64, 16'h0200 + tag);
    cycles = 0;
    while (pending.size() > 0) begin
      tick_time();
      cycles++;
      if (presented_last != TagBanks) begin
        fail($sformatf("steps: %0d reads taken in one cycle, expected %0d", presented_last, TagBanks
             ));
      end
    end
    expect_count("cycles for 32 consecutive reads", cycles, 8);

    $display("steps: tags in steps of four, one a cycle");
    for (int unsigned tag = 32; tag < 160; tag += 4) issue(0, tag, tag % 64, 16'h0200 + tag);
    cycles = 0;
    while (pending.size() > 0) begin
      tick_time();
      cycles++;
      if (presented_last != 1) begin
        fail($sformatf("steps: %0d reads taken in one cycle, expected 1", presented_last));
      end
    end
    expect_count("cycles for 32 reads in steps of four", cycles, 32);
    for (int unsigned tag = 0; tag < 32; tag++) issue(1, tag, tag % 64, 16'h0200 + tag);
    drain();
    tick_time(2);
    expect_count("length passes", length_pass, 32);
    expect_count("unexpected completions", unexpected_fail, 0);
    tick_time(4 * 256 + SweepDeadline);
    settle();
    expect_count("timeouts reported", seen_events, 32);
  endtask

  // Most of the table times out at once behind a slow timer port while reads and completions of
  // other tags keep coming, and every timeout is reported and counted
  task automatic test_storm();
    $display("storm: 192 timeouts behind a slow timer port, with traffic on other tags");
    reset_all(9, 64'hA0000);
    clear_counts();
    for (int unsigned tag = 0; tag < 192; tag++) issue(0, tag, 1);
    drain();
    slack_extra = 600;
    while (expected.size() == 0) tick_time();
    taken_percent = 50;
    for (int unsigned round = 0; round < 8; round++) begin
      for (int unsigned tag = 192; tag < 256; tag += 8) issue(0, tag + round % 8, 2);
      for (int unsigned tag = 192; tag < 256; tag += 8) issue(1, tag + round % 8, 2);
      drain();
    end
    tick_time(2);
    settle();
    taken_percent = 100;
    $display("storm: accesses held for %0d cycles while the table was full", full_cycles);
    if (full_cycles == 0) fail("storm: the table never held an access");
    expect_count("timeouts reported", seen_events, 192);
    expect_count("timeouts counted", seen_found, 192);
    expect_count("length passes", length_pass, 64);
    expect_count("unexpected completions", unexpected_fail, 0);
  endtask

  // Completions that find timeouts while the queue is full wait until it has room
  task automatic test_full_access();
    $display("full_access: completions that find timeouts wait for room in the queue");
    reset_all(8, 64'hC0000);
    clear_counts();
    bound_lag = 400;
    for (int unsigned tag = 0; tag < 32; tag++) issue(0, tag, 1);
    drain();
    tick_time(4 * 256 + 8);
    taken_percent = 0;
    for (int unsigned tag = 0; tag < 32; tag++) issue(1, tag, 1);
    tick_time(50);
    expect_count("completions waiting behind the full queue", pending.size(), 28);
    taken_percent = 100;
    drain();
    tick_time(2);
    settle();
    if (full_cycles == 0) fail("full_access: no completion waited");
    expect_count("unexpected completions", unexpected_fail, 32);
    expect_count("timeouts reported", seen_events, 32);
    expect_count("timeouts counted", seen_found, 32);
  endtask

  // Due times rebuilt across a wrap of the tick's low byte, behind and ahead of the bound
  task automatic test_due_wrap();
    $display("due_wrap: due ticks across a wrap of 256 ticks");
    reset_all(8, 64'hFB10);
    clear_counts();
    for (int unsigned tag = 0; tag < 24; tag += 4) issue(0, tag, 1);
    drain();
    while (now_ot < 64'hFF00 - 10) tick_time();
    taken_percent = 0;
    while (now_ot < 64'h10040) tick_time();
    taken_percent = 100;
    tick_time(20);
    settle();
    expect_count("timeouts due in tick 0xFF, reported in tick 0x100", seen_events, 6);

    // A completion two ticks ahead of the bound finds a read due in tick 0x200
    clear_counts();
    while (now_ot < 64'h1FC10) tick_time();
    issue(0, 77, 1);
    drain();
    bound_lag = 300;
    while (now_ot < 64'h20010) tick_time();
    issue(1, 77, 1);
    drain();
    tick_time(4);
    expect_count("unexpected completions", unexpected_fail, 1);
    expect_count("timeouts found ahead of the bound", seen_events, 1);
    bound_lag = 0;
    tick_time(SweepDeadline);
    settle();
  endtask

  // Timeouts waiting in the queue are dropped by a flush and stay counted
  task automatic test_flush_queued();
    int unsigned guard;
    $display("flush_queued: queued timeouts discarded by a flush stay counted");
    reset_all(8, 64'hB0000);
    clear_counts();
    for (int unsigned tag = 0; tag < 16; tag += 4) issue(0, tag, 1);
    drain();
    taken_percent = 0;
    guard = 0;
    while (seen_found < 4 && guard < 2000) begin
      tick_time();
      guard++;
    end
    expect_count("timeouts counted before the flush", seen_found, 4);
    expect_count("timer event waiting", timer_event.valid, 1);
    clear = 1'b1;
    clear_ot = order_t'(now_ot);
    for (int unsigned tag = 0; tag < Tags; tag++) model[tag].valid = 1'b0;
    causes.push_back(now_ot);
    expected.delete();
    step();
    clear = 1'b0;
    taken_percent = 100;
    tick_time(50);
    expect_count("timeouts reported after the flush", seen_events, 0);
    expect_count("timeouts counted", seen_found, 4);
  endtask

  // A timeout that arrives as the full queue gives up its head takes the freed slot
  task automatic test_pop_push();
    longint first_due;
    $display("pop_push: push into a full queue in the cycle of a pop");
    reset_all(8, 64'h70000);
    clear_counts();
    bound_lag = 400;
    taken_percent = 0;
    for (int unsigned tag = 0; tag < 4; tag++) issue(0, tag, 1);
    drain();
    first_due = ((now_ot >> 8) + 4) << 8;
    while (now_ot % 256 != 255) tick_time();
    issue(0, 4, 1);
    drain();
    while (now_ot < first_due + 550) tick_time();
    issue(1, 4, 1);
    tick_time();
    taken_percent = 100;
    tick_time();
    taken_percent = 0;
    tick_time(5);
    taken_percent = 100;
    tick_time(20);
    settle();
    expect_count("unexpected completions", unexpected_fail, 1);
    expect_count("timeouts reported", seen_events, 5);
    expect_count("timeouts counted", seen_found, 5);
  endtask

  // The bound jumps past the end of a doubt window while reads due in its last tick still wait
  // for the sweep, which must find them all in doubt
  task automatic test_retire();
    longint cause_tick;
    longint due;
    $display("retire: a window ends while its last timeouts wait for the sweep");
    reset_all(8, 64'h80000);
    clear_counts();
    cause_at_now();
    cause_tick = now_ot >> 8;
    while ((now_ot >> 8) < cause_tick + 3) tick_time();
    for (int unsigned row = 0; row < 64; row++) issue(0, row * 4, 1);
    drain();
    due = (cause_tick + 7) << 8;
    bound_lag = 300;
    while (now_ot < due + 280) tick_time();
    bound_lag = 0;
    tick_time(SweepDeadline + 100);
    settle();
    expect_count("unverifiable timeouts", seen_unverifiable, 64);
    expect_count("timeouts reported", seen_events, 0);
  endtask

  // Aging stopped: nothing times out, doubt in periods of 256
  task automatic test_stopped();
    $display("stopped: no timeouts while aging is stopped");
    reset_all(12, 64'h50000);
    aging_on = 1'b0;
    clear_counts();
    issue(0, 70, 1);
    drain();
    tick_time(8 * 4096);
    issue(1, 70, 1);
    cause_at_now();
    issue(1, 71, 1);
    drain();
    tick_time(256 * 8);
    issue(1, 72, 1);
    drain();
    tick_time(SweepDeadline);
    settle();
    expect_count("timeouts reported", seen_events, 0);
    expect_count("length passes", length_pass, 1);
    expect_count("unverifiable unexpected completions", unexpected_unverifiable, 1);
    expect_count("unexpected completions", unexpected_fail, 1);
  endtask

  // A reset in mid-traffic empties the table, and the first cycle after it already checks
  task automatic test_reset();
    $display("reset: reset under traffic, access in the first cycle after it");
    reset_all(9, 64'h60000);
    clear_counts();
    for (int unsigned tag = 0; tag < 16; tag++) issue(0, tag, 2);
    for (int unsigned tag = 0; tag < 16; tag++) issue(1, tag, 2);
    repeat (3) tick_time();
    #0.5;
    rst_n = 1'b0;
    pending.delete();
    expected.delete();
    doubtful.delete();
    for (int unsigned tag = 0; tag < Tags; tag++) model[tag].valid = 1'b0;
    for (int index = 0; index < TagBanks; index++) begin
      length_due[index]  = 1'b0;
      length_next[index] = 1'b0;
    end
    reserved_last = '0;
    full_last = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    clear_counts();
    issue(1, 0, 2);
    issue(0, 1, 3);
    issue(0, 2, 3);
    step();
    issue(1, 1, 3);
    drain();
    tick_time(4 * 512 + SweepDeadline);
    settle();
    expect_count("unexpected completions", unexpected_fail, 1);
    expect_count("length passes", length_pass, 1);
    expect_count("timeouts reported", seen_events, 1);
  endtask

  // A second cause eight ticks after the first, in the tick where the first window has just
  // ended, opens a new window while the first one still waits to retire. A read issued in tick k
  // after the first cause is due at the start of tick k + 4, so due ticks 4 to 7 and 9 to 15 are
  // in doubt and 8 and 16 to 19 are not. The read due in tick 7 is found by the sweep only after
  // the second cause, when the first window has moved to the older span.
  task automatic test_spans();
    longint first_tick;
    $display("spans: two causes %0d ticks apart, a read due in every tick", SpanSpacing);
    reset_all(8, 64'h90000);
    clear_counts();
    bound_lag = 300;
    first_tick = (now_ot >> 8) + 1;

    // Place the causes and one read in every tick
    for (int unsigned k = 0; k < 2 * SpanSpacing; k++) begin
      while ((now_ot >> 8) < first_tick + k) tick_time();
      if (k % SpanSpacing == 0) begin
        cause_at_now();
        $display("spans: cause at order time 0x%0h", now_ot);
      end
      issue(0, 100 + k, 1);
      drain();
    end

    // Let the sweep find every read
    while ((now_ot >> 8) < first_tick + 2 * SpanSpacing + 4) tick_time();
    bound_lag = 0;
    tick_time(SweepDeadline);
    settle();
    expect_count("unverifiable timeouts", seen_unverifiable, 11);
    expect_count("timeouts reported", seen_events, 5);
  endtask

  // Random traffic on few tags, with causes, flushes, lag and a slow timer port
  task automatic test_random(longint start_ot, int unsigned cycles);
    int unsigned shift;
    if (!$value$plusargs("shift=%d", shift)) shift = $urandom_range(9, 8);
    $display("random: %0d cycles, period %0d, start 0x%0h", cycles, 1 << shift, start_ot);
    reset_all(shift, start_ot);
    clear_counts();
    bound_lag   = $urandom_range(200, 0);
    ot_step_max = 2;
    for (int unsigned index = 0; index < cycles; index++) begin
      int unsigned roll;
      roll = $urandom_range(10000 * ((shift > 9) ? (1 << (shift - 8)) : 1) - 1);
      taken_percent = (index % 4000 < 3000) ? 100 : 40;
      // Busy tags see reuse and completions, the others keep reads long enough to time out
      // Longer periods get sparser traffic, so that idle reads still reach their due time
      if (pending.size() < 8 && (shift <= 9 || $urandom_range((1 << (shift - 7)) - 1) == 0)) begin
        repeat ($urandom_range(
            4
        )) begin
          if ($urandom_range(9) < 6) begin
            issue($urandom_range(1), $urandom_range(47), $urandom_range(3), $urandom_range(3));
          end else begin
            issue($urandom_range(9) < 3, $urandom_range(255, 48), $urandom_range(3), $urandom_range(
                  3));
          end
        end
      end
      max_per_cycle = $urandom_range(TagBanks, 1);
      if (roll < 3) begin
        cause_at_now();
      end else if (roll < 4) begin
        drain();
        flush();
      end else if (roll < 60) begin
        bound_lag = $urandom_range(300, 0);
        tick_time();
      end else begin
        tick_time();
      end
    end
    drain();
    tick_time(SweepDeadline);
    settle();
    $display("random: %0d reuses, %0d unexpected, %0d length errors", reuse_fail, unexpected_fail,
             length_fail);
    $display("random: %0d timeouts, %0d counted, %0d unverifiable, %0d cycles held full",
             seen_events, seen_found, seen_unverifiable, full_cycles);
    expect_count("timeouts reported", seen_events, expected_events);
    expect_count("timeouts counted", seen_found, expected_found);
    expect_count("unverifiable timeouts", seen_unverifiable, expected_unverifiable);
    if (seen_events == 0) fail("random traffic reported no timeout");
  endtask

  initial begin
    string test_name;
    errors = 0;
    cycle = 0;
    next_seq = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    $display("blm_check_tags_tb: test %s", test_name);
    case (test_name)
      "directed": begin
        test_basic();
        test_sweep();
        test_access_timeout();
        test_doubt();
        test_flush();
        test_disabled();
        test_blocked();
        test_pop_push();
        test_retire();
        test_stopped();
        test_reset();
        test_steps();
        test_storm();
        test_full_access();
        test_due_wrap();
        test_flush_queued();
      end
      "random": test_random(64'h100, 60000);
      "long":   test_random(64'h100, 200000);
      "wrap":   test_random(64'hFFFF_C000, 40000);
      "spans":  test_spans();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
