// Transaction reference model

// Flit or gap marker of a rebuilt stream, as the framer sees it
class blm_txn_item;
  int dir;
  bit gap;
  int seq;
  longint ts;
  longint shown_at;
  logic [5:0] start;
  int unsigned dwords[PayloadDwords];
  bit held;
  longint anchor_ts;
  int held_rank;
endclass

// Transaction header located by the model
class blm_txn_header;
  int dir;
  int seq;
  longint ts;
  longint shown_at;
  longint order_ts;
  bit held;
  logic [31:0] dword;
endclass

// Loss of transactions in one direction: a gap marker or a framer resynchronization
class blm_txn_loss;
  longint shown_at;
  longint ts_before;
  longint ts_after;
endclass

// Predicted occurrences of one event, or of one timeout window
class blm_txn_expect;
  event_code_e code;
  int dir;
  int seq;
  longint ts_lo;
  longint ts_hi;
  int min_count;
  int max_count;
  int flex;
  int seen;
  bit held;
  longint shown_at;
endclass

// Outstanding read
class blm_txn_read;
  int seq;
  int len;
  int requester;
  longint ts;
  longint shown_at;
  longint expire_lo;
  longint expire_hi;

  // The read this one found on its tag, which the checker may have kept instead
  bit replaced;
  int old_len;
  int old_requester;

  // A completion that arrived after this read may have cleared the older read first, so the entry
  // may be gone already or may still be outstanding
  bit raced;

  // Index of this read's tag reuse among the apparent failures, or -1
  int failure_at = -1;
endclass

// Counter prediction as a range
class blm_txn_range;
  longint lo;
  longint hi;

  function void add(longint low, longint high);
    lo += low;
    hi += high;
  endfunction
endclass

typedef enum int {
  TXC_HEADERS = 0,
  TXC_FRAMING,
  TXC_UNCHECKED,
  TXC_CREDIT,
  TXC_TAG_REUSE,
  TXC_UNEXPECTED,
  TXC_LENGTH,
  TXC_TIMEOUT,
  TXC_UNVERIFIABLE
} txn_counter_e;

localparam int NumTxnCounters = 9;

// Tag violation found by the model, settled once every cause of doubt in its epoch is known
class blm_txn_found;
  event_code_e code;
  txn_counter_e counter;
  blm_txn_header header;
  int min_count;
  bit flex;
  bit may_unverify;
  int table_dir;
  longint decided_by;
endclass

class blm_txn_model;

  // Aging tick period in cycles, and the reporting slack of the checker pipeline
  longint cpl_tick = 4096;
  longint slack = 64;

  // Stream delay above which a flit counts as held
  longint held_threshold = 40;

  // Overruns are legal only where a test allows them, or in a release with three or fewer hold
  // slots free. A slot may still be on its way out, so the bound is held a little lower.
  bit overrun_allowed;
  int full_hold = HoldSlots - 3 - 4;

  // One epoch of both streams, from a reset or flush to the next
  blm_txn_item items[NumDir][$];
  bit fresh;
  longint epoch_start;

  // Results
  blm_txn_expect expects[string];
  blm_txn_expect timeouts[$];
  blm_txn_range counters[NumDir][NumTxnCounters];
  blm_txn_range unverifiable;
  int predicted[event_code_e];

  // Print the framing errors and length errors the model expects
  bit debug = $test$plusargs("txn_debug");

  // Per-epoch state
  blm_txn_header headers[NumDir][$];
  blm_txn_loss losses[NumDir][$];
  blm_txn_read table_reads[NumDir][256];

  function new();
    restart_counters();
  endfunction

  function void restart_counters();
    for (int d = 0; d < NumDir; d++) begin
      for (int k = 0; k < NumTxnCounters; k++) counters[d][k] = new();
    end
    unverifiable = new();
  endfunction

  function string key_of(event_code_e code, int dir, int seq, longint ts);
    return $sformatf("%s/%0d/%0d/%0d", code.name(), dir, seq, ts);
  endfunction

  // Record predictions

  function blm_txn_expect expect_at(event_code_e code, blm_txn_header header, int min_count, int max_count,
                                    int flex = 0);
    string key = key_of(code, header.dir, header.seq, header.ts);
    blm_txn_expect entry;
    if (!expects.exists(key)) begin
      entry = new();
      entry.code = code;
      entry.dir = header.dir;
      entry.seq = header.seq;
      entry.ts_lo = header.ts;
      entry.ts_hi = header.ts;
      entry.held = header.held;
      entry.shown_at = header.shown_at;
      expects[key] = entry;
    end
    entry = expects[key];
    entry.min_count += min_count;
    entry.max_count += max_count;
    entry.flex += flex;
    if (!predicted.exists(code)) predicted[code] = 0;
    predicted[code] += min_count;
    return entry;
  endfunction

  // Counts made near a clear of the statistics may land on either side of it
  longint stats_from = -1000;
  longint count_time;

  // A flush drops what reached the framer in its last cycles
  longint cut_at = 64'h7FFF_FFFF_FFFF_FFFF;

  function void count(int dir, txn_counter_e counter, longint low, longint high);
    if (count_time < stats_from - 100) return;
    if (count_time <= stats_from + 100 || count_time >= cut_at - 16) low = 0;
    counters[dir][counter].add(low, high);
  endfunction

  function void count_unverifiable(longint low, longint high);
    if (count_time < stats_from - 100) return;
    if (count_time <= stats_from + 100) low = 0;
    unverifiable.add(low, high);
  endfunction

  // Framer

  // Count the headers that a start offset locates in one flit
  function int headers_from(blm_txn_item item, int pos);
    int found = 0;
    while (pos < PayloadDwords) begin
      logic [31:0] dword = item.dwords[pos++];
      if (dword == NopDwordInt) continue;
      found++;
      if (dword[31:30] inside {TXN_WRITE, TXN_COMPLETION}) pos += dword[29:24] + 1;
    end
    return found;
  endfunction

  // The framer starts out of step, and takes the start of a flit without comparing it only then
  function void frame_direction(int d);
    bit in_step = 0;
    int data_left = 0;
    int pos;
    int expected;
    int skipped;
    longint last_ts = -1;
    longint order_ts = 0;
    blm_txn_loss loss;
    blm_txn_header header;

    foreach (items[d][k]) begin
      blm_txn_item item = items[d][k];
      count_time = item.shown_at;

      if (item.gap) begin
        in_step = 0;
        loss = new();
        loss.shown_at = item.shown_at;
        loss.ts_before = last_ts;
        loss.ts_after = -1;
        losses[d].push_back(loss);
        if (debug) $display("txn model: dir %0d gap marker at %0d shown %0d", d, item.seq, item.shown_at);
        continue;
      end

      // Close the open loss at the first flit after it
      if (losses[d].size() > 0 && losses[d][$].ts_after < 0) losses[d][$].ts_after = item.ts;
      last_ts = item.ts;
      if (item.ts > order_ts) order_ts = item.ts;

      pos = -1;
      if (!in_step) begin
        if (item.start < PayloadDwords) begin
          pos = item.start;
          data_left = 0;
          in_step = 1;
        end
      end else begin
        expected = data_left >= PayloadDwords ? StartNone : data_left;
        if (item.start != expected) begin
          if (debug) $display("txn model: dir %0d flit %0d ts %0d shown %0d start %0d, expected %0d", d, item.seq, item.ts,
                              item.shown_at, item.start, expected);
          void'(expect_at(EV_FRAMING_ERROR, flit_header(item, order_ts), 1, 1));
          count(d, TXC_FRAMING, 1, 1);
          skipped = item.start < PayloadDwords ? headers_from(item, item.start) : 0;
          count(d, TXC_UNCHECKED, skipped, skipped);
          in_step = 0;
          loss = new();
          loss.shown_at = item.shown_at;
          loss.ts_before = item.ts;
          loss.ts_after = item.ts;
          losses[d].push_back(loss);
        end else if (data_left >= PayloadDwords) begin
          data_left -= PayloadDwords;
        end else begin
          pos = data_left;
          data_left = 0;
        end
      end
      if (pos < 0) continue;

      // Locate every header from pos on
      while (pos < PayloadDwords) begin
        logic [31:0] dword = item.dwords[pos++];
        int take;
        if (dword == NopDwordInt) continue;
        header = flit_header(item, order_ts);
        header.dword = dword;
        headers[d].push_back(header);
        count(d, TXC_HEADERS, 1, 1);
        data_left = dword[31:30] inside {TXN_WRITE, TXN_COMPLETION} ? dword[29:24] + 1 : 0;
        take = data_left < PayloadDwords - pos ? data_left : PayloadDwords - pos;
        pos += take;
        data_left -= take;
      end
    end
  endfunction

  function blm_txn_header flit_header(blm_txn_item item, longint order_ts);
    blm_txn_header header = new();
    header.dir = item.dir;
    header.seq = item.seq;
    header.ts = item.ts;
    header.shown_at = item.shown_at;
    header.order_ts = order_ts;
    header.held = item.held;
    return header;
  endfunction

  // Credit checks

  // Credit updates of one direction and class, sorted by arrival
  longint update_ts[NumDir][3][$];
  longint update_shown[NumDir][3][$];
  int unsigned update_value[NumDir][3][$];

  function void collect_updates(int d);
    blm_txn_header sorted[$];
    for (int c = 0; c < 3; c++) begin
      update_ts[d][c].delete();
      update_shown[d][c].delete();
      update_value[d][c].delete();
    end
    foreach (headers[d][k]) begin
      if (headers[d][k].dword[31:30] == TXN_CREDIT && headers[d][k].dword[29:28] != CLASS_NOP) sorted.push_back(headers[d][k]);
    end
    sorted.sort(x) with (x.ts);

    // Keep the highest limit so far, because a replayed copy of an old update can be the one the
    // stream delivers, with a later arrival than newer updates
    foreach (sorted[k]) begin
      int cls = sorted[k].dword[29:28];
      int unsigned value = sorted[k].dword[15:0];
      if (update_value[d][cls].size() > 0 && 16'(update_value[d][cls][$] - value) < 16'h8000) begin
        value = update_value[d][cls][$];
      end
      update_ts[d][cls].push_back(sorted[k].ts);
      update_shown[d][cls].push_back(sorted[k].shown_at);
      update_value[d][cls].push_back(value);
    end
  endfunction

  // Count the updates of direction d and class cls that arrived after ts and were released by `by`
  function int updates_after(int d, int cls, longint ts, longint by);
    int found = 0;
    for (int k = update_ts[d][cls].size() - 1; k >= 0 && update_ts[d][cls][k] > ts; k--) begin
      if (update_shown[d][cls][k] <= by) found++;
    end
    return found;
  endfunction

  // Find the newest update of direction d and class cls that arrived before ts
  function int update_before(int d, int cls, longint ts);
    int low = 0;
    int high = update_ts[d][cls].size() - 1;
    int found = -1;
    while (low <= high) begin
      int middle = (low + high) / 2;
      if (update_ts[d][cls][middle] < ts) begin
        found = middle;
        low = middle + 1;
      end else begin
        high = middle - 1;
      end
    end
    return found;
  endfunction

  function void check_credits(int d);
    int o = 1 - d;
    int unsigned consumed[3] = '{0, 0, 0};
    int cls;
    int cost;
    int unsigned limit;
    longint limit_ts;
    int index;
    bit known;
    bit uncertain;
    bit over;
    bit history_short;
    bit history_may_be_short;
    bit at_once;
    int lost_so_far;
    int flit_seq;
    longint flit_ts;
    int at_once_in_flit;
    string flit_key;
    bit overflow_flits[string];

    // Find the flits and classes with overflows decided at once first, because the other headers
    // of the class in such a flit may then be counted unverifiable
    for (int pass = 0; pass < 2; pass++) begin
      consumed = '{0, 0, 0};
      lost_so_far = 0;
      flit_seq = -1;
      flit_ts = -1;
      at_once_in_flit = 0;
      foreach (headers[d][k]) begin
        blm_txn_header header = headers[d][k];
        logic [31:0] dword = header.dword;
        count_time = header.shown_at;
        case (dword[31:30])
          TXN_WRITE: begin
            cls = CLASS_POSTED;
            cost = 2 + dword[29:24];
          end
          TXN_READ: begin
            cls = CLASS_NONPOSTED;
            cost = 1;
          end
          TXN_COMPLETION: begin
            cls = CLASS_COMPLETION;
            cost = 2 + dword[29:24];
          end
          default: continue;
        endcase
        consumed[cls] += cost;

        // Take the newest limit the other direction showed before this arrival
        index = update_before(o, cls, header.ts);
        known = index >= 0;
        limit = known ? update_value[o][cls][index] : 0;
        limit_ts = known ? update_ts[o][cls][index] : -1;

        // Count the losses in this direction so far, and decide whether the other one may hide an update
        while (lost_so_far < losses[d].size() && losses[d][lost_so_far].shown_at <= header.shown_at) lost_so_far++;
        uncertain = !fresh || lost_so_far > 0 || !known;
        foreach (losses[o][j]) begin
          if (losses[o][j].ts_before < header.ts && (losses[o][j].ts_after < 0 || limit_ts < losses[o][j].ts_after)) uncertain = 1;
        end

        // An overrun acts as a gap, and its event may leave the checker up to `slack` cycles late
        foreach (overrun_at[d][j]) if (overrun_at[d][j] >= epoch_start && overrun_at[d][j] - 2 * slack <= header.shown_at) uncertain = 1;
        foreach (overrun_at[o][j]) begin
          if (overrun_at[o][j] >= epoch_start && overrun_at[o][j] - 2 * slack <= header.shown_at && limit_ts < overrun_at[o][j]) uncertain = 1;
        end
        over = known && 16'(consumed[cls] - limit) != 0 && 16'(consumed[cls] - limit) < 16'h8000;

        // The checker keeps the two newest limits of a class, so a transaction checked after two
        // newer updates of the other direction were released cannot find the limit in force. A
        // count within the kept limits is then unverifiable. The checker judges a flit's credit
        // checks once its last beat is framed, which is taken here as 8 cycles before to 16 cycles
        // after that beat leaves the rebuilder.
        history_short = updates_after(o, cls, header.ts, header.shown_at - 8) >= 2;
        history_may_be_short = updates_after(o, cls, header.ts, header.shown_at + 16) >= 2;
        at_once = watermark_passes(o, header.ts) + 3 <= header.shown_at - 8
            && header.ts + RebuildMarkLag + 3 <= header.shown_at - 8;
        flit_key = $sformatf("%0d/%0d/%0d", header.seq, header.ts, cls);
        if (pass == 0) begin
          if (over && at_once && !uncertain) overflow_flits[flit_key] = 1;
          continue;
        end
        if (!over && !uncertain && (history_may_be_short || overflow_flits.exists(flit_key))) begin
          count_unverifiable(history_short, 1);
        end
        if (debug && over && !uncertain) begin
          $display("txn model: dir %0d seq %0d class %0d consumed %0d over limit %0d of ts %0d, next update at ts %0d", d,
                   header.seq, cls, 16'(consumed[cls]), limit, limit_ts,
                   index + 1 < update_ts[o][cls].size() ? update_ts[o][cls][index+1] : -1);
        end

        // An overflow is decided at once when the other direction's watermark has passed the
        // arrival, as for a held flit. The tentative checks of a class in one flit count as
        // overflows all together when the first exceeds the limit in force, and otherwise only the
        // last does while the others are unverifiable, with at most seven for one flit. So the
        // first overflow of a flit is certain and the others may be unverifiable instead. One that
        // must wait is parked only when the checker's queue is empty, and is unverifiable otherwise.
        if (header.seq != flit_seq || header.ts != flit_ts) begin
          flit_seq = header.seq;
          flit_ts = header.ts;
          at_once_in_flit = 0;
        end
        if (uncertain) begin
          if (over) void'(expect_at(EV_CREDIT_OVERFLOW, header, 0, 1));
          if (over) count(d, TXC_CREDIT, 0, 1);
          count_unverifiable(0, 1);
        end else if (over && at_once && !history_may_be_short) begin
          at_once_in_flit++;
          void'(expect_at(EV_CREDIT_OVERFLOW, header, at_once_in_flit == 1, 1, at_once_in_flit > 1 && at_once_in_flit <= 7));
          count(d, TXC_CREDIT, at_once_in_flit == 1, 1);
          if (at_once_in_flit > 1) count_unverifiable(0, 1);
        end else if (over && at_once) begin
          void'(expect_at(EV_CREDIT_OVERFLOW, header, 0, 1, 1));
          count(d, TXC_CREDIT, 0, 1);
          count_unverifiable(0, 1);
        end else if (over) begin
          apparent_failure(EV_CREDIT_OVERFLOW, header, TXC_CREDIT);
          failure_flex[failure_flex.size() - 1] = 1;
        end
      end
    end
  endfunction

  // An apparent failure waits in a parked queue until the other direction's watermark passes its
  // arrival, that is until every earlier flit of that direction has left the rebuilder. The queue
  // depth and the time a check stays parked are left open, so a failure is certain to be reported
  // only when no earlier certain failure of its direction can still be parked at its decision.
  // The 128-cycle margin covers the checker's own delays, which the specification does not give.
  longint park_slack = 128;

  // A flush or reset drops parked checks, which may wait while the other direction holds flits
  longint park_cut = 2000;
  blm_txn_header failures[$];
  event_code_e failure_codes[$];
  txn_counter_e failure_counters[$];

  // Failures that the specification lets pass, because a later completion may be checked first
  bit failure_may_pass[$];

  // Table whose doubt hides a failure, or -1 for a credit check
  int failure_table[$];

  // Failures that may be counted unverifiable instead, and still wait in a parked queue
  bit failure_flex[$];

  // Flits of each direction sorted by arrival, with the latest release among them and before
  longint arrival_ts[NumDir][$];
  longint released_by[NumDir][$];

  function void apparent_failure(event_code_e code, blm_txn_header header, txn_counter_e counter, int table_dir = -1);
    if (debug) $display("txn model: %s dir %0d seq %0d ts %0d shown %0d header %08h", code.name(), header.dir, header.seq,
                        header.ts, header.shown_at, header.dword);
    failures.push_back(header);
    failure_codes.push_back(code);
    failure_counters.push_back(counter);
    failure_may_pass.push_back(0);
    failure_table.push_back(table_dir);
    failure_flex.push_back(0);
  endfunction

  function void index_releases();
    blm_txn_item sorted[$];
    longint latest;
    for (int d = 0; d < NumDir; d++) begin
      sorted.delete();
      arrival_ts[d].delete();
      released_by[d].delete();
      foreach (items[d][k]) if (!items[d][k].gap) sorted.push_back(items[d][k]);
      sorted.sort(x) with (x.ts);
      latest = 0;
      foreach (sorted[k]) begin
        if (sorted[k].shown_at > latest) latest = sorted[k].shown_at;
        arrival_ts[d].push_back(sorted[k].ts);
        released_by[d].push_back(latest);
      end
    end
  endfunction

  // When the watermark of direction d passes ts. The rebuilder's mark can stay at the arrival of
  // the first flit of a stored run until the whole run has drained, so the mark is taken to pass
  // only when every flit that arrived more than held_threshold cycles before has been released.
  function longint watermark_passes(int d, longint ts);
    longint at = released_before(d, ts);
    longint later = released_before(d, at - held_threshold);
    while (later > at) begin
      at = later;
      later = released_before(d, at - held_threshold);
    end
    return at;
  endfunction

  // The latest release among the flits of direction d that arrived before ts
  function longint released_before(int d, longint ts);
    int low = 0;
    int high = arrival_ts[d].size() - 1;
    longint found = 0;
    while (low <= high) begin
      int middle = (low + high) / 2;
      if (arrival_ts[d][middle] < ts) begin
        found = released_by[d][middle];
        low = middle + 1;
      end else begin
        high = middle - 1;
      end
    end
    return found;
  endfunction

  function void settle_failures();
    int order[$];
    longint parked_until[NumDir] = '{-1_000_000, -1_000_000};
    index_releases();
    foreach (failures[k]) order.push_back(k);
    order.sort(k) with (failures[k].shown_at);
    foreach (order[j]) begin
      blm_txn_header header = failures[order[j]];
      longint passes_at = watermark_passes(1 - header.dir, header.ts);
      int doubt = failure_table[order[j]] < 0 ? 0 : doubt_of(failure_table[order[j]], header.shown_at, decided_by(header));
      count_time = header.shown_at;
      if (doubt == 2) begin
        count_unverifiable(!failure_may_pass[order[j]], 1);
      end else if (doubt == 1) begin
        void'(expect_at(failure_codes[order[j]], header, 0, 1, !failure_may_pass[order[j]]));
        count(header.dir, failure_counters[order[j]], 0, 1);
        count_unverifiable(0, 1);
      end else if (failure_may_pass[order[j]]) begin
        void'(expect_at(failure_codes[order[j]], header, 0, 1));
        count(header.dir, failure_counters[order[j]], 0, 1);
      end else if (header.shown_at > parked_until[header.dir] + park_slack && header.shown_at < cut_at - park_cut) begin
        void'(expect_at(failure_codes[order[j]], header, !failure_flex[order[j]], 1, failure_flex[order[j]]));
        count(header.dir, failure_counters[order[j]], !failure_flex[order[j]], 1);
        if (failure_flex[order[j]]) count_unverifiable(0, 1);
        // The rebuilder's mark trails the clock by RebuildMarkLag even when nothing is held
        if (passes_at < header.shown_at) passes_at = header.shown_at;
        if (passes_at < header.ts + RebuildMarkLag + 16) passes_at = header.ts + RebuildMarkLag + 16;
        parked_until[header.dir] = passes_at + park_slack;
      end else begin
        void'(expect_at(failure_codes[order[j]], header, 0, 1, 1));
        count(header.dir, failure_counters[order[j]], 0, 1);
        count_unverifiable(0, 1);
      end
    end
    failures.delete();
    failure_codes.delete();
    failure_counters.delete();
    failure_may_pass.delete();
    failure_table.delete();
    failure_flex.delete();
  endfunction

  // Latest cycle in which a parked check of this header can be decided
  function longint decided_by(blm_txn_header header);
    longint at = watermark_passes(1 - header.dir, header.ts);
    if (at < header.shown_at) at = header.shown_at;
    if (at < header.ts + RebuildMarkLag + 16) at = header.ts + RebuildMarkLag + 16;
    return at + park_slack;
  endfunction

  // Outstanding-read tables in doubt. Gap markers, framing errors and overruns of either direction
  // put both tables in doubt, and so does a flush. A tag check that may not have been parked puts
  // its own table in doubt. A table stays in doubt for eight ticks after the cause, which is seven
  // to eight periods of CPL_TICK, so a check decided within seven periods is certain to find the
  // doubt and one within eight may.
  longint doubt_start[NumDir][$];
  bit doubt_sure[NumDir][$];
  longint sure_lo[NumDir][$];
  longint sure_hi[NumDir][$];
  longint maybe_lo[NumDir][$];
  longint maybe_hi[NumDir][$];

  // Cycles in which the checker presented an overrun of each direction, filled in by the scoreboard
  longint overrun_at[NumDir][$];

  function void add_doubt(int table_dir, longint start, bit sure);
    doubt_start[table_dir].push_back(start);
    doubt_sure[table_dir].push_back(sure);
  endfunction

  function void collect_doubt();
    for (int t = 0; t < NumDir; t++) begin
      doubt_start[t].delete();
      doubt_sure[t].delete();
      for (int d = 0; d < NumDir; d++) foreach (losses[d][k]) add_doubt(t, losses[d][k].shown_at, 1);
      for (int d = 0; d < NumDir; d++) begin
        foreach (overrun_at[d][k]) if (overrun_at[d][k] >= epoch_start) add_doubt(t, overrun_at[d][k] - slack, 0);
      end
      if (!fresh) add_doubt(t, epoch_start, 0);
    end
  endfunction

  // Merge the doubt of each cause into intervals
  function void merge_doubt();
    int order[$];
    longint lo;
    longint hi;
    for (int t = 0; t < NumDir; t++) begin
      sure_lo[t].delete();
      sure_hi[t].delete();
      maybe_lo[t].delete();
      maybe_hi[t].delete();
      order.delete();
      foreach (doubt_start[t][k]) order.push_back(k);
      order.sort(k) with (doubt_start[t][k]);
      foreach (order[j]) begin
        lo = doubt_start[t][order[j]] - slack;
        hi = doubt_start[t][order[j]] + 8 * cpl_tick + slack;
        if (maybe_hi[t].size() > 0 && lo <= maybe_hi[t][$]) begin
          if (hi > maybe_hi[t][maybe_hi[t].size() - 1]) maybe_hi[t][maybe_hi[t].size() - 1] = hi;
        end else begin
          maybe_lo[t].push_back(lo);
          maybe_hi[t].push_back(hi);
        end
        if (!doubt_sure[t][order[j]]) continue;
        lo = doubt_start[t][order[j]] + slack;
        hi = doubt_start[t][order[j]] + 7 * cpl_tick - slack;
        if (hi < lo) continue;
        if (sure_hi[t].size() > 0 && lo <= sure_hi[t][$]) begin
          if (hi > sure_hi[t][sure_hi[t].size() - 1]) sure_hi[t][sure_hi[t].size() - 1] = hi;
        end else begin
          sure_lo[t].push_back(lo);
          sure_hi[t].push_back(hi);
        end
      end
    end
  endfunction

  // 2 when a check decided between from and to certainly finds the table in doubt, 1 when it may,
  // and 0 when it cannot
  function int doubt_of(int table_dir, longint from, longint to);
    foreach (sure_lo[table_dir][k]) begin
      if (sure_lo[table_dir][k] <= from && to <= sure_hi[table_dir][k]) return 2;
    end
    foreach (maybe_lo[table_dir][k]) begin
      if (to >= maybe_lo[table_dir][k] && from <= maybe_hi[table_dir][k]) return 1;
    end
    return 0;
  endfunction

  // Tag checks that wait for the other direction. Two can be parked, so a third that waits while
  // two are parked may not be, and then its table is in doubt.
  longint waiting_until[NumDir][$];

  function void note_tag_wait(blm_txn_header header, int table_dir);
    int parked = 0;
    foreach (waiting_until[header.dir][k]) if (waiting_until[header.dir][k] > header.shown_at) parked++;
    if (parked >= 2) add_doubt(table_dir, header.shown_at, 0);
    waiting_until[header.dir].push_back(decided_by(header));
  endfunction

  // Violations found by the tag checks, settled after the pass
  blm_txn_found found[$];

  // A violation is required with min_count 1. With flex set, it must be counted unverifiable when
  // it is not reported, and with may_unverify set it may be.
  function void tag_event(event_code_e code, blm_txn_header header, txn_counter_e counter, int min_count, bit flex,
                          bit may_unverify, int table_dir, longint decided_by = -1);
    blm_txn_found entry = new();
    entry.code = code;
    entry.header = header;
    entry.counter = counter;
    entry.min_count = min_count;
    entry.flex = flex;
    entry.may_unverify = may_unverify || flex;
    entry.table_dir = table_dir;
    entry.decided_by = decided_by < 0 ? header.shown_at + slack : decided_by;
    found.push_back(entry);
  endfunction

  function void settle_found();
    foreach (found[k]) begin
      blm_txn_found entry = found[k];
      int doubt = doubt_of(entry.table_dir, entry.header.shown_at, entry.decided_by);
      count_time = entry.header.shown_at;
      if (doubt == 2) begin
        count_unverifiable(entry.min_count > 0 || entry.flex, 1);
      end else if (doubt == 1) begin
        void'(expect_at(entry.code, entry.header, 0, 1, entry.min_count > 0 || entry.flex));
        count(entry.header.dir, entry.counter, 0, 1);
        count_unverifiable(0, 1);
      end else begin
        void'(expect_at(entry.code, entry.header, entry.min_count, 1, entry.flex));
        count(entry.header.dir, entry.counter, entry.min_count, 1);
        if (entry.may_unverify) count_unverifiable(0, 1);
      end
    end
    found.delete();
  endfunction

  // Settle the timeout windows from first on
  function void settle_timeouts(int first);
    for (int k = first; k < timeouts.size(); k++) begin
      blm_txn_expect entry = timeouts[k];
      int doubt = doubt_of(entry.dir, entry.ts_lo, entry.ts_hi);
      bit optional = entry.min_count == 0;
      count_time = entry.shown_at;
      if (doubt == 2) begin
        entry.min_count = 0;
        entry.max_count = 0;
        count_unverifiable(1, 1);
        continue;
      end
      if (doubt == 1) begin
        entry.min_count = 0;
        optional = 1;
      end
      if (!predicted.exists(EV_COMPLETION_TIMEOUT)) predicted[EV_COMPLETION_TIMEOUT] = 0;
      predicted[EV_COMPLETION_TIMEOUT] += entry.min_count;
      count(entry.dir, TXC_TIMEOUT, entry.min_count, 1);
      if (optional) count_unverifiable(0, 1);
    end
  endfunction

  // Tag checks, both directions merged in arrival order

  function void expire(int d, int tag, longint now, bit optional);
    blm_txn_read read = table_reads[d][tag];
    blm_txn_expect entry;
    if (read == null) return;
    if (now < read.expire_lo) return;
    if (!optional && (now <= read.expire_hi || read.raced)) optional = 1;
    entry = new();
    entry.code = EV_COMPLETION_TIMEOUT;
    entry.dir = d;
    entry.seq = read.seq;
    entry.ts_lo = read.expire_lo;
    entry.ts_hi = read.expire_hi;
    entry.min_count = optional ? 0 : 1;
    entry.max_count = 1;
    entry.shown_at = read.expire_hi;
    timeouts.push_back(entry);
    table_reads[d][tag] = null;
  endfunction

  // Whether a read may have been answered by a completion that a loss shown by `now` hid
  function bit answer_may_be_lost(int d, blm_txn_read read, longint now);
    foreach (losses[1-d][k]) begin
      if (losses[1-d][k].shown_at > now + slack) continue;
      if (losses[1-d][k].ts_after < 0 || losses[1-d][k].ts_after > read.ts) return 1;
    end
    return !fresh && read.shown_at - epoch_start < 4 * cpl_tick + slack;
  endfunction

  // Whether direction d showed a loss less than one completion timeout period before now
  function bit loss_within(int d, longint now);
    foreach (losses[d][k]) begin
      if (losses[d][k].shown_at <= now + slack && now - losses[d][k].shown_at <= 4 * cpl_tick + slack) return 1;
    end
    return 0;
  endfunction

  // Whether a loss shown by `now` may hide a read of direction d that arrived after ts
  function bit read_may_be_lost(int d, longint ts, longint now);
    foreach (losses[d][k]) begin
      if (losses[d][k].shown_at > now + slack) continue;
      if (losses[d][k].ts_after < 0 || losses[d][k].ts_after > ts) return 1;
    end
    return 0;
  endfunction

  longint next_expiry;

  function void expire_all(longint now);
    if (now <= next_expiry) return;
    next_expiry = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int d = 0; d < NumDir; d++) begin
      for (int tag = 0; tag < 256; tag++) begin
        if (table_reads[d][tag] != null && now > table_reads[d][tag].expire_hi) begin
          expire(d, tag, now, answer_may_be_lost(d, table_reads[d][tag], table_reads[d][tag].expire_hi));
        end else if (table_reads[d][tag] != null && table_reads[d][tag].expire_hi < next_expiry) begin
          next_expiry = table_reads[d][tag].expire_hi;
        end
      end
    end
  endfunction

  // Whether a completion may be checked before the tag reuse of an earlier arrival. The other
  // direction holds back later flits only once the reuse's arrival time is known, which comes
  // with the framing of its flit's last beat, and only for 48 cycles. A completion flit shown
  // within race_window cycles of the reuse's flit may have been taken before that.
  longint race_window = 8;

  function bit completion_first(int read_dir, blm_txn_read read, blm_txn_header completion);
    longint decide_at = watermark_passes(1 - read_dir, read.ts);
    if (decide_at < read.ts + RebuildMarkLag + 3) decide_at = read.ts + RebuildMarkLag + 3;
    if (completion.shown_at <= read.shown_at + race_window) return 1;
    return decide_at > read.shown_at + 48 && completion.shown_at <= decide_at + race_window;
  endfunction

  function void check_tags(longint epoch_end);
    int next[NumDir] = '{0, 0};
    int d;
    int o;
    int tag;
    blm_txn_header header;
    blm_txn_read read;
    bit either;
    bit race;
    int reuse_at;
    longint since;

    next_expiry = 64'h7FFF_FFFF_FFFF_FFFF;
    forever begin
      if (next[0] >= headers[0].size() && next[1] >= headers[1].size()) break;
      if (next[1] >= headers[1].size()) d = 0;
      else if (next[0] >= headers[0].size()) d = 1;
      else d = headers[0][next[0]].order_ts <= headers[1][next[1]].order_ts ? 0 : 1;
      o = 1 - d;
      header = headers[d][next[d]++];
      count_time = header.shown_at;
      tag = header.dword[23:16];
      expire_all(header.shown_at);

      case (header.dword[31:30])
        TXN_READ: begin
          read = table_reads[d][tag];
          reuse_at = -1;

          // A read of this direction lost less than a timeout period ago may hold the same tag
          if (read == null && loss_within(d, header.shown_at)) count_unverifiable(0, 1);
          if (read != null) begin
            either = answer_may_be_lost(d, read, header.shown_at) || header.shown_at >= read.expire_lo || read.raced;
            if (either) begin
              tag_event(EV_TAG_REUSE, header, TXC_TAG_REUSE, 0, 0, 1, d, decided_by(header));
              if (header.shown_at >= read.expire_lo) expire(d, tag, header.shown_at, 1);
            end else begin
              note_tag_wait(header, d);
              apparent_failure(EV_TAG_REUSE, header, TXC_TAG_REUSE, d);
              reuse_at = failures.size() - 1;
            end
          end
          if (read != null) begin
            blm_txn_read old = read;
            read = new();
            read.replaced = 1;
            read.old_len = old.len;
            read.old_requester = old.requester;
            read.failure_at = reuse_at;
          end else begin
            read = new();
          end
          read.seq = header.seq;
          read.len = header.dword[29:24];
          read.requester = header.dword[15:0];
          read.ts = header.ts;
          read.shown_at = header.shown_at;
          read.expire_lo = header.ts + 3 * cpl_tick;
          read.expire_hi = header.shown_at + 4 * cpl_tick + slack;
          table_reads[d][tag] = read;
          if (read.expire_hi < next_expiry) next_expiry = read.expire_hi;
        end
        TXN_COMPLETION: begin
          read = table_reads[o][tag];
          if (debug && read != null && read.replaced) begin
            $display("txn model: completion dir %0d seq %0d ts %0d shown %0d clears reused tag %0d of read seq %0d ts %0d",
                     d, header.seq, header.ts, header.shown_at, tag, read.seq, read.ts);
          end
          race = read != null && !read.raced && read.replaced && header.ts >= read.ts && completion_first(o, read, header);
          if (race && read.failure_at >= 0) failure_may_pass[read.failure_at] = 1;
          if (race && debug) $display("txn model: completion dir %0d seq %0d may be checked before the tag reuse it follows", d,
                                      header.seq);
          if (read != null && read.raced) begin
            // The entry is either gone, or it is the newer read, which this completion answers
            tag_event(EV_UNEXPECTED_COMPLETION, header, TXC_UNEXPECTED, 0, 0, 0, o, decided_by(header));
            if (read.len != header.dword[29:24] || read.requester != header.dword[15:0]) begin
              tag_event(EV_LENGTH_ERROR, header, TXC_LENGTH, 0, 0, 0, o);
            end
            table_reads[o][tag] = null;
          end else if (read != null) begin
            if (header.shown_at >= read.expire_lo) begin
              expire(o, tag, header.shown_at, 1);
              tag_event(EV_UNEXPECTED_COMPLETION, header, TXC_UNEXPECTED, 0, 0, 0, o, decided_by(header));
              if (read.len != header.dword[29:24] || read.requester != header.dword[15:0]) begin
                tag_event(EV_LENGTH_ERROR, header, TXC_LENGTH, 0, 0, 0, o);
              end
            end else if (read.len != header.dword[29:24] || read.requester != header.dword[15:0]) begin
              // Either read of a reused tag may be the one compared, and a stale read needs both a
              // lost completion and a lost read on the tag
              bit certain = (!read.replaced || read.old_len != header.dword[29:24]
                  || read.old_requester != header.dword[15:0])
                  && !(answer_may_be_lost(o, read, header.shown_at) && read_may_be_lost(o, read.ts, header.shown_at));
              if (debug) $display("txn model: length error dir %0d seq %0d ts %0d tag %0d: read seq %0d len_m1 %0d req %04h, completion len_m1 %0d req %04h%s",
                                  d, header.seq, header.ts, tag, read.seq, read.len, read.requester, header.dword[29:24],
                                  header.dword[15:0], pick(read.replaced, " (tag reused)", ""));
              tag_event(EV_LENGTH_ERROR, header, TXC_LENGTH, certain, 0, 0, o);
            end else if (read.replaced && (read.old_len != header.dword[29:24] || read.old_requester != header.dword[15:0])) begin
              tag_event(EV_LENGTH_ERROR, header, TXC_LENGTH, 0, 0, 0, o);
            end
            if (race) read.raced = 1;
            else table_reads[o][tag] = null;
          end else begin
            // Completions are unverifiable for one timeout period after reads may have been lost
            since = 64'h7FFF_FFFF_FFFF_FFFF;
            foreach (losses[o][k]) begin
              if (losses[o][k].shown_at <= header.shown_at + slack) since = header.shown_at - losses[o][k].shown_at;
            end
            if (!fresh && header.shown_at - epoch_start <= 4 * cpl_tick + slack) begin
              tag_event(EV_UNEXPECTED_COMPLETION, header, TXC_UNEXPECTED, 0, 0, 1, o, decided_by(header));
            end else if (since < 3 * cpl_tick - slack) begin
              count_unverifiable(1, 1);
            end else if (since <= 4 * cpl_tick + slack) begin
              tag_event(EV_UNEXPECTED_COMPLETION, header, TXC_UNEXPECTED, 0, 0, 1, o, decided_by(header));
            end else begin
              note_tag_wait(header, o);
              apparent_failure(EV_UNEXPECTED_COMPLETION, header, TXC_UNEXPECTED, o);
            end
          end
        end
        default: ;
      endcase
    end

    // Reads still open when the epoch ends
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int t = 0; t < 256; t++) begin
        read = table_reads[dir][t];
        if (read == null) continue;
        if (epoch_end > read.expire_hi) expire(dir, t, epoch_end, answer_may_be_lost(dir, read, read.expire_hi));
        else if (epoch_end >= read.expire_lo) expire(dir, t, epoch_end, 1);
        table_reads[dir][t] = null;
      end
    end
  endfunction

  // Run one epoch and clear it
  function void run_epoch(longint epoch_end, bit cut = 0);
    int first_timeout;
    if (debug) begin
      $display("txn model: epoch from %0d to %0d, %0d and %0d stream items, fresh %0d", epoch_start, epoch_end,
               items[0].size(), items[1].size(), fresh);
    end
    cut_at = cut ? epoch_end : 64'h7FFF_FFFF_FFFF_FFFF;
    for (int d = 0; d < NumDir; d++) begin
      headers[d].delete();
      losses[d].delete();
      for (int t = 0; t < 256; t++) table_reads[d][t] = null;
    end
    for (int d = 0; d < NumDir; d++) frame_direction(d);
    for (int d = 0; d < NumDir; d++) collect_updates(d);
    index_releases();
    for (int d = 0; d < NumDir; d++) check_credits(d);
    first_timeout = timeouts.size();
    for (int d = 0; d < NumDir; d++) waiting_until[d].delete();
    collect_doubt();
    check_tags(epoch_end);
    merge_doubt();
    settle_found();
    settle_timeouts(first_timeout);
    settle_failures();
    for (int d = 0; d < NumDir; d++) items[d].delete();
  endfunction

endclass
