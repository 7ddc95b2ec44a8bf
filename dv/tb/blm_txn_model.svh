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
  longint beat_shown[4];
  longint taken_at;

  // Missing flits of a gap marker, 0 when unknown
  int count;
endclass

// Transaction header located by the model
class blm_txn_header;
  int dir;
  int seq;
  longint ts;
  longint shown_at;
  bit held;
  logic [31:0] dword;

  // Cycle in which the checker takes this header
  longint take_at;
endclass

// Loss of transactions in one direction: a gap marker or a framer resynchronization
class blm_txn_loss;
  longint shown_at;
  longint ts_before;
  longint ts_after;

  // Most credits the lost transactions can have consumed
  int unsigned credits;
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
  longint take_at;
  longint expire_lo;
  longint expire_hi;

  // The read this one found on its tag, which the checker may have kept instead
  bit replaced;
  int old_len;
  int old_requester;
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
  string why;
endclass

// Limits of one class that one direction carried, as the checker keeps them: a base and up to two
// recent limits, by index among the updates, and how far the updates and losses are taken in
class blm_txn_limits;
  bit base_valid;
  int unsigned base;
  int recent[$];
  int order[$];
  int next;
  int next_loss;
endclass

class blm_txn_model;

  // Aging tick period in cycles. An overrun is seen only by its event, which may leave the checker
  // up to `slack` cycles after the headers it counts.
  longint cpl_tick = 4096;
  longint slack = 64;

  // A read times out three to four ticks after it is taken, and the sweep of its table takes 64
  // cycles more to reach it
  localparam int SweepCycles = 64;

  function longint timeout_min();
    return 3 * cpl_tick;
  endfunction

  function longint timeout_max();
    return 4 * cpl_tick + SweepCycles;
  endfunction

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

  // The epoch began with a reset in mid-traffic, which breaks the checker's assumption that the
  // link starts after it, so its credit counts are left open
  bit reset_epoch;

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

  // Checks whose outcome the model leaves open, by reason
  int uncertain_by[string];

  function void judged_uncertain(string why);
    if (count_time < stats_from - 100) return;
    if (!uncertain_by.exists(why)) uncertain_by[why] = 0;
    uncertain_by[why]++;
    if (debug) $display("txn model: uncertain at %0d: %s", count_time, why);
  endfunction

  function int uncertain_total();
    int total = 0;
    foreach (uncertain_by[why]) total += uncertain_by[why];
    return total;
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

  // Cycles from a beat on the stream port to the framer's report of its headers
  localparam int FrameDelay = 2;

  // Beats of both directions in stream order, each with its headers, for the take times
  longint beat_at[NumDir][$];
  int beat_first[NumDir][$];
  int beat_count[NumDir][$];
  blm_txn_item beat_item[NumDir][$];
  bit beat_last[NumDir][$];
  blm_txn_header beat_headers[NumDir][$];

  // Direction with priority at the table banks in even cycles
  int even_priority = 0;

  function void add_beat(int d, blm_txn_item item, longint shown, bit last, blm_txn_header flit_headers[$], int ends[$],
                         int b);
    beat_at[d].push_back(shown);
    beat_first[d].push_back(beat_headers[d].size());
    beat_item[d].push_back(item);
    beat_last[d].push_back(last);
    foreach (ends[k]) if (ends[k] == b) beat_headers[d].push_back(flit_headers[k]);
    beat_count[d].push_back(beat_headers[d].size() - beat_first[d][$]);
  endfunction

  function void time_flit(int d, blm_txn_item item, blm_txn_header flit_headers[$], int ends[$]);
    for (int b = 0; b < 4; b++) add_beat(d, item, item.beat_shown[b], b == 3, flit_headers, ends, b);
  endfunction

  // Table and bank that a header uses, or -1
  function int bank_of(int d, blm_txn_header header);
    if (header.dword[31:30] == TXN_READ) return 4 * d + header.dword[17:16];
    if (header.dword[31:30] == TXN_COMPLETION) return 4 * (1 - d) + header.dword[17:16];
    return -1;
  endfunction

  // Take every beat in the checker, both directions together. The framer shows a beat at its
  // output two cycles after the stream, or in the cycle after the beat before it is taken. Each
  // cycle the checker takes up to four headers of each held beat in slot order, up to the first
  // header that needs a table bank that is already used in that cycle, with the direction that
  // has priority served first.
  function void take_beats();
    int next[NumDir] = '{0, 0};
    int done[NumDir] = '{0, 0};
    longint ready[NumDir];
    longint at;
    for (int d = 0; d < NumDir; d++) ready[d] = beat_at[d].size() > 0 ? beat_at[d][0] + FrameDelay : 0;
    at = ready[0] < ready[1] ? ready[0] : ready[1];
    while (next[0] < beat_at[0].size() || next[1] < beat_at[1].size()) begin
      bit used[2 * 4] = '{default: 0};
      longint soonest = 64'h7FFF_FFFF_FFFF_FFFF;
      for (int turn = 0; turn < NumDir; turn++) begin
        int d = turn == 0 ? (at % 2 == 0 ? even_priority : 1 - even_priority) : (at % 2 == 0 ? 1 - even_priority : even_priority);
        int taken = 0;
        if (next[d] >= beat_at[d].size() || ready[d] > at) continue;
        while (taken < 4 && done[d] < beat_count[d][next[d]]) begin
          blm_txn_header header = beat_headers[d][beat_first[d][next[d]] + done[d]];
          int bank = bank_of(d, header);
          if (bank >= 0 && used[bank]) break;
          if (bank >= 0) used[bank] = 1;
          header.take_at = at;
          done[d]++;
          taken++;
        end
        if (done[d] == beat_count[d][next[d]]) begin
          if (beat_last[d][next[d]]) beat_item[d][next[d]].taken_at = at;
          next[d]++;
          done[d] = 0;
          if (next[d] < beat_at[d].size()) begin
            ready[d] = beat_at[d][next[d]] + FrameDelay;
            if (ready[d] < at + 1) ready[d] = at + 1;
          end
        end
      end
      for (int d = 0; d < NumDir; d++) if (next[d] < beat_at[d].size() && ready[d] < soonest) soonest = ready[d];
      at = soonest > at + 1 ? soonest : at + 1;
    end
  endfunction

  // The framer starts out of step, and takes the start of a flit without comparing it only then
  function void frame_direction(int d);
    bit in_step = 0;
    int data_left = 0;
    int pos;
    int expected;
    int skipped;
    longint last_ts = -1;
    blm_txn_loss loss;
    blm_txn_header header;
    blm_txn_header flit_headers[$];
    int ends[$];

    beat_at[d].delete();
    beat_first[d].delete();
    beat_count[d].delete();
    beat_item[d].delete();
    beat_last[d].delete();
    beat_headers[d].delete();
    foreach (items[d][k]) begin
      blm_txn_item item = items[d][k];
      count_time = item.shown_at;
      flit_headers.delete();
      ends.delete();

      if (item.gap) begin
        add_beat(d, item, item.shown_at, 1, flit_headers, ends, 0);
        in_step = 0;
        loss = new();
        loss.shown_at = item.shown_at;
        loss.ts_before = last_ts;
        loss.ts_after = -1;
        loss.credits = item.count == 0 ? 32'h8000 : PayloadDwords * item.count;
        losses[d].push_back(loss);
        if (debug) $display("txn model: dir %0d gap marker at %0d shown %0d", d, item.seq, item.shown_at);
        continue;
      end

      // Close the open loss at the first flit after it
      if (losses[d].size() > 0 && losses[d][$].ts_after < 0) losses[d][$].ts_after = item.ts;
      last_ts = item.ts;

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
          void'(expect_at(EV_FRAMING_ERROR, flit_header(item), 1, 1));
          count(d, TXC_FRAMING, 1, 1);
          skipped = item.start < PayloadDwords ? headers_from(item, item.start) : 0;
          count(d, TXC_UNCHECKED, skipped, skipped);
          in_step = 0;
          loss = new();
          loss.shown_at = item.shown_at;
          loss.ts_before = item.ts;
          loss.ts_after = item.ts;
          loss.credits = PayloadDwords;
          losses[d].push_back(loss);
        end else if (data_left >= PayloadDwords) begin
          data_left -= PayloadDwords;
        end else begin
          pos = data_left;
          data_left = 0;
        end
      end
      if (pos < 0) begin
        time_flit(d, item, flit_headers, ends);
        continue;
      end

      // Locate every header from pos on
      while (pos < PayloadDwords) begin
        logic [31:0] dword = item.dwords[pos++];
        int take;
        if (dword == NopDwordInt) continue;
        header = flit_header(item);
        header.dword = dword;
        headers[d].push_back(header);
        flit_headers.push_back(header);
        ends.push_back((PayloadFirst + 4 * pos - 1) / BeatBytes);
        count(d, TXC_HEADERS, 1, 1);
        data_left = dword[31:30] inside {TXN_WRITE, TXN_COMPLETION} ? dword[29:24] + 1 : 0;
        take = data_left < PayloadDwords - pos ? data_left : PayloadDwords - pos;
        pos += take;
        data_left -= take;
      end
      time_flit(d, item, flit_headers, ends);
    end
  endfunction

  function blm_txn_header flit_header(blm_txn_item item);
    blm_txn_header header = new();
    header.dir = item.dir;
    header.seq = item.seq;
    header.ts = item.ts;
    header.shown_at = item.shown_at;
    header.held = item.held;
    return header;
  endfunction

  // Credit checks

  // Credit updates of one direction and class, sorted by arrival
  longint update_ts[NumDir][3][$];
  int unsigned update_value[NumDir][3][$];

  // The same updates with their own values and the cycles the checker takes them
  longint update_raw_ts[NumDir][3][$];
  int unsigned update_raw_value[NumDir][3][$];
  longint update_take[NumDir][3][$];

  function void collect_updates(int d);
    blm_txn_header sorted[$];
    for (int c = 0; c < 3; c++) begin
      update_ts[d][c].delete();
      update_raw_ts[d][c].delete();
      update_raw_value[d][c].delete();
      update_take[d][c].delete();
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
      update_value[d][cls].push_back(value);
      update_raw_ts[d][cls].push_back(sorted[k].ts);
      update_raw_value[d][cls].push_back(sorted[k].dword[15:0]);
      update_take[d][cls].push_back(sorted[k].take_at);
    end
  endfunction

  // Credit checks judged against a limit near or over 32,767 credits ahead of the count, which a
  // 16-bit comparison may read as an overflow
  int wrap_exposed[NumDir];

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

  function bit beyond(int unsigned used, int unsigned limit);
    return 16'(used - limit) != 0 && 16'(used - limit) < 16'h8000;
  endfunction

  // Kept limits. A recent limit joins the base when the watermark of the checked direction passes
  // its arrival, and a third recent limit pushes the older one into the base early.
  function int unsigned higher(int unsigned a, int unsigned b);
    return beyond(b, a) ? b : a;
  endfunction

  function void to_base(blm_txn_limits state, int cls, int k);
    int unsigned value = update_raw_value[1-state_dir][cls][k];
    state.base = state.base_valid ? higher(state.base, value) : value;
    state.base_valid = 1;
  endfunction

  int state_dir;

  // Bring the kept limits of class cls up to the checks of cycle `at`
  function void keep_limits(blm_txn_limits state, int cls, longint at);
    int o = 1 - state_dir;
    forever begin
      longint upto = state.next < state.order.size() ? update_take[o][cls][state.order[state.next]] : at;
      if (upto >= at) upto = at;

      // A loss of the other direction forgets its limits
      while (state.next_loss < losses[o].size() && losses[o][state.next_loss].shown_at + FrameDelay < upto) begin
        state.base_valid = 0;
        state.recent.delete();
        state.next_loss++;
      end

      // Recent limits whose arrival the watermark of this direction has passed join the base
      for (int n = state.recent.size() - 1; n >= 0; n--) begin
        longint lo;
        longint hi;
        passes_window(state_dir, update_raw_ts[o][cls][state.recent[n]], lo, hi);
        if (upto >= hi) begin
          to_base(state, cls, state.recent[n]);
          state.recent.delete(n);
        end
      end
      if (upto == at && (state.next >= state.order.size() || update_take[o][cls][state.order[state.next]] >= at)) break;

      while (state.recent.size() >= 2) to_base(state, cls, state.recent.pop_front());
      state.recent.push_back(state.order[state.next]);
      state.next++;
    end
  endfunction

  function blm_txn_limits new_limits(int cls);
    blm_txn_limits state = new();
    int o = 1 - state_dir;
    foreach (update_take[o][cls][k]) state.order.push_back(k);
    state.order.sort(k) with (update_take[o][cls][k]);
    return state;
  endfunction

  // Watermarks and records

  // The checker reads the rebuilder's mark five cycles late, so with nothing held the watermark
  // of a direction passes ts in cycle ts + 54. While the direction drains a stored run, its mark
  // stays at the epoch of the run, whose end cannot be seen at the ports. It passes ts no sooner
  // than the last flit that arrived before ts is taken, and is taken to pass within
  // held_threshold cycles of the drain of the run.
  localparam int MarkDelay = 5;
  int take_margin = 0;

  function void passes_window(int d, longint ts, output longint lo, output longint hi);
    longint base = ts + RebuildMarkLag + MarkDelay + 1;
    longint drained = watermark_passes(d, ts) + 2;
    lo = released_before(d, ts) + 2;
    if (lo < base) lo = base;
    hi = drained > base ? drained + held_threshold : base;
    if (hi < lo) hi = lo;
  endfunction

  // Latest cycle in which the watermark of direction d passes ts
  function longint passes_at(int d, longint ts);
    longint lo;
    longint hi;
    passes_window(d, ts, lo, hi);
    return hi;
  endfunction

  // 2 when the watermark has certainly passed ts at a take in cycle `at`, 0 when it certainly has
  // not, 1 when it may have
  function int passed(int d, longint ts, longint at);
    longint lo;
    longint hi;
    passes_window(d, ts, lo, hi);
    if (at >= hi + take_margin) return 2;
    if (at < lo - take_margin) return 0;
    return 1;
  endfunction

  // Apparent failures that wait for a record, each with its table or credit class
  blm_txn_header failures[$];
  event_code_e failure_codes[$];
  txn_counter_e failure_counters[$];
  int failure_table[$];

  function void apparent_failure(event_code_e code, blm_txn_header header, txn_counter_e counter, int table_dir);
    if (debug) $display("txn model: %s dir %0d seq %0d ts %0d taken %0d header %08h", code.name(), header.dir, header.seq,
                        header.ts, header.take_at, header.dword);
    failures.push_back(header);
    failure_codes.push_back(code);
    failure_counters.push_back(counter);
    failure_table.push_back(table_dir);
  endfunction

  // Flits of each direction sorted by arrival, with the latest take among them and before
  longint arrival_ts[NumDir][$];
  longint released_by[NumDir][$];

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
        if (sorted[k].taken_at > latest) latest = sorted[k].taken_at;
        arrival_ts[d].push_back(sorted[k].ts);
        released_by[d].push_back(latest);
      end
    end
  endfunction

  // When the watermark of direction d passes ts. The rebuilder's mark can stay at the arrival of
  // the first flit of a stored run until the whole run has drained, so the mark is taken to pass
  // only when every flit that arrived more than held_threshold cycles before has been taken.
  function longint watermark_passes(int d, longint ts);
    longint at = released_before(d, ts);
    longint later = released_before(d, at - held_threshold);
    while (later > at) begin
      at = later;
      later = released_before(d, at - held_threshold);
    end
    return at;
  endfunction

  // The latest take among the flits of direction d that arrived before ts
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

  // Credit checks, one direction in stream order. The outcome follows the table of the
  // specification at the cycle each header is taken. A check that needs a pending record ends as
  // the limit in force at its arrival decides, when the record is kept.
  localparam int RecordPlaces = 2;

  // Consumed counts at the end of the last epoch. A flush keeps them as lower bounds, and a reset
  // clears them.
  int unsigned carried[NumDir][3];

  function void check_credits(int d);
    int o = 1 - d;
    int unsigned consumed[3] = carried[d];
    blm_txn_limits limits[3];
    longint pending_lo[3] = '{-1, -1, -1};
    longint pending_hi[3] = '{-1, -1, -1};
    int cls;
    int cost;
    int lost_so_far = 0;
    int unsigned deficit = 0;
    state_dir = d;
    for (int c = 0; c < 3; c++) limits[c] = new_limits(c);
    foreach (headers[d][k]) begin
      blm_txn_header header = headers[d][k];
      logic [31:0] dword = header.dword;
      longint at = header.take_at;
      int index;
      bit ideal_known;
      bit ideal_over;
      bit lower_bound;
      bit near_overrun = 0;
      bit in_force;
      int unsigned limit;
      int unsigned best;
      int w;
      string outcome;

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

      // Limit in force at the arrival, over every update the other direction delivered
      index = update_before(o, cls, header.ts);
      ideal_known = index >= 0;
      ideal_over = ideal_known && beyond(consumed[cls], update_value[o][cls][index]);
      foreach (losses[o][j]) begin
        if (losses[o][j].ts_before < header.ts && (losses[o][j].ts_after < 0 || losses[o][j].ts_after >= header.ts)) ideal_known = 0;
      end

      // Counts of this direction are lower bounds after its first loss or a flush
      while (lost_so_far < losses[d].size() && losses[d][lost_so_far].shown_at + FrameDelay < at) begin
        deficit += losses[d][lost_so_far].credits;
        lost_so_far++;
      end
      lower_bound = !fresh || lost_so_far > 0;

      // The place of an overrun is not seen, only its event
      foreach (overrun_at[d][j]) if (overrun_at[d][j] >= epoch_start && overrun_at[d][j] - slack <= at) near_overrun = 1;
      foreach (overrun_at[o][j]) if (overrun_at[o][j] >= epoch_start && overrun_at[o][j] - slack <= at) near_overrun = 1;
      if (near_overrun || reset_epoch) begin
        if (ideal_over || reset_epoch) void'(expect_at(EV_CREDIT_OVERFLOW, header, 0, 1));
        if (ideal_over || reset_epoch) count(d, TXC_CREDIT, 0, 1);
        count_unverifiable(0, 1);
        judged_uncertain(reset_epoch ? "credit check after a reset in mid-traffic" : "credit check near an overrun");
        continue;
      end

      // Find the highest kept limit in force at the arrival
      keep_limits(limits[cls], cls, at);
      in_force = limits[cls].base_valid;
      limit = limits[cls].base;
      foreach (limits[cls].recent[n]) begin
        int m = limits[cls].recent[n];
        if (update_raw_ts[o][cls][m] >= header.ts) continue;
        limit = in_force ? higher(limit, update_raw_value[o][cls][m]) : update_raw_value[o][cls][m];
        in_force = 1;
      end
      w = passed(o, header.ts, at);

      // A limit in the base may have arrived after the transaction, and then a count more than 2^15
      // below it reads as beyond it
      if (in_force && !beyond(consumed[cls], limit)) begin
        outcome = "pass";
      end else if (in_force && w == 2) begin
        outcome = ideal_over ? "overflow" : "wrap";
      end else if (!limits[cls].base_valid && limits[cls].recent.size() == 2
                   && update_raw_ts[o][cls][limits[cls].recent[0]] >= header.ts
                   && update_raw_ts[o][cls][limits[cls].recent[1]] >= header.ts
                   && beyond(consumed[cls], beyond(update_raw_value[o][cls][limits[cls].recent[0]],
                                                   update_raw_value[o][cls][limits[cls].recent[1]])
                                                ? update_raw_value[o][cls][limits[cls].recent[1]]
                                                : update_raw_value[o][cls][limits[cls].recent[0]])) begin
        outcome = ideal_over ? "overflow" : "wrap";
      end else if (w == 2) begin
        outcome = "unverifiable";
      end else if (at >= pending_hi[cls] + take_margin) begin
        // A pending record decides on the best limit in force at the arrival
        passes_window(o, header.ts, pending_lo[cls], pending_hi[cls]);
        if (ideal_known) best = update_value[o][cls][index];
        if (in_force) best = ideal_known ? higher(limit, best) : limit;
        if (!ideal_known && !in_force) outcome = "unverifiable";
        else if (!beyond(consumed[cls], best)) outcome = "pass";
        else outcome = ideal_over ? "overflow" : "wrap";
        if (w == 1 && !in_force && outcome != "unverifiable") outcome = "open";
      end else if (at < pending_lo[cls] - take_margin) begin
        outcome = "unverifiable";
      end else begin
        outcome = "open";
      end

      // A lower bound near 2^15 below the limit reads as beyond or within depending on the lost
      // credits and on which of the close limits the checker holds, and the true count is within.
      // Leave such checks open within the lost credits and 512 credits of the edge.
      if (lower_bound && outcome inside {"overflow", "pass"} && (ideal_known || in_force)) begin
        int unsigned judged = ideal_known ? update_value[o][cls][index] : limit;
        int unsigned distance = 16'(consumed[cls] - judged);
        if (deficit >= 32'h8000 || (distance + deficit + 512 >= 32'h8000 && distance <= 32'h8000 + 512)) outcome = "wrap";
      end
      if (lower_bound && outcome == "pass") outcome = "unverifiable";
      if (debug && outcome != "pass") begin
        $display("txn model: credit dir %0d seq %0d ts %0d taken %0d class %0d count %0d: %s", d, header.seq, header.ts, at, cls,
                 16'(consumed[cls]), outcome);
      end
      case (outcome)
        "overflow": begin
          void'(expect_at(EV_CREDIT_OVERFLOW, header, 1, 1));
          count(d, TXC_CREDIT, 1, 1);
        end
        "unverifiable": count_unverifiable(1, 1);
        "wrap": begin
          wrap_exposed[d]++;
          void'(expect_at(EV_CREDIT_OVERFLOW, header, 0, 1));
          count(d, TXC_CREDIT, 0, 1);
          count_unverifiable(0, 1);
          judged_uncertain("limit near or over 2^15 ahead of the count");
        end
        "open": begin
          if (ideal_over) void'(expect_at(EV_CREDIT_OVERFLOW, header, 0, 1, 1));
          if (ideal_over) count(d, TXC_CREDIT, 0, 1);
          count_unverifiable(0, 1);
          judged_uncertain("credit check at the watermark or the record margin");
        end
        default: ;
      endcase
    end
    carried[d] = consumed;
  endfunction

  // Tag checks that need a watch record. A table keeps two places for early and reuse records,
  // so a record that finds both taken is not kept and its check is unverifiable. Records are
  // placed in the order the checker takes them.
  function void settle_failures();
    int order[$];
    longint live_lo[NumDir][$];
    longint live_hi[NumDir][$];
    index_releases();
    foreach (failures[k]) order.push_back(k);
    order.sort(k) with (failures[k].take_at);
    foreach (order[j]) begin
      blm_txn_header header = failures[order[j]];
      int table_dir = failure_table[order[j]];
      longint at = header.take_at;
      int w = passed(1 - header.dir, header.ts, at);
      int sure_live = 0;
      int maybe_live = 0;
      int doubt = doubt_of(table_dir, header.shown_at, decided_by(header));
      string outcome;
      longint lo;
      longint hi;

      foreach (live_lo[table_dir][k]) begin
        if (live_lo[table_dir][k] > at + take_margin) sure_live++;
        if (live_hi[table_dir][k] > at - take_margin) maybe_live++;
      end
      passes_window(1 - header.dir, header.ts, lo, hi);
      if (w == 2) begin
        outcome = "report";
      end else if (maybe_live < RecordPlaces) begin
        outcome = "report";
        live_lo[table_dir].push_back(lo);
        live_hi[table_dir].push_back(hi);
      end else if (sure_live >= RecordPlaces && w == 0) begin
        outcome = "unverifiable";
      end else begin
        outcome = "open";
        live_lo[table_dir].push_back(lo);
        live_hi[table_dir].push_back(hi);
      end

      count_time = header.shown_at;
      if (doubt == 2) begin
        count_unverifiable(1, 1);
      end else if (doubt == 1) begin
        void'(expect_at(failure_codes[order[j]], header, 0, 1, 1));
        count(header.dir, failure_counters[order[j]], 0, 1);
        count_unverifiable(0, 1);
        judged_uncertain("table doubt window");
      end else if (outcome == "report") begin
        void'(expect_at(failure_codes[order[j]], header, 1, 1));
        count(header.dir, failure_counters[order[j]], 1, 1);
      end else if (outcome == "unverifiable") begin
        count_unverifiable(1, 1);
      end else begin
        void'(expect_at(failure_codes[order[j]], header, 0, 1, 1));
        count(header.dir, failure_counters[order[j]], 0, 1);
        count_unverifiable(0, 1);
        judged_uncertain("watch record place");
      end
    end
    failures.delete();
    failure_codes.delete();
    failure_counters.delete();
    failure_table.delete();
  endfunction

  // Latest cycle in which a recorded check of this header is decided
  function longint decided_by(blm_txn_header header);
    longint at = passes_at(1 - header.dir, header.ts);
    if (at < header.take_at) at = header.take_at;
    return at;
  endfunction

  // Outstanding-read tables in doubt. Gap markers, framing errors and overruns of either direction
  // put both tables in doubt, and so does a flush. A table stays in doubt for eight ticks after the
  // cause, which is seven to eight periods of CPL_TICK, so a check decided within seven periods is
  // certain to find the doubt and one within eight may. A gap marker or framing error takes effect
  // when the checker takes its beat, and an overrun is known only within `slack` of its event.
  longint doubt_start[NumDir][$];
  longint doubt_margin[NumDir][$];
  bit doubt_sure[NumDir][$];
  longint sure_lo[NumDir][$];
  longint sure_hi[NumDir][$];
  longint maybe_lo[NumDir][$];
  longint maybe_hi[NumDir][$];

  // Cycles in which the checker presented an overrun of each direction, filled in by the scoreboard
  longint overrun_at[NumDir][$];

  function void add_doubt(int table_dir, longint start, longint margin, bit sure);
    doubt_start[table_dir].push_back(start);
    doubt_margin[table_dir].push_back(margin);
    doubt_sure[table_dir].push_back(sure);
  endfunction

  function void collect_doubt();
    for (int t = 0; t < NumDir; t++) begin
      doubt_start[t].delete();
      doubt_margin[t].delete();
      doubt_sure[t].delete();
      for (int d = 0; d < NumDir; d++) foreach (losses[d][k]) add_doubt(t, losses[d][k].shown_at + FrameDelay, take_margin, 1);
      for (int d = 0; d < NumDir; d++) begin
        foreach (overrun_at[d][k]) if (overrun_at[d][k] >= epoch_start) add_doubt(t, overrun_at[d][k] - slack, slack, 0);
      end
      if (!fresh) add_doubt(t, epoch_start, take_margin, 0);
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
        lo = doubt_start[t][order[j]] - doubt_margin[t][order[j]];
        hi = doubt_start[t][order[j]] + 8 * cpl_tick + doubt_margin[t][order[j]];
        if (maybe_hi[t].size() > 0 && lo <= maybe_hi[t][$]) begin
          if (hi > maybe_hi[t][maybe_hi[t].size() - 1]) maybe_hi[t][maybe_hi[t].size() - 1] = hi;
        end else begin
          maybe_lo[t].push_back(lo);
          maybe_hi[t].push_back(hi);
        end
        if (!doubt_sure[t][order[j]]) continue;
        lo = doubt_start[t][order[j]] + doubt_margin[t][order[j]];
        hi = doubt_start[t][order[j]] + 7 * cpl_tick - doubt_margin[t][order[j]];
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

  // Violations found by the tag checks, settled after the pass
  blm_txn_found found[$];

  // A violation is required with min_count 1. With flex set, it must be counted unverifiable when
  // it is not reported, and with may_unverify set it may be.
  function void tag_event(event_code_e code, blm_txn_header header, txn_counter_e counter, int min_count, bit flex,
                          bit may_unverify, int table_dir, longint decided_by = -1, string why = "tag check slack");
    blm_txn_found entry = new();
    entry.why = why;
    entry.code = code;
    entry.header = header;
    entry.counter = counter;
    entry.min_count = min_count;
    entry.flex = flex;
    entry.may_unverify = may_unverify || flex;
    entry.table_dir = table_dir;
    entry.decided_by = decided_by < 0 ? this.decided_by(header) : decided_by;
    found.push_back(entry);
  endfunction

  function void settle_found();
    foreach (found[k]) begin
      blm_txn_found entry = found[k];
      int doubt = doubt_of(entry.table_dir, entry.header.shown_at, entry.decided_by);
      count_time = entry.header.shown_at;
      if (doubt == 2) begin
        count_unverifiable(entry.min_count > 0 || entry.flex, 1);
        if (!(entry.min_count > 0 || entry.flex)) judged_uncertain(entry.why);
      end else if (doubt == 1) begin
        void'(expect_at(entry.code, entry.header, 0, 1, entry.min_count > 0 || entry.flex));
        count(entry.header.dir, entry.counter, 0, 1);
        count_unverifiable(0, 1);
        judged_uncertain("table doubt window");
      end else begin
        void'(expect_at(entry.code, entry.header, entry.min_count, 1, entry.flex));
        count(entry.header.dir, entry.counter, entry.min_count, 1);
        if (entry.may_unverify) count_unverifiable(0, 1);
        if (entry.min_count == 0 || entry.may_unverify) judged_uncertain(entry.why);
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
      if (optional) judged_uncertain(doubt == 1 ? "table doubt window" : "timeout window");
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
    if (!optional && now <= read.expire_hi) optional = 1;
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
      if (losses[1-d][k].shown_at > now + FrameDelay) continue;
      if (losses[1-d][k].ts_after < 0 || losses[1-d][k].ts_after > read.ts) return 1;
    end
    return !fresh && read.take_at - epoch_start < timeout_max();
  endfunction

  // Whether a loss shown by `now` may hide a read of direction d that arrived after ts
  function bit read_may_be_lost(int d, longint ts, longint now);
    foreach (losses[d][k]) begin
      if (losses[d][k].shown_at > now + FrameDelay) continue;
      if (losses[d][k].ts_after < 0 || losses[d][k].ts_after > ts) return 1;
    end
    return 0;
  endfunction

  longint next_expiry;

  // Takes of every read of the epoch in order, because the timer port reports one timeout a cycle
  longint read_takes[$];

  function void index_reads();
    read_takes.delete();
    for (int d = 0; d < NumDir; d++) begin
      foreach (headers[d][k]) if (headers[d][k].dword[31:30] == TXN_READ) read_takes.push_back(headers[d][k].take_at);
    end
    read_takes.sort();
  endfunction

  // Reads taken within one tick of `at`, an upper bound on the timeouts reported ahead of its own
  function int reads_near(longint at);
    int found = 0;
    foreach (read_takes[k]) begin
      if (read_takes[k] > at + cpl_tick) break;
      if (read_takes[k] >= at - cpl_tick) found++;
    end
    return found;
  endfunction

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

  function void check_tags(longint epoch_end);
    int order[$];
    int d;
    int o;
    int tag;
    blm_txn_header header;
    blm_txn_read read;
    bit either;
    int cleared[NumDir] = '{0, 0};

    // Apply the headers of both directions in the order of arrival, those of one cycle in stream
    // order with direction 0 first. A held flit's headers thus come before the other direction's
    // later arrivals, although the checker takes them after the replay.
    foreach (headers[0][k]) order.push_back(k);
    foreach (headers[1][k]) order.push_back(headers[0].size() + k);
    order.sort(k) with (k < headers[0].size() ? (headers[0][k].ts * 2) * 2 ** 21 + k
                                              : (headers[1][k - headers[0].size()].ts * 2 + 1) * 2 ** 21 + k);

    next_expiry = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (order[n]) begin
      d = order[n] < headers[0].size() ? 0 : 1;
      o = 1 - d;
      header = headers[d][d == 0 ? order[n] : order[n] - headers[0].size()];
      count_time = header.shown_at;
      tag = header.dword[23:16];
      expire_all(header.take_at);

      // A gap or framing error of one direction clears the table of the other direction's reads
      // when the checker takes it, and those reads never time out
      for (int lost_dir = 0; lost_dir < NumDir; lost_dir++) begin
        while (cleared[lost_dir] < losses[lost_dir].size()
               && losses[lost_dir][cleared[lost_dir]].shown_at + FrameDelay < header.take_at) begin
          for (int t = 0; t < 256; t++) table_reads[1-lost_dir][t] = null;
          cleared[lost_dir]++;
        end
      end

      case (header.dword[31:30])
        TXN_READ: begin
          read = table_reads[d][tag];

          if (read != null) begin
            either = header.take_at >= read.expire_lo;
            if (either) begin
              tag_event(EV_TAG_REUSE, header, TXC_TAG_REUSE, 0, 0, 1, d, decided_by(header), "reuse of a read that may be answered or timed out");
              if (header.take_at >= read.expire_lo) expire(d, tag, header.take_at, 1);
            end else begin
              apparent_failure(EV_TAG_REUSE, header, TXC_TAG_REUSE, d);
            end
          end
          if (read != null) begin
            blm_txn_read old = read;
            read = new();
            read.replaced = 1;
            read.old_len = old.len;
            read.old_requester = old.requester;
          end else begin
            read = new();
          end
          read.seq = header.seq;
          read.len = header.dword[29:24];
          read.requester = header.dword[15:0];
          read.ts = header.ts;
          read.shown_at = header.shown_at;
          read.take_at = header.take_at;
          read.expire_lo = header.take_at + timeout_min();
          read.expire_hi = header.take_at + timeout_max() + reads_near(header.take_at);
          table_reads[d][tag] = read;
          if (read.expire_hi < next_expiry) next_expiry = read.expire_hi;
        end
        TXN_COMPLETION: begin
          read = table_reads[o][tag];
          if (debug && read != null && read.replaced) begin
            $display("txn model: completion dir %0d seq %0d ts %0d shown %0d clears reused tag %0d of read seq %0d ts %0d",
                     d, header.seq, header.ts, header.shown_at, tag, read.seq, read.ts);
          end
          if (read != null) begin
            if (header.take_at >= read.expire_lo) begin
              expire(o, tag, header.take_at, 1);
              tag_event(EV_UNEXPECTED_COMPLETION, header, TXC_UNEXPECTED, 0, 0, 0, o, decided_by(header), "completion near its read's timeout");
              if (read.len != header.dword[29:24] || read.requester != header.dword[15:0]) begin
                tag_event(EV_LENGTH_ERROR, header, TXC_LENGTH, 0, 0, 0, o, -1, "completion near its read's timeout");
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
              tag_event(EV_LENGTH_ERROR, header, TXC_LENGTH, certain, 0, 0, o, -1, "length error on a reused tag");
            end else if (read.replaced && (read.old_len != header.dword[29:24] || read.old_requester != header.dword[15:0])) begin
              tag_event(EV_LENGTH_ERROR, header, TXC_LENGTH, 0, 0, 0, o, -1, "length error on a reused tag");
            end
            table_reads[o][tag] = null;
          end else begin
            apparent_failure(EV_UNEXPECTED_COMPLETION, header, TXC_UNEXPECTED, o);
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
    take_beats();
    for (int d = 0; d < NumDir; d++) collect_updates(d);
    index_releases();
    index_reads();
    for (int d = 0; d < NumDir; d++) check_credits(d);
    first_timeout = timeouts.size();
    collect_doubt();
    check_tags(epoch_end);
    merge_doubt();
    settle_found();
    settle_timeouts(first_timeout);
    settle_failures();
    for (int d = 0; d < NumDir; d++) items[d].delete();
  endfunction

endclass
