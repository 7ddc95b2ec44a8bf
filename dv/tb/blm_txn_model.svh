// Transaction reference model

// Flit that reached the monitor's input, as the testbench sent it
class blm_txn_arrival;
  longint ts;
  int seq;
  int ack;
  bit payload;
  bit good;
endclass

// Flit or gap marker of a rebuilt stream, as the framer sees it
class blm_txn_item;
  int dir;
  bit gap;
  int seq;
  int count;
  gap_reason_e reason;
  longint ts;
  longint shown_at;
  logic [5:0] start;
  int unsigned dwords[PayloadDwords];
  longint beat_shown[4];

  // Beats of the flit on the stream, fewer than four when a reset or flush cut it off
  int beats = 4;

  // Order times as the stream showed them and as the model forms them
  longint ot_seen[4];
  longint ot[4];

  // Arrival time of the flit that decided a gap marker, -1 when the testbench does not know it
  longint decided_ts = -1;
endclass

// Transaction header located by the model
class blm_txn_header;
  int dir;
  int seq;
  longint ts;
  longint ot;
  longint shown_at;
  logic [31:0] dword;
  blm_txn_item flit;

  // Cycle of check_trig_txn that showed it, -1 when it was left unchecked
  longint applied_at = -1;
endclass

// One beat or marker of a direction in the common order
class blm_txn_beat;
  int dir;
  int index;
  longint ot;
  longint shown_at;
  blm_txn_item item;
  bit last;

  // Headers may be missing before this beat (gap marker, or beat 0 of a flit whose start did not match)
  bit loss;
  blm_txn_header headers[$];
  int unchecked;

  // Headers taken into the group queue and dropped there by a flush or reset
  int discarded;

  // Framer results of the beat's flit: a framing error shown with beat 3, skipped headers with beat 0
  bit framing_error;
  int skipped;

  // Group order times of the beat's groups in the order the checker takes them, the unchecked
  // rest of an evicted beat included
  longint group_ot[$];

  // Cycles in which the beat was first shown at the framer's output and left it, -1 if never
  longint first_shown = -1;
  longint left_at = -1;
  bit evicted;

  // How the unchecked headers are reported: -1 in an event of the beat's own flit with a cause of
  // their own, above 0 the count of an event that also carries later beats, 0 for a beat merged
  // into an earlier entry, -2 for a cause of its own counted in an earlier beat's event
  int overrun = -1;
endclass

typedef enum int {
  GROUP_EMPTY = 0,
  GROUP_GAP,
  GROUP_HEADERS,
  GROUP_UNCHECKED
} group_kind_e;

// Group of a beat in the common order: a group without headers, the cause of a gap marker or of a
// beat with gap set, up to four headers from slot first, or the unchecked rest of an evicted beat.
// It is a struct, because every new object draws a seed from the creating thread and would move
// the random stimulus of the test that runs the model at a flush.
typedef struct {
  int dir;
  group_kind_e kind;
  blm_txn_beat beat;
  longint ot;
  int first;
  int count;

  // Last group of the last beat of a flit, after which its events are collected
  bit closes;
} txn_group_t;

// Predicted count of one flit-shown event
class blm_txn_expect;
  event_code_e code;
  int dir;
  int seq;
  longint ts;
  int count;
  int seen;
  longint shown_at;

  // The flit waited in the hold, shown more than OrderLag cycles after its arrival
  bit held;
endclass

// Predicted completion timeout
class blm_txn_timeout;
  int dir;
  int seq;
  longint due;
  int seen;

  // Latest cycles in which the sweep or an access finds it and it leaves on the timer port
  longint found_by;
  longint leave_by;
endclass

// Outstanding read
class blm_txn_read;
  int dir;
  int seq;
  int len;
  int fold;
  longint ot;
  longint due;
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

typedef enum int {
  BASE_NONE = 0,
  BASE_EXACT,
  BASE_LOWER
} credit_base_e;

class blm_txn_model;

  // Entry points, fed by the scoreboard or by a test that builds the streams itself
  //   items[d]                   rebuilt stream of direction d in stream order, with ot as shown,
  //                              and a flit cut off by a reset or flush with its beats shown
  //   applied[d], applied_cycle  headers of check_trig_txn of direction d in order, and their cycles
  //   leave_cycle[d], leave_evict  cycles in which items left the framer of d, and which were evicted
  //   overruns[d]                EV_CHECK_OVERRUN events of d as presented
  //   arrivals[d]                flits of d at the monitor's input, which the judge of releases
  //                              without the framer's ready reads
  //   cpl_tick, credit_en, tag_en, credit_pool, overrun_allowed, check_framer
  //   run_epoch(end, flushed, reset)  applies one epoch at a flush, a reset or the end of the
  //                              test and clears the inputs above
  // Results
  //   expects, expect_order      flit-shown events by code, direction, sequence and arrival
  //   timeouts                   completion timeouts with their due times
  //   counters[d][k]             statistics of the framer and checker
  //   headers[d], beats[d]       the last epoch as framed, with order times and outcomes
  //   unpredicted_by, gap_ot_unpredicted, ot_errors, order_errors

  // Configuration in force, followed by the environment from the register writes
  int unsigned cpl_tick = 32'h1000;
  bit credit_en = 1;
  bit tag_en = 1;
  int unsigned credit_pool[3][NumDir] = '{default: 16'h4000};

  // One epoch of both streams
  blm_txn_item items[NumDir][$];
  logic [31:0] applied[NumDir][$];
  longint applied_cycle[NumDir][$];

  // Cycles in which an item left the framer of each direction, and whether it was evicted
  longint leave_cycle[NumDir][$];
  bit leave_evict[NumDir][$];

  // EV_CHECK_OVERRUN events of the epoch as presented, which show how evicted beats were merged
  event_t overruns[NumDir][$];

  // Flits of the epoch at the monitor's input, in arrival order
  blm_txn_arrival arrivals[NumDir][$];

  // Cause of doubt left by the last flush, at its cycle
  longint flush_cause = -1;

  // Overruns are legal only where a test allows them or the rebuilder must make room
  bit overrun_allowed;

  // Judge the framer's ready and evictions from its arrivals and departures
  bit check_framer = 1;

  // Results
  blm_txn_expect expects[string];
  blm_txn_expect expect_order[$];
  blm_txn_timeout timeouts[$];
  longint counters[NumDir][NumTxnCounters];
  int predicted[event_code_e];
  int unpredicted_by[string];
  int gap_ot_unpredicted;

  // Credit checks judged against a limit 32,000 or more credits ahead of the count
  int wrap_exposed[NumDir];
  int order_errors;
  string order_error_text[$];
  int ot_errors;
  string ot_error_text[$];

  // Cycle of the last clear of the statistics. A count whose increment may land on either side of
  // it is not predicted.
  longint stats_from = -1000000;
  localparam int ClearSlack = 4;

  // Latest cycles after its cause at which a checker increment reaches the counters: once its
  // header is applied, or once the sweep finds a timeout
  localparam int CheckLag = 8;

  // Cycles from the trigger port to the host's event port: at least HostLag, four to the
  // checker's event port and two through the merger, and at most EventLag while no other event
  // waits. The host port shows nothing in the cycle in which a reset ends the epoch.
  localparam int HostLag = 6;
  localparam int EventLag = 8;
  localparam int SweepCycles = 64;
  localparam int FramerPlaces = 3;

  bit debug = $test$plusargs("txn_debug");

  // Per-epoch state
  blm_txn_header headers[NumDir][$];
  blm_txn_beat beats[NumDir][$];
  txn_group_t groups[NumDir][$];
  txn_group_t order[$];
  blm_txn_read tables[NumDir][256];
  longint epoch_end;
  bit epoch_cut;
  bit epoch_reset;

  int unsigned limit[NumDir][3];
  bit limit_known[NumDir][3];
  int unsigned used[NumDir][3];
  credit_base_e base[NumDir][3];
  bit consumed_unbased[NumDir][3];
  bit fresh[NumDir][3];

  // Causes of doubt of this epoch, by order time
  longint cause_from[$];
  longint cause_at[$];
  longint cause_to[$];

  function new();
    foreach (counters[d, k]) counters[d][k] = 0;
  endfunction

  function void restart_counters();
    foreach (counters[d, k]) counters[d][k] = 0;
  endfunction

  // Tick period of aging, 0 when aging is stopped
  function longint period();
    longint p = 256;
    if (cpl_tick == 0) return 0;
    while (p < cpl_tick) p *= 2;
    return p;
  endfunction

  function longint tick_of(longint t, longint p);
    return longint'(32'(t)) / p;
  endfunction

  function void not_predicted(string why, longint at);
    if (!unpredicted_by.exists(why)) unpredicted_by[why] = 0;
    unpredicted_by[why]++;
    if (debug) $display("txn model: not predicted at %0d: %s", at, why);
  endfunction

  function int unpredicted_total();
    int total = 0;
    foreach (unpredicted_by[why]) total += unpredicted_by[why];
    return total;
  endfunction

  // Keep the first errors of each kind in full, and count the rest
  function void order_error(string text);
    order_errors++;
    if (order_error_text.size() < 20) order_error_text.push_back(text);
  endfunction

  function void ot_error(string text);
    ot_errors++;
    if (ot_error_text.size() < 10) ot_error_text.push_back(text);
  endfunction

  // Count a statistics increment made between cycles lo and hi
  function void count(int d, txn_counter_e counter, longint lo, longint hi, int amount = 1);
    if (amount == 0) return;
    if (hi < stats_from - ClearSlack) return;
    if (lo <= stats_from + ClearSlack) begin
      if (debug) $display("txn model: %s of dir %0d counted from %0d to %0d, across the clear at %0d", counter.name(), d, lo,
                          hi, stats_from);
      not_predicted($sformatf("%s counted across a clear of the statistics", counter.name()), lo);
      return;
    end
    counters[d][counter] += amount;
  endfunction

  // Count a checker increment of a header. Every header applied before a flush is counted.
  function void count_check(int d, txn_counter_e counter, blm_txn_header header);
    count(d, counter, header.applied_at, header.applied_at + CheckLag);
  endfunction

  function string key_of(event_code_e code, int dir, int seq, longint ts);
    return $sformatf("%s/%0d/%0d/%0d", code.name(), dir, seq, ts);
  endfunction

  function void expect_event(event_code_e code, blm_txn_item flit, int count);
    string key = key_of(code, flit.dir, flit.seq, flit.ts);
    blm_txn_expect entry;
    if (count == 0) return;
    if (!expects.exists(key)) begin
      entry = new();
      entry.code = code;
      entry.dir = flit.dir;
      entry.seq = flit.seq;
      entry.ts = flit.ts;
      entry.shown_at = flit.shown_at;
      entry.held = flit.beat_shown[0] - flit.ts > OrderLag;
      expects[key] = entry;
      expect_order.push_back(entry);
    end
    expects[key].count += count;
    if (!predicted.exists(code)) predicted[code] = 0;
    predicted[code] += count;
  endfunction

  // Order times

  function void form_order_times(int d);
    longint last = 0;
    foreach (items[d][n]) begin
      blm_txn_item item = items[d][n];
      if (item.gap) begin
        if (item.decided_ts >= 0) begin
          item.ot[0] = item.decided_ts - 7 > last ? item.decided_ts - 7 : last;
          if (debug) $display("txn model: dir %0d %s marker at %0d shown %0d, decided by the flit that arrived at %0d", d,
                              item.reason.name(), item.seq, item.shown_at, item.decided_ts);
          if (item.ot[0] != item.ot_seen[0]) begin
            ot_error($sformatf("dir %0d gap marker at %0d shown %0d: ot %0d, the model forms %0d", d, item.seq,
                                  item.shown_at, item.ot_seen[0], item.ot[0]));
          end
        end else begin
          item.ot[0] = item.ot_seen[0];
          gap_ot_unpredicted++;
          if (debug) $display("txn model: dir %0d %s marker at %0d shown %0d with ot %0d, whose deciding flit is not known", d,
                              item.reason.name(), item.seq, item.shown_at, item.ot_seen[0]);
          if (item.ot[0] < last) begin
            ot_error($sformatf("dir %0d gap marker at %0d shown %0d: ot %0d below the item before it (%0d)", d,
                                  item.seq, item.shown_at, item.ot[0], last));
          end
          check_marker_bound(d, item, last);
        end
        last = item.ot[0];
        continue;
      end
      for (int k = 0; k < item.beats; k++) begin
        longint base = item.ts - 2 * (3 - k);
        item.ot[k] = base > last ? base : last;
        last = item.ot[k];
        if (item.ot[k] != item.ot_seen[k]) begin
          ot_error($sformatf("dir %0d flit %0d ts %0d beat %0d shown %0d: ot %0d, the model forms %0d", d, item.seq,
                                item.ts, k, item.beat_shown[k], item.ot_seen[k], item.ot[k]));
        end
      end
    end
  endfunction

  // A marker of unknown base lies at least MarkerLead cycles before it is shown, unless the item
  // before it in its own stream lifts it. Its base is the deciding flit's arrival minus 7 ("Order
  // times"), and the rebuilder decides at D+12 for an ack or D+14 for a flit beyond the window, D
  // being at least the arrival plus 3 ("Stream rebuilding"). The flits of the other direction give
  // no bound: the first one shown after the marker need not be the deciding flit, and may have
  // arrived before it and waited for the framer's ready while the checker was busy.
  localparam int MarkerLead = 22;

  function void check_marker_bound(int d, blm_txn_item marker, longint last);
    longint limit = marker.shown_at - MarkerLead > last ? marker.shown_at - MarkerLead : last;
    if (marker.ot[0] > limit) begin
      ot_error($sformatf("dir %0d gap marker at %0d shown %0d: ot %0d above %0d, the latest its decision allows", d,
                            marker.seq, marker.shown_at, marker.ot[0], limit));
    end
  endfunction

  // Framer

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

  function blm_txn_beat new_beat(int d, blm_txn_item item, int k);
    blm_txn_beat beat = new();
    beat.dir = d;
    beat.index = beats[d].size();
    beat.item = item;
    beat.ot = item.ot[k];
    beat.shown_at = item.gap ? item.shown_at : item.beat_shown[k];
    beat.last = item.gap || k == 3;
    beats[d].push_back(beat);
    return beat;
  endfunction

  // The framer starts out of step, and takes the start of a flit without comparing it only then
  function void frame_direction(int d);
    bit in_step = 0;
    int data_left = 0;
    foreach (items[d][n]) begin
      blm_txn_item item = items[d][n];
      blm_txn_beat flit_beats[4];
      int pos = -1;

      if (item.gap) begin
        blm_txn_beat marker = new_beat(d, item, 0);
        marker.loss = 1;
        in_step = 0;
        continue;
      end
      for (int k = 0; k < item.beats; k++) flit_beats[k] = new_beat(d, item, k);

      if (!in_step) begin
        if (item.start < PayloadDwords) begin
          pos = item.start;
          data_left = 0;
          in_step = 1;
        end
      end else begin
        int expected = data_left >= PayloadDwords ? StartNone : data_left;
        if (item.start != expected) begin
          if (debug) $display("txn model: dir %0d flit %0d ts %0d start %0d, expected %0d", d, item.seq, item.ts,
                              item.start, expected);
          if (item.beats == 4) flit_beats[3].framing_error = 1;
          flit_beats[0].skipped = item.start < PayloadDwords ? headers_from(item, item.start) : 0;
          flit_beats[0].loss = 1;
          in_step = 0;
        end else if (data_left >= PayloadDwords) begin
          data_left -= PayloadDwords;
        end else begin
          pos = data_left;
          data_left = 0;
        end
      end
      if (pos < 0) continue;

      // Locate every header from pos on, each reported with the beat that holds its last byte
      while (pos < PayloadDwords) begin
        logic [31:0] dword = item.dwords[pos];
        int beat = (PayloadFirst + 4 * pos + 3) / BeatBytes;
        int take;
        if (beat >= item.beats) break;
        pos++;
        if (dword == NopDwordInt) continue;
        begin
          blm_txn_header header = new();
          header.dir = d;
          header.seq = item.seq;
          header.ts = item.ts;
          header.ot = item.ot[beat];
          header.shown_at = item.beat_shown[beat];
          header.dword = dword;
          header.flit = item;
          headers[d].push_back(header);
          flit_beats[beat].headers.push_back(header);
        end
        data_left = dword[31:30] inside {TXN_WRITE, TXN_COMPLETION} ? dword[29:24] + 1 : 0;
        take = data_left < PayloadDwords - pos ? data_left : PayloadDwords - pos;
        pos += take;
        data_left -= take;
      end
    end
  endfunction

  // Applied headers

  // Match the headers of check_trig_txn with the framed ones. The checker applies a prefix of
  // every beat in slot order, so a header that does not match leaves the rest of its beat unchecked.
  // Only an evicted beat can leave any, and a run of evicted beats can be longer than the look-ahead
  // for a later beat's first header.
  function void match_applied(int d);
    int next = 0;
    int extra = 0;
    foreach (beats[d][b]) begin
      blm_txn_beat beat = beats[d][b];
      bit evicted = b < leave_evict[d].size() && leave_evict[d][b];
      for (int h = 0; h < beat.headers.size(); h++) begin
        // The port does not order the headers of one cycle, so take them in stream order
        for (int k = next + 1; k < applied[d].size() && applied_cycle[d][k] == applied_cycle[d][next]; k++) begin
          if (applied[d][next] == beat.headers[h].dword) break;
          if (applied[d][k] == beat.headers[h].dword) begin
            logic [31:0] swap = applied[d][k];
            applied[d][k] = applied[d][next];
            applied[d][next] = swap;
          end
        end
        if (next < applied[d].size() && applied[d][next] == beat.headers[h].dword) begin
          beat.headers[h].applied_at = applied_cycle[d][next];
          next++;
        end else if (next < applied[d].size() && !evicted && !starts_later_beat(d, b, applied[d][next])) begin
          // Skip a header that no beat ahead can show, so that one error is not carried on
          if (extra++ < 4) begin
            order_error($sformatf("dir %0d: check_trig_txn shows %08h at %0d, where flit %0d expects %08h", d, applied[d][next],
                                  applied_cycle[d][next], beat.item.seq, beat.headers[h].dword));
          end
          next++;
          h--;
        end else begin
          beat.unchecked = beat.headers.size() - h;
          break;
        end
      end
    end
    if (extra > 4) order_error($sformatf("dir %0d: %0d headers of check_trig_txn match no framed header in all", d, extra));
    if (next < applied[d].size()) begin
      order_error($sformatf("dir %0d: check_trig_txn showed %0d headers after the last framed one, first %08h at %0d", d,
                            applied[d].size() - next, applied[d][next], applied_cycle[d][next]));
    end
  endfunction

  // Whether a header is the first of one of the next beats with headers after beat b. The search
  // covers 160 beats, because evicted beats can run across the whole hold window (37 flits of four
  // beats), and a shorter search loses its place after a long overrun.
  function bit starts_later_beat(int d, int b, logic [31:0] dword);
    int found = 0;
    for (int k = b + 1; k < beats[d].size() && found < 160; k++) begin
      if (beats[d][k].headers.size() == 0) continue;
      found++;
      if (beats[d][k].headers[0].dword == dword) return 1;
    end
    return 0;
  endfunction

  // Room conditions of the release. The specification bounds a flit's verdict at 21 cycles after
  // its arrival, and does not say when a flit counts as seen or in which cycle the rebuilder
  // samples its conditions. The judge therefore accepts a release that some condition allows with
  // any verdict time up to that bound, every good flit counted as seen from its arrival, and a
  // sampling lag of up to RoomLag cycles.
  localparam int DecideLast = 21;
  localparam int RoomLag = 2;
  localparam int RoomLookBack = 20000;

  // Sequence of the item that the release reads in cycle r (E), or -1 when none is shown after r
  function int release_seq(int d, longint r);
    foreach (items[d][n]) begin
      blm_txn_item item = items[d][n];
      if ((item.gap ? item.shown_at : item.beat_shown[item.beats-1]) > r) return item.seq;
    end
    return -1;
  endfunction

  // First arrival of direction d at time t or later
  function int arrival_from(int d, longint t);
    int low = 0;
    int high = arrivals[d].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (arrivals[d][middle].ts < t) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // The room condition that may have held in cycle r, or "" when none can have: three or fewer
  // free slots, the highest sequence seen at E+34 or beyond (which also covers a flit beyond the
  // window), or a lost gap owed more than OwedGapReach positions beyond E (51 at full size)
  function string room_condition(int d, longint r, ref string figures);
    int e = release_seq(d, r);
    int used = 0;
    int highest = -1;
    int owed = -1;
    if (e < 0) return "no item left to release";

    // Slots: flits bound and not yet read out, and every flit that may still wait for its verdict
    foreach (items[d][n]) begin
      blm_txn_item item = items[d][n];
      if (item.gap || item.ts > r || item.beat_shown[item.beats-1] <= r) continue;
      used++;
      if (seq_dist(item.seq, e) < 512 && seq_dist(item.seq, e) > highest) highest = seq_dist(item.seq, e);
    end
    for (int k = arrival_from(d, r - DecideLast + 1); k < arrivals[d].size() && arrivals[d][k].ts <= r; k++) begin
      if (!delivered(d, arrivals[d][k])) used++;
    end

    // Highest good flit seen, also one that was never delivered. The specification does not say
    // whether a flit counts as seen before its verdict, so every good flit that has arrived counts.
    for (int k = arrival_from(d, r + 1) - 1; k >= 0 && arrivals[d][k].ts >= r - RoomLookBack; k--) begin
      blm_txn_arrival flit = arrivals[d][k];
      if (!flit.good || !flit.payload) continue;
      if (seq_dist(flit.seq, e) < 512 && seq_dist(flit.seq, e) > highest) highest = seq_dist(flit.seq, e);
    end

    // Lost gaps decided and not yet shown
    foreach (items[d][n]) begin
      blm_txn_item item = items[d][n];
      int last_position;
      if (!item.gap || item.shown_at <= r || item.reason != GAP_LOST || item.decided_ts > r) continue;
      last_position = seq_dist(item.seq + (item.count > 0 ? item.count - 1 : 0), e);
      if (last_position < 512 && last_position > owed) owed = last_position;
    end

    figures = $sformatf("E %0d, at most %0d of %0d slots taken, highest seen E+%0d, farthest owed gap E+%0d", e, used,
                        HoldSlots, highest, owed);
    if (used >= HoldSlots - 3) return "free slots";
    if (highest >= HoldWindow - 3) return "highest sequence";
    if (owed > OwedGapReach) return "owed gap";
    return "";
  endfunction

  // Whether an arrival is the copy that the stream delivers, whose slot the count of held flits
  // already holds
  function bit delivered(int d, blm_txn_arrival flit);
    foreach (items[d][n]) begin
      blm_txn_item item = items[d][n];
      if (!item.gap && item.seq == flit.seq && item.ts == flit.ts) return 1;
    end
    return 0;
  endfunction

  // Follow the framer's output from the cycles in which items reached it (the stream) and left it
  // (check_frame_take or frame_check_evict). An item is first shown at max(a + 1, L + 1), and the
  // ready of cycle t + 1 is high when the items held at the end of cycle t and the ready of cycle t
  // are at most two. An item that reached the framer while the ready of the cycle before was low
  // was released without the ready, which the rebuilder does only to make room, and an eviction
  // must meet an arrival while the framer holds three.
  function void time_framer(int d, bit judge);
    int arrived = 0;
    int left = 0;
    bit ready = 1;
    bit ready_before = 1;
    longint last_left = -1000;
    longint t;
    longint last;
    longint reached[$];

    foreach (beats[d][b]) begin
      blm_txn_beat beat = beats[d][b];
      if (b < leave_cycle[d].size()) begin
        beat.left_at = leave_cycle[d][b];
        beat.evicted = leave_evict[d][b];
      end
      beat.first_shown = beat.shown_at + 1 > last_left + 1 ? beat.shown_at + 1 : last_left + 1;
      if (beat.left_at < 0) begin
        // Items behind one that never left were never shown
        for (int k = b + 1; k < beats[d].size(); k++) beats[d][k].first_shown = -1;
        break;
      end
      if (beat.left_at < beat.first_shown) begin
        order_error($sformatf("dir %0d flit %0d: an item left the framer at %0d, before it could be shown at %0d", d,
                              beat.item.seq, beat.left_at, beat.first_shown));
      end
      last_left = beat.left_at;
    end
    foreach (beats[d][b]) reached.push_back(beats[d][b].shown_at);
    if (leave_cycle[d].size() > reached.size()) begin
      order_error($sformatf("dir %0d: %0d items left the framer, %0d reached it, the last at %0d; last departures at %0d, epoch end %0d",
                            d, leave_cycle[d].size(), reached.size(), reached.size() > 0 ? reached[$] : -1, leave_cycle[d][$],
                            epoch_end));
    end

    if (reached.size() == 0 || !judge) return;
    t = reached[0];
    last = epoch_end;
    while (t <= last && (arrived < reached.size() || left < leave_cycle[d].size())) begin
      int held;
      bit arrives = arrived < reached.size() && reached[arrived] == t;

      // Judge an item released while the ready was low
      if (arrives && !ready_before && !overrun_allowed) begin
        string why = "";
        string figures = "";
        for (int lag = 0; lag <= RoomLag && why == ""; lag++) why = room_condition(d, t - 1 - lag, figures);
        if (why == "") begin
          order_error($sformatf("dir %0d: an item released at %0d without the framer's ready, where no room condition can hold (%s)",
                                d, t - 1, figures));
        end
      end

      // An eviction needs an arrival while three items are held
      if (left < leave_cycle[d].size() && leave_cycle[d][left] == t && leave_evict[d][left]) begin
        if (!arrives || arrived - left != FramerPlaces) begin
          order_error($sformatf("dir %0d: frame_check_evict at %0d with %0d items held and %s", d, t, arrived - left,
                                arrives ? "an arrival" : "no arrival"));
        end
      end
      if (arrives) arrived++;
      if (left < leave_cycle[d].size() && leave_cycle[d][left] == t) left++;
      held = arrived - left;
      if (held > FramerPlaces) begin
        order_error($sformatf("dir %0d: the framer holds %0d items at %0d", d, held, t));
        break;
      end
      ready_before = ready;
      ready = held + ready <= FramerPlaces - 1;

      // Skip idle stretches
      if (held == 0 && ready) begin
        longint next = last + 1;
        if (arrived < reached.size() && reached[arrived] < next) next = reached[arrived];
        if (left < leave_cycle[d].size() && leave_cycle[d][left] < next) next = leave_cycle[d][left];
        t = next > t + 1 ? next : t + 1;
        ready_before = 1;
      end else begin
        t++;
      end
    end
  endfunction

  // Headers of a beat that never left the framer were discarded by the flush or are still held,
  // and only an evicted beat can leave headers unchecked. A flush or reset drops the groups that
  // the checker took and had not applied, which are the last ones taken in each direction.
  function void judge_unchecked(blm_txn_beat beat);
    if (beat.unchecked == 0) return;
    if (beat.left_at < 0) begin
      if (!epoch_cut) order_error($sformatf("dir %0d flit %0d: %0d headers never left the framer", beat.dir, beat.item.seq,
                                            beat.unchecked));
      beat.discarded = beat.unchecked;
      beat.unchecked = 0;
      return;
    end
    // The checker takes whole groups of four, so an eviction cuts a beat on a group boundary
    if (beat.evicted) begin
      if ((beat.headers.size() - beat.unchecked) % 4 != 0) begin
        order_error($sformatf("dir %0d flit %0d: a beat evicted at %0d after %0d of its %0d headers, inside a group",
                              beat.dir, beat.item.seq, beat.left_at, beat.headers.size() - beat.unchecked,
                              beat.headers.size()));
      end
      return;
    end
    if (epoch_cut && !applied_after(beat)) begin
      beat.discarded = beat.unchecked;
      beat.unchecked = 0;
      return;
    end
    order_error($sformatf("dir %0d flit %0d: the checker took a beat at %0d and applied only %0d of its %0d headers",
                          beat.dir, beat.item.seq, beat.left_at, beat.headers.size() - beat.unchecked, beat.headers.size()));
  endfunction

  // Whether a header of a later beat of the same direction was applied
  function bit applied_after(blm_txn_beat beat);
    for (int b = beat.index + 1; b < beats[beat.dir].size(); b++) begin
      foreach (beats[beat.dir][b].headers[h]) if (beats[beat.dir][b].headers[h].applied_at >= 0) return 1;
    end
    return 0;
  endfunction

  // Whether the last group of a beat was applied before the reset that ended the epoch: 1 or 0
  // where the trigger ports decide it, -1 where they do not. The checker applies the groups of a
  // direction in stream order and both directions in the common order, and a group taken in the
  // cycle before the reset cannot be applied.
  function int last_group_applied(blm_txn_beat beat);
    int d = beat.dir;
    if (!epoch_cut) return 1;
    if (beat.left_at < 0 || beat.discarded > 0) return 0;
    if (beat.headers.size() > 0 && !beat.evicted && beat.unchecked == 0) return 1;
    if (applied_after(beat)) return 1;
    foreach (headers[1-d][h]) begin
      blm_txn_header other = headers[1-d][h];
      if (other.ot < beat.group_ot[$] || (other.ot == beat.group_ot[$] && d == 1)) continue;
      if (other.applied_at - 1 > beat.left_at) return 1;
    end
    if (beat.left_at >= epoch_end - 1) return 0;
    return -1;
  endfunction

  // Whether a flush keeps the events of the flit that a last beat closes: the beat left the
  // framer before the flush cycle, and no header of the flit that the checker took was dropped.
  // When a group without headers would have been applied does not matter.
  function bit survives_flush(blm_txn_beat last);
    int d = last.dir;
    if (!epoch_cut) return 1;
    if (last.left_at < 0 || last.left_at >= epoch_end) return 0;
    for (int b = last.index; b >= 0 && beats[d][b].item == last.item; b--) if (beats[d][b].discarded > 0) return 0;
    return 1;
  endfunction

  // Merge evicted beats as the overrun events show. The unchecked headers of beats evicted behind a
  // full group queue share one entry, reported in the event of the first beat in it and caused at
  // that beat's order time. A count saturated at 255 does not tell where its entry ends, so it
  // takes the evicted beats up to the first beat of the next event's entry.
  function void merge_overruns(int d);
    int next = 0;
    int open = -1;
    foreach (overruns[d][k]) begin
      event_t ev = overruns[d][k];
      int total = 0;
      int first = find_entry(d, next, ev, k + 1 < overruns[d].size() && overruns[d][k+1].seq == ev.seq &&
                                          overruns[d][k+1].ts == ev.ts);
      if (first < 0) begin
        order_error($sformatf("EV_CHECK_OVERRUN dir %0d seq %0d ts %0d count %0d matches no evicted beat", d, ev.seq, ev.ts,
                              ev.count));
        continue;
      end
      for (int b = next; b < first; b++) begin
        if (beats[d][b].unchecked == 0) continue;
        if (open >= 0 && beats[d][b].evicted && beats[d][b].unchecked == beats[d][b].headers.size()) begin
          beats[d][open].overrun += beats[d][b].unchecked;
          beats[d][b].overrun = 0;
        end else begin
          order_error($sformatf("dir %0d flit %0d ts %0d: %0d unchecked headers that no EV_CHECK_OVERRUN reports", d,
                                beats[d][b].item.seq, beats[d][b].item.ts, beats[d][b].unchecked));
          beats[d][b].overrun = beats[d][b].unchecked;
        end
      end
      next = first;
      while (next < beats[d].size() && total < ev.count) begin
        blm_txn_beat beat = beats[d][next];
        if (beat.unchecked > 0) begin
          total += beat.unchecked;

          // A beat that took a group found room in the queue, so its rest is an entry of its own
          beat.overrun = next != first && beat.unchecked < beat.headers.size() ? -2 : 0;
        end
        next++;
      end
      beats[d][first].overrun = total;
      open = ev.count == 255 ? first : -1;
      if (total != ev.count && !(ev.count == 255 && total > 255)) begin
        order_error($sformatf("EV_CHECK_OVERRUN dir %0d seq %0d ts %0d counts %0d, the evicted beats from it leave %0d unchecked",
                              d, ev.seq, ev.ts, ev.count, total));
      end
    end
    for (int b = next; open >= 0 && b < beats[d].size() && beats[d][b].evicted; b++) begin
      if (beats[d][b].unchecked == 0) continue;
      if (beats[d][b].unchecked < beats[d][b].headers.size()) break;
      beats[d][open].overrun += beats[d][b].unchecked;
      beats[d][b].overrun = 0;
    end
  endfunction

  // First beat of the entry that an overrun event reports. The last beat of a flit, evicted without
  // headers behind a full group queue, opens the entry that the next evicted beats add to. Of the
  // beats of the event's flit that can open it, the one whose entry adds up to the count is taken,
  // and one that leaves unchecked headers of its flit behind the entry only when the next event is
  // of the same flit.
  function int find_entry(int d, int from, event_t ev, bit next_same);
    int candidate = -1;
    int adds_up = -1;
    for (int b = from; b < beats[d].size(); b++) begin
      blm_txn_beat beat = beats[d][b];
      int total = 0;
      int n = b;
      if (!own_flit(beat, ev)) begin
        if (candidate >= 0) break;
        continue;
      end
      if (beat.unchecked == 0 && !(beat.evicted && beat.last && beat.headers.size() == 0)) continue;
      if (candidate < 0) candidate = b;
      if (ev.count == 255) return b;
      for (; n < beats[d].size() && total < ev.count; n++) total += beats[d][n].unchecked;
      if (total != ev.count) continue;
      if (adds_up < 0) adds_up = b;
      if (next_same) return b;
      for (; n < beats[d].size() && own_flit(beats[d][n], ev) && beats[d][n].unchecked == 0; n++);
      if (n >= beats[d].size() || !own_flit(beats[d][n], ev)) return b;
    end
    return adds_up >= 0 ? adds_up : candidate;
  endfunction

  function bit own_flit(blm_txn_beat beat, event_t ev);
    return !beat.item.gap && beat.item.seq == ev.seq && beat.item.ts == longint'(ev.ts);
  endfunction

  // Common order

  function void add_group(int d, blm_txn_beat beat, group_kind_e kind, int first, int count, ref longint last);
    txn_group_t group;
    int j = beat.group_ot.size() < 3 ? beat.group_ot.size() : 3;
    longint base = beat.ot - 3 + j;
    group.dir = d;
    group.kind = kind;
    group.beat = beat;
    group.first = first;
    group.count = count;
    group.ot = base > last ? base : last;
    last = group.ot;
    beat.group_ot.push_back(group.ot);
    for (int h = first; h < first + count; h++) beat.headers[h].ot = group.ot;
    groups[d].push_back(group);
  endfunction

  // Split every beat into the groups that the checker takes, and give each its group order time.
  // The unchecked rest of an evicted beat takes the slot of the beat's next group, so it also
  // raises the groups behind it. A last beat evicted without headers that opens an entry gives
  // the entry its slot.
  function void form_groups(int d);
    longint last = 0;
    groups[d].delete();
    foreach (beats[d][b]) begin
      blm_txn_beat beat = beats[d][b];
      int taken = beat.headers.size() - beat.unchecked;
      beat.group_ot.delete();
      if (beat.loss) add_group(d, beat, GROUP_GAP, 0, 0, last);
      for (int h = 0; h < taken; h += 4) add_group(d, beat, GROUP_HEADERS, h, taken - h < 4 ? taken - h : 4, last);
      if (beat.unchecked > 0 || beat.overrun > 0) add_group(d, beat, GROUP_UNCHECKED, taken, beat.unchecked, last);
      if (beat.group_ot.size() == 0) add_group(d, beat, GROUP_EMPTY, 0, 0, last);
      groups[d][$].closes = beat.last && !beat.item.gap;
    end
  endfunction

  // Merge the groups of both directions by group order time, ties to direction 0
  function void sort_order();
    int next[NumDir] = '{0, 0};
    order.delete();
    while (next[0] < groups[0].size() || next[1] < groups[1].size()) begin
      int d;
      if (next[0] >= groups[0].size()) d = 1;
      else if (next[1] >= groups[1].size()) d = 0;
      else d = groups[1][next[1]].ot < groups[0][next[0]].ot ? 1 : 0;
      order.push_back(groups[d][next[d]]);
      next[d]++;
    end
  endfunction

  // Doubt

  function void add_cause(longint c);
    longint p = period() == 0 ? 256 : period();
    cause_from.push_back(c);
    cause_at.push_back(c);
    cause_to.push_back((tick_of(c, p) + 8) * p - 1);
  endfunction

  function bit in_doubt(longint t);
    foreach (cause_from[k]) if (t >= cause_from[k] && t <= cause_to[k]) return 1;
    return 0;
  endfunction

  // A timeout comes before every item at its due time, so a cause at the due time leaves it out
  function bit due_in_doubt(longint due);
    foreach (cause_from[k]) if (due > cause_at[k] && due <= cause_to[k]) return 1;
    return 0;
  endfunction

  // Credits

  function void lose_credits(int d);
    for (int k = 0; k < 3; k++) begin
      base[d][k] = BASE_NONE;
      consumed_unbased[d][k] = 0;
      fresh[d][k] = 0;
      limit_known[1-d][k] = 0;
    end
  endfunction

  // Only the first update since reset can give an exact base
  function void seed_count(int d, int k, bit by_update);
    bit exact = by_update && fresh[d][k] && limit[d][k] == credit_pool[k][d] && !consumed_unbased[d][k];
    fresh[d][k] = 0;
    if (exact) begin
      base[d][k] = BASE_EXACT;
      used[d][k] = 0;
    end else begin
      base[d][k] = BASE_LOWER;
      used[d][k] = 16'(limit[d][k] - credit_pool[k][d]);
    end
  endfunction

  function bit beyond(int unsigned count, int unsigned limit_value);
    int unsigned diff = 16'(count - limit_value);
    return diff >= 1 && diff <= 32767;
  endfunction

  function void credit_update(blm_txn_header header);
    int k = header.dword[29:28];
    int d = 1 - header.dir;
    if (k == CLASS_NOP) return;
    limit[d][k] = header.dword[15:0];
    limit_known[d][k] = 1;
    if (base[d][k] == BASE_NONE) seed_count(d, k, 1);
    fresh[d][k] = 0;
  endfunction

  function void credit_check(blm_txn_header header, ref int overflows);
    int d = header.dir;
    int k;
    int cost;
    case (header.dword[31:30])
      TXN_WRITE: begin
        k = CLASS_POSTED;
        cost = header.dword[29:24] + 2;
      end
      TXN_READ: begin
        k = CLASS_NONPOSTED;
        cost = 1;
      end
      default: begin
        k = CLASS_COMPLETION;
        cost = header.dword[29:24] + 2;
      end
    endcase
    if (base[d][k] == BASE_NONE && limit_known[d][k]) seed_count(d, k, 0);
    if (base[d][k] == BASE_NONE) consumed_unbased[d][k] = 1;
    else used[d][k] = 16'(used[d][k] + cost);
    if (base[d][k] != BASE_NONE && limit_known[d][k] && 16'(limit[d][k] - used[d][k]) >= 32000) wrap_exposed[d]++;
    if (!credit_en) return;
    if (base[d][k] == BASE_NONE || !limit_known[d][k]) begin
      count_check(d, TXC_UNVERIFIABLE, header);
    end else if (beyond(used[d][k], limit[d][k])) begin
      if (debug) $display("txn model: dir %0d flit %0d ts %0d ot %0d class %0d count %0d (%s) beyond limit %0d", d, header.seq,
                          header.ts, header.ot, k, used[d][k], base[d][k].name(), limit[d][k]);
      overflows++;
      count_check(d, TXC_CREDIT, header);
    end else if (base[d][k] == BASE_LOWER) begin
      count_check(d, TXC_UNVERIFIABLE, header);
    end
  endfunction

  // Outstanding-read tables

  // Free a read that timed out. Its doubt is judged at the end of the epoch, against every cause
  // at or before its due time.
  blm_txn_read timed_out[$];

  function void time_out(int t, int tag);
    timed_out.push_back(tables[t][tag]);
    tables[t][tag] = null;
  endfunction

  // First beat of direction d whose first group lies at order time t or later
  function int first_beat_from(int d, longint t);
    int low = 0;
    int high = beats[d].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (beats[d][middle].group_ot[0] < t) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Latest cycle by which the lower watermark passes order time t: the bound of an idle rebuilder,
  // every beat below t taken and applied, and every item at t or later that arrived by then shown.
  // It is -1 when a beat below t never left its framer, so that nothing at t is ever reached.
  function longint passed_by(longint t);
    longint by = t + OrderLag + 4;
    for (int d = 0; d < NumDir; d++) begin
      int b = first_beat_from(d, t);
      if (b > 0) begin
        if (beats[d][b-1].left_at < 0) return -1;
        if (beats[d][b-1].left_at + CheckLag > by) by = beats[d][b-1].left_at + CheckLag;
      end
      if (b < beats[d].size()) begin
        blm_txn_item next = beats[d][b].item;
        longint arrived = next.gap ? next.shown_at : next.ts;
        if (arrived <= t + OrderLag && beats[d][b].shown_at + 4 > by) by = beats[d][b].shown_at + 4;
      end
    end
    return by;
  endfunction

  // Bound when each timeout is found and leaves. The sweep finds a read within a pass of the
  // table after the watermark passes its due time, later by the timeouts queued ahead of it, and
  // the timer port sends one a cycle. Timeouts in doubt are found alike but take no place in the
  // timer queue.
  function void bound_timeouts(blm_txn_read reads[$], ref longint found_by[$], ref longint leave_by[$],
                               ref bit reported[$]);
    longint leaving[$];
    found_by.delete();
    leave_by.delete();
    reported.delete();
    foreach (reads[k]) begin
      longint pass = passed_by(reads[k].due);
      longint found;
      int ahead = 0;
      reported.push_back(!due_in_doubt(reads[k].due));
      if (pass < 0) begin
        found_by.push_back(-1);
        leave_by.push_back(-1);
        continue;
      end
      for (int n = leaving.size() - 1; n >= 0 && leaving[n] >= pass; n--) ahead++;
      found = pass + SweepCycles + 2 + ahead;
      found_by.push_back(found);
      if (!reported[k]) begin
        leave_by.push_back(found);
        continue;
      end
      if (leaving.size() > 0 && leaving[$] > found) found = leaving[$];
      leaving.push_back(found + 1);
      leave_by.push_back(found + 1);
    end
  endfunction

  // Judge the timeouts of the epoch in order of due time. One found before the end of the epoch is
  // counted, also when a flush then discards it from the timer queue, and its event is expected
  // when it leaves before a flush, or reaches the host port before a reset or the end checks.
  function void judge_timeouts();
    longint found_by[$];
    longint leave_by[$];
    bit reported[$];
    int lag = epoch_cut && !epoch_reset ? 1 : EventLag;
    if (!tag_en) begin
      timed_out.delete();
      return;
    end
    timed_out.sort() with (item.due);
    bound_timeouts(timed_out, found_by, leave_by, reported);
    foreach (timed_out[k]) begin
      blm_txn_read read = timed_out[k];
      bit never = found_by[k] < 0 || read.due + 1 >= epoch_end;
      bit counted = !never && found_by[k] < epoch_end;
      bit shown = counted && reported[k] && leave_by[k] + lag < epoch_end;
      if (never) continue;
      if (!counted || (reported[k] && !shown && read.due + 1 + lag < epoch_end)) begin
        not_predicted(counted ? "timeout event that may leave after the end of its epoch" :
                      "timeout that may be found after the end of its epoch", read.due);
        continue;
      end
      if (!reported[k]) begin
        count(read.dir, TXC_UNVERIFIABLE, read.due + 1, found_by[k]);
        continue;
      end
      count(read.dir, TXC_TIMEOUT, read.due + 1, found_by[k]);
      if (shown) begin
        blm_txn_timeout entry = new();
        entry.dir = read.dir;
        entry.seq = read.seq;
        entry.due = read.due;
        entry.found_by = found_by[k];
        entry.leave_by = leave_by[k];
        timeouts.push_back(entry);
        if (!predicted.exists(EV_COMPLETION_TIMEOUT)) predicted[EV_COMPLETION_TIMEOUT] = 0;
        predicted[EV_COMPLETION_TIMEOUT]++;
      end
    end
    timed_out.delete();
  endfunction

  // Find the reads of both tables that are due at or before t. next_due is a lower bound on the
  // due time of every read in the tables.
  longint next_due;

  function void sweep(longint t);
    if (t < next_due) return;
    next_due = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      for (int tag = 0; tag < 256; tag++) begin
        blm_txn_read read = tables[table_dir][tag];
        if (read == null) continue;
        if (read.due <= t) time_out(table_dir, tag);
        else if (read.due < next_due) next_due = read.due;
      end
    end
  endfunction

  function int fold_of(logic [15:0] requester);
    return requester[11:0] ^ {8'b0, requester[15:12]};
  endfunction

  function void read_check(blm_txn_header header, ref int reuses);
    int t = header.dir;
    int tag = header.dword[23:16];
    blm_txn_read read = new();
    longint p = period();
    if (tables[t][tag] != null && tag_en) tag_outcome(header, TXC_TAG_REUSE, reuses);
    read.dir = t;
    read.seq = header.seq;
    read.len = header.dword[29:24];
    read.fold = fold_of(header.dword[15:0]);
    read.ot = header.ot;
    read.due = p == 0 ? 64'h7FFF_FFFF_FFFF_FFFF : (tick_of(header.ot, p) + 4) * p;
    tables[t][tag] = read;
    if (read.due < next_due) next_due = read.due;
  endfunction

  function void completion_check(blm_txn_header header, ref int unexpected, ref int length_errors);
    int t = 1 - header.dir;
    int tag = header.dword[23:16];
    blm_txn_read read = tables[t][tag];
    tables[t][tag] = null;
    if (!tag_en) return;
    if (read == null) tag_outcome(header, TXC_UNEXPECTED, unexpected);
    else if (read.len != header.dword[29:24] || read.fold != fold_of(header.dword[15:0])) tag_outcome(header, TXC_LENGTH, length_errors);
  endfunction

  // Count a tag violation, or an unverifiable check in doubt
  function void tag_outcome(blm_txn_header header, txn_counter_e violation, ref int violations);
    if (in_doubt(header.ot)) begin
      count_check(header.dir, TXC_UNVERIFIABLE, header);
    end else begin
      violations++;
      count_check(header.dir, violation, header);
    end
  endfunction

  // Apply one epoch

  // Violations of the flit of each direction whose headers are being applied
  int flit_overruns[NumDir];
  int flit_overflows[NumDir];
  int flit_reuses[NumDir];
  int flit_unexpected[NumDir];
  int flit_length[NumDir];

  // Latest cycle in which a header of the open flit of each direction was applied
  longint flit_applied[NumDir];

  // A flush drops the events of a flit whose last beat had not left the framer or whose taken
  // headers it drops, and a reset those of a flit whose last group was not applied or whose events
  // are still on their way to the event port
  function void close_flit(blm_txn_beat last);
    blm_txn_item flit = last.item;
    int d = flit.dir;
    bit any = flit_overruns[d] + flit_overflows[d] + flit_reuses[d] + flit_unexpected[d] + flit_length[d] > 0;
    int closed = !any ? 1 : epoch_reset ? last_group_applied(last) : survives_flush(last);
    if (any && closed == 1 && epoch_reset && flit_applied[d] + EventLag >= epoch_end) closed = -1;
    if (any && closed != 0 && epoch_reset && flit_applied[d] + HostLag >= epoch_end) closed = 0;
    if (closed < 0) begin
      not_predicted("events of a flit closed just before a reset", flit_applied[d]);
    end
    if (closed != 1) begin
      flit_overruns[d] = 0;
      flit_overflows[d] = 0;
      flit_reuses[d] = 0;
      flit_unexpected[d] = 0;
      flit_length[d] = 0;
      flit_applied[d] = -1;
      return;
    end
    expect_event(EV_CHECK_OVERRUN, flit, flit_overruns[d] > 255 ? 255 : flit_overruns[d]);
    if (credit_en) expect_event(EV_CREDIT_OVERFLOW, flit, flit_overflows[d]);
    if (tag_en) begin
      expect_event(EV_TAG_REUSE, flit, flit_reuses[d]);
      expect_event(EV_UNEXPECTED_COMPLETION, flit, flit_unexpected[d]);
      expect_event(EV_LENGTH_ERROR, flit, flit_length[d]);
    end
    flit_overruns[d] = 0;
    flit_overflows[d] = 0;
    flit_reuses[d] = 0;
    flit_unexpected[d] = 0;
    flit_length[d] = 0;
    flit_applied[d] = -1;
  endfunction

  function void apply_order();
    foreach (order[n]) begin
      txn_group_t group = order[n];
      blm_txn_beat beat = group.beat;
      int d = group.dir;
      int applied_count = beat.headers.size() - beat.unchecked - beat.discarded;

      // Reads due by this time have timed out
      sweep(group.ot);

      case (group.kind)
        GROUP_GAP: begin
          add_cause(group.ot);
          lose_credits(d);
        end
        GROUP_HEADERS: begin
          for (int h = group.first; h < group.first + group.count && h < applied_count; h++) apply_header(beat.headers[h]);
        end
        GROUP_UNCHECKED: begin
          count(d, TXC_UNCHECKED, beat.left_at, beat.left_at + CheckLag, beat.unchecked);
          if (beat.overrun > 0 || beat.overrun == -1) flit_overruns[d] += beat.overrun > 0 ? beat.overrun : beat.unchecked;
          if (beat.overrun != 0) begin
            add_cause(group.ot);
            lose_credits(d);
          end
        end
        default: ;
      endcase
      if (group.closes) close_flit(beat);
    end
  endfunction

  function void apply_header(blm_txn_header header);
    int d = header.dir;
    if (header.applied_at > flit_applied[d]) flit_applied[d] = header.applied_at;
    case (header.dword[31:30])
      TXN_CREDIT: credit_update(header);
      TXN_READ: begin
        credit_check(header, flit_overflows[d]);
        read_check(header, flit_reuses[d]);
      end
      TXN_COMPLETION: begin
        credit_check(header, flit_overflows[d]);
        completion_check(header, flit_unexpected[d], flit_length[d]);
      end
      default: credit_check(header, flit_overflows[d]);
    endcase
  endfunction

  // Every read due by the end of the epoch may have timed out, which judge_timeouts decides
  function void close_tables();
    sweep(epoch_end);
    foreach (tables[t, tag]) tables[t][tag] = null;
  endfunction

  // Latest cycle by which every timeout of the streams so far, and of the reads still outstanding
  // that are due by the given time, has reached the host port, or -1 when none is open
  function longint settled_by(longint due_limit);
    blm_txn_model shadow;
    blm_txn_read reads[$];
    longint found_by[$];
    longint leave_by[$];
    bit reported[$];
    longint latest = -1;
    if (period() == 0) return -1;
    shadow = dry_run();
    reads = shadow.timed_out;
    foreach (shadow.tables[t, tag]) begin
      if (shadow.tables[t][tag] != null && shadow.tables[t][tag].due <= due_limit) reads.push_back(shadow.tables[t][tag]);
    end
    reads.sort() with (item.due);
    shadow.bound_timeouts(reads, found_by, leave_by, reported);
    foreach (reads[k]) begin
      longint by = leave_by[k] < 0 ? reads[k].due + OrderLag + SweepCycles + 2 + k : leave_by[k];
      if (by + EventLag > latest) latest = by + EventLag;
    end
    return latest;
  endfunction

  function void run(longint end_at);
    epoch_end = end_at;
    foreach (tables[t, tag]) tables[t][tag] = null;
    next_due = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int d = 0; d < NumDir; d++) begin
      flit_overruns[d] = 0;
      flit_overflows[d] = 0;
      flit_reuses[d] = 0;
      flit_unexpected[d] = 0;
      flit_length[d] = 0;
      flit_applied[d] = -1;
      headers[d].delete();
      beats[d].delete();
      for (int k = 0; k < 3; k++) begin
        base[d][k] = BASE_NONE;
        limit_known[d][k] = 0;
        consumed_unbased[d][k] = 0;
        fresh[d][k] = flush_cause < 0;
        used[d][k] = 0;
      end
    end
    cause_from.delete();
    cause_at.delete();
    cause_to.delete();
    timed_out.delete();
    if (flush_cause >= 0) begin
      longint p = period() == 0 ? 256 : period();
      cause_from.push_back(flush_cause + 1);
      cause_at.push_back(flush_cause);
      cause_to.push_back((tick_of(flush_cause, p) + 8) * p - 1);
    end
    for (int d = 0; d < NumDir; d++) form_order_times(d);
    for (int d = 0; d < NumDir; d++) frame_direction(d);
    for (int d = 0; d < NumDir; d++) match_applied(d);
    for (int d = 0; d < NumDir; d++) time_framer(d, check_framer);
    for (int d = 0; d < NumDir; d++) begin
      foreach (beats[d][b]) begin
        blm_txn_beat beat = beats[d][b];
        if (beat.first_shown < 0 || (epoch_cut && beat.first_shown >= epoch_end)) continue;
        count(d, TXC_HEADERS, beat.first_shown + 1, beat.first_shown + 1, beat.headers.size());
        count(d, TXC_UNCHECKED, beat.first_shown + 1, beat.first_shown + 1, beat.skipped);
        if (beat.framing_error) begin
          expect_event(EV_FRAMING_ERROR, beat.item, 1);
          count(d, TXC_FRAMING, beat.first_shown + 1, beat.first_shown + 1);
        end
      end
    end
    for (int d = 0; d < NumDir; d++) foreach (beats[d][b]) judge_unchecked(beats[d][b]);
    for (int d = 0; d < NumDir; d++) merge_overruns(d);
    for (int d = 0; d < NumDir; d++) form_groups(d);
    sort_order();
    apply_order();
  endfunction

  // Apply the streams so far in a copy, which leaves this epoch's inputs as they are
  function blm_txn_model dry_run(longint end_at = 0);
    blm_txn_model shadow = new();
    shadow.copy_config(this);
    for (int d = 0; d < NumDir; d++) begin
      shadow.items[d] = items[d];
      shadow.applied[d] = applied[d];
      shadow.applied_cycle[d] = applied_cycle[d];
      shadow.overruns[d] = overruns[d];
      shadow.leave_cycle[d] = leave_cycle[d];
      shadow.leave_evict[d] = leave_evict[d];
      shadow.arrivals[d] = arrivals[d];
    end
    shadow.flush_cause = flush_cause;
    shadow.run(end_at);
    return shadow;
  endfunction

  // Statistics as the snapshot taken in cycle at shows them: the closed epochs, and the open one
  // applied in a copy up to that cycle. A timeout that the copy cannot place on one side of the
  // snapshot is not predicted.
  function void counters_at(longint at, ref longint result[NumDir][NumTxnCounters]);
    blm_txn_model shadow = dry_run(at);
    int earlier[string] = shadow.unpredicted_by;

    // Time out the reads due by the snapshot
    shadow.epoch_cut = 0;
    shadow.epoch_reset = 0;
    shadow.sweep(at);
    shadow.judge_timeouts();

    foreach (shadow.unpredicted_by[why]) begin
      int added = shadow.unpredicted_by[why] - (earlier.exists(why) ? earlier[why] : 0);
      repeat (added) not_predicted({why, ", at a snapshot"}, at);
    end
    foreach (result[d, k]) result[d][k] = counters[d][k] + shadow.counters[d][k];
  endfunction

  function void copy_config(blm_txn_model from);
    cpl_tick = from.cpl_tick;
    credit_en = from.credit_en;
    tag_en = from.tag_en;
    credit_pool = from.credit_pool;
    overrun_allowed = from.overrun_allowed;
    check_framer = from.check_framer;
    stats_from = from.stats_from;
  endfunction

  // Apply one epoch and clear it. A flush is a cause of doubt for the next epoch.
  function void run_epoch(longint end_at, bit flushed = 0, bit reset = 0);
    if (debug) $display("txn model: epoch to %0d, %0d and %0d stream items", end_at, items[0].size(), items[1].size());
    epoch_cut = flushed || reset;
    epoch_reset = reset;
    run(end_at);
    close_tables();
    judge_timeouts();
    for (int d = 0; d < NumDir; d++) begin
      items[d].delete();
      applied[d].delete();
      applied_cycle[d].delete();
      overruns[d].delete();
      leave_cycle[d].delete();
      leave_evict[d].delete();
      arrivals[d].delete();
    end
    flush_cause = flushed ? end_at : -1;
  endfunction

endclass
