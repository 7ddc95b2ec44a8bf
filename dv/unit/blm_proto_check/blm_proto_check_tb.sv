// Protocol checker unit test

module blm_proto_check_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;
  import blm_check_pkg::*;

  // Arrival times lie a little below the time the checker reports against
  localparam longint TsBase = 64'h1_0000_0000;

  typedef struct {
    bit          gap;
    bit          flit_end;
    int          seq;
    longint      ts;
    int          ot;
    int          count;
    logic [31:0] hdr[FrameSlots];
  } item_s;

  typedef struct {
    int          dir;
    int          ot;
    logic [31:0] hdr;
    longint      cycle;
  } applied_s;

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  cfg_check_t cfg;
  ts_t now;
  frame_beat_t [NumDir-1:0] beat;
  logic [NumDir-1:0] evict;
  order_t [NumDir-1:0] bound;
  logic [NumDir-1:0] take;
  txn_slots_t [NumDir-1:0] trig_txn;
  check_stat_t [NumDir-1:0] stat;
  event_t [NumDir-1:0] check_event;
  event_t timer_event;

  item_s items[NumDir][$];
  int idle_bound[NumDir];
  logic [NumDir-1:0] evict_request;
  applied_s applied[$];
  applied_s accessed[$];
  event_t events[$];
  longint event_cycles[$];
  longint flit_end_cycles[$];
  int causes;
  longint cycle;
  int errors;

  // Statistics totals per direction
  int unchecked_total[NumDir];
  int overflow_total[NumDir];
  int reuse_total[NumDir];
  int unexpected_total[NumDir];
  int length_total[NumDir];
  int unverifiable_total[NumDir];
  int trig_total[NumDir];

  blm_proto_check dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .cfg_check        (cfg),
      .now              (now),
      .frame_check_beat (beat),
      .frame_check_evict(evict),
      .frame_check_bound(bound),
      .check_frame_take (take),
      .check_trig_txn   (trig_txn),
      .check_regs_stat  (stat),
      .check_event      (check_event),
      .check_timer_event(timer_event)
  );

  always #1 clk = !clk;

  // Header dwords
  function automatic logic [31:0] write_hdr(int len_m1, int requester);
    return {2'd0, 6'(len_m1), 8'd0, 16'(requester)};
  endfunction

  function automatic logic [31:0] read_hdr(int len_m1, int tag, int requester);
    return {2'd1, 6'(len_m1), 8'(tag), 16'(requester)};
  endfunction

  function automatic logic [31:0] cpl_hdr(int len_m1, int tag, int requester);
    return {2'd2, 6'(len_m1), 8'(tag), 16'(requester)};
  endfunction

  function automatic logic [31:0] update_hdr(int credit_class, int limit);
    return {2'd3, 2'(credit_class), 12'd0, 16'(limit)};
  endfunction

  // Queue a beat of headers in slots 2 upwards
  task automatic push_beat(int dir, int ot, logic [31:0] hdrs[$], bit flit_end = 1'b1, int seq = 0,
                           longint ts = 0);
    item_s item;
    item = '{default: '0};
    item.flit_end = flit_end;
    item.seq = seq;
    item.ts = ts;
    item.ot = ot;
    item.count = hdrs.size();
    for (int index = 0; index < hdrs.size(); index++) item.hdr[2+index] = hdrs[index];
    items[dir].push_back(item);
  endtask

  task automatic push_gap(int dir, int ot, int seq = 0);
    item_s item;
    item = '{default: '0};
    item.gap = 1'b1;
    item.seq = seq;
    item.ot = ot;
    items[dir].push_back(item);
  endtask

  // Drive the framers' outputs from the queues
  always @(negedge clk) begin
    for (int dir = 0; dir < NumDir; dir++) begin
      beat[dir] = '0;
      if (items[dir].size() != 0) begin
        item_s item;
        item = items[dir][0];
        beat[dir].valid = 1'b1;
        beat[dir].flit_end = item.flit_end;
        beat[dir].gap = item.gap;
        beat[dir].seq = seq_t'(item.seq);
        beat[dir].ts = ts_t'(TsBase + item.ts);
        beat[dir].ot = order_t'(item.ot);
        for (int slot = 0; slot < FrameSlots; slot++) begin
          beat[dir].hdr_valid[slot] = slot >= 2 && slot < 2 + item.count;
          beat[dir].hdr[slot] = item.hdr[slot];
        end
      end
      bound[dir] = (items[dir].size() > 1) ? order_t'(items[dir][1].ot) : order_t'(idle_bound[dir]);
      evict[dir] = evict_request[dir] && beat[dir].valid;
    end
  end

  // Pop what leaves, and record what the checker applies, events and statistics
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    for (int dir = 0; dir < NumDir; dir++) begin
      if (rst_n && (take[dir] || evict[dir]) && items[dir].size() != 0)
        void'(items[dir].pop_front());
    end
    if (rst_n && !dut.clear_q && dut.cause_valid_q) causes <= causes + 1;
    if (rst_n) begin
      for (int turn = 0; turn < NumDir; turn++) begin
        dir_t dir;
        dir = (turn == 0) ? dut.first_d : !dut.first_d;
        if (dut.applied_d[dir].valid && dut.applied_d[dir].flit_end) flit_end_cycles.push_back(cycle);
        for (int lane = 0; lane < Lanes; lane++) begin
          if (dut.fresh_d[dir][lane]) begin
            applied.push_back('{dir: dir, ot: int'(dut.applied_d[dir].ot),
                              hdr: dut.applied_d[dir].hdr[lane], cycle: cycle});
          end
        end
      end
      for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
        for (int bank = 0; bank < TagBanks; bank++) begin
          if (dut.access_valid_q[table_dir][bank]) begin
            accessed.push_back('{dir: table_dir, ot: int'(dut.access_tick_q[table_dir][bank]),
                               hdr: 32'(dut.access_q[table_dir][bank].fold), cycle: cycle});
          end
        end
      end
      for (int dir = 0; dir < NumDir; dir++) begin
        if (check_event[dir].valid) begin
          events.push_back(check_event[dir]);
          event_cycles.push_back(cycle);
        end
        unchecked_total[dir] += stat[dir].unchecked;
        overflow_total[dir] += stat[dir].credit_overflow;
        reuse_total[dir] += stat[dir].tag_reuse;
        unexpected_total[dir] += stat[dir].unexpected;
        length_total[dir] += stat[dir].length_error;
        unverifiable_total[dir] += stat[dir].unverifiable;
        trig_total[dir] += $countones(trig_txn[dir].valid);
      end
    end
  end

  task automatic check_int(string what, int seen, int expected);
    if (seen != expected) begin
      $error("%s: expected %0d, seen %0d", what, expected, seen);
      errors++;
    end else begin
      $display("  %s: %0d as expected", what, seen);
    end
  endtask

  task automatic clear_records();
    applied.delete();
    accessed.delete();
    events.delete();
    event_cycles.delete();
    flit_end_cycles.delete();
    for (int dir = 0; dir < NumDir; dir++) begin
      unchecked_total[dir] = 0;
      overflow_total[dir] = 0;
      reuse_total[dir] = 0;
      unexpected_total[dir] = 0;
      length_total[dir] = 0;
      unverifiable_total[dir] = 0;
      trig_total[dir] = 0;
    end
  endtask

  // Wait for the clear that follows a flush, before the framers show anything new
  task automatic wait_clear();
    while (dut.settle_q) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic do_flush();
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    wait_clear();
    repeat (3) @(negedge clk);
    clear_records();
  endtask

  task automatic drain(int cycles = 40);
    repeat (cycles) @(negedge clk);
  endtask

  // Check the applied headers against the expected order, by requester ID
  task automatic check_order(string what, int expected_dir[$], int expected_id[$]);
    check_int({what, " headers applied"}, applied.size(), expected_id.size());
    for (int index = 0; index < applied.size() && index < expected_id.size(); index++) begin
      if (applied[index].dir != expected_dir[index] ||
          int'(applied[index].hdr[15:0]) != expected_id[index]) begin
        $error("%s: item %0d expected dir %0d id %0d, seen dir %0d id %0d", what, index,
               expected_dir[index], expected_id[index], applied[index].dir,
               applied[index].hdr[15:0]);
        errors++;
      end
    end
  endtask

  // Cycle in which the table saw the header with a requester ID, or -1
  function automatic longint access_cycle(int id);
    foreach (accessed[index]) begin
      if (int'(accessed[index].hdr[15:0]) == id) return accessed[index].cycle;
    end
    return -1;
  endfunction

  task automatic check_event_at(int index, event_code_e code, int dir, int seq, int count,
                                longint ts);
    if (index >= events.size()) begin
      $error("event %0d: expected %s, none seen", index, code.name());
      errors++;
    end else if (events[index].code != code || events[index].dir != dir_t'(dir) ||
                 int'(events[index].seq) != seq || int'(events[index].count) != count ||
                 events[index].ts != ts_t'(TsBase + ts)) begin
      $error(
          "event %0d: expected %s dir %0d seq %0d count %0d ts %0d, seen %s dir %0d seq %0d count %0d ts %0d",
          index, code.name(), dir, seq, count, ts, events[index].code.name(), events[index].dir,
          events[index].seq, events[index].count, events[index].ts);
      errors++;
    end else begin
      $display("  event %0d: %s dir %0d seq %0d count %0d as expected", index, code.name(), dir,
               seq, count);
    end
  endtask

  //------------------------------------------------------------------------------------------
  // Order of both directions
  //------------------------------------------------------------------------------------------

  task automatic test_order();
    longint waited_from;
    $display("order: interleaved directions with a tie");
    idle_bound = '{0, 0};
    push_beat(0, 10, '{write_hdr(0, 1)});
    push_beat(0, 20, '{write_hdr(0, 3)});
    push_beat(0, 30, '{write_hdr(0, 6)});
    push_beat(1, 15, '{write_hdr(0, 2)});
    push_beat(1, 20, '{write_hdr(0, 4)});
    push_beat(1, 25, '{write_hdr(0, 5)});
    drain(10);
    check_order("order, direction 0 held at 30 behind bound 0", '{0, 1, 0, 1, 1}, '{1, 2, 3, 4, 5});
    idle_bound = '{100, 100};
    drain();
    check_order("order", '{0, 1, 0, 1, 1, 0}, '{1, 2, 3, 4, 5, 6});

    $display("order: a direction waits for the other's bound, strictly for direction 1");
    clear_records();
    idle_bound = '{150, 150};
    push_beat(1, 200, '{write_hdr(0, 11)});
    drain(20);
    check_int("order: direction 1 waits below the bound", applied.size(), 0);
    idle_bound[0] = 200;
    drain(20);
    check_int("order: direction 1 waits at an equal bound", applied.size(), 0);
    idle_bound[0] = 201;
    drain(10);
    check_int("order: direction 1 applied above the bound", applied.size(), 1);
    clear_records();
    idle_bound[1] = 300;
    push_beat(0, 300, '{write_hdr(0, 12)});
    drain(10);
    check_int("order: direction 0 applied at an equal bound", applied.size(), 1);

    $display("order: both directions in one cycle");
    clear_records();
    idle_bound = '{500, 500};
    push_beat(0, 400, '{write_hdr(0, 21), write_hdr(0, 22)});
    push_beat(1, 401, '{write_hdr(0, 23), write_hdr(0, 24)});
    drain(10);
    check_order("order same cycle", '{0, 0, 1, 1}, '{21, 22, 23, 24});
    if (applied.size() == 4)
      check_int("order: cycles apart", int'(applied[3].cycle - applied[0].cycle), 0);

    $display("order: a bank taken earlier in the cycle holds its next header, and the rest passes");
    clear_records();
    idle_bound = '{700, 700};
    push_beat(0, 600, '{read_hdr(0, 8'h01, 31), read_hdr(0, 8'h05, 32), write_hdr(0, 33)});
    push_beat(1, 601, '{read_hdr(0, 8'h09, 34)});
    drain(10);
    check_order("order banks", '{0, 0, 0, 1}, '{31, 32, 33, 34});
    check_int("order banks: table accesses", accessed.size(), 3);
    check_int("order: second read a cycle after the first", int'(access_cycle(32) - access_cycle(31
              )), 1);
    check_int("order: other direction in the first read's cycle", int'(access_cycle(34
              ) - access_cycle(31)), 0);

    $display("order: a held header keeps its bank from later headers of either direction");
    clear_records();
    idle_bound = '{760, 760};
    push_beat(0, 700, '{read_hdr(0, 8'h03, 35), read_hdr(0, 8'h07, 36)});
    push_beat(1, 701, '{cpl_hdr(0, 8'h0B, 37), write_hdr(0, 38)});
    push_beat(0, 703, '{read_hdr(0, 8'h0F, 39)});
    drain(10);
    check_order("order held bank", '{0, 0, 1, 1, 0}, '{35, 36, 37, 38, 39});
    check_int("order held bank: completion after the held read", int'(access_cycle(37
              ) - access_cycle(36)), 1);
    check_int("order held bank: next read after the completion", int'(access_cycle(39
              ) - access_cycle(37)), 1);

    $display("order: a reserved bank holds its header");
    clear_records();
    dut.g_dir[0].u_tags.reserve_pattern = 4'b0100;
    push_beat(0, 800, '{write_hdr(0, 41), read_hdr(0, 8'h02, 42)}, 1'b0, 1);
    push_beat(0, 802, '{read_hdr(0, 8'h0A, 43)}, 1'b1, 1);
    idle_bound  = '{900, 900};
    waited_from = cycle;
    drain(10);
    check_order("order reserve, checked", '{0, 0}, '{41, 42});
    check_int("order reserve: held access", access_cycle(42), -1);
    check_int("order reserve: flit end waits behind it", int'(dut.g_take[0].u_take.count_q), 1);
    dut.g_dir[0].u_tags.reserve_pattern = 4'b0000;
    drain(10);
    check_order("order reserve, released", '{0, 0, 0}, '{41, 42, 43});
    check_int("order reserve: released access", int'(access_cycle(43) - access_cycle(42)), 1);

    $display("order: a gap marker is a cause applied last in its cycle");
    clear_records();
    idle_bound = '{1100, 1100};
    push_gap(0, 1000, 55);
    push_beat(1, 1000, '{write_hdr(0, 51)});
    push_beat(0, 1001, '{write_hdr(0, 52)});
    drain(10);
    check_order("order gap", '{1, 0}, '{51, 52});
    check_int("order: causes seen by the tables", causes, 1);
  endtask

  //------------------------------------------------------------------------------------------
  // Credits
  //------------------------------------------------------------------------------------------

  task automatic push_writes_end(int dir, int ot, int count, int seq, longint ts, bit flit_end);
    logic [31:0] hdrs[$];
    for (int index = 0; index < count; index++) hdrs.push_back(write_hdr(0, index));
    push_beat(dir, ot, hdrs, flit_end, seq, ts);
  endtask

  task automatic push_writes(int dir, int ot, int count, int seq, longint ts);
    logic [31:0] hdrs[$];
    for (int index = 0; index < count; index++) hdrs.push_back(write_hdr(0, index));
    push_beat(dir, ot, hdrs, 1'b1, seq, ts);
  endtask

  task automatic test_credit();
    longint stamp;
    cfg.tag_en = 1'b0;

    $display("credit: a limit equal to the pool gives an exact count");
    cfg.credit_pool[0][0] = 16'd100;
    idle_bound = '{5000, 5000};
    push_beat(1, 10, '{update_hdr(0, 100)});
    for (int beat_index = 0; beat_index < 5; beat_index++)
      push_writes(0, 20 + beat_index, 10, beat_index, 0);
    push_writes(0, 30, 1, 9, 77);
    drain(60);
    check_int("credit exact: overflows", overflow_total[0], 1);
    check_int("credit exact: unverifiable", unverifiable_total[0], 0);
    check_event_at(0, EV_CREDIT_OVERFLOW, 0, 9, 1, 77);

    $display("credit: consumption before the first limit leaves a lower bound");
    do_flush();
    push_writes(0, 10, 3, 1, 0);
    push_beat(1, 11, '{update_hdr(0, 100)});
    for (int beat_index = 0; beat_index < 5; beat_index++)
      push_writes(0, 20 + beat_index, 10, 2, 0);
    push_writes(0, 30, 1, 3, 0);
    drain(60);
    check_int("credit lower: overflows", overflow_total[0], 1);
    check_int("credit lower: unverifiable", unverifiable_total[0], 53);

    $display("credit: a limit above the pool seeds a lower bound that still finds an overflow");
    do_flush();
    cfg.credit_pool[0][0] = 16'd10;
    push_beat(1, 10, '{update_hdr(0, 200)});
    push_writes(0, 20, 5, 1, 0);
    push_writes(0, 21, 1, 2, 0);
    drain(40);
    check_int("credit seed: overflows", overflow_total[0], 1);
    check_int("credit seed: unverifiable", unverifiable_total[0], 5);

    $display(
        "credit: an update and a write in one cycle, the update first, with a lower base after the flush");
    do_flush();
    cfg.credit_pool[0][0] = 16'd4;
    idle_bound = '{0, 5000};
    push_beat(1, 40, '{update_hdr(0, 4)});
    push_beat(0, 41, '{write_hdr(0, 1), write_hdr(0, 2), write_hdr(0, 3)});
    drain(5);
    idle_bound = '{5000, 5000};
    drain(20);
    check_int("credit same cycle: overflows", overflow_total[0], 1);
    check_int("credit same cycle: unverifiable", unverifiable_total[0], 2);
    if (applied.size() == 4)
      check_int("credit same cycle: cycles apart", int'(applied[3].cycle - applied[0].cycle), 0);

    $display("credit: a gap drops the count's base and the other direction's limits");
    do_flush();
    cfg.credit_pool[0][0] = 16'd100;
    cfg.credit_pool[2][1] = 16'd100;
    push_beat(1, 10, '{update_hdr(0, 100)});
    push_beat(0, 11, '{update_hdr(2, 100)});
    push_writes(0, 12, 1, 1, 0);
    push_beat(1, 13, '{cpl_hdr(0, 8'h04, 5)});
    push_gap(0, 20, 2);
    push_writes(0, 21, 1, 3, 0);
    push_beat(1, 22, '{cpl_hdr(0, 8'h08, 5)});
    push_beat(1, 23, '{update_hdr(0, 3)});
    push_writes(0, 24, 1, 4, 0);
    drain(40);
    check_int("credit gap: overflows of direction 0", overflow_total[0], 1);
    check_int("credit gap: unverifiable of direction 0", unverifiable_total[0], 2);
    check_int("credit gap: unverifiable of direction 1", unverifiable_total[1], 2);

    $display("credit: after a gap, a limit equal to the pool gives only a lower bound");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    clear_records();
    push_gap(0, 10, 1);
    push_beat(1, 20, '{update_hdr(0, 100)});
    for (int beat_index = 0; beat_index < 5; beat_index++)
      push_writes(0, 30 + beat_index, 10, 2 + beat_index, 0);
    stamp = 64'h1_0000 + cycle;
    push_writes(0, 40, 1, 9, stamp);
    drain(60);
    check_int("credit gap then pool: overflows", overflow_total[0], 1);
    check_int("credit gap then pool: unverifiable", unverifiable_total[0], 50);
    check_event_at(0, EV_CREDIT_OVERFLOW, 0, 9, 1, stamp);

    $display("credit: a disabled check reports and counts nothing");
    do_flush();
    cfg.credit_en = 1'b0;
    push_beat(1, 10, '{update_hdr(0, 100)});
    push_writes(0, 20, 16, 1, 0);
    push_writes(0, 21, 16, 2, 0);
    push_writes(0, 22, 16, 3, 0);
    push_writes(0, 23, 16, 4, 0);
    drain(40);
    check_int("credit disabled: overflows", overflow_total[0], 0);
    check_int("credit disabled: events", events.size(), 0);
    cfg.credit_en = 1'b1;
    cfg.tag_en = 1'b1;
  endtask

  //------------------------------------------------------------------------------------------
  // Overruns
  //------------------------------------------------------------------------------------------

  task automatic test_overrun();
    logic [31:0] six[$];
    logic [31:0] five[$];
    logic [31:0] seven[$];
    logic [31:0] eleven[$];
    logic [31:0] three[$];
    int causes_before;
    cfg.credit_en = 1'b0;
    for (int index = 0; index < 11; index++) eleven.push_back(write_hdr(0, 400 + index));
    for (int index = 0; index < 3; index++) three.push_back(write_hdr(0, 500 + index));
    for (int index = 0; index < 7; index++) begin
      if (index < 6) six.push_back(write_hdr(0, 100 + index));
      if (index < 5) five.push_back(write_hdr(0, 200 + index));
      seven.push_back(write_hdr(0, 300 + index));
    end

    $display("overrun: a beat evicted behind a full group queue");
    idle_bound = '{0, 0};
    push_beat(0, 10, six, 1'b0, 5, 1000);
    push_beat(0, 10, five, 1'b1, 5, 1000);
    push_beat(0, 14, seven, 1'b1, 6, 2000);
    wait (dut.g_take[0].u_take.count_q == 2);
    @(negedge clk);
    evict_request = 2'b01;
    @(negedge clk);
    evict_request = 2'b00;
    drain(4);
    check_int("overrun: nothing applied yet", applied.size(), 0);
    check_int("overrun: unchecked counted", unchecked_total[0], 5);
    idle_bound = '{5000, 5000};
    drain(30);
    check_int("overrun: headers applied", applied.size(), 13);
    check_int("overrun: headers shown to the trigger", trig_total[0], 13);
    check_event_at(0, EV_CHECK_OVERRUN, 0, 5, 5, 1000);
    check_int("overrun: events", events.size(), 1);
    check_int("overrun: causes", causes, 1);

    $display("overrun: evictions behind a full queue add up in one record");
    do_flush();
    causes_before = causes;
    idle_bound = '{0, 0};
    push_beat(0, 10, six, 1'b0, 5, 1000);
    push_beat(0, 10, five, 1'b1, 5, 1000);
    push_beat(0, 14, seven, 1'b1, 6, 2000);
    push_beat(0, 18, three, 1'b1, 9, 2500);
    wait (dut.g_take[0].u_take.count_q == 2);
    @(negedge clk);
    evict_request = 2'b01;
    repeat (2) @(negedge clk);
    evict_request = 2'b00;
    drain(4);
    check_int("overrun merged: unchecked counted", unchecked_total[0], 12);
    idle_bound = '{5000, 5000};
    drain(30);
    check_int("overrun merged: headers applied", applied.size(), 9);
    check_event_at(0, EV_CHECK_OVERRUN, 0, 5, 12, 1000);
    check_int("overrun merged: events", events.size(), 1);
    check_int("overrun merged: causes", causes - causes_before, 1);

    $display("overrun: an evicted beat keeps the group it loads");
    do_flush();
    idle_bound = '{0, 0};
    push_beat(0, 30, eleven, 1'b1, 7, 3000);
    wait (dut.g_take[0].u_take.count_q == 1);
    @(negedge clk);
    evict_request = 2'b01;
    @(negedge clk);
    evict_request = 2'b00;
    idle_bound = '{5000, 5000};
    drain(20);
    check_int("overrun with room: headers applied", applied.size(), 8);
    check_int("overrun with room: unchecked", unchecked_total[0], 3);
    check_event_at(0, EV_CHECK_OVERRUN, 0, 7, 3, 3000);

    $display("overrun: a take in the evicting cycle leaves nothing unchecked");
    do_flush();
    idle_bound = '{5000, 5000};
    push_beat(0, 40, three, 1'b1, 8, 0);
    evict_request = 2'b01;
    drain(2);
    evict_request = 2'b00;
    drain(20);
    check_int("overrun with take: unchecked", unchecked_total[0], 0);
    check_int("overrun with take: headers applied", applied.size(), 3);
    cfg.credit_en = 1'b1;
  endtask

  //------------------------------------------------------------------------------------------
  // Events
  //------------------------------------------------------------------------------------------

  task automatic test_events();
    $display("events: one event per code of a flit, in the stated order");
    cfg.credit_pool[0][0] = 16'd4;
    idle_bound = '{5000, 5000};
    push_beat(1, 10, '{update_hdr(0, 4)});
    push_beat(0, 20,
              '{
                  read_hdr(0, 8'h10, 1),
                  write_hdr(0, 2),
                  cpl_hdr(0, 8'h20, 3),
                  write_hdr(0, 4),
                  read_hdr(0, 8'h11, 5),
                  read_hdr(0, 8'h10, 6),
                  write_hdr(0, 7)
              },
              1'b0, 7, 64'h1234);
    push_beat(0, 22, '{write_hdr(0, 8)}, 1'b1, 7, 64'h1234);
    push_beat(1, 30, '{read_hdr(3, 8'h30, 9)}, 1'b1, 3, 64'h2000);
    push_beat(0, 40, '{cpl_hdr(2, 8'h30, 10)}, 1'b1, 8, 64'h3000);
    drain(60);
    check_event_at(0, EV_CREDIT_OVERFLOW, 0, 7, 2, 64'h1234);
    check_event_at(1, EV_TAG_REUSE, 0, 7, 1, 64'h1234);
    check_event_at(2, EV_UNEXPECTED_COMPLETION, 0, 7, 1, 64'h1234);
    check_event_at(3, EV_LENGTH_ERROR, 0, 8, 1, 64'h3000);
    check_int("events: count", events.size(), 4);
    check_int("events: overflows counted", overflow_total[0], 2);
    check_int("events: reuses counted", reuse_total[0], 1);
    check_int("events: unexpected counted", unexpected_total[0], 1);
    check_int("events: length errors counted", length_total[0], 1);

    $display("events: a flit with more than 255 overflows reports a saturated count");
    do_flush();
    cfg.tag_en = 1'b0;
    cfg.credit_pool[0][0] = 16'd4;
    push_beat(1, 100, '{update_hdr(0, 4)});
    for (int beat_index = 0; beat_index < 70; beat_index++) begin
      push_writes_end(0, 110 + beat_index, 4, 9, 64'h5000, beat_index == 69);
    end
    drain(200);
    check_int("events saturated: overflows counted", overflow_total[0], 278);
    check_event_at(0, EV_CREDIT_OVERFLOW, 0, 9, 255, 64'h5000);
    check_int("events saturated: count", events.size(), 1);
    cfg.tag_en = 1'b1;
  endtask

  //------------------------------------------------------------------------------------------
  // Reset and flush in mid-traffic
  //------------------------------------------------------------------------------------------

  task automatic test_reset();
    longint flush_cycle;
    longint clear_cycle;
    $display("reset: groups taken but not applied are dropped, and counts restart without a base");
    cfg.credit_pool[0][0] = 16'd10;
    idle_bound = '{0, 0};
    push_beat(1, 5, '{update_hdr(0, 10)});
    push_writes(0, 10, 8, 1, 0);
    push_writes(0, 11, 8, 2, 0);
    wait (dut.g_take[0].u_take.count_q == 2);
    @(negedge clk);
    rst_n = 1'b0;
    items[0].delete();
    items[1].delete();
    repeat (2) @(negedge clk);
    clear_records();
    idle_bound = '{5000, 5000};
    push_beat(1, 20, '{update_hdr(0, 10)});
    push_writes(0, 21, 6, 3, 0);
    rst_n = 1'b1;
    @(negedge clk);
    check_int("reset: beat shown in the first cycle after reset", int'(beat[1].valid), 1);
    drain(30);
    check_int("reset: headers applied", applied.size(), 7);
    check_int("reset: overflows", overflow_total[0], 1);
    check_int("reset: unverifiable", unverifiable_total[0], 0);

    $display(
        "flush: groups waiting are dropped, and a write before the first update is unverifiable");
    clear_records();
    idle_bound = '{0, 0};
    push_writes(0, 100, 8, 4, 0);
    wait (dut.g_take[0].u_take.count_q == 2);
    @(negedge clk);
    flush = 1'b1;
    items[0].delete();
    items[1].delete();
    @(negedge clk);
    flush = 1'b0;
    wait_clear();
    idle_bound = '{5000, 5000};
    push_writes(0, 200, 1, 5, 0);
    push_beat(1, 201, '{update_hdr(0, 10)});
    push_writes(0, 202, 5, 6, 0);
    drain(30);
    check_int("flush: headers applied", applied.size(), 7);
    check_int("flush: overflows", overflow_total[0], 0);
    check_int("flush: unverifiable", unverifiable_total[0], 6);

    $display("flush: headers waiting for a bank make their tag checks before the clear");
    do_flush();
    cfg.credit_en = 1'b0;
    idle_bound = '{0, 0};
    dut.g_dir[0].u_tags.reserve_pattern = 4'b0010;
    push_beat(0, 300, '{read_hdr(0, 8'h01, 61), read_hdr(0, 8'h05, 62), write_hdr(0, 63)}, 1'b0,
              7);
    push_beat(1, 301, '{cpl_hdr(3, 8'h01, 66), cpl_hdr(0, 8'h0D, 67)}, 1'b0, 8);
    push_beat(0, 303, '{read_hdr(0, 8'h11, 68)}, 1'b1, 7);
    idle_bound = '{400, 400};
    drain(10);
    check_order("flush waiting, applied", '{0, 0, 0, 1, 1}, '{61, 62, 63, 66, 67});
    check_int("flush waiting: table accesses before the flush", accessed.size(), 0);
    check_int("flush waiting: headers in the waiting entry", $countones(dut.waiting_q.lane_valid),
              2);
    check_int("flush waiting: direction 1 head applied", int'(dut.g_take[1].u_take.head.credited),
              1);
    @(negedge clk);
    flush = 1'b1;
    flush_cycle = cycle;
    items[0].delete();
    items[1].delete();
    @(negedge clk);
    flush = 1'b0;
    idle_bound = '{5000, 5000};
    push_beat(0, 10, '{write_hdr(0, 69)}, 1'b1, 9);
    while (!dut.clear_q) @(negedge clk);
    clear_cycle = cycle;
    $display("  clear %0d cycles after the flush", clear_cycle - flush_cycle);
    if (clear_cycle - flush_cycle > SettleCycles) begin
      $error("flush waiting: clear later than %0d cycles after the flush", SettleCycles);
      errors++;
    end
    drain(10);
    dut.g_dir[0].u_tags.reserve_pattern = 4'b0000;
    check_order("flush waiting, a beat shown after the flush waits for the clear",
                '{0, 0, 0, 1, 1, 0}, '{61, 62, 63, 66, 67, 69});
    if (applied.size() == 6) check_int("flush waiting: beat applied after the clear",
                                       applied[5].cycle > clear_cycle, 1);
    check_int("flush waiting: table accesses", accessed.size(), 4);
    check_int("flush waiting: read after the flush", access_cycle(61) > flush_cycle, 1);
    check_int("flush waiting: completions after their read", access_cycle(66) > access_cycle(61)
              && access_cycle(67) > access_cycle(62), 1);
    check_int("flush waiting: dropped group never accessed", access_cycle(68), -1);
    check_int("flush waiting: clear after the last access", clear_cycle > access_cycle(67), 1);
    check_int("flush waiting: tag reuse", reuse_total[0], 0);
    check_int("flush waiting: length errors", length_total[1], 1);
    check_int("flush waiting: unexpected completions", unexpected_total[1], 1);
    check_int("flush waiting: outstanding reads after the clear",
              $countones(dut.g_dir[0].u_tags.outstanding), 0);
    check_int("flush waiting: waiting entry after the clear", int'(dut.waiting_q.valid), 0);
    check_int("flush waiting: groups left after the clear", int'(dut.g_take[0].u_take.count_q) +
              int'(dut.g_take[1].u_take.count_q), 0);
    cfg.credit_en = 1'b1;
  endtask

  //------------------------------------------------------------------------------------------
  // Flits that a flush ends after their last beat was taken
  //------------------------------------------------------------------------------------------

  // Flush with the framers empty and wait for the clear, noting its cycle
  task automatic flush_to_clear(output longint clear_cycle);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    while (!dut.clear_q) @(negedge clk);
    clear_cycle = cycle;
  endtask

  // The first event must leave five to nine cycles after the clear, as after a last group
  // Check the first event against the flit's last group, applied between the flush and the clear
  task automatic check_event_time(string what, longint clear_cycle);
    if (event_cycles.size() == 0) return;
    if (flit_end_cycles.size() == 0) begin
      $error("%s: no flit's last group was applied", what);
      errors++;
      return;
    end
    $display("  %s: last group %0d cycles before the clear, first event %0d cycles after it",
             what, clear_cycle - flit_end_cycles[0], event_cycles[0] - flit_end_cycles[0]);
    if (flit_end_cycles[0] > clear_cycle) begin
      $error("%s: last group applied %0d cycles after the clear", what,
             flit_end_cycles[0] - clear_cycle);
      errors++;
    end
    if (event_cycles[0] < flit_end_cycles[0] + 5 || event_cycles[0] > flit_end_cycles[0] + 9) begin
      $error("%s: first event %0d cycles after the last group, expected 5 to 9", what,
             event_cycles[0] - flit_end_cycles[0]);
      errors++;
    end
  endtask

  task automatic test_flush_close();
    longint clear_cycle;
    logic [31:0] none[$];
    cfg.credit_en = 1'b0;
    none.delete();

    $display("flush close: a last group without headers waits for the other bound at the flush");
    idle_bound = '{5000, 25};
    push_beat(0, 20, '{cpl_hdr(0, 8'h21, 1)}, 1'b0, 5, 64'h100);
    push_beat(0, 40, none, 1'b1, 5, 64'h100);
    drain(10);
    check_int("flush close: headers applied before the flush", applied.size(), 1);
    check_int("flush close: beat 3 taken", items[0].size(), 0);
    check_int("flush close: last group waits unapplied",
              int'(dut.g_take[0].u_take.count_q == 1 && dut.g_take[0].u_take.head.flit_end &&
                   dut.g_take[0].u_take.head.hdr_valid == '0 &&
                   !dut.g_take[0].u_take.head.credited), 1);
    flush_to_clear(clear_cycle);
    drain(20);
    check_event_at(0, EV_UNEXPECTED_COMPLETION, 0, 5, 1, 64'h100);
    check_int("flush close: events", events.size(), 1);
    check_int("flush close: unexpected counted", unexpected_total[0], 1);
    check_event_time("flush close", clear_cycle);
    idle_bound = '{5000, 5000};
    push_beat(0, 100, '{cpl_hdr(0, 8'h25, 5)}, 1'b1, 11, 64'h700);
    drain(20);
    check_event_at(1, EV_UNEXPECTED_COMPLETION, 0, 11, 1, 64'h700);
    check_int("flush close: events with the flit after the clear", events.size(), 2);

    $display("flush close: the entry of unchecked headers ends the flit at the flush");
    do_flush();
    idle_bound = '{5000, 25};
    push_beat(0, 20, '{cpl_hdr(0, 8'h22, 2)}, 1'b0, 6, 64'h200);
    push_beat(0, 40, none, 1'b0, 6, 64'h200);
    push_beat(0, 41, none, 1'b0, 6, 64'h200);
    push_beat(0, 42, '{write_hdr(0, 3), write_hdr(0, 4)}, 1'b1, 6, 64'h200);
    wait (dut.g_take[0].u_take.count_q == 2);
    @(negedge clk);
    evict_request = 2'b01;
    @(negedge clk);
    evict_request = 2'b00;
    drain(4);
    check_int("flush close entry: headers applied before the flush", applied.size(), 1);
    check_int("flush close entry: unchecked counted", unchecked_total[0], 2);
    check_int("flush close entry: beat 3 evicted", items[0].size(), 0);
    check_int("flush close entry: groups without headers and the entry wait",
              int'(dut.g_take[0].u_take.count_q == 2 &&
                   dut.g_take[0].u_take.ring_q[0].hdr_valid == '0 &&
                   dut.g_take[0].u_take.ring_q[1].hdr_valid == '0 &&
                   dut.g_take[0].u_take.evicted_q.valid && dut.g_take[0].u_take.evicted_q.flit_end
                   && dut.g_take[0].u_take.evicted_q.unchecked == 8'd2), 1);
    flush_to_clear(clear_cycle);
    drain(20);
    check_event_at(0, EV_CHECK_OVERRUN, 0, 6, 2, 64'h200);
    check_event_at(1, EV_UNEXPECTED_COMPLETION, 0, 6, 1, 64'h200);
    check_int("flush close entry: events", events.size(), 2);
    check_event_time("flush close entry", clear_cycle);

    $display("flush close: a flit ended in the group queue and one ended in the entry behind it");
    do_flush();
    idle_bound = '{5000, 25};
    push_beat(0, 20, '{cpl_hdr(0, 8'h23, 3)}, 1'b0, 8, 64'h400);
    push_beat(0, 40, none, 1'b1, 8, 64'h400);
    push_beat(0, 41, none, 1'b0, 9, 64'h500);
    push_beat(0, 42, '{write_hdr(0, 5), write_hdr(0, 6)}, 1'b0, 9, 64'h500);
    push_beat(0, 43, none, 1'b0, 9, 64'h500);
    push_beat(0, 44, '{write_hdr(0, 7)}, 1'b1, 9, 64'h500);
    wait (dut.g_take[0].u_take.count_q == 2);
    @(negedge clk);
    evict_request = 2'b01;
    repeat (3) @(negedge clk);
    evict_request = 2'b00;
    drain(4);
    check_int("flush close two: headers applied before the flush", applied.size(), 1);
    check_int("flush close two: unchecked counted", unchecked_total[0], 3);
    check_int("flush close two: every beat left", items[0].size(), 0);
    check_int("flush close two: both flits end unapplied",
              int'(dut.g_take[0].u_take.count_q == 2 && dut.g_take[0].u_take.head.flit_end &&
                   dut.g_take[0].u_take.head.hdr_valid == '0 &&
                   dut.g_take[0].u_take.ring_q[!dut.g_take[0].u_take.read_q].hdr_valid == '0 &&
                   dut.g_take[0].u_take.evicted_q.valid && dut.g_take[0].u_take.evicted_q.flit_end),
              1);
    flush_to_clear(clear_cycle);
    drain(20);
    check_event_at(0, EV_UNEXPECTED_COMPLETION, 0, 8, 1, 64'h400);
    check_event_at(1, EV_CHECK_OVERRUN, 0, 9, 3, 64'h500);
    check_int("flush close two: events", events.size(), 2);
    check_event_time("flush close two", clear_cycle);

    $display("flush close: a taken header of the last beat not yet applied drops the flit");
    do_flush();
    idle_bound = '{5000, 25};
    push_beat(0, 20, '{cpl_hdr(0, 8'h24, 4)}, 1'b0, 10, 64'h600);
    push_beat(0, 40, '{write_hdr(0, 8)}, 1'b1, 10, 64'h600);
    drain(10);
    check_int("flush drop: headers applied before the flush", applied.size(), 1);
    check_int("flush drop: last group with a header waits",
              int'(dut.g_take[0].u_take.count_q == 1 && dut.g_take[0].u_take.head.flit_end &&
                   dut.g_take[0].u_take.head.hdr_valid != '0), 1);
    flush_to_clear(clear_cycle);
    drain(20);
    check_int("flush drop: events", events.size(), 0);
    check_int("flush drop: unexpected counted", unexpected_total[0], 1);
    idle_bound = '{5000, 5000};
    push_beat(0, 100, '{cpl_hdr(0, 8'h26, 6)}, 1'b1, 12, 64'h800);
    drain(20);
    check_event_at(0, EV_UNEXPECTED_COMPLETION, 0, 12, 1, 64'h800);
    check_int("flush drop: events with the flit after the clear", events.size(), 1);
    cfg.credit_en = 1'b1;
  endtask

  //------------------------------------------------------------------------------------------
  // Random traffic against a reference of the common order
  //------------------------------------------------------------------------------------------

  // One group of the common order: up to four headers of a beat from slot first, or a gap
  typedef struct {
    int    dir;
    int    ot;
    int    position;
    int    first;
    int    count;
    bit    last;
    item_s item;
  } ordered_s;

  typedef struct {
    event_code_e code;
    int          seq;
    int          count;
  } expected_event_s;

  // Reference state of the credit rules and a plain table
  typedef enum int {
    REF_NONE,
    REF_EXACT,
    REF_LOWER
  } ref_base_e;
  ref_base_e        ref_base       [NumDir][  3];
  int               ref_count      [NumDir][  3];
  bit               ref_consumed   [NumDir][  3];
  bit               ref_fresh      [NumDir][  3];
  bit               ref_known      [NumDir][  3];
  int               ref_limit      [NumDir][  3];
  bit               ref_outstanding[NumDir][256];
  logic      [31:0] ref_read       [NumDir][256];

  function automatic logic [31:0] random_hdr();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) return write_hdr($urandom_range(0, 3), $urandom_range(0, 65535));
    if (pick < 6)
      return read_hdr($urandom_range(0, 3), $urandom_range(0, 31), $urandom_range(0, 3));
    if (pick < 8) return cpl_hdr($urandom_range(0, 3), $urandom_range(0, 31), $urandom_range(0, 3));
    return update_hdr($urandom_range(0, 3), $urandom_range(0, 600));
  endfunction

  function automatic bit ref_exceeds(int count, int limit);
    int diff;
    diff = (count - limit) & 16'hFFFF;
    return diff >= 1 && diff <= 32767;
  endfunction

  task automatic test_random();
    item_s generated[NumDir][$];
    ordered_s order[$];
    expected_event_s expected[NumDir][$];
    int next_index[NumDir];
    int expected_overflow[NumDir];
    int expected_unverifiable[NumDir];
    int expected_reuse[NumDir];
    int expected_unexpected[NumDir];
    int expected_length[NumDir];
    int seen[NumDir];
    int beats;
    int pools[3][NumDir];
    int credit_fail[NumDir];
    int reuse[NumDir];
    int unexpected[NumDir];
    int length[NumDir];

    beats = 300;
    $display("random: %0d beats per direction with gaps, bank reserves and bound waits", beats);
    for (int k = 0; k < 3; k++) begin
      for (int dir = 0; dir < NumDir; dir++) begin
        pools[k][dir] = $urandom_range(100, 400);
        cfg.credit_pool[k][dir] = 16'(pools[k][dir]);
      end
    end

    // Generate both streams, order times never falling within a direction
    for (int dir = 0; dir < NumDir; dir++) begin
      int ot;
      ot = 20;
      for (int index = 0; index < beats; index++) begin
        item_s item;
        item = '{default: '0};
        ot += $urandom_range(0, 5);
        item.ot  = ot;
        item.seq = index;
        item.ts  = 1000 + index;
        if ($urandom_range(0, 39) == 0) begin
          item.gap = 1'b1;
        end else begin
          item.flit_end = 1'b1;
          item.count = $urandom_range(0, 8);
          for (int slot = 0; slot < item.count; slot++) item.hdr[2+slot] = random_hdr();
        end
        generated[dir].push_back(item);
      end
    end

    // Split each beat into groups of four headers, each group at ot - 3 + j (j at most 3) raised to
    // the group before it, and sort the groups of both directions into the common order
    for (int dir = 0; dir < NumDir; dir++) begin
      int last_ot;
      int position;
      last_ot  = 0;
      position = 0;
      for (int index = 0; index < beats; index++) begin
        item_s item;
        int groups;
        item   = generated[dir][index];
        groups = item.gap ? 1 : (item.count == 0 ? 1 : (item.count + 3) / 4);
        for (int group = 0; group < groups; group++) begin
          int group_ot;
          group_ot = item.ot - 3 + ((group < 3) ? group : 3);
          if (group_ot < last_ot) group_ot = last_ot;
          last_ot = group_ot;
          order.push_back(
              '{dir: dir, ot: group_ot, position: position, first: 2 + 4 * group,
              count: item.gap ? 0 : ((item.count - 4 * group > 4) ? 4 : item.count - 4 * group),
              last: group == groups - 1, item: item});
          position++;
        end
      end
    end
    // Break ties on a field named position, because item.index in a with clause is the iterator's
    // built-in index, which Verilator does not hold to the element's place before the sort
    order.sort() with (item.ot * 65536 + item.dir * 16384 + item.position);
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int k = 0; k < 3; k++) begin
        ref_base[dir][k] = REF_NONE;
        ref_count[dir][k] = 0;
        ref_consumed[dir][k] = 0;
        ref_fresh[dir][k] = 1;
        ref_known[dir][k] = 0;
        ref_limit[dir][k] = 0;
      end
      for (int tag = 0; tag < 256; tag++) ref_outstanding[dir][tag] = 0;
      expected_overflow[dir] = 0;
      expected_unverifiable[dir] = 0;
      expected_reuse[dir] = 0;
      expected_unexpected[dir] = 0;
      expected_length[dir] = 0;
    end
    credit_fail = '{0, 0};
    reuse = '{0, 0};
    unexpected = '{0, 0};
    length = '{0, 0};
    foreach (order[position]) begin
      int dir;
      item_s item;
      dir  = order[position].dir;
      item = order[position].item;
      for (
          int slot = order[position].first;
          slot < order[position].first + order[position].count;
          slot++
      ) begin
        logic [31:0] hdr;
        int ttype;
        hdr   = item.hdr[slot];
        ttype = hdr[31:30];
        if (ttype == 3) begin
          int k;
          k = hdr[29:28];
          if (k < 3) begin
            if (ref_base[1-dir][k] == REF_NONE) begin
              if (ref_fresh[1-dir][k] && hdr[15:0] == pools[k][1-dir] &&
                  !ref_consumed[1-dir][k]) begin
                ref_base[1-dir][k]  = REF_EXACT;
                ref_count[1-dir][k] = 0;
              end else begin
                ref_base[1-dir][k]  = REF_LOWER;
                ref_count[1-dir][k] = (hdr[15:0] - pools[k][1-dir]) & 16'hFFFF;
              end
            end
            ref_fresh[1-dir][k] = 0;
            ref_known[1-dir][k] = 1;
            ref_limit[1-dir][k] = hdr[15:0];
          end
        end else begin
          int k;
          int amount;
          int table_dir;
          int tag;
          k = ttype;
          amount = (ttype == 1) ? 1 : hdr[29:24] + 2;
          if (ref_base[dir][k] == REF_NONE && ref_known[dir][k]) begin
            ref_base[dir][k]  = REF_LOWER;
            ref_count[dir][k] = (ref_limit[dir][k] - pools[k][dir]) & 16'hFFFF;
          end
          if (ref_base[dir][k] == REF_NONE) begin
            ref_consumed[dir][k] = 1;
            expected_unverifiable[dir]++;
          end else begin
            ref_count[dir][k] = (ref_count[dir][k] + amount) & 16'hFFFF;
            if (!ref_known[dir][k]) expected_unverifiable[dir]++;
            else if (ref_exceeds(ref_count[dir][k], ref_limit[dir][k])) credit_fail[dir]++;
            else if (ref_base[dir][k] == REF_LOWER) expected_unverifiable[dir]++;
          end
          tag = hdr[23:16];
          if (ttype == 1) begin
            if (ref_outstanding[dir][tag]) reuse[dir]++;
            ref_outstanding[dir][tag] = 1;
            ref_read[dir][tag] = hdr;
          end else if (ttype == 2) begin
            table_dir = 1 - dir;
            if (!ref_outstanding[table_dir][tag]) begin
              unexpected[dir]++;
            end else begin
              if (ref_read[table_dir][tag][29:24] != hdr[29:24] || fold_requester(
                      ref_read[table_dir][tag][15:0]
                  ) != fold_requester(
                      hdr[15:0]
                  )) begin
                length[dir]++;
              end
              ref_outstanding[table_dir][tag] = 0;
            end
          end
        end
      end
      if (item.gap) begin
        for (int k = 0; k < 3; k++) begin
          ref_base[dir][k] = REF_NONE;
          ref_consumed[dir][k] = 0;
          ref_fresh[dir][k] = 0;
          ref_known[1-dir][k] = 0;
        end
      end
      if (!order[position].last) continue;
      expected_overflow[dir] += credit_fail[dir];
      expected_reuse[dir] += reuse[dir];
      expected_unexpected[dir] += unexpected[dir];
      expected_length[dir] += length[dir];
      if (credit_fail[dir] != 0)
        expected[dir].push_back('{EV_CREDIT_OVERFLOW, item.seq, credit_fail[dir]});
      if (reuse[dir] != 0) expected[dir].push_back('{EV_TAG_REUSE, item.seq, reuse[dir]});
      if (unexpected[dir] != 0)
        expected[dir].push_back('{EV_UNEXPECTED_COMPLETION, item.seq, unexpected[dir]});
      if (length[dir] != 0) expected[dir].push_back('{EV_LENGTH_ERROR, item.seq, length[dir]});
      credit_fail[dir] = 0;
      reuse[dir] = 0;
      unexpected[dir] = 0;
      length[dir] = 0;
    end

    // Release the streams a few beats at a time; each bound is the next order time still to come
    next_index = '{0, 0};
    idle_bound = '{generated[0][0].ot, generated[1][0].ot};
    while (next_index[0] < beats || next_index[1] < beats || items[0].size() != 0 ||
           items[1].size() != 0) begin
      @(negedge clk);
      for (int dir = 0; dir < NumDir; dir++) begin
        if (next_index[dir] < beats && items[dir].size() < 6 && $urandom_range(0, 2) != 0) begin
          items[dir].push_back(generated[dir][next_index[dir]]);
          next_index[dir]++;
        end
        idle_bound[dir] = (next_index[dir] < beats) ? generated[dir][next_index[dir]].ot :
            generated[dir][beats-1].ot + 1000;
      end
      dut.g_dir[0].u_tags.reserve_pattern = ($urandom_range(0, 3) == 0) ? 4'($urandom) : '0;
      dut.g_dir[1].u_tags.reserve_pattern = ($urandom_range(0, 3) == 0) ? 4'($urandom) : '0;
    end
    dut.g_dir[0].u_tags.reserve_pattern = '0;
    dut.g_dir[1].u_tags.reserve_pattern = '0;
    drain(100);

    for (int dir = 0; dir < NumDir; dir++) begin
      check_int($sformatf("random: credit overflows of direction %0d", dir), overflow_total[dir],
                expected_overflow[dir]);
      check_int($sformatf("random: unverifiable of direction %0d", dir), unverifiable_total[dir],
                expected_unverifiable[dir]);
      check_int($sformatf("random: tag reuses of direction %0d", dir), reuse_total[dir],
                expected_reuse[dir]);
      check_int($sformatf("random: unexpected completions of direction %0d", dir),
                unexpected_total[dir], expected_unexpected[dir]);
      check_int($sformatf("random: length errors of direction %0d", dir), length_total[dir],
                expected_length[dir]);
      seen[dir] = 0;
    end
    foreach (events[index]) begin
      int dir;
      dir = events[index].dir;
      if (seen[dir] >= expected[dir].size()) begin
        $error("random: unexpected event %s dir %0d seq %0d", events[index].code.name(), dir,
               events[index].seq);
        errors++;
      end else if (events[index].code != expected[dir][seen[dir]].code ||
                   int'(events[index].seq) != expected[dir][seen[dir]].seq ||
                   int'(events[index].count) != expected[dir][seen[dir]].count) begin
        $error(
            "random: event %0d of dir %0d expected %s seq %0d count %0d, seen %s seq %0d count %0d",
            seen[dir], dir, expected[dir][seen[dir]].code.name(), expected[dir][seen[dir]].seq,
            expected[dir][seen[dir]].count, events[index].code.name(), events[index].seq,
            events[index].count);
        errors++;
      end
      seen[dir]++;
    end
    for (int dir = 0; dir < NumDir; dir++) begin
      check_int($sformatf("random: events of direction %0d", dir), seen[dir], expected[dir].size());
    end
  endtask

  //------------------------------------------------------------------------------------------
  // Rates
  //------------------------------------------------------------------------------------------

  // Headers per flit time (425 MHz over 46.9 million flits a second) from the applied record
  function automatic real per_flit_time(int headers, longint cycles);
    return real'(headers) * 9.06 / real'(cycles);
  endfunction

  task automatic test_rate();
    int beats;
    longint cycles;
    int table_accesses;
    beats = 100;
    cfg.credit_en = 1'b0;

    $display("rate: one-dword writes, eight headers a beat in both directions");
    idle_bound = '{0, 0};
    for (int index = 0; index < beats; index++) begin
      logic [31:0] hdrs[$];
      hdrs.delete();
      for (int lane = 0; lane < 8; lane++) hdrs.push_back(write_hdr(0, index));
      push_beat(0, 2 * index, hdrs, 1'b1, index, 0);
      push_beat(1, 2 * index + 1, hdrs, 1'b1, index, 0);
    end
    idle_bound = '{2 * beats + 100, 2 * beats + 100};
    drain(3 * beats);
    cycles = applied[$].cycle - applied[0].cycle + 1;
    $display("  %0d headers in %0d cycles, %0.1f headers a flit time in each direction",
             applied.size(), cycles, per_flit_time(applied.size() / 2, cycles));
    $display("  left in the framers: %0d and %0d, ring counts %0d and %0d", items[0].size(),
             items[1].size(), dut.g_take[0].u_take.count_q, dut.g_take[1].u_take.count_q);
    check_int("rate: writes applied", applied.size(), 16 * beats);
    if (per_flit_time(applied.size() / 2, cycles) < 29.5) begin
      $error("rate: one-dword writes are applied below 29.5 headers a flit time");
      errors++;
    end

    $display("rate: reads and their completions on distinct banks of one table");
    do_flush();
    idle_bound = '{0, 0};
    for (int index = 0; index < beats; index++) begin
      logic [31:0] reads  [$];
      logic [31:0] answers[$];
      reads.delete();
      answers.delete();
      for (int lane = 0; lane < 4; lane++) begin
        reads.push_back(read_hdr(0, 4 * (index % 16) + lane, 1));
        answers.push_back(cpl_hdr(0, 4 * ((index + 15) % 16) + lane, 1));
      end
      for (int lane = 0; lane < 4; lane++) begin
        reads.push_back(write_hdr(0, 2));
        answers.push_back(write_hdr(0, 2));
      end
      push_beat(0, 2 * index, reads, 1'b1, index, 0);
      push_beat(1, 2 * index + 1, answers, 1'b1, index, 0);
    end
    idle_bound = '{2 * beats + 100, 2 * beats + 100};
    drain(4 * beats);
    table_accesses = accessed.size();
    cycles = accessed[$].cycle - accessed[0].cycle + 1;
    $display("  %0d table accesses in %0d cycles, %0.1f a flit time in table 0", table_accesses,
             cycles, per_flit_time(table_accesses, cycles));
    check_int("rate: headers applied", applied.size(), 16 * beats);
    if (per_flit_time(table_accesses, cycles) < 32.0) begin
      $error("rate: table 0 serves fewer than 32 accesses a flit time on distinct banks");
      errors++;
    end
  endtask

  initial begin
    string test;
    errors = 0;
    cycle = 0;
    now = TsBase + 64'h1_0000;
    flush = 1'b0;
    evict_request = '0;
    idle_bound = '{0, 0};
    cfg = '0;
    cfg.credit_en = 1'b1;
    cfg.tag_en = 1'b1;
    cfg.cpl_tick = 24'h001000;
    for (int k = 0; k < CreditClasses; k++) cfg.credit_pool[k] = '{16'h7FFF, 16'h7FFF};
    beat  = '0;
    bound = '0;
    evict = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (!$value$plusargs("test=%s", test)) test = "order";
    $display("test %s", test);
    case (test)
      "order": test_order();
      "credit": test_credit();
      "overrun": test_overrun();
      "events": test_events();
      "reset": test_reset();
      "flush_close": test_flush_close();
      "random": test_random();
      "rate": test_rate();
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
