// Event merger test

module blm_event_merge_tb;
  import blm_pkg::*;

  localparam int unsigned Sources = 16;
  localparam logic [Sources-1:0] TimeoutSource = 16'hE000;
  localparam int unsigned SourceDepth[Sources] = '{1, 1, 1, 2, 2, 2, 2, 2, 1, 1, 4, 4, 1, 1, 1, 2};

  // Sources 0 to 3 vary one code bit and 4 and 5 none, 0 to 5 have a fixed direction, and 0 to 7
  // keep short timestamps. The others store every key bit and the low half of the timestamp.
  localparam logic [5:0] SourceCodeMask[Sources] = '{
      6'h01, 6'h01, 6'h01, 6'h01, 6'h00, 6'h00, 6'h3F, 6'h3F,
      6'h3F, 6'h3F, 6'h3F, 6'h3F, 6'h3F, 6'h3F, 6'h3F, 6'h3F
  };
  localparam logic [5:0] SourceCodeBase[Sources] = '{
      6'h08, 6'h08, 6'h08, 6'h08, 6'h18, 6'h18, 6'h00, 6'h00,
      6'h00, 6'h00, 6'h00, 6'h00, 6'h00, 6'h00, 6'h00, 6'h00
  };
  localparam logic [Sources-1:0] SourceDirFixed = 16'h003F;
  localparam logic [Sources-1:0] SourceDir = 16'h002A;
  localparam logic [Sources-1:0] SourceShortTs = 16'h00FF;
  localparam int unsigned ShortTsW = 16;
  localparam int unsigned Cycles = 60_000;
  localparam int unsigned QuietCycles = 200;
  localparam int unsigned ReportEvery = 10_000;
  localparam int unsigned FlitCycles = 4;

  // Start the timestamp just below a carry into its high half
  localparam ts_t StartTime = 64'h0000_0002_FFFF_F000;

  typedef struct {
    event_code_e code;
    dir_t        dir;
    seq_t        seq;
    int unsigned count;
    ts_t         ts;
    longint      issued;
    bit          alone;
  } entry_t;

  logic                      clk;
  logic                      rst_n;
  logic                      flush;
  ts_t                       now;
  event_t      [Sources-1:0] unit_merge_event;
  event_t                    merge_host_event;
  logic        [Sources-1:0] merge_regs_lost;

  entry_t                    queue            [Sources] [$];
  int unsigned               window           [Sources];
  event_t      [Sources-1:0] issued_q;
  logic                      flush_q;
  bit                        all_empty_q;
  longint                    cycle;
  int unsigned               errors;
  int unsigned               presented;
  int unsigned               coalesced;
  int unsigned               lost;
  int unsigned               timer_served;
  int unsigned               wrapped;
  int unsigned               short_wrapped;
  int unsigned               alone_checked;
  int unsigned               busy_percent;

  blm_event_merge #(
      .Sources      (Sources),
      .TimeoutSource(TimeoutSource),
      .SourceDepth  (SourceDepth),
      .SourceCodeMask(SourceCodeMask),
      .SourceCodeBase(SourceCodeBase),
      .SourceDirFixed(SourceDirFixed),
      .SourceDir    (SourceDir),
      .SourceShortTs(SourceShortTs)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .now             (now),
      .unit_merge_event(unit_merge_event),
      .merge_host_event(merge_host_event),
      .merge_regs_lost (merge_regs_lost)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("event_merge: cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit flit_waiting();
    for (int unsigned s = 0; s < Sources; s++) begin
      if (!TimeoutSource[s] && queue[s].size() != 0) return 1;
    end
    return 0;
  endfunction

  function automatic bit nothing_waiting();
    for (int unsigned s = 0; s < Sources; s++) begin
      if (queue[s].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Make one source event; the top bits of seq name the source so each output can be traced
  function automatic event_t make_event(int unsigned s);
    event_t item;
    item.valid = 1'b1;
    if (SourceCodeMask[s] == '1) item.code = $urandom_range(1) ? EV_TAG_REUSE : EV_FLIT_CRC_ERROR;
    else item.code = event_code_e'(SourceCodeBase[s] | (6'($urandom_range(63)) & SourceCodeMask[s]));
    item.dir   = SourceDirFixed[s] ? SourceDir[s] : dir_t'($urandom_range(1));
    item.seq   = seq_t'({4'(s), 6'($urandom_range(1))});
    item.count = 8'($urandom_range(1, 3));
    if (TimeoutSource[s]) item.ts = now;
    else if ($urandom_range(99) == 0)
      item.ts = now - ts_t'($urandom_range(SourceShortTs[s] ? 30_000 : 200_000));
    else item.ts = now - ts_t'($urandom_range(300));
    return item;
  endfunction

  // Apply the cycle whose output has just appeared to the model and compare
  task automatic check_cycle();
    int popped;
    entry_t head;
    entry_t item;
    bit tail_open;
    bit coalesce;
    bit push;
    logic [Sources-1:0] expected_lost;
    int unsigned issued_count;

    popped = -1;
    if (merge_host_event.valid) begin
      popped = int'(merge_host_event.seq[9:6]);
      presented++;
      if (queue[popped].size() == 0) begin
        fail($sformatf("output names source %0d, whose queue is empty", popped));
        popped = -1;
      end else begin
        head = queue[popped][0];
        if (merge_host_event.code !== head.code || merge_host_event.dir !== head.dir
            || merge_host_event.seq !== head.seq || merge_host_event.count !== 8'(head.count)
            || merge_host_event.ts !== head.ts) begin
          fail($sformatf(
               "source %0d presents code %0h dir %0d seq %0h count %0d ts %0h, expected %0h %0d %0h %0d %0h",
               popped,
               merge_host_event.code,
               merge_host_event.dir,
               merge_host_event.seq,
               merge_host_event.count,
               merge_host_event.ts,
               head.code,
               head.dir,
               head.seq,
               head.count,
               head.ts
               ));
        end
        if (TimeoutSource[popped]) begin
          timer_served++;
          if (flit_waiting())
            fail($sformatf("timer source %0d served while a flit-shown event waits", popped));
        end
        if (head.ts[31:0] > now[31:0] - 1) wrapped++;
        if (SourceShortTs[popped] && head.ts[ShortTsW-1:0] > ShortTsW'(now - 1)) short_wrapped++;
        if (head.alone) begin
          alone_checked++;
          if (cycle + 1 - head.issued != 2) begin
            fail($sformatf(
                 "event issued alone in cycle %0d appears after %0d cycles",
                 head.issued,
                 cycle + 1 - head.issued
                 ));
          end
        end
      end
    end else if (!nothing_waiting()) begin
      fail("no output while events wait");
    end

    issued_count = 0;
    for (int unsigned s = 0; s < Sources; s++) issued_count += issued_q[s].valid;

    // Pop first, then queue, merge or lose each event of the cycle
    for (int unsigned s = 0; s < Sources; s++) begin
      bit is_popped = (int'(s) == popped);
      tail_open = queue[s].size() != 0 && window[s] != 0 && !(is_popped && queue[s].size() == 1);
      if (is_popped) void'(queue[s].pop_front());
      coalesce = 0;
      push = 0;
      expected_lost[s] = 1'b0;
      if (issued_q[s].valid) begin
        coalesce = tail_open && queue[s][$].code == issued_q[s].code && queue[s][$].dir == issued_q[s].dir
            && queue[s][$].seq == issued_q[s].seq;
        if (coalesce) begin
          coalesced++;
          queue[s][$].count = (queue[s][$].count + issued_q[s].count > 255) ? 255
              : queue[s][$].count + issued_q[s].count;
        end else if (queue[s].size() < SourceDepth[s]) begin
          push = 1;
          item.code = issued_q[s].code;
          item.dir = issued_q[s].dir;
          item.seq = issued_q[s].seq;
          item.count = issued_q[s].count;
          item.ts = issued_q[s].ts;
          item.issued = cycle;
          item.alone = all_empty_q && issued_count == 1;
          queue[s].push_back(item);
        end else begin
          expected_lost[s] = 1'b1;
          lost++;
        end
      end
      if (flush_q) window[s] = 0;
      else if (push) window[s] = FlitCycles - 1;
      else if (window[s] != 0) window[s]--;
    end

    if (merge_regs_lost !== expected_lost) begin
      fail($sformatf("lost %b, expected %b", merge_regs_lost, expected_lost));
    end
  endtask

  initial begin
    errors = 0;
    presented = 0;
    coalesced = 0;
    lost = 0;
    timer_served = 0;
    wrapped = 0;
    short_wrapped = 0;
    alone_checked = 0;
    foreach (window[s]) window[s] = 0;
    issued_q = '0;
    flush_q = 1'b0;
    all_empty_q = 1'b1;
    unit_merge_event = '0;
    flush = 1'b0;
    now = StartTime;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles + QuietCycles; cycle++) begin
      // Alternate single events, full load and light load, and end quiet
      if (cycle < 2000) busy_percent = 0;
      else if (cycle >= Cycles) busy_percent = 101;
      else busy_percent = ((cycle / 1500) % 3 == 0) ? 15 : 3;

      unit_merge_event = '0;
      if (busy_percent == 0) begin
        if (cycle % 7 == 0) begin
          automatic int unsigned s = $urandom_range(Sources - 1);
          unit_merge_event[s] = make_event(s);
        end
      end else if (busy_percent <= 100) begin
        for (int unsigned s = 0; s < Sources; s++) begin
          if ($urandom_range(99) < busy_percent) unit_merge_event[s] = make_event(s);
        end
      end
      flush = $urandom_range(499) == 0;
      all_empty_q = nothing_waiting();
      issued_q = unit_merge_event;
      flush_q = flush;

      // The clock edge takes this cycle's events and registers this cycle's choice
      @(posedge clk);
      #0.1;
      now = now + 1;
      check_cycle();
      if (cycle % ReportEvery == 0) begin
        $display("event_merge: cycle %0d, %0d presented, %0d merged, %0d lost, %0d errors", cycle,
                 presented, coalesced, lost, errors);
      end
    end

    $display(
        "event_merge: %0d presented, %0d merged, %0d lost, %0d timer events, %0d across a wrap of the low timestamp half, %0d across a wrap of a short timestamp, %0d checked for the two-cycle path, %0d errors",
        presented, coalesced, lost, timer_served, wrapped, short_wrapped, alone_checked, errors);
    if (errors == 0 && coalesced > 100 && lost > 100 && timer_served > 100 && wrapped > 10
        && short_wrapped > 10 && alone_checked > 100) begin
      $display("TEST PASSED");
    end else begin
      $error("event_merge: failed (%0d errors, or a case was not reached)", errors);
    end
    $finish;
  end

endmodule
