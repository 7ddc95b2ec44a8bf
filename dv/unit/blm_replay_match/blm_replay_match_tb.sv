// Replay matcher unit test

module blm_replay_match_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;

  localparam int unsigned IndexW = $clog2(ReplayEntries);
  localparam int unsigned HalfSpace = SeqSpace / 2;
  localparam int unsigned TimerW = 24;
  localparam int unsigned VerdictLag = 6;
  localparam int unsigned OutageFlits = 256;
  localparam int unsigned TxWindow = 200;
  localparam int unsigned RunLimit = SeqSpace / 4;
  localparam int unsigned PlaceMissed = SeqSpace / 4;

  // Stimulus state, one set per direction
  typedef struct {
    int unsigned tx_next;
    int unsigned rx_ack;
    bit          sent_any;
    signature_t  sent_sig[SeqSpace];
    int unsigned plan[$];
    bit          last_payload;
    int unsigned last_seq;
    signature_t  last_sig;
    bit          known;
    bit          lost;
    bit          seen_since_loss;
    bit          silent;
    int unsigned highest;
    int unsigned bad_count;
    int unsigned bad_run;
  } link_dir_t;

  // Reference state of one matcher
  typedef struct {
    bit          valid[ReplayEntries];
    int unsigned upper[ReplayEntries];
    signature_t  signature[ReplayEntries];
    bit          sel_pending;
    int unsigned sel_seq;
    ts_t         sel_ts;
    bit          sel_running;
    longint      sel_present;
    bit          gb_open;
    int unsigned gb_start;
    ts_t         gb_start_ts;
    int unsigned gb_latest;
    bit          gb_answered;
    bit          gb_train;
    bit          gb_seen;
    int unsigned gb_end;
    bit          gb_end_known;
    bit          gb_acked;
    bit          gb_running;
    longint      gb_present;
    bit          gb_held;
    bit          group_open;
    int unsigned group_first;
    int unsigned group_last;
    ts_t         group_ts;
    int unsigned unseen_flits;
    bit          unseen_carry;
    bit          known;
    int unsigned last_new;
    bit          last_new_valid;
    int unsigned last_payload;
    bit          last_payload_valid;
    bit          stale_valid[ReplayEntries];
    int unsigned stale_upper[ReplayEntries];
  } model_t;

  // A flit on its way from beat 0 to its verdict
  typedef struct {
    longint      start;
    track_flit_t flit;
    ack_t        ack;
    bit          known_at[NumDir];
  } flight_t;

  // A flit that a directed test asks for
  typedef struct {
    dir_t         dir;
    link_hdr_t    hdr;
    flit_status_e status;
  } script_t;

  typedef struct {
    flit_rec_t   rec;
    replay_t     replay;
    event_t      flit_event;
    event_t      timer_event;
    match_stat_t stat;
  } expect_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     flush = 1'b0;
  cfg_check_t               cfg_check;
  ts_t                      now;
  ts_t                      now_before;
  beat_t                    crc_down_beat;
  track_flit_t              track_flit;
  ack_t                     track_ack;
  logic        [NumDir-1:0] track_match_known;
  replay_t     [NumDir-1:0] match_host_replay;
  flit_rec_t   [NumDir-1:0] match_rec;
  match_stat_t [NumDir-1:0] match_regs_stat;
  event_t      [NumDir-1:0] match_event;
  event_t      [NumDir-1:0] match_timer_event;

  link_dir_t                link               [NumDir];
  model_t                   model              [NumDir];
  expect_t                  expected           [NumDir];
  flight_t                  flights            [     $];
  script_t                  script             [     $];
  link_hdr_t                beat_hdr;
  beat_data_t               beat_data;
  dir_t                     beat_dir;
  int unsigned              beat_index;
  bit                       beat_busy;
  longint                   cycle;
  longint                   engine_free;
  int unsigned              errors;
  int unsigned              checks;
  int unsigned              cycles_total;
  int unsigned              bad_percent        [NumDir];
  int unsigned              nak_percent;
  bit                       force_nak          [NumDir];
  int unsigned              ack_percent;
  int unsigned              unanswered_percent;
  bit                       ack_before;
  bit                       keep_link;
  int unsigned              train_percent;
  int unsigned              copy_percent;
  nak_kind_e                force_kind;
  int unsigned              same_dir_percent;
  string                    test_name;
  int unsigned              count_class        [NumDir] [8];
  int unsigned              count_replay       [NumDir] [4];
  int unsigned              count_timer        [NumDir];
  int unsigned              count_unseen       [NumDir];
  int unsigned              count_outage       [NumDir];
  int unsigned              count_corner       [     7];
  int unsigned              count_runs         [NumDir];
  int unsigned              count_stale        [NumDir];
  longint                   last_payload_cycle [NumDir];
  int unsigned              last_payload_index [NumDir];
  int unsigned              count_mismatch     [NumDir];
  int unsigned              count_unsent       [NumDir];

  always #1 clk = ~clk;

  // Timestamp as a flop, equal to the cycle count between the edges
  always @(posedge clk) now <= ts_t'(cycle + 1);
  always @(posedge clk) now_before <= now;

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dut
    blm_replay_match #(
        .Dir(dir_t'(dir))
    ) u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .flush            (flush),
        .cfg_check        (cfg_check),
        .now              (now),
        .now_before       (now_before),
        .crc_down_beat    (crc_down_beat),
        .track_flit       (track_flit),
        .track_ack        (track_ack),
        .track_match_known(track_match_known[dir]),
        .match_host_replay(match_host_replay[dir]),
        .match_rec        (match_rec[dir]),
        .match_regs_stat  (match_regs_stat[dir]),
        .match_event      (match_event[dir]),
        .match_timer_event(match_timer_event[dir])
    );
  end

  // Sequence arithmetic
  function automatic int unsigned wrap(input longint value);
    return int'(((value % SeqSpace) + SeqSpace) % SeqSpace);
  endfunction

  function automatic int unsigned distance(input int unsigned a, input int unsigned b);
    return (a + SeqSpace - b) % SeqSpace;
  endfunction

  function automatic bit not_behind(input int unsigned a, input int unsigned b);
    return distance(a, b) < HalfSpace;
  endfunction

  function automatic bit ahead(input int unsigned a, input int unsigned b);
    return distance(a, b) != 0 && distance(a, b) < HalfSpace;
  endfunction

  // Clear the stimulus and the reference
  function automatic void clear_link();
    for (int dir = 0; dir < NumDir; dir++) begin
      link[dir].plan.delete();
      link[dir].tx_next = $urandom_range(SeqSpace - 1);
      link[dir].rx_ack = wrap(link[dir].tx_next - 1);
      link[dir].sent_any = 0;
      link[dir].last_payload = 0;
      link[dir].known = 0;
      link[dir].lost = 0;
      link[dir].seen_since_loss = 0;
      link[dir].silent = 0;
      link[dir].highest = 0;
      link[dir].bad_count = 0;
      link[dir].bad_run = 0;
    end
  endfunction

  // Forget what the tracker knew while the link partners carry on
  function automatic void forget_link();
    for (int dir = 0; dir < NumDir; dir++) begin
      link[dir].known = 0;
      link[dir].lost = 0;
      link[dir].seen_since_loss = 0;
      link[dir].silent = 0;
      link[dir].highest = 0;
      link[dir].bad_count = 0;
      link[dir].bad_run = 0;
    end
  endfunction

  function automatic void clear_model();
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int entry = 0; entry < ReplayEntries; entry++) begin
        model[dir].valid[entry] = 0;
        model[dir].stale_valid[entry] = 0;
      end
      model[dir].sel_pending = 0;
      model[dir].sel_running = 0;
      model[dir].gb_open = 0;
      model[dir].gb_answered = 0;
      model[dir].gb_train = 0;
      model[dir].gb_seen = 0;
      model[dir].gb_end = 0;
      model[dir].gb_end_known = 0;
      model[dir].gb_acked = 0;
      model[dir].gb_running = 0;
      model[dir].gb_held = 0;
      model[dir].group_open = 0;
      model[dir].unseen_flits = 0;
      model[dir].unseen_carry = 0;
      model[dir].known = 0;
      model[dir].last_new = 0;
      model[dir].last_new_valid = 0;
      model[dir].last_payload = 0;
      model[dir].last_payload_valid = 0;
      expected[dir] = '{default: '0};
    end
  endfunction

  // Classify a verdict as the tracker does
  function automatic void track(input dir_t dir, input link_hdr_t hdr, input flit_status_e status,
                                output seq_class_e seq_class, output bit seed, output bit unsent);
    int unsigned seq;
    seq = hdr.seq[SeqW-1:0];
    seed = 0;
    unsent = 0;
    if (!is_good(status)) begin
      seq_class = SEQ_BAD;
      if (link[dir].bad_count < SeqSpace - 1) link[dir].bad_count++;
      link[dir].bad_run++;
      if (link[dir].known && link[dir].bad_run > RunLimit) begin
        link[dir].known = 0;
        link[dir].lost = 1;
        link[dir].seen_since_loss = 0;
      end
      return;
    end
    link[dir].bad_run = 0;
    if (link[dir].lost) link[dir].seen_since_loss = 1;
    if (hdr.ftype > FTYPE_PAYLOAD || hdr.nak == NAK_RSVD) begin
      seq_class = SEQ_RSVD;
    end else if (hdr.ftype == FTYPE_IDLE) begin
      seq_class = SEQ_IDLE;
    end else if (link[dir].lost) begin
      seq_class = hdr.replay ? SEQ_REPEAT : SEQ_NEW;
    end else if (!link[dir].known) begin
      seq_class = hdr.replay ? SEQ_REPEAT : SEQ_NEW;
      seed = !hdr.replay;
      if (seed) begin
        link[dir].known = 1;
        link[dir].highest = seq;
        link[dir].bad_count = 0;
      end
    end else if (ahead(seq, link[dir].highest)) begin
      seq_class = SEQ_NEW;
      unsent = distance(seq, link[dir].highest) > link[dir].bad_count;
      if (hdr.replay && link[dir].bad_count > distance(seq, link[dir].highest)) begin
        link[dir].bad_count -= distance(seq, link[dir].highest);
      end else begin
        link[dir].bad_count = 0;
      end
      link[dir].highest = seq;
    end else begin
      seq_class = SEQ_REPEAT;
    end
  endfunction

  // Place a lost direction from the far end's acknowledgement, after its first good flit
  function automatic void place(input dir_t dir, input int unsigned ack);
    if (link[dir].lost && link[dir].seen_since_loss) begin
      link[dir].lost = 0;
      link[dir].known = 1;
      link[dir].highest = ack;
      link[dir].bad_count = PlaceMissed;
    end
  endfunction

  // Classify a flit at its beat 0 and build its verdict
  function automatic flight_t finish_flit(input dir_t dir, input link_hdr_t hdr,
                                          input flit_status_e status, input signature_t signature,
                                          input longint start);
    flight_t flight;
    seq_class_e seq_class;
    bit seed;
    bit unsent;
    dir_t other;
    other = ~dir;
    for (int d = 0; d < NumDir; d++) flight.known_at[d] = link[d].known;
    track(dir, hdr, status, seq_class, seed, unsent);
    if (seq_class inside {SEQ_NEW, SEQ_REPEAT, SEQ_IDLE}) place(other, hdr.ack[SeqW-1:0]);
    flight.start = start;
    flight.flit = '{
        valid: 1'b1,
        dir: dir,
        seq_class: seq_class,
        seed: seed,
        unsent: unsent,
        status: status,
        signature: signature,
        hdr: hdr,
        ts: ts_t'(start - 5 - $urandom_range(10))
    };
    flight.ack = '0;
    if (seq_class inside {SEQ_NEW, SEQ_REPEAT, SEQ_IDLE}) begin
      flight.ack = '{
          valid: 1'b1,
          dir: other,
          ack: hdr.ack[SeqW-1:0],
          nak: nak_kind_e'(hdr.nak),
          ts: flight.flit.ts
      };
    end
    return flight;
  endfunction

  // Build a flit that a directed test asked for
  function automatic flight_t make_script(input longint start);
    script_t item;
    signature_t signature;
    item = script.pop_front();
    signature = $urandom;
    if (item.hdr.ftype == FTYPE_PAYLOAD) begin
      if (item.hdr.replay) begin
        signature = link[item.dir].sent_sig[item.hdr.seq[SeqW-1:0]];
      end else begin
        link[item.dir].sent_sig[item.hdr.seq[SeqW-1:0]] = signature;
      end
    end
    return finish_flit(item.dir, item.hdr, item.status, signature, start);
  endfunction

  // Pick the next flit of a direction
  function automatic flight_t make_flit(input dir_t dir, input longint start);
    link_hdr_t hdr;
    flit_status_e status;
    signature_t signature;
    dir_t other;
    int unsigned roll;
    int unsigned unacked;
    other = ~dir;
    hdr = '0;
    hdr.ftype = FTYPE_PAYLOAD;
    hdr.start = 6'($urandom_range(63));
    signature = $urandom;
    roll = $urandom_range(99);
    unacked = distance(link[dir].tx_next, wrap(link[dir].rx_ack + 1));

    if (roll < 5) begin
      hdr.ftype = FTYPE_IDLE;
      hdr.seq   = 10'($urandom);
    end else if (roll < 6 && $urandom_range(3) == 0) begin
      hdr.ftype = 3'($urandom_range(7, 2));
    end else if (link[dir].plan.size() != 0 && $urandom_range(99) < 75) begin
      hdr.seq = 10'(link[dir].plan.pop_front());
      hdr.replay = 1'b1;
      signature = link[dir].sent_sig[hdr.seq[SeqW-1:0]] ^
          (($urandom_range(99) < 3) ? 32'h1 : 32'h0);
    end else if (link[dir].sent_any && unacked != 0 && $urandom_range(99) < train_percent) begin
      // Timeout train from the oldest unacknowledged flit
      for (int unsigned step = 1; step < unacked && step < 8; step++) begin
        link[dir].plan.push_back(wrap(link[dir].rx_ack + 1 + step));
      end
      hdr.seq = 10'(wrap(link[dir].rx_ack + 1));
      hdr.replay = 1'b1;
      signature = link[dir].sent_sig[hdr.seq[SeqW-1:0]];
    end else if (link[dir].sent_any && $urandom_range(99) < 2) begin
      hdr.seq = 10'(wrap(link[dir].tx_next + $urandom_range(3)));
      hdr.replay = 1'b1;
    end else if (link[dir].last_payload && $urandom_range(99) < copy_percent) begin
      // Second copy of the flit just sent
      hdr.seq = 10'(link[dir].last_seq);
      hdr.replay = 1'b1;
      signature = link[dir].last_sig;
    end else if (unacked < TxWindow) begin
      hdr.seq = 10'(link[dir].tx_next);
      link[dir].sent_sig[link[dir].tx_next] = signature;
      link[dir].tx_next = wrap(link[dir].tx_next + 1);
      link[dir].sent_any = 1;
    end else begin
      hdr.ftype = FTYPE_IDLE;
    end
    link[dir].last_payload = hdr.ftype == FTYPE_PAYLOAD;
    link[dir].last_seq = hdr.seq[SeqW-1:0];
    link[dir].last_sig = signature;

    // Acknowledge and NAK the other direction's flits
    unacked = distance(link[other].tx_next, wrap(link[other].rx_ack + 1));
    if (unacked != 0 && $urandom_range(99) < ack_percent) begin
      link[other].rx_ack =
          wrap(link[other].rx_ack + 1 + $urandom_range(unacked - 1 < 3 ? unacked - 1 : 3));
      unacked = distance(link[other].tx_next, wrap(link[other].rx_ack + 1));
    end
    hdr.ack = 10'(link[other].rx_ack);
    if (unacked != 0 && (force_nak[dir] || $urandom_range(99) < nak_percent)) begin
      if (force_nak[dir] ? force_kind == NAK_SELECTIVE : $urandom_range(1) == 0) begin
        hdr.nak = NAK_SELECTIVE;
        link[other].plan.push_back(wrap(link[other].rx_ack + 1));
      end else begin
        hdr.nak = NAK_GOBACK;
        for (int unsigned step = 0; step < unacked && step < 40; step++) begin
          link[other].plan.push_back(wrap(link[other].rx_ack + 1 + step));
        end
      end
      // Some NAKs are never answered
      if (force_nak[dir] || $urandom_range(99) < unanswered_percent) link[other].plan.delete();
    end
    if ($urandom_range(999) == 0) hdr.nak = NAK_RSVD;

    // Corrupt some flits at the tap
    status = ($urandom_range(99) < 70) ? FLIT_CLEAN : FLIT_CORRECTED;
    if ($urandom_range(99) < bad_percent[dir]) begin
      status = flit_status_e'($urandom_range(4, 2));
    end
    if (force_nak[dir] && hdr.nak != NAK_NONE && hdr.ftype == FTYPE_PAYLOAD) begin
      status = FLIT_CLEAN;
      force_nak[dir] = 0;
    end

    return finish_flit(dir, hdr, status, signature, start);
  endfunction

  // Advance the reference of one direction by one cycle
  function automatic void model_step(input dir_t dir, input track_flit_t flit, input ack_t ack,
                                     input bit known);
    model_t m;
    expect_t e;
    bit flit_here;
    bit ack_here;
    bit payload;
    int unsigned seq;
    int unsigned index;
    int unsigned upper;
    bit outage;
    bit recorded;
    bit replay;
    bit content_ok;
    bit sel_hit;
    bit gb_hit;
    bit gb_latest_hit;
    bit sel_passed;
    bit gb_passed;
    bit gb_end_passed;
    bit gb_closes;
    bit restart;
    bit sel_fires;
    bit gb_fires;
    bit gb_held;
    int unsigned unseen;
    int unsigned nak;
    replay_class_e pair_class;
    int unsigned pair_seq;
    ts_t pair_ts;
    rec_class_e rec_class;

    m = model[dir];
    e = '{default: '0};
    flit_here = flit.valid && flit.dir == dir;
    ack_here = ack.valid && ack.dir == dir;
    payload = flit.seq_class inside {SEQ_NEW, SEQ_REPEAT};
    seq = flit.hdr.seq[SeqW-1:0];
    index = seq % ReplayEntries;
    upper = seq / ReplayEntries;
    unseen = 0;

    // Empty the table when the tracker loses the state, keeping a copy to see what it prevents
    if (m.known && !known) begin
      for (int entry = 0; entry < ReplayEntries; entry++) begin
        if (m.valid[entry]) begin
          count_runs[dir]++;
          break;
        end
      end
      for (int entry = 0; entry < ReplayEntries; entry++) begin
        if (m.valid[entry]) begin
          m.stale_valid[entry] = 1;
          m.stale_upper[entry] = m.upper[entry];
        end
        m.valid[entry] = 0;
      end
    end
    m.known = known;

    // Classify
    outage = flit_here && m.unseen_flits == OutageFlits;
    recorded = m.valid[index] && m.upper[index] == upper && flit.seq_class == SEQ_REPEAT;
    replay = flit_here && payload && (flit.hdr.replay || recorded);
    content_ok = !recorded || m.signature[index] == flit.signature;
    sel_hit = m.sel_pending && !outage && seq == m.sel_seq;
    gb_hit = m.gb_open && !outage && not_behind(seq, m.gb_start);
    gb_latest_hit = gb_hit && not_behind(seq, m.gb_latest);
    sel_passed = ack_here && m.sel_pending && not_behind(ack.ack, m.sel_seq);
    gb_passed = ack_here && m.gb_open && not_behind(ack.ack, m.gb_latest);
    gb_end_passed = ack_here && m.gb_open && m.gb_end_known && not_behind(ack.ack, m.gb_end);
    gb_closes = flit_here && payload && !flit.hdr.replay && m.gb_open &&
        ((m.gb_answered && m.gb_seen) || m.gb_acked);
    count_stale[dir] += flit_here && flit.seq_class == SEQ_REPEAT && !recorded &&
        m.stale_valid[index] && m.stale_upper[index] == upper;

    // Timers run out unless a replay or acknowledgement stops them in the same cycle
    sel_fires = m.sel_running && cycle >= m.sel_present - 1 &&
        !((replay && sel_hit) || outage || sel_passed);
    gb_fires = m.gb_running && cycle >= m.gb_present - 1 &&
        !((replay && !sel_hit && gb_latest_hit) || outage || gb_passed) && !sel_fires;
    // A go-back timer that runs out with the selective one reports a cycle later with the same ts
    gb_held = m.gb_running && cycle >= m.gb_present - 1 && sel_fires &&
        !((replay && !sel_hit && gb_latest_hit) || outage || gb_passed);
    // Count the corner cases the run reaches
    count_corner[0] += gb_held;
    if (flit_here && payload) begin
      count_corner[1] += cycle - last_payload_cycle[dir] <= 2 * BeatsPerFlit &&
          last_payload_index[dir] == index;
      last_payload_cycle[dir] = cycle;
      last_payload_index[dir] = index;
    end
    count_corner[2] += ack_here && ack.nak == NAK_GOBACK && m.sel_pending && m.sel_seq == wrap(
        ack.ack + 1
    );
    count_corner[5] += replay && gb_hit && !sel_hit && seq == m.gb_latest &&
        (m.gb_train || (m.last_payload_valid && !ahead(seq, m.last_payload)));
    count_corner[6] += replay && !m.last_payload_valid;

    if (sel_fires) begin
      m.sel_running = 0;
      e.timer_event = '{
          valid: cfg_check.seq_en,
          code: EV_NAK_NO_REPLAY,
          dir: dir,
          seq: seq_t'(m.sel_seq),
          count: 8'd1,
          ts: ts_t'(cycle + 1)
      };
    end else if (gb_fires) begin
      m.gb_running = 0;
      e.timer_event = '{
          valid: cfg_check.seq_en,
          code: EV_NAK_NO_REPLAY,
          dir: dir,
          seq: seq_t'(m.gb_latest),
          count: 8'd1,
          ts: ts_t'(cycle + 1 - m.gb_held)
      };
    end
    m.gb_held = gb_held;
    e.stat.nak_no_replay = sel_fires || gb_fires;

    if (outage) begin
      unseen += (m.sel_pending && m.sel_running) + (m.gb_open && m.gb_running);
      count_outage[dir] += m.sel_pending || m.gb_open;
      m.sel_pending = 0;
      m.sel_running = 0;
      m.gb_open = 0;
      m.gb_running = 0;
      m.unseen_flits = 0;
    end else if (flit_here && !ack_here) begin
      m.unseen_flits++;
    end

    if (flit_here) begin
      pair_class = REPLAY_TIMEOUT;
      pair_seq = seq;
      pair_ts = flit.ts;
      if (sel_hit) begin
        pair_class = REPLAY_SELECTIVE;
        pair_seq = m.sel_seq;
        pair_ts = m.sel_ts;
      end else if (gb_hit) begin
        pair_class = REPLAY_GOBACK;
        pair_seq = m.gb_start;
        pair_ts = m.gb_start_ts;
      end else if (m.group_open && ahead(seq, m.group_last)) begin
        pair_seq = m.group_first;
        pair_ts  = m.group_ts;
      end

      case (flit.seq_class)
        SEQ_BAD:  rec_class = REC_BAD;
        SEQ_IDLE: rec_class = REC_IDLE;
        SEQ_RSVD: rec_class = REC_RESERVED;
        default:  rec_class = !replay ? REC_NEW : recorded ? REC_DUPLICATE : REC_REPLAY;
      endcase

      e.rec = '{
          valid: 1'b1,
          dir: dir,
          rec_class: rec_class,
          replay_class: replay ? pair_class : REPLAY_NONE,
          status: flit.status,
          signature: flit.signature,
          hdr: flit.hdr,
          ts: flit.ts
      };
      if (replay) begin
        e.replay = '{
            valid: 1'b1,
            dir: dir,
            seq: seq_t'(seq),
            replay_class: pair_class,
            content_ok: content_ok,
            nak_seq: seq_t'(pair_seq),
            pair_ts: pair_ts
        };
        e.stat.selective = pair_class == REPLAY_SELECTIVE;
        e.stat.goback = pair_class == REPLAY_GOBACK;
        e.stat.timeout = pair_class == REPLAY_TIMEOUT;
        e.stat.mismatch = !content_ok;
        e.stat.unsent = flit.unsent;
        if (cfg_check.seq_en && (!content_ok || flit.unsent)) begin
          e.flit_event = '{
              valid: 1'b1,
              code: !content_ok ? EV_REPLAY_MISMATCH : EV_REPLAY_UNSENT,
              dir: dir,
              seq: seq_t'(seq),
              count: 8'd1,
              ts: flit.ts
          };
        end
        count_replay[dir][pair_class]++;
        count_mismatch[dir] += !content_ok;
        count_unsent[dir] += flit.unsent;
      end
      count_class[dir][rec_class]++;

      // Pair and update the records
      if (payload) begin
        if (replay && sel_hit) begin
          m.sel_pending = 0;
          m.sel_running = 0;
        end else if (replay && gb_latest_hit) begin
          m.gb_answered = 1;
          m.gb_running  = 0;
        end
        // Show a train only with a payload flit before the replay since reset or a flush
        restart = replay && m.last_payload_valid && !ahead(seq, m.last_payload);

        // Leave out a copy of the latest NAKed flit, which may be a selective copy
        if (replay && pair_class == REPLAY_GOBACK && (m.gb_train || restart) &&
            ahead(seq, m.gb_latest)) begin
          m.gb_seen = 1;
        end
        if (restart) m.gb_train = 1;

        // Take an unknown end of the train from the first new flit after the NAK
        if (!replay && m.gb_open && !m.gb_end_known) begin
          count_corner[4]++;
          m.gb_end = seq;
          m.gb_end_known = 1;
        end
        if (!replay) begin
          m.last_new = seq;
          m.last_new_valid = 1;
        end
        m.last_payload = seq;
        m.last_payload_valid = 1;
        if (replay && pair_class == REPLAY_TIMEOUT) begin
          m.group_open = 1;
          m.group_first = pair_seq;
          m.group_last = seq;
          m.group_ts = pair_ts;
        end else begin
          m.group_open = 0;
        end
        if (gb_closes) m.gb_open = 0;
        m.valid[index] = 1;
        m.stale_valid[index] = 0;
        m.upper[index] = upper;
        m.signature[index] = flit.signature;
      end
    end

    if (ack_here) begin
      m.unseen_flits = 0;
      if (sel_passed) begin
        unseen += m.sel_running;
        m.sel_pending = 0;
        m.sel_running = 0;
      end
      if (gb_passed && !m.gb_answered) begin
        unseen += m.gb_running;
        m.gb_answered = 1;
        m.gb_running  = 0;
      end
      if (gb_end_passed) m.gb_acked = 1;
      nak = wrap(ack.ack + 1);
      if (ack.nak == NAK_SELECTIVE) begin
        m.sel_pending = 1;
        m.sel_seq = nak;
        m.sel_ts = ack.ts;
        m.sel_running = 1;
        m.sel_present = longint'(ack.ts) + cfg_check.nak_timeout;
        if (m.sel_present < cycle + 3) m.sel_present = cycle + 3;
      end else if (ack.nak == NAK_GOBACK) begin
        if (m.sel_seq != nak) begin
          m.sel_pending = 0;
          m.sel_running = 0;
        end
        if (!m.gb_open) begin
          m.gb_start = nak;
          m.gb_start_ts = ack.ts;
        end
        m.gb_open = 1;
        m.gb_latest = nak;
        m.gb_end = ahead(m.last_new, nak) ? m.last_new : nak;
        m.gb_end_known = m.last_new_valid;
        m.gb_answered = 0;
        m.gb_train = 0;
        m.gb_seen = 0;
        m.gb_acked = 0;
        m.gb_running = 1;
        m.gb_present = longint'(ack.ts) + cfg_check.nak_timeout;
        if (m.gb_present < cycle + 3) m.gb_present = cycle + 3;
      end
    end

    // A second retirement in one cycle is counted a cycle later
    e.stat.nak_unseen = unseen != 0 || m.unseen_carry;
    m.unseen_carry = unseen == 2 || (m.unseen_carry && unseen != 0);
    count_unseen[dir] += unseen;
    count_timer[dir] += sel_fires || gb_fires;
    count_corner[3] += unseen == 2;
    model[dir] = m;
    expected[dir] = e;
  endfunction

  // Compare one direction's outputs with the reference
  function automatic void check(input dir_t dir);
    checks++;
    if (match_rec[dir] !== expected[dir].rec) begin
      errors++;
      $error("cycle %0d dir %0d: record %p, expected %p", cycle, dir, match_rec[dir],
             expected[dir].rec);
    end
    if (match_host_replay[dir] !== expected[dir].replay) begin
      errors++;
      $error("cycle %0d dir %0d: replay %p, expected %p", cycle, dir, match_host_replay[dir],
             expected[dir].replay);
    end
    if (match_event[dir].valid !== expected[dir].flit_event.valid ||
        (expected[dir].flit_event.valid && match_event[dir] !== expected[dir].flit_event)) begin
      errors++;
      $error("cycle %0d dir %0d: event %p, expected %p", cycle, dir, match_event[dir],
             expected[dir].flit_event);
    end
    if (match_timer_event[dir].valid !== expected[dir].timer_event.valid ||
        (expected[dir].timer_event.valid &&
         match_timer_event[dir] !== expected[dir].timer_event)) begin
      errors++;
      $error("cycle %0d dir %0d: timer event %p, expected %p", cycle, dir, match_timer_event[dir],
             expected[dir].timer_event);
    end
    if (match_regs_stat[dir] !== expected[dir].stat) begin
      errors++;
      $error("cycle %0d dir %0d: statistics %b, expected %b", cycle, dir, match_regs_stat[dir],
             expected[dir].stat);
    end
  endfunction

  // Drive the shared pipeline for one cycle: beats of the current flit and due verdicts
  task automatic drive_cycle(input bit start_allowed);
    flight_t flight;
    dir_t dir;
    crc_down_beat = '0;
    track_flit = '0;
    track_ack = '0;
    for (int d = 0; d < NumDir; d++) track_match_known[d] = link[d].known;

    // Present the verdict that is due, with the state as it stood at the flit's arrival
    if (flights.size() != 0 && flights[0].start + VerdictLag == cycle) begin
      flight = flights.pop_front();
      track_flit = flight.flit;
      track_ack = flight.ack;
      for (int d = 0; d < NumDir; d++) track_match_known[d] = flight.known_at[d];
    end

    // Continue the current flit or start the next
    if (beat_busy) begin
      crc_down_beat = '{
          valid: 1'b1,
          dir: beat_dir,
          idx: beat_idx_t'(beat_index),
          data: {16{$urandom}}
      };
      beat_index++;
      beat_busy = beat_index < BeatsPerFlit;
    end else if (start_allowed && cycle >= engine_free) begin
      dir = (flights.size() != 0 && $urandom_range(99) < same_dir_percent) ? flights[$].flit.dir :
          dir_t'($urandom_range(1));
      if (link[dir].silent) dir = ~dir;
      if (script.size() != 0) begin
        dir = script[0].dir;
        flight = make_script(cycle);
      end else begin
        flight = make_flit(dir, cycle);
      end
      flights.push_back(flight);
      beat_data = {16{$urandom}};
      for (int b = 0; b < HdrBytes; b++) begin
        beat_data[8*b+:8] = flight.flit.hdr[HdrW-1-8*b-:8];
      end
      crc_down_beat = '{valid: 1'b1, dir: dir, idx: 2'd0, data: beat_data};
      beat_dir = dir;
      beat_index = 1;
      beat_busy = 1;
      engine_free = cycle + BeatsPerFlit + (($urandom_range(99) < 70) ? 0 : $urandom_range(6));
    end
  endtask

  // One cycle at the falling edge: check, drive, step the reference
  task automatic run_cycle(input bit start_allowed, input bit flush_now);
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      check(1'b0);
      check(1'b1);
    end
    flush = flush_now;
    ack_before = track_ack.valid;
    drive_cycle(start_allowed && !flush_now);
    if (flush_now) begin
      // A flush discards every flit in the pipeline
      flights.delete();
      beat_busy = 0;
      crc_down_beat = '0;
      track_flit = '0;
      track_ack = '0;
      track_match_known = '0;
      if (keep_link) forget_link();
      else clear_link();
      clear_model();
    end else begin
      model_step(1'b0, track_flit, track_ack, track_match_known[0]);
      model_step(1'b1, track_flit, track_ack, track_match_known[1]);
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    flights.delete();
    beat_busy = 0;
    crc_down_beat = '0;
    track_flit = '0;
    track_ack = '0;
    track_match_known = '0;
    if (keep_link) forget_link();
    else clear_link();
    clear_model();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  task automatic run_traffic(input int unsigned cycles);
    for (int unsigned step = 0; step < cycles; step++) begin
      run_cycle(1'b1, 1'b0);
    end
  endtask

  task automatic drain();
    while (flights.size() != 0 || beat_busy) run_cycle(1'b0, 1'b0);
    repeat (2) run_cycle(1'b0, 1'b0);
  endtask

  // Queue one flit for a directed test
  function automatic void queue_flit(input dir_t dir, input bit payload, input int unsigned seq,
                                     input bit replay, input int unsigned ack, input nak_kind_e nak,
                                     input bit bad);
    script_t item;
    item.dir = dir;
    item.hdr = '0;
    item.hdr.ftype = payload ? FTYPE_PAYLOAD : FTYPE_IDLE;
    item.hdr.seq = 10'(wrap(seq));
    item.hdr.replay = replay;
    item.hdr.ack = 10'(wrap(ack));
    item.hdr.nak = nak;
    item.status = bad ? FLIT_CRC_ERROR : FLIT_CLEAN;
    script.push_back(item);
  endfunction

  // Send new flits of direction 0 from first to last, each followed by an idle flit of direction 1
  function automatic void queue_new(input int unsigned first, input int unsigned last,
                                    input int unsigned ack);
    for (int unsigned seq = first; seq <= last; seq++) begin
      queue_flit(1'b0, 1'b1, seq, 1'b0, 0, NAK_NONE, 1'b0);
      queue_flit(1'b1, 1'b0, 0, 1'b0, ack, NAK_NONE, 1'b0);
    end
  endfunction

  function automatic void queue_train(input int unsigned first, input int unsigned last,
                                      input bit bad);
    for (int unsigned seq = first; seq <= last; seq++) begin
      queue_flit(1'b0, 1'b1, seq, 1'b1, 0, NAK_NONE, bad);
    end
  endfunction

  // Run the queued flits and compare the replay classes of direction 0 with the expected counts
  task automatic run_script(input string what, input int unsigned selective,
                            input int unsigned goback, input int unsigned timeout);
    int unsigned start_counts[4];
    start_counts = count_replay[0];
    while (script.size() != 0) run_cycle(1'b1, 1'b0);
    drain();
    if (count_replay[0][REPLAY_SELECTIVE] - start_counts[REPLAY_SELECTIVE] != selective ||
        count_replay[0][REPLAY_GOBACK] - start_counts[REPLAY_GOBACK] != goback ||
        count_replay[0][REPLAY_TIMEOUT] - start_counts[REPLAY_TIMEOUT] != timeout) begin
      errors++;
      $error("%s: selective %0d go-back %0d timeout %0d, expected %0d %0d %0d", what,
             count_replay[0][REPLAY_SELECTIVE] - start_counts[REPLAY_SELECTIVE],
             count_replay[0][REPLAY_GOBACK] - start_counts[REPLAY_GOBACK],
             count_replay[0][REPLAY_TIMEOUT] - start_counts[REPLAY_TIMEOUT], selective, goback,
             timeout);
    end
    $display("cycle %0d: %s done, %0d errors", cycle, what, errors);
  endtask

  task automatic report_counts();
    $display("corner cases: timers out together %0d, copies a flit apart %0d, ", count_corner[0],
             count_corner[1], "go-back over a selective NAK %0d, two NAKs retired at once %0d",
             count_corner[2], count_corner[3]);
    $display("corner cases: go-back end from a later new flit %0d, ", count_corner[4],
             "train copy of the NAKed flit %0d, replay with no payload flit before %0d",
             count_corner[5], count_corner[6]);
    for (int dir = 0; dir < NumDir; dir++) begin
      $display("dir %0d: new %0d duplicate %0d replay %0d bad %0d idle %0d reserved %0d", dir,
               count_class[dir][REC_NEW], count_class[dir][REC_DUPLICATE],
               count_class[dir][REC_REPLAY], count_class[dir][REC_BAD], count_class[dir][REC_IDLE],
               count_class[dir][REC_RESERVED]);
      $display("dir %0d: selective %0d go-back %0d timeout %0d mismatch %0d unsent %0d", dir,
               count_replay[dir][REPLAY_SELECTIVE], count_replay[dir][REPLAY_GOBACK],
               count_replay[dir][REPLAY_TIMEOUT], count_mismatch[dir], count_unsent[dir]);
      $display("dir %0d: no-replay timeouts %0d answered unseen %0d retired by outage %0d", dir,
               count_timer[dir], count_unseen[dir], count_outage[dir]);
    end
  endtask

  // Each class of outcome must have been reached, or the run proves little
  task automatic require(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("coverage: %s never happened", what);
    end
  endtask

  initial begin
    int unsigned outage_dir;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 200000;
    errors = 0;
    count_corner = '{default: 0};
    checks = 0;
    cycle = 0;
    engine_free = 0;
    beat_busy = 0;
    keep_link = 0;
    nak_percent = 6;
    ack_percent = 30;
    unanswered_percent = 10;
    train_percent = 4;
    copy_percent = 8;
    force_kind = NAK_SELECTIVE;
    same_dir_percent = 50;
    bad_percent = '{8, 8};
    force_nak = '{0, 0};
    cfg_check = '{
        nak_timeout: 24'(300),
        cpl_tick: 24'h1000,
        credit_en: 1'b1,
        tag_en: 1'b1,
        seq_en: 1'b1,
        credit_pool: '0
    };
    for (int dir = 0; dir < NumDir; dir++) begin
      count_class[dir] = '{default: 0};
      count_replay[dir] = '{default: 0};
      count_timer[dir] = 0;
      count_unseen[dir] = 0;
      count_outage[dir] = 0;
      count_runs[dir] = 0;
      count_stale[dir] = 0;
      last_payload_cycle[dir] = -100;
      last_payload_index[dir] = 0;
      count_mismatch[dir] = 0;
      count_unsent[dir] = 0;
    end
    crc_down_beat = '0;
    track_flit = '0;
    track_ack = '0;
    $display("replay matcher test %s, %0d cycles, %0d table entries", test_name, cycles_total,
             ReplayEntries);
    apply_reset(4);

    case (test_name)
      "random": begin
        for (int unsigned part = 0; part < 10; part++) begin
          cfg_check.nak_timeout = 24'($urandom_range(400, 20));
          ack_percent = (part % 3 == 0) ? 3 : 30;
          cfg_check.seq_en = $urandom_range(9) != 0;
          run_traffic(cycles_total / 10);
          drain();
          $display("cycle %0d: part %0d done, %0d errors", cycle, part, errors);
        end
      end
      "outage": begin
        // One direction goes bad at the tap long enough to retire the other's NAKs
        nak_percent = 20;
        cfg_check.nak_timeout = 24'(20000);
        for (int unsigned part = 0; part < 8; part++) begin
          outage_dir = part % 2;
          force_nak[outage_dir] = 1;
          force_kind = (part % 4 < 2) ? NAK_SELECTIVE : NAK_GOBACK;
          while (force_nak[outage_dir]) run_cycle(1'b1, 1'b0);
          bad_percent[outage_dir] = 100;
          train_percent = 0;
          copy_percent = 0;
          nak_percent = 0;
          run_traffic(cycles_total / 16);
          bad_percent[outage_dir] = 8;
          train_percent = 4;
          copy_percent = 8;
          nak_percent = 20;
          run_traffic(cycles_total / 16);
          $display("cycle %0d: outage of dir %0d done, %0d errors", cycle, outage_dir, errors);
        end
        require(count_outage[0] != 0 && count_outage[1] != 0, "retirement after an outage");
        require(count_runs[0] != 0 && count_runs[1] != 0, "entries cleared by a bad run");
      end
      "timers": begin
        // Unanswered NAKs, with the timeout changed between NAKs so that timers run out together
        nak_percent = 30;
        ack_percent = 2;
        unanswered_percent = 70;
        for (int unsigned part = 0; part < 200; part++) begin
          run_traffic(cycles_total / 200);
          // The matcher loads a timer in the cycle after its NAK, from the timeout of that cycle
          while (ack_before || track_ack.valid) run_cycle(1'b1, 1'b0);
          cfg_check.nak_timeout = 24'($urandom_range(60));
        end
        require(count_corner[0] != 0, "both timers running out in one cycle");
      end
      "lost": begin
        // A direction goes unseen while its transmitter moves on by most of the sequence space,
        // and its first flits after the outage are replays of flits it sent meanwhile
        for (int unsigned part = 0; part < 8; part++) begin
          outage_dir = part % 2;
          run_traffic(cycles_total / 16);
          nak_percent = 0;
          link[outage_dir].silent = 1;
          repeat (3 * VerdictLag) run_cycle(1'b1, 1'b0);
          link[outage_dir].known = 0;
          link[outage_dir].lost = 1;
          link[outage_dir].seen_since_loss = 0;
          for (int unsigned step = 0; step < SeqSpace - 100 - $urandom_range(60); step++) begin
            link[outage_dir].sent_sig[link[outage_dir].tx_next] = $urandom;
            link[outage_dir].tx_next = wrap(link[outage_dir].tx_next + 1);
          end
          link[outage_dir].rx_ack = wrap(link[outage_dir].tx_next - 31);
          link[outage_dir].plan.delete();
          for (int unsigned step = 0; step < 30; step++) begin
            link[outage_dir].plan.push_back(wrap(link[outage_dir].rx_ack + 1 + step));
          end
          run_traffic(500);
          link[outage_dir].silent = 0;
          same_dir_percent = 90;
          run_traffic(cycles_total / 64);
          same_dir_percent = 50;
          nak_percent = 6;
          $display("cycle %0d: outage of dir %0d done, %0d stale entries met, %0d errors", cycle,
                   outage_dir, count_stale[outage_dir], errors);
        end
        require(count_runs[0] != 0 && count_runs[1] != 0, "entries cleared by a lost state");
        require(count_stale[0] != 0 && count_stale[1] != 0,
                "replay that would have met an entry from before the outage");
      end
      "goback": begin
        // The far end NAKs flit B+10 selectively and then falls back to go-back for it. The
        // selective copy draws the ack of B+10 before the go-back train arrives.
        int unsigned base;
        cfg_check.nak_timeout = 24'(20000);
        base = link[0].tx_next;
        link[0].sent_sig[wrap(base+10)] = $urandom;
        queue_new(base, base + 9, base - 1);
        queue_new(base + 11, base + 30, base + 9);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 9, NAK_SELECTIVE, 1'b0);
        queue_new(base + 31, base + 40, base + 9);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 9, NAK_GOBACK, 1'b0);
        queue_flit(1'b0, 1'b1, base + 10, 1'b1, 0, NAK_NONE, 1'b0);
        queue_new(base + 41, base + 45, base + 9);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 10, NAK_NONE, 1'b0);
        queue_new(base + 46, base + 50, base + 10);
        queue_train(base + 10, base + 50, 1'b0);
        queue_new(base + 51, base + 51, base + 10);
        queue_flit(1'b0, 1'b1, base + 51, 1'b1, 0, NAK_NONE, 1'b0);
        run_script("go-back after a selective copy was acknowledged", 1, 41, 1);

        // A go-back train that is bad at the tap leaves the record open until the far end's ack
        // passes the last flit sent before the NAK
        queue_new(base + 52, base + 60, base + 51);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 51, NAK_GOBACK, 1'b0);
        queue_train(base + 52, base + 60, 1'b1);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 59, NAK_NONE, 1'b0);
        queue_new(base + 61, base + 61, base + 59);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 61, NAK_NONE, 1'b0);
        queue_new(base + 62, base + 62, base + 61);
        queue_flit(1'b0, 1'b1, base + 56, 1'b1, 0, NAK_NONE, 1'b0);
        run_script("go-back record closed after the ack passed its end", 0, 0, 1);

        // A second go-back NAK while the first train is passing. The rest of the first train and
        // the new flits after it leave the record open for the second train.
        queue_new(base + 63, base + 80, base + 62);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 64, NAK_GOBACK, 1'b0);
        queue_train(base + 65, base + 70, 1'b0);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 66, NAK_GOBACK, 1'b0);
        queue_train(base + 71, base + 80, 1'b0);
        queue_new(base + 81, base + 85, base + 66);
        queue_train(base + 67, base + 85, 1'b0);
        queue_new(base + 86, base + 86, base + 66);
        queue_flit(1'b0, 1'b1, base + 86, 1'b1, 0, NAK_NONE, 1'b0);
        run_script("second go-back NAK while the first train passes", 0, 35, 1);

        // From a new base B, the selective NAK of B+10 goes unseen and its copy follows the
        // go-back NAK. The copy does not start the train, so the new flits after it leave the
        // record open.
        base = base + 87;
        queue_new(base, base + 20, base - 1);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 9, NAK_GOBACK, 1'b0);
        queue_flit(1'b0, 1'b1, base + 10, 1'b1, 0, NAK_NONE, 1'b0);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 10, NAK_NONE, 1'b0);
        queue_new(base + 21, base + 22, base + 10);
        queue_train(base + 10, base + 22, 1'b0);
        queue_new(base + 23, base + 23, base + 10);
        queue_flit(1'b0, 1'b1, base + 23, 1'b1, 0, NAK_NONE, 1'b0);
        run_script("selective copy of the go-back NAKed flit", 0, 14, 1);

        // After a flush the ack of N arrives before the train. The train sits in the upper half
        // of the sequence space, so a cleared last flit at zero is not ahead of its first replay.
        run_cycle(1'b0, 1'b1);
        base = 700;
        queue_flit(1'b1, 1'b0, 0, 1'b0, base - 1, NAK_GOBACK, 1'b0);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base, NAK_NONE, 1'b0);
        queue_train(base, base + 5, 1'b0);
        queue_new(base + 6, base + 8, base);
        queue_flit(1'b0, 1'b1, base + 3, 1'b1, 0, NAK_NONE, 1'b0);
        queue_new(base + 9, base + 9, base);
        queue_flit(1'b0, 1'b1, base + 9, 1'b1, 0, NAK_NONE, 1'b0);
        run_script("go-back NAK and its ack before any flit after a flush", 0, 7, 1);

        // After a flush with a train bad at the tap, the first new flit gives the end, and the
        // record closes once the ack passes it
        run_cycle(1'b0, 1'b1);
        base = 900;
        queue_flit(1'b1, 1'b0, 0, 1'b0, base - 1, NAK_GOBACK, 1'b0);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base, NAK_NONE, 1'b0);
        queue_train(base, base + 5, 1'b1);
        queue_new(base + 6, base + 8, base + 5);
        queue_flit(1'b1, 1'b0, 0, 1'b0, base + 6, NAK_NONE, 1'b0);
        queue_new(base + 9, base + 9, base + 6);
        queue_flit(1'b0, 1'b1, base + 4, 1'b1, 0, NAK_NONE, 1'b0);
        run_script("go-back end taken from the first new flit after a flush", 0, 0, 1);
        require(count_corner[4] != 0 && count_corner[5] != 0 && count_corner[6] != 0,
                "go-back rules after a flush and for a copy of the NAKed flit");
      end
      "reset": begin
        // Flush and reset in mid-traffic, with an access in the first cycle after each. In half
        // of them the link partners carry on, so NAKs, acks and replays of flits sent before
        // reach the matcher ahead of any new flit.
        for (int unsigned part = 0; part < 20; part++) begin
          run_traffic($urandom_range(cycles_total / 20, 50));
          keep_link = (part / 2) % 2 == 1;
          if (part % 2 == 0) begin
            run_cycle(1'b0, 1'b1);
            $display("cycle %0d: flush, %0d errors", cycle, errors);
          end else begin
            apply_reset($urandom_range(3, 1));
            $display("cycle %0d: reset, %0d errors", cycle, errors);
          end

          // Raise the NAK rate for a while so that records open before the first new flit, and
          // leave many unanswered so that only the ack of the train's end closes them
          if (keep_link) begin
            nak_percent = 40;
            unanswered_percent = 50;
            run_traffic(200);
            nak_percent = 6;
            unanswered_percent = 10;
          end
        end
        require(count_corner[4] != 0, "go-back end taken from a new flit after the NAK");
        require(count_corner[6] != 0, "replay with no payload flit before it");
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    report_counts();

    require(count_class[0][REC_DUPLICATE] + count_class[1][REC_DUPLICATE] != 0, "duplicate");
    require(count_class[0][REC_REPLAY] + count_class[1][REC_REPLAY] != 0, "replay not seen good");
    require(count_replay[0][REPLAY_SELECTIVE] + count_replay[1][REPLAY_SELECTIVE] != 0,
            "selective replay");
    require(count_replay[0][REPLAY_GOBACK] + count_replay[1][REPLAY_GOBACK] != 0, "go-back replay");
    require(count_replay[0][REPLAY_TIMEOUT] + count_replay[1][REPLAY_TIMEOUT] != 0,
            "timeout replay");
    if (test_name == "random") begin
      require(count_mismatch[0] + count_mismatch[1] != 0, "content mismatch");
      require(count_unsent[0] + count_unsent[1] != 0, "replay of an unsent flit");
      require(count_timer[0] + count_timer[1] != 0, "NAK with no replay");
      require(count_unseen[0] + count_unseen[1] != 0, "NAK answered unseen");
      require(count_corner[1] != 0, "two copies a flit apart");
      require(count_corner[2] != 0, "go-back NAK over a selective NAK of the same flit");
      require(count_corner[3] != 0, "two NAKs retired at once");
      require(count_corner[5] != 0, "copy of the NAKed flit in a go-back train");
    end

    $display("%0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
