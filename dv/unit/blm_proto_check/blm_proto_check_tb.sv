// Protocol checker unit test

module blm_proto_check_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;

  localparam int unsigned FramerPlaces = 3;
  localparam int unsigned PipelineLag = 30;
  localparam int unsigned PayloadSlots = 59;
  localparam int unsigned LatencyLimit = 62;
  localparam longint unsigned CplTick = 400;

  // Completions nobody asked for use tags that reads never take. A parked completion is decided
  // on the table as it stands when the reads older than it have been checked, and a read of the
  // same tag that arrived just after it would already count; the specification names that case.
  localparam int SpareTagFirst = 240;

  typedef struct {
    int                               dir;
    int                               seq;
    longint                           arrival;
    longint                           release_at;
    bit                               gap_before;
    logic [3:0][FrameSlots-1:0]       mask;
    logic [3:0][FrameSlots-1:0][31:0] hdr;
  } flit_s;

  typedef struct {
    int          dir;
    logic [31:0] word;
    longint      arrival;
    int          seq;
    int          order;
  } txn_s;

  typedef struct {
    bit          valid;
    logic [5:0]  len_m1;
    logic [15:0] requester;
    int          seq;
    bit          answer;
    longint      arrival;
  } read_s;

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  cfg_check_t cfg;
  ts_t now;
  frame_beat_t [NumDir-1:0] beat;
  ts_t [NumDir-1:0] mark;
  logic [NumDir-1:0] evict;
  logic [NumDir-1:0] take;
  txn_slots_t [NumDir-1:0] trig_txn;
  check_stat_t [NumDir-1:0] stat;
  event_t [NumDir-1:0] check_event;
  event_t timer_event;

  always #1 clk = ~clk;

  blm_proto_check u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .cfg_check          (cfg),
      .now                (now),
      .frame_check_beat   (beat),
      .frame_check_evict  (evict),
      .rebuild_check_mark (mark),
      .check_frame_take   (take),
      .check_trig_txn     (trig_txn),
      .check_regs_stat    (stat),
      .check_event        (check_event),
      .check_timer_event  (timer_event)
  );

  // Stimulus, model and results
  flit_s              flits                 [NumDir] [  $];
  txn_s               txns                  [     $];
  int                 flit_count            [NumDir];
  int                 open_pos              [NumDir];
  int                 carry                 [NumDir];
  flit_s              open_flit             [NumDir];
  bit                 open_valid            [NumDir];
  int                 txn_order;
  int                 sent_headers          [NumDir];

  int                 expected              [string];
  int                 optional              [string];
  int                 uncertain;
  int                 reported              [string];
  int                 expected_unverifiable;
  longint             stat_total            [NumDir] [string];
  longint             shown_headers         [NumDir];
  int                 overrun_events        [string];
  longint             max_latency;
  longint             max_timer_latency;
  int                 max_waiting           [NumDir];
  longint             max_latency_held;
  int                 errors;
  int                 checks;

  // Driver state
  int                 next_flit             [NumDir];
  int                 hold_room;
  int                 beat_space;
  frame_beat_t        pending               [NumDir] [  $];
  frame_beat_t        release_beats         [NumDir] [  $];
  int                 space_left            [NumDir];
  bit                 push_now              [NumDir];
  longint             evicted_headers       [NumDir];
  longint             cycle;

  // Generator state
  logic        [15:0] consumed              [NumDir] [  3];
  logic        [15:0] granted               [NumDir] [  3];
  read_s              reads                 [NumDir] [256];
  int                 free_tags             [NumDir] [  $];
  string              test_name;
  int                 greedy_left           [NumDir];

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endfunction

  function automatic string key(input int dir, input event_code_e code, input int seq);
    return $sformatf("%0d %s %0d", dir, code.name(), seq);
  endfunction

  //------------------------------------------------------------------------------------------
  // Flit building
  //------------------------------------------------------------------------------------------

  function automatic void open_new(input int dir, input longint arrival, input longint release_at);
    flit_s flit;
    flit.dir = dir;
    flit.seq = flit_count[dir] % 1024;
    flit.arrival = arrival;
    flit.release_at = release_at;
    flit.gap_before = 0;
    flit.mask = '0;
    flit.hdr = '0;
    open_flit[dir] = flit;
    open_valid[dir] = 1;
    open_pos[dir] = (carry[dir] > PayloadSlots) ? PayloadSlots : carry[dir];
    carry[dir] = (carry[dir] > PayloadSlots) ? carry[dir] - PayloadSlots : 0;
    flit_count[dir]++;
  endfunction

  function automatic void close_flit(input int dir);
    if (open_valid[dir]) begin
      flits[dir].push_back(open_flit[dir]);
      open_valid[dir] = 0;
    end
  endfunction

  function automatic int room(input int dir);
    return open_valid[dir] ? PayloadSlots - open_pos[dir] : 0;
  endfunction

  // Place a header at the next payload dword; payload dword k sits in slot k + 2 of the beat grid
  function automatic void place(input int dir, input logic [31:0] word);
    int   index;
    int   data;
    txn_s txn;
    index = open_pos[dir] + 2;
    open_flit[dir].mask[index/16][index%16] = 1'b1;
    open_flit[dir].hdr[index/16][index%16] = word;
    data = (word[31:30] == TXN_WRITE || word[31:30] == TXN_COMPLETION) ? int'(word[29:24]) + 1 : 0;
    open_pos[dir] += 1 + data;
    if (open_pos[dir] > PayloadSlots) begin
      carry[dir] = open_pos[dir] - PayloadSlots;
      open_pos[dir] = PayloadSlots;
    end
    txn.dir = dir;
    txn.word = word;
    txn.arrival = open_flit[dir].arrival;
    txn.seq = open_flit[dir].seq;
    txn.order = txn_order++;
    txns.push_back(txn);
    sent_headers[dir]++;
  endfunction

  function automatic logic [31:0] header(input txn_type_e ttype, input int len_m1, input int tag,
                                         input int requester);
    return {ttype, 6'(len_m1), 8'(tag), 16'(requester)};
  endfunction

  function automatic logic [31:0] credit_word(input int cls, input logic [15:0] limit);
    return {2'd3, 2'(cls), 12'd0, limit};
  endfunction

  //------------------------------------------------------------------------------------------
  // Reference model: every transaction of both directions in arrival order
  //------------------------------------------------------------------------------------------

  function automatic logic [11:0] fold(input logic [15:0] requester);
    return requester[11:0] ^ {8'd0, requester[15:12]};
  endfunction

  function automatic void expect_event(input int dir, input event_code_e code, input int seq);
    string name;
    name = key(dir, code, seq);
    if (expected.exists(name)) expected[name]++;
    else expected[name] = 1;
  endfunction

  function automatic void run_model();
    txn_s order[$];
    read_s table_entry[NumDir][256];
    logic [15:0] used[NumDir][3];
    longint limit_time[NumDir][3][$];
    logic [15:0] limit_value[NumDir][3][$];
    order = txns;
    order.sort() with (item.arrival * 4096 + item.order);
    foreach (table_entry[dir, tag]) table_entry[dir][tag].valid = 0;
    foreach (used[dir, cls]) used[dir][cls] = '0;
    foreach (order[index]) begin
      txn_s txn;
      int dir;
      logic [1:0] ttype;
      int tag;
      txn   = order[index];
      dir   = txn.dir;
      ttype = txn.word[31:30];
      tag   = txn.word[23:16];
      if (ttype == TXN_CREDIT) begin
        if (txn.word[29:28] != CLASS_NOP) begin
          limit_time[1-dir][txn.word[29:28]].push_back(txn.arrival);
          limit_value[1-dir][txn.word[29:28]].push_back(txn.word[15:0]);
        end
        continue;
      end

      // Credits, against the newest limit that arrived before the transaction
      begin
        int cls;
        int amount;
        int found;
        logic [15:0] diff;
        cls = (ttype == TXN_WRITE) ? 0 : (ttype == TXN_READ) ? 1 : 2;
        amount = (ttype == TXN_READ) ? 1 : int'(txn.word[29:24]) + 2;
        used[dir][cls] += 16'(amount);
        found = -1;
        foreach (limit_time[dir][cls][entry]) begin
          if (limit_time[dir][cls][entry] < txn.arrival) found = entry;
        end
        if (found < 0) begin
          expected_unverifiable++;
        end else begin
          diff = used[dir][cls] - limit_value[dir][cls][found];
          if (diff != 0 && !diff[15]) expect_event(dir, EV_CREDIT_OVERFLOW, txn.seq);
        end
      end

      // Outstanding reads
      if (ttype == TXN_READ) begin
        if (table_entry[dir][tag].valid) expect_event(dir, EV_TAG_REUSE, txn.seq);
        table_entry[dir][tag].valid = 1;
        table_entry[dir][tag].len_m1 = txn.word[29:24];
        table_entry[dir][tag].requester = txn.word[15:0];
        table_entry[dir][tag].seq = txn.seq;
        table_entry[dir][tag].arrival = txn.arrival;
      end else if (ttype == TXN_COMPLETION) begin
        // A read three to four aging periods old may have timed out before its completion
        if (table_entry[1-dir][tag].valid &&
            txn.arrival - table_entry[1-dir][tag].arrival > 3 * CplTick - 64) begin
          string name;
          bit certain;
          certain = txn.arrival - table_entry[1-dir][tag].arrival > 4 * CplTick + 64;
          if (certain) begin
            expect_event(1 - dir, EV_COMPLETION_TIMEOUT, table_entry[1-dir][tag].seq);
            expect_event(dir, EV_UNEXPECTED_COMPLETION, txn.seq);
            table_entry[1-dir][tag].valid = 0;
            continue;
          end
          uncertain++;
          name = key(1 - dir, EV_COMPLETION_TIMEOUT, table_entry[1-dir][tag].seq);
          optional[name] = optional.exists(name) ? optional[name] + 1 : 1;
          name = key(dir, EV_UNEXPECTED_COMPLETION, txn.seq);
          optional[name] = optional.exists(name) ? optional[name] + 1 : 1;
        end
        if (!table_entry[1-dir][tag].valid) begin
          expect_event(dir, EV_UNEXPECTED_COMPLETION, txn.seq);
        end else begin
          if (table_entry[1-dir][tag].len_m1 != txn.word[29:24] || fold(
                  table_entry[1-dir][tag].requester
              ) != fold(
                  txn.word[15:0]
              )) begin
            expect_event(dir, EV_LENGTH_ERROR, txn.seq);
          end
          table_entry[1-dir][tag].valid = 0;
        end
      end
    end

    // Reads never completed time out
    foreach (table_entry[dir, tag]) begin
      if (table_entry[dir][tag].valid)
        expect_event(dir, EV_COMPLETION_TIMEOUT, table_entry[dir][tag].seq);
    end
  endfunction

  //------------------------------------------------------------------------------------------
  // Traffic generation
  //------------------------------------------------------------------------------------------

  function automatic void init_generator();
    foreach (consumed[dir, cls]) begin
      consumed[dir][cls] = '0;
      granted[dir][cls]  = '0;
    end
    for (int dir = 0; dir < NumDir; dir++) begin
      free_tags[dir].delete();
      for (int tag = 0; tag < 256; tag++) begin
        reads[dir][tag].valid = 0;
        if (tag < SpareTagFirst) free_tags[dir].push_back(tag);
      end
      flit_count[dir] = 0;
      greedy_left[dir] = 0;
      carry[dir] = 0;
      open_valid[dir] = 0;
    end
  endfunction

  function automatic void consume(input int dir, input logic [31:0] word);
    logic [1:0] ttype;
    ttype = word[31:30];
    if (ttype == TXN_WRITE) consumed[dir][0] += 16'(int'(word[29:24]) + 2);
    if (ttype == TXN_READ) consumed[dir][1] += 16'd1;
    if (ttype == TXN_COMPLETION) consumed[dir][2] += 16'(int'(word[29:24]) + 2);
  endfunction

  function automatic int oldest_read(input int dir, input longint arrival);
    int found;
    found = -1;
    for (int tag = 0; tag < 256; tag++) begin
      if (reads[dir][tag].valid && reads[dir][tag].answer && arrival - reads[dir][tag].arrival >= 150 &&
          (found < 0 || reads[dir][tag].arrival < reads[dir][found].arrival)) begin
        found = tag;
      end
    end
    return found;
  endfunction

  // Compose one flit of random traffic. Completions answer reads of the other direction that
  // arrived between 150 and 700 cycles earlier, well inside the timeout.
  function automatic void random_flit(input int dir, input longint arrival, input int density,
                                      input int violations, input longint release_at);
    int headers;
    open_new(dir, arrival, release_at);
    headers = 0;
    while (room(
        dir
    ) > 0 && headers < density) begin
      int pick;
      pick = $urandom_range(99);

      // Keep the other direction's credit ahead of its use, with an update only when it runs
      // low, so the checker's short history of limits always reaches back far enough. Limits
      // only grow. With violations the headroom is small, so a greedy burst can overrun it.
      begin
        int cls;
        logic [15:0] left;
        logic [15:0] room_left;
        cls = $urandom_range(2);
        room_left = (violations != 0) ? 16'd300 : 16'd3000;
        left = granted[1-dir][cls] - consumed[1-dir][cls];
        if (left < room_left / 2) begin
          granted[1-dir][cls] = consumed[1-dir][cls] + room_left;
          place(dir, credit_word(cls, granted[1-dir][cls]));
          headers++;
          continue;
        end
      end

      // Greedy burst of posted writes over a few flits, ignoring the credit left
      if (violations != 0 && pick < 1) greedy_left[dir] = 24;
      if (greedy_left[dir] > 0) begin
        logic [31:0] word;
        word = header(TXN_WRITE, 15, 0, 0);
        place(dir, word);
        consume(dir, word);
        greedy_left[dir]--;
        headers++;
        continue;
      end

      // Answer a read of the other direction, the oldest first, and any read older than 500
      // cycles before anything else
      begin
        int tag;
        tag = oldest_read(1 - dir, arrival);
        if (tag >= 0 && (pick < 40 || arrival - reads[1-dir][tag].arrival >= 500)) begin
          read_s entry;
          int len_m1;
          int requester;
          entry = reads[1-dir][tag];
          len_m1 = entry.len_m1;
          requester = entry.requester;
          if (violations != 0 && $urandom_range(99) < 10) begin
            if ($urandom_range(1) == 1) len_m1 = (len_m1 + 1) % 64;
            else requester = requester ^ 16'h0001;
          end
          place(dir, header(TXN_COMPLETION, len_m1, tag, requester));
          consume(dir, header(TXN_COMPLETION, len_m1, tag, requester));
          reads[1-dir][tag].valid = 0;
          free_tags[1-dir].push_back(tag);
          headers++;
          continue;
        end
        if (pick < 40) continue;
      end

      // Start a read
      if (pick < 70 && free_tags[dir].size() > 40) begin
        int slot;
        int tag;
        logic [31:0] word;
        slot = $urandom_range(free_tags[dir].size() - 1);
        tag  = free_tags[dir][slot];
        free_tags[dir].delete(slot);
        word = header(TXN_READ, $urandom_range(15), tag, $urandom_range(65535));
        reads[dir][tag].valid = 1;
        reads[dir][tag].len_m1 = word[29:24];
        reads[dir][tag].requester = word[15:0];
        reads[dir][tag].answer = !(violations != 0 && $urandom_range(99) < 5);
        reads[dir][tag].arrival = arrival;
        place(dir, word);
        consume(dir, word);
        headers++;
        continue;
      end

      // Injected faults: a reused tag or a completion nobody asked for
      if (violations != 0 && pick < 71 && $urandom_range(1) == 0) begin
        if ($urandom_range(1) == 0) begin
          int first;
          first = $urandom_range(255);
          for (int step = 0; step < 256; step++) begin
            int tag;
            tag = (first + step) % 256;
            if (reads[dir][tag].valid && reads[dir][tag].answer) begin
              logic [31:0] word;
              word = header(TXN_READ, reads[dir][tag].len_m1, tag, reads[dir][tag].requester);
              reads[dir][tag].arrival = arrival;
              place(dir, word);
              consume(dir, word);
              headers++;
              break;
            end
          end
        end else begin
          logic [31:0] word;
          word = header(TXN_COMPLETION, 0, SpareTagFirst + $urandom_range(255 - SpareTagFirst),
                        16'h5555);
          place(dir, word);
          consume(dir, word);
          headers++;
        end
        continue;
      end

      // Posted write
      begin
        logic [31:0] word;
        word = header(TXN_WRITE, $urandom_range(7), 0, $urandom_range(65535));
        place(dir, word);
        consume(dir, word);
        headers++;
      end
    end
    close_flit(dir);
  endfunction

  // Answer every read still open, so only the reads meant to time out do
  function automatic longint answer_all(input longint start);
    longint arrival;
    arrival = start;
    for (int round = 0; round < 16; round++) begin
      for (int dir = 0; dir < NumDir; dir++) begin
        open_new(dir, arrival + dir, arrival + dir + PipelineLag);
        for (int tag = 0; tag < 256 && room(dir) > 1; tag++) begin
          if (reads[1-dir][tag].valid && reads[1-dir][tag].answer) begin
            logic [31:0] word;
            word =
                header(TXN_COMPLETION, reads[1-dir][tag].len_m1, tag, reads[1-dir][tag].requester);
            place(dir, word);
            consume(dir, word);
            reads[1-dir][tag].valid = 0;
            free_tags[1-dir].push_back(tag);
          end
        end
        close_flit(dir);
      end
      arrival += 40;
    end
    return arrival;
  endfunction

  // Opening credit of every class in both directions
  function automatic void opening_credit(input longint arrival, input int posted_limit = 3000,
                                         input int limit = 3000);
    for (int dir = 0; dir < NumDir; dir++) begin
      open_new(dir, arrival + dir, arrival + dir + PipelineLag);
      for (int cls = 0; cls < 3; cls++) begin
        granted[1-dir][cls] = (dir == 1 && cls == 0) ? 16'(posted_limit) : 16'(limit);
        place(dir, credit_word(cls, granted[1-dir][cls]));
      end
      close_flit(dir);
    end
  endfunction

  // Random traffic on a 2-cycle grid per direction, so arrival times never tie across directions
  function automatic longint random_traffic(input longint start, input int count, input int period,
                                            input int density, input int violations);
    longint arrival;
    arrival = start;
    for (int index = 0; index < count; index++) begin
      for (int dir = 0; dir < NumDir; dir++) begin
        random_flit(dir, arrival + dir, density, violations, arrival + dir + PipelineLag);
      end
      arrival += 2 * ((period + $urandom_range(period)) / 2);
    end
    return arrival;
  endfunction

  // Directed flit holding the given headers
  function automatic void directed_flit(input int dir, input longint arrival,
                                        input logic [31:0] words[$], input longint release_at = -1);
    open_new(dir, arrival, (release_at < 0) ? arrival + PipelineLag : release_at);
    foreach (words[index]) begin
      place(dir, words[index]);
    end
    close_flit(dir);
  endfunction

  //------------------------------------------------------------------------------------------
  // Driver: a rebuilder that follows the framer's ready, and a framer that holds its output beat
  // until the checker takes it. A rebuilder short of hold room releases anyway, and the framer
  // then evicts its output beat.
  //------------------------------------------------------------------------------------------

  function automatic void load_flit(input int dir, input flit_s flit);
    if (flit.gap_before) begin
      frame_beat_t marker;
      marker = '0;
      marker.valid = 1'b1;
      marker.gap = 1'b1;
      marker.seq = seq_t'(flit.seq);
      marker.ts = ts_t'(cycle);
      release_beats[dir].push_back(marker);
    end
    for (int index = 0; index < 4; index++) begin
      frame_beat_t item;
      item = '0;
      item.valid = 1'b1;
      item.flit_end = (index == 3);
      item.seq = seq_t'(flit.seq);
      item.ts = ts_t'(flit.arrival);
      item.hdr_valid = flit.mask[index];
      item.hdr = flit.hdr[index];
      release_beats[dir].push_back(item);
    end
  endfunction

  // Flits that have arrived and are not yet wholly released
  function automatic int waiting_flits(input int dir);
    int waiting;
    waiting = 0;
    for (int index = next_flit[dir]; index < flits[dir].size(); index++) begin
      if (flits[dir][index].release_at <= cycle) waiting++;
    end
    return waiting + ((release_beats[dir].size() != 0) ? 1 : 0);
  endfunction

  // The mark stays at the arrival of every flit not yet wholly released, and never above now - 48
  function automatic ts_t rebuild_mark(input int dir, input longint at);
    longint value;
    value = (at >= RebuildMarkLag) ? at - RebuildMarkLag : 0;
    if (release_beats[dir].size() != 0 && !release_beats[dir][$].gap &&
        longint'(release_beats[dir][$].ts) < value) begin
      value = longint'(release_beats[dir][$].ts);
    end
    for (int index = next_flit[dir]; index < flits[dir].size(); index++) begin
      if (flits[dir][index].arrival <= at && flits[dir][index].arrival < value) begin
        value = flits[dir][index].arrival;
      end
      if (flits[dir][index].arrival > at) break;
    end
    return ts_t'(value);
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    flush = 1'b0;
    beat  = '0;
    evict = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  // Run until every flit is delivered and the tail has drained
  task automatic run_traffic(input longint tail);
    longint idle;
    idle = 0;
    while (idle < tail) begin
      @(negedge clk);
      if (next_flit[0] >= flits[0].size() && next_flit[1] >= flits[1].size() &&
          release_beats[0].size() == 0 && release_beats[1].size() == 0 &&
          pending[0].size() == 0 && pending[1].size() == 0) begin
        idle++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Choose this cycle's release and eviction, and show the framer's output
  always @(negedge clk) begin
    now <= ts_t'(cycle);
    for (int dir = 0; dir < NumDir; dir++) begin
      int waiting;
      bit forced;
      mark[dir] <= rebuild_mark(dir, cycle);
      waiting = waiting_flits(dir);
      if (waiting > max_waiting[dir]) max_waiting[dir] = waiting;
      if (release_beats[dir].size() == 0 && next_flit[dir] < flits[dir].size() &&
          flits[dir][next_flit[dir]].release_at <= cycle) begin
        load_flit(dir, flits[dir][next_flit[dir]]);
        next_flit[dir]++;
      end
      forced = waiting > hold_room;
      push_now[dir] = 0;
      if (release_beats[dir].size() != 0 && (space_left[dir] == 0 || forced) &&
          (pending[dir].size() < FramerPlaces || forced)) begin
        push_now[dir] = 1;
      end
      evict[dir] <= push_now[dir] && pending[dir].size() >= FramerPlaces;
      beat[dir] <= (pending[dir].size() != 0) ? pending[dir][0] : '0;
    end
  end

  // Move the framer: the output leaves on a take or an eviction, and the released beat enters
  always @(posedge clk) begin
    for (int dir = 0; dir < NumDir; dir++) begin
      if (pending[dir].size() != 0 && (take[dir] || evict[dir])) begin
        if (evict[dir] && !take[dir]) evicted_headers[dir]++;
        void'(pending[dir].pop_front());
      end
      if (push_now[dir]) begin
        pending[dir].push_back(release_beats[dir].pop_front());
        space_left[dir] = (beat_space > 0) ? $urandom_range(beat_space) : 0;
      end else if (space_left[dir] > 0) begin
        space_left[dir]--;
      end
      if (!rst_n || flush) begin
        pending[dir].delete();
      end
    end
  end

  // Check the handshake
  always @(posedge clk) begin
    if (rst_n) begin
      for (int dir = 0; dir < NumDir; dir++) begin
        if (take[dir]) check(beat[dir].valid, $sformatf("dir %0d take without a beat", dir));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int dir = 0; dir < NumDir; dir++) begin
        event_t item;
        item = check_event[dir];
        if (item.valid) begin
          longint latency;
          string  name;
          name = key(item.dir, item.code, item.seq);
          if ($test$plusargs("verbose")) $display("%0d: port %0d %s ts %0d count %0d", cycle, dir, name, item.ts, item.count);
          if (reported.exists(name)) reported[name] += item.count;
          else reported[name] = item.count;
          if (item.code == EV_CHECK_OVERRUN) begin
            if (overrun_events.exists(name)) overrun_events[name]++;
            else overrun_events[name] = 1;
          end
          check(item.dir == dir_t'(dir), $sformatf("event %s on port %0d", name, dir));
          latency = longint'(now) - longint'(item.ts);
          if (latency > max_latency) max_latency = latency;
        end
        shown_headers[dir] += $countones(trig_txn[dir].valid);
        stat_total[dir]["unchecked"] += stat[dir].unchecked;
        stat_total[dir]["credit"] += stat[dir].credit_overflow;
        stat_total[dir]["reuse"] += stat[dir].tag_reuse;
        stat_total[dir]["unexpected"] += stat[dir].unexpected;
        stat_total[dir]["length"] += stat[dir].length_error;
        stat_total[dir]["timeout"] += stat[dir].timeout;
        stat_total[dir]["unverifiable"] += stat[dir].unverifiable;
      end
      if (timer_event.valid) begin
        string name;
        name = key(timer_event.dir, timer_event.code, timer_event.seq);
        if ($test$plusargs("verbose")) $display("%0d: timer %s ts %0d count %0d", cycle, name, timer_event.ts, timer_event.count);
        if (reported.exists(name)) reported[name] += timer_event.count;
        else reported[name] = timer_event.count;
        if (timer_event.code == EV_UNEXPECTED_COMPLETION &&
            longint'(now) - longint'(timer_event.ts) > max_timer_latency) begin
          max_timer_latency = longint'(now) - longint'(timer_event.ts);
        end
      end
    end
  end

  //------------------------------------------------------------------------------------------
  // Checks at the end of a test
  //------------------------------------------------------------------------------------------

  function automatic int sum_reported(input int dir, input event_code_e code);
    int total;
    string prefix;
    total  = 0;
    prefix = $sformatf("%0d %s ", dir, code.name());
    foreach (reported[name]) begin
      if (name.substr(0, prefix.len() - 1) == prefix) total += reported[name];
    end
    return total;
  endfunction

  function automatic longint unverifiable_total();
    return stat_total[0]["unverifiable"] + stat_total[1]["unverifiable"];
  endfunction

  // strict: the events equal the model's. Otherwise no event the model does not expect, and
  // every missed one is counted unverifiable.
  function automatic void compare(input bit strict, input bit allow_unchecked = 0);
    int missed;
    missed = 0;
    foreach (expected[name]) begin
      int got;
      int allowed;
      got = reported.exists(name) ? reported[name] : 0;
      allowed = expected[name] + (optional.exists(name) ? optional[name] : 0);
      if (strict)
        check(got >= expected[name] && got <= allowed, $sformatf(
              "%s: %0d reported, %0d expected", name, got, expected[name]));
      else
        check(got <= allowed, $sformatf(
              "%s: %0d reported, %0d expected", name, got, expected[name]));
      if (got < expected[name]) begin
        missed += expected[name] - got;
        if ($test$plusargs("verbose")) $display("missed %0d of %s", expected[name] - got, name);
      end
    end
    foreach (reported[name]) begin
      if (!expected.exists(name) && name.substr(2, 17) != "EV_CHECK_OVERRUN") begin
        check(optional.exists(name) && reported[name] <= optional[name], $sformatf(
              "%s: %0d reported, none expected", name, reported[name]));
      end
    end
    if (strict) begin
      check(unverifiable_total() == expected_unverifiable, $sformatf(
            "%0d unverifiable checks, %0d expected", unverifiable_total(), expected_unverifiable));
    end else begin
      check(
          missed <= unverifiable_total(), $sformatf(
          "%0d expected events missing, only %0d checks unverifiable", missed, unverifiable_total()
          ));
    end

    // Statistics agree with the events, and every header was shown or counted unchecked
    for (int dir = 0; dir < NumDir; dir++) begin
      check(stat_total[dir]["credit"] == sum_reported(dir, EV_CREDIT_OVERFLOW), $sformatf(
            "dir %0d credit count", dir));
      check(stat_total[dir]["reuse"] == sum_reported(dir, EV_TAG_REUSE), $sformatf(
            "dir %0d reuse count", dir));
      check(stat_total[dir]["unexpected"] == sum_reported(dir, EV_UNEXPECTED_COMPLETION), $sformatf(
            "dir %0d unexpected count", dir));
      check(stat_total[dir]["length"] == sum_reported(dir, EV_LENGTH_ERROR), $sformatf(
            "dir %0d length count", dir));
      check(stat_total[dir]["timeout"] == sum_reported(dir, EV_COMPLETION_TIMEOUT), $sformatf(
            "dir %0d timeout count", dir));
      check(shown_headers[dir] + stat_total[dir]["unchecked"] == sent_headers[dir], $sformatf(
            "dir %0d: %0d headers shown and %0d unchecked of %0d sent",
            dir,
            shown_headers[dir],
            stat_total[dir]["unchecked"],
            sent_headers[dir]
            ));
      check(stat_total[dir]["unchecked"] == sum_reported(dir, EV_CHECK_OVERRUN), $sformatf(
            "dir %0d: %0d unchecked, overrun events count %0d",
            dir,
            stat_total[dir]["unchecked"],
            sum_reported(
                dir, EV_CHECK_OVERRUN
            )
            ));
      if (!allow_unchecked)
        check(stat_total[dir]["unchecked"] == 0, $sformatf("dir %0d headers unchecked", dir));
    end
    foreach (overrun_events[name]) begin
      check(overrun_events[name] == 1, $sformatf(
            "%s: %0d overrun events for one flit", name, overrun_events[name]));
    end
    $display(
        "[check] %0d expected events, %0d reported, %0d unverifiable (model %0d), %0d uncertain, latency max %0d cycles",
        expected.size(), reported.size(), unverifiable_total(), expected_unverifiable, uncertain,
        max_latency);
  endfunction

  // Flits that are not held report within the latency budget, less the merger's two cycles
  function automatic void check_latency();
    check(max_latency <= LatencyLimit, $sformatf(
          "an event took %0d cycles from its flit's arrival", max_latency));
  endfunction

  function automatic void require_kinds(input event_code_e codes[$]);
    foreach (codes[index]) begin
      bit seen;
      seen = 0;
      foreach (expected[name]) begin
        if (name.substr(2, 2 + codes[index].name().len() - 1) == codes[index].name()) seen = 1;
      end
      check(seen, $sformatf("the scenario never shows %s", codes[index].name()));
    end
  endfunction

  //------------------------------------------------------------------------------------------
  // Scenarios
  //------------------------------------------------------------------------------------------

  // One violation of each kind among legal traffic, sparse enough that nothing is unverifiable
  task automatic test_directed();
    logic [31:0] words[$];
    longint t;
    opening_credit(100, 20);
    t = 200;
    directed_flit(0, t,
                  '{
                      header(TXN_READ, 3, 1, 16'h1234),
                      header(TXN_READ, 0, 2, 16'h0042),
                      header(TXN_READ, 1, 5, 16'h0777),
                      header(TXN_WRITE, 2, 0, 0)
                  });
    directed_flit(0, t + 40, '{header(TXN_READ, 7, 9, 16'h0abc)});
    directed_flit(1, t + 301, '{header(TXN_COMPLETION, 3, 1, 16'h1234)});
    directed_flit(1, t + 341, '{header(TXN_COMPLETION, 2, 2, 16'h0042)});
    directed_flit(1, t + 381, '{header(TXN_COMPLETION, 0, 7, 16'h0001)});
    directed_flit(0, t + 420, '{header(TXN_READ, 1, 5, 16'h0777)});
    directed_flit(1, t + 461, '{header(TXN_COMPLETION, 1, 5, 16'h8777)});
    directed_flit(1, t + 501, '{credit_word(0, 16'd44)});
    words = {};
    // The eighth write reaches the limit exactly and passes, the ninth overflows it
    for (int index = 0; index < 9; index++) words.push_back(header(TXN_WRITE, 3, 0, 0));
    directed_flit(0, t + 560, words);
    directed_flit(1, t + 601, '{credit_word(0, 16'd3000)});
    directed_flit(0, t + 660, '{header(TXN_WRITE, 3, 0, 0)});
    run_model();
    require_kinds('{EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR,
                  EV_COMPLETION_TIMEOUT});
    run_traffic(6 * CplTick);
    compare(1);
    check_latency();
  endtask

  task automatic test_legal();
    longint t;
    opening_credit(100);
    t = random_traffic(200, 400, 24, 12, 0);
    t = answer_all(t + 200);
    run_model();
    run_traffic(6 * CplTick);
    check(expected.size() == 0, "legal traffic expects no violation");
    compare(1);
    check_latency();
  endtask

  task automatic test_random();
    longint t;
    opening_credit(100, 300, 300);
    t = random_traffic(200, 600, 20, 14, 1);
    t = answer_all(t + 200);
    run_model();
    require_kinds('{EV_CREDIT_OVERFLOW, EV_TAG_REUSE, EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR,
                  EV_COMPLETION_TIMEOUT});
    beat_space = 2;
    run_traffic(6 * CplTick);
    compare(0);
    check_latency();
  endtask

  // Densest headers at full rate in both directions: bursts of one-dword reads, their
  // one-dword completions, and one-dword posted writes, one flit per 9 cycles; then a held run
  // released at one beat per cycle
  task automatic test_dense();
    longint t;
    int tag[NumDir];
    for (int dir = 0; dir < NumDir; dir++) begin
      open_new(dir, 100 + dir, 100 + dir + PipelineLag);
      for (int cls = 0; cls < 3; cls++) place(dir, credit_word(cls, 16'd20000));
      close_flit(dir);
      tag[dir] = 0;
    end
    t = 300;
    for (int phase = 0; phase < 3; phase++) begin
      for (int index = 0; index < 4; index++) begin
        for (int dir = 0; dir < NumDir; dir++) begin
          open_new(dir, t + dir, t + dir + PipelineLag);
          while (room(
              dir
          ) > 0 && tag[dir] < 236 * (phase + 1)) begin
            place(dir, header(TXN_READ, 0, tag[dir] % 256, 16'h0100 + dir));
            tag[dir]++;
          end
          close_flit(dir);
        end
        t += 9;
      end
      t += 200;
      for (int index = 0; index < 9; index++) begin
        for (int dir = 0; dir < NumDir; dir++) begin
          open_new(dir, t + dir, t + dir + PipelineLag);
          for (int answer = 0; answer < 29 && 29 * index + answer < 236; answer++) begin
            place(dir, header(
                  TXN_COMPLETION, 0, (236 * phase + 29 * index + answer) % 256, 16'h0101 - dir));
          end
          close_flit(dir);
        end
        t += 9;
      end
      t += 200;
    end
    for (int index = 0; index < 40; index++) begin
      for (int dir = 0; dir < NumDir; dir++) begin
        open_new(dir, t + dir, t + dir + PipelineLag + ((dir == 0 && index < 20) ? 400 : 0));
        for (int write = 0; write < 29; write++) place(dir, header(TXN_WRITE, 0, 0, 0));
        close_flit(dir);
      end
      t += 9;
    end
    run_model();
    check(expected.size() == 0, "dense traffic expects no violation");
    run_traffic(6 * CplTick);
    compare(0);
    check(reported.size() == 0, "dense traffic reported a violation");

    // The checker may hold flits back in the hold memory, but never near its 40 slots
    $display("[dense] at most %0d and %0d flits waited for release", max_waiting[0],
             max_waiting[1]);
    check(max_waiting[0] <= 24 && max_waiting[1] <= 24, "the checker held back too many flits");
  endtask

  // Direction 0 holds a run while direction 1 answers its reads. Its held write overdraws the
  // credit in force when it arrived although a later update would cover it, and a held read
  // reuses the tag of the read before it. Then both directions hold runs that answer each
  // other's reads.
  task automatic test_hold();
    logic [31:0] words[$];
    longint t;
    opening_credit(100, 5);
    t = 300;
    directed_flit(1, t + 1, '{credit_word(0, 16'd10)});

    // Class-3 updates fill the first 46 dwords, so the checks below sit in the last beat and
    // are decided as soon as the flit's arrival time is known. The first write reaches the
    // limit exactly and passes, the second overflows it.
    words = {};
    for (int index = 0; index < 46; index++) words.push_back(credit_word(3, 16'd0));
    words.push_back(header(TXN_WRITE, 8, 0, 0));
    words.push_back(header(TXN_WRITE, 0, 0, 0));
    directed_flit(0, t + 100, words, t + 700);
    words = {};
    for (int index = 0; index < 46; index++) words.push_back(credit_word(3, 16'd0));
    words.push_back(header(TXN_READ, 2, 17, 16'h0303));
    words.push_back(header(TXN_READ, 4, 18, 16'h0404));
    words.push_back(header(TXN_READ, 4, 18, 16'h0404));
    directed_flit(0, t + 110, words, t + 700);
    directed_flit(1, t + 301, '{header(TXN_COMPLETION, 2, 17, 16'h0303)});
    directed_flit(1, t + 321, '{header(TXN_COMPLETION, 4, 18, 16'h0404), credit_word(0, 16'd3000)});
    t = 1000;
    directed_flit(0, t, '{header(TXN_READ, 0, 30, 16'h0030)}, t + 600);
    directed_flit(1, t + 51, '{header(TXN_READ, 0, 31, 16'h0031)}, t + 500);
    directed_flit(0, t + 100, '{header(TXN_COMPLETION, 0, 31, 16'h0031)}, t + 600);
    directed_flit(1, t + 151, '{header(TXN_COMPLETION, 0, 30, 16'h0030)}, t + 500);
    run_model();
    require_kinds('{EV_CREDIT_OVERFLOW, EV_TAG_REUSE});
    run_traffic(6 * CplTick);
    compare(1);
  endtask

  // After a gap in direction 0, completions of reads that direction 1 made before it are
  // unverifiable, direction 0's own credit is a lower bound, and direction 1's credit waits for
  // direction 0's next update of each class
  task automatic test_gap();
    longint t;
    opening_credit(100);
    t = 300;
    directed_flit(1, t + 1,
                  '{header(TXN_READ, 0, 40, 16'h0040), header(TXN_READ, 0, 41, 16'h0041)});
    directed_flit(0, t + 200, '{header(TXN_WRITE, 0, 0, 0)});
    flits[0][$].gap_before = 1;
    directed_flit(
        0, t + 240,
        '{header(TXN_COMPLETION, 0, 40, 16'h0040), header(TXN_COMPLETION, 0, 41, 16'h0041)});
    directed_flit(1, t + 281, '{header(TXN_WRITE, 0, 0, 0), header(TXN_WRITE, 0, 0, 0)});
    directed_flit(0, t + 320, '{credit_word(0, 16'd3000)});
    directed_flit(1, t + 361, '{header(TXN_WRITE, 0, 0, 0)});
    directed_flit(0, t + 400, '{header(TXN_WRITE, 0, 0, 0)});
    run_model();

    // Unverifiable checks: the credit of the write behind the gap marker, the credit and the
    // read of each completion, the credit of direction 1's two writes before the update and of
    // direction 0's last write. The model knows no gap, so the figure is set here.
    expected_unverifiable = 8;
    expected.delete();
    run_traffic(6 * CplTick);
    compare(1);
  endtask

  // The rebuilder ignores the pause, as when it runs out of hold slots
  task automatic test_overrun();
    longint t;
    opening_credit(100);
    t = 300;
    for (int index = 0; index < 24; index++) begin
      for (int dir = 0; dir < NumDir; dir++) begin
        open_new(dir, t + dir, 600);
        while (room(dir) > 0) place(dir, header(TXN_WRITE, 0, 0, 0));
        close_flit(dir);
      end
      t += 10;
    end
    hold_room = 2;
    run_model();
    run_traffic(2 * CplTick);
    compare(0, 1);
    check(stat_total[0]["unchecked"] > 0, "no header was left unchecked");
  endtask

  // Reset and flush under traffic, then checks work again
  task automatic test_reset();
    longint t;
    opening_credit(100);
    t = random_traffic(200, 80, 20, 14, 1);
    fork
      run_traffic(10);
      begin
        repeat (700) @(posedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
    join_any
    disable fork;
    for (int dir = 0; dir < NumDir; dir++) begin
      flits[dir].delete();
      next_flit[dir]  = 0;
      release_beats[dir].delete();
      pending[dir].delete();
    end
    @(negedge clk);
    beat = '0;
    txns.delete();
    expected.delete();
    optional.delete();
    uncertain = 0;
    reported.delete();
    overrun_events.delete();
    expected_unverifiable = 0;
    foreach (stat_total[dir, name]) stat_total[dir][name] = 0;
    foreach (shown_headers[dir]) begin
      shown_headers[dir] = 0;
      sent_headers[dir]  = 0;
    end
    init_generator();
    $display("[reset] reset under traffic done at cycle %0d", cycle);

    // Traffic right after the reset, starting in its first cycle
    t = cycle + 2 - PipelineLag;
    opening_credit(t);
    flits[0][0].release_at = cycle - 1;
    t = t + 100;
    directed_flit(0, t, '{header(TXN_READ, 3, 1, 16'h1234)});
    directed_flit(1, t + 301, '{header(TXN_COMPLETION, 2, 1, 16'h1234)});
    directed_flit(1, t + 341, '{header(TXN_COMPLETION, 0, 3, 16'h0001)});
    run_model();
    run_traffic(6 * CplTick);
    compare(1);
  endtask

  // A reuse whose direction lags: the completion of the older read arrives after the reuse but
  // reaches the checker first. The reuse must still be reported.
  task automatic test_race();
    longint t;
    opening_credit(100);
    t = 300;
    directed_flit(0, t, '{header(TXN_READ, 1, 7, 16'h0707)});
    directed_flit(0, t + 200, '{header(TXN_READ, 1, 7, 16'h0707)}, t + 400);
    directed_flit(1, t + 211, '{header(TXN_COMPLETION, 1, 7, 16'h0707)});
    directed_flit(0, t + 600, '{header(TXN_WRITE, 0, 0, 0)});
    directed_flit(1, t + 611, '{header(TXN_WRITE, 0, 0, 0)});
    run_model();
    require_kinds('{EV_TAG_REUSE});
    run_traffic(6 * CplTick);
    compare(1);
  endtask

  // A read of direction 0 is held while its completion, one dword short, reaches the checker
  // first. The pair is decided when the read is taken, so the length error and its count come
  // from the late path.
  task automatic test_late_length();
    longint t;
    opening_credit(100);
    t = 300;
    for (int index = 0; index < 3; index++) begin
      directed_flit(0, t + 10 * index, '{header(TXN_READ, 3, 20 + index, 16'h0202)}, t + 400 + 10 * index);
      directed_flit(1, t + 10 * index + 5, '{header(TXN_COMPLETION, 2, 20 + index, 16'h0202)});
    end
    directed_flit(0, t + 600, '{header(TXN_WRITE, 0, 0, 0)});
    directed_flit(1, t + 611, '{header(TXN_WRITE, 0, 0, 0)});
    run_model();
    require_kinds('{EV_LENGTH_ERROR});
    run_traffic(6 * CplTick);
    compare(1);
  endtask

  // Direction 1 holds its credit updates while direction 0 keeps writing. The first write
  // beyond the opening limit waits for an update that arrived before it. When the hold drains,
  // the newest updates are more than 2^15 credits past that write's count, which must not turn
  // it into an overflow.
  task automatic test_wrap();
    longint t;
    longint hold_end;
    int consumed_total;
    opening_credit(100, 100);
    t = 300;
    hold_end = 300 + 600 * 10 + 200;
    directed_flit(1, t, '{credit_word(0, 16'd200)}, hold_end);
    consumed_total = 0;
    t = 310;
    for (int index = 0; index < 600; index++) begin
      if (index % 40 == 0) begin
        directed_flit(1, t - 5, '{credit_word(0, 16'(consumed_total + 4000))}, hold_end);
      end
      open_new(0, t, t + PipelineLag);
      while (room(0) > 0) begin
        place(0, header(TXN_WRITE, 63, 0, 0));
        consumed_total += 65;
      end
      close_flit(0);
      t += 10;
    end
    run_model();
    check(expected.size() == 0, "the wrap case expects no violation");
    check(consumed_total > 33000, "the writes never passed 2^15 credits");
    run_traffic(6 * CplTick);
    compare(0);
    check(sum_reported(0, EV_CREDIT_OVERFLOW) == 0, "a credit overflow was reported");
  endtask

  // One-dword reads in direction 0 with their one-dword completions in direction 1 need more
  // than the table's four accesses a cycle. With rate set the run lasts long enough to fill the
  // hold memory, and the overruns must be counted and reported exactly. Without it the mix stays
  // just under both rates and nothing is left unchecked.
  task automatic test_table(input bit over);
    longint t;
    int reads_per_flit;
    int next_read;
    int next_answer;
    opening_credit(100, 30000, 30000);
    reads_per_flit = over ? 29 : 16;
    next_read = 0;
    next_answer = 0;
    t = 300;
    for (int index = 0; index < (over ? 120 : 80); index++) begin
      open_new(0, t, t + PipelineLag);
      for (int read = 0; read < reads_per_flit && next_read - next_answer < 200; read++) begin
        place(0, header(TXN_READ, 0, next_read % 256, 16'h0100));
        next_read++;
      end
      if (!over) begin
        for (int write = 0; write < 13; write++) place(0, header(TXN_WRITE, 0, 0, 0));
      end
      close_flit(0);
      open_new(1, t + 1, t + 1 + PipelineLag);
      for (int answer = 0; answer < reads_per_flit && next_answer < next_read - 2 * reads_per_flit;
           answer++) begin
        place(1, header(TXN_COMPLETION, 0, next_answer % 256, 16'h0100));
        next_answer++;
      end
      if (!over) begin
        for (int write = 0; write < 13; write++) place(1, header(TXN_WRITE, 0, 0, 0));
      end
      close_flit(1);
      t += 10;
    end
    while (next_answer < next_read) begin
      open_new(1, t + 1, t + 1 + PipelineLag);
      for (int answer = 0; answer < 29 && next_answer < next_read; answer++) begin
        place(1, header(TXN_COMPLETION, 0, next_answer % 256, 16'h0100));
        next_answer++;
      end
      close_flit(1);
      t += 10;
    end
    if (over) hold_room = 8;
    run_model();
    run_traffic(6 * CplTick);
    compare(0, over);
    $display("[table] %0d and %0d headers unchecked, %0d and %0d flits waited at most",
             stat_total[0]["unchecked"], stat_total[1]["unchecked"], max_waiting[0],
             max_waiting[1]);
    if (over) check(stat_total[0]["unchecked"] + stat_total[1]["unchecked"] > 0,
                    "the table rate was never exceeded");
  endtask

  // One-dword writes at full rate in direction 0 while direction 1 grants credit in nearly every
  // flit: every header is checked and nothing overflows
  task automatic test_credit_stream();
    longint t;
    int consumed_total;
    opening_credit(100, 3000);
    consumed_total = 0;
    t = 300;
    for (int index = 0; index < 300; index++) begin
      open_new(0, t, t + PipelineLag);
      for (int write = 0; write < 29; write++) begin
        place(0, header(TXN_WRITE, 0, 0, 0));
        consumed_total += 2;
      end
      close_flit(0);
      if (index % 4 != 3) begin
        directed_flit(1, t + 1, '{credit_word(0, 16'(consumed_total + 3000)),
                                  header(TXN_WRITE, 0, 0, 0)});
      end
      t += 9;
    end
    run_model();
    check(expected.size() == 0, "the credit stream expects no violation");
    run_traffic(4 * CplTick);
    compare(1);
  endtask

  // Twenty completions of one flit that no read asked for: the watch records take two, the early
  // queue sixteen, and the sweep decides the last two once the read direction's coarse time has
  // passed them
  task automatic test_sweep();
    longint t;
    logic [31:0] words[$];
    opening_credit(100);
    t = 300;
    for (int answer = 0; answer < 20; answer++) begin
      words.push_back(header(TXN_COMPLETION, 0, 201 + answer, 16'h0001 + answer));
    end
    directed_flit(1, t + 1, words);
    for (int index = 0; index < 40; index++) begin
      directed_flit(0, t + 100 + 100 * index, '{header(TXN_WRITE, 0, 0, 0)});
    end
    run_model();
    require_kinds('{EV_UNEXPECTED_COMPLETION});
    run_traffic(6 * CplTick);
    compare(1);
  endtask

  // Fifteen completions in three flits that no read asked for, more than the watch records hold:
  // the early queue reports every one as soon as the watermark has passed it
  task automatic test_early_burst();
    longint t;
    opening_credit(100);
    t = 300;
    for (int index = 0; index < 3; index++) begin
      logic [31:0] words[$];
      for (int answer = 0; answer < 5; answer++) begin
        words.push_back(header(TXN_COMPLETION, 0, 100 + 5 * index + answer, 16'h0001));
      end
      directed_flit(1, t + 10 * index + 1, words);
    end
    for (int index = 0; index < 40; index++) begin
      directed_flit(0, t + 10 * index, '{header(TXN_WRITE, 0, 0, 0)});
    end
    run_model();
    require_kinds('{EV_UNEXPECTED_COMPLETION});
    run_traffic(6 * CplTick);
    compare(1);
    $display("[early_burst] unexpected completions reported at most %0d cycles after arrival",
             max_timer_latency);
    check(max_timer_latency <= LatencyLimit, $sformatf(
          "an unexpected completion took %0d cycles from its arrival", max_timer_latency));
  endtask

  // A read that times out while its table is in doubt after a gap of the other direction is
  // counted unverifiable, and so is its credit check, because the gap made direction 1's limits
  // unknown
  task automatic test_doubt();
    longint t;
    opening_credit(100);
    t = 300;
    directed_flit(1, t + 1, '{});
    flits[1][$].gap_before = 1;
    directed_flit(0, t + 100, '{header(TXN_READ, 0, 77, 16'h0077)});
    run_model();
    require_kinds('{EV_COMPLETION_TIMEOUT});
    expected.delete();
    expected_unverifiable = 2;
    run_traffic(6 * CplTick);
    compare(1);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    txn_order = 0;
    max_latency = 0;
    max_timer_latency = 0;
    hold_room = 30;
    beat_space = 0;
    expected_unverifiable = 0;
    uncertain = 0;
    cfg = '{
        nak_timeout: 24'h004000,
        cpl_tick: 24'(CplTick),
        credit_en: 1'b1,
        tag_en: 1'b1,
        seq_en: 1'b1
    };
    for (int dir = 0; dir < NumDir; dir++) begin
      next_flit[dir] = 0;
      space_left[dir] = 0;
      evicted_headers[dir] = 0;
      max_waiting[dir] = 0;
      sent_headers[dir] = 0;
      shown_headers[dir] = 0;
      foreach (stat_total[dir][name]) stat_total[dir][name] = 0;
    end
    init_generator();
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    $display("[proto_check] test %s started", test_name);
    reset_dut();
    case (test_name)
      "directed": test_directed();
      "legal": test_legal();
      "random": test_random();
      "dense": test_dense();
      "hold": test_hold();
      "gap": test_gap();
      "overrun": test_overrun();
      "reset": test_reset();
      "race": test_race();
      "wrap": test_wrap();
      "table_rate": test_table(1);
      "table_mix": test_table(0);
      "credit_stream": test_credit_stream();
      "sweep": test_sweep();
      "early_burst": test_early_burst();
      "doubt": test_doubt();
      "late_length": test_late_length();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("[proto_check] %0d checks, %0d failed, cycle %0d", checks, errors, cycle);
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #4_000_000;
    $fatal(1, "watchdog: no end after 2,000,000 cycles");
  end

endmodule
