// Gap events at declaration

// Flit Q of direction 0 is lost at the monitor alone, Q+1 to Q+W-1 are held behind it, and the
// run after them up to L, more than the reach of the tags beyond Q, is lost at the monitor alone
// as well. Direction 0 then pauses, and direction 1 pauses until the far end has accepted L, so its
// next flit acknowledges L in one step. That one decision declares Q and the whole run, including
// positions that P passes only as E comes within reach, and must issue one EV_GAP_LOST for all of
// them. A timer replay of L, sent as direction 0 resumes, reaches its decision before P has passed
// L, and must be dropped as a late replay.
class blm_test_gap_declare_reach extends blm_test_model_base;

  localparam int Beyond = 29;
  localparam int AckReachLast = 19;
  localparam int DecideLast = 21;

  int first;
  int last;
  longint paused_at;

  function new(virtual blm_tb_if vif);
    super.new("gap_declare_reach", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.far_delay[0] = 100;
    cfg.far_delay[1] = 72;
    cfg.replay_timer = 1_000_000;

    // Give credits to spare, because direction 1 carries no credit update while it pauses
    cfg.initial_credit = '{16000, 2000, 16000};
  endfunction

  virtual task body();
    blm_partner tx = env.partners[0];
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    first = next + 20;
    last = first + OwedGapReach + Beyond;
    watch_abs = '{first + Beyond - 1};
    env.channels[0].force_error(SEG_TAP, ERR_TWO, first);

    // Use CRC errors the decoder cannot see, so the run does not cost alignment
    for (int abs_seq = first + HoldWindow; abs_seq <= last; abs_seq++) env.channels[0].force_error(SEG_TAP, ERR_CODEWORD, abs_seq);
    $display("[%0d] %s: dir 0 loses %0d and %0d to %0d at the monitor alone", env.now, name, first % SeqMod,
             (first + HoldWindow) % SeqMod, last % SeqMod);

    // Hold back the far end's acknowledgements from before Q reaches it
    while (tx.tx_next_abs <= first) @(stepped);
    pause_direction(1);
    paused_at = env.now;
    while (tx.tx_next_abs <= last) @(stepped);
    pause_direction(0);
    while (env.partners[1].rx_expected_abs <= last) @(stepped);
    $display("[%0d] %s: far end accepted %0d, dir 1 resumes", env.now, name, last % SeqMod);

    // Send the copy of L as the acknowledgement of L arrives, so that it is decided after the ack
    env.drivers[1].paused = 0;
    while (env.partners[1].tx_count == 0 || !ack_sent_since(paused_at)) @(stepped);
    while (ack_carrier(1, last, paused_at) == null) @(stepped);
    queue_replays(0, last, last);
    env.drivers[0].paused = 0;
    while (!is_sending(0, last, 1)) @(stepped);
    pause_direction(0);
    $display("[%0d] %s: timer replay of %0d sent, dir 0 waits for the release", env.now, name, last % SeqMod);
    wait_cycles(600);
    env.drivers[0].paused = 0;
    finish_traffic();
  endtask

  // Whether direction 1 has started a flit since a cycle
  function bit ack_sent_since(longint since);
    foreach (sent_recs[1][k]) if (sent_recs[1][k].first_beat_ts > since) return 1;
    return 0;
  endfunction

  virtual task check();
    blm_flit_rec carrier = ack_carrier(1, first, paused_at);
    blm_flit_rec copy = null;
    blm_seen_event gap = null;
    blm_seen_event late = null;
    int gap_events = 0;
    int declared = 1 + last - first - HoldWindow + 1;

    foreach (env.sb.transmissions[0][last][k]) begin
      if (env.sb.transmissions[0][last][k].hdr.replay) copy = env.sb.transmissions[0][last][k];
    end
    foreach (seen_events[k]) begin
      event_t ev = seen_events[k].ev;
      if (ev.dir != 0 || seen_events[k].at < paused_at) continue;
      if (ev.code == EV_GAP_LOST && seq_dist(ev.seq, first % SeqMod) <= last - first) begin
        gap_events++;
        if (gap == null) gap = seen_events[k];
      end
      if (ev.code == EV_LATE_REPLAY && ev.seq == last % SeqMod && late == null) late = seen_events[k];
    end

    // Check that the stimulus made the case
    if (carrier == null || copy == null || !copy.arrived || !copy.tap_good) begin
      fail("no flit of dir 1 acknowledged Q, or no good copy of L reached the monitor");
      return;
    end
    $display("%s: ack of %0d arrives at %0d, copy of %0d at %0d, flit %0d shown at %s", name, carrier.hdr.ack,
             carrier.arrival_ts, last % SeqMod, copy.arrival_ts, (first + Beyond - 1) % SeqMod,
             at_text(first + Beyond - 1));
    if (seq_behind(carrier.hdr.ack, last % SeqMod)) begin
      fail($sformatf("the first ack of dir 1 that passes %0d names %0d, short of %0d", first % SeqMod, carrier.hdr.ack,
                     last % SeqMod));
    end
    if (copy.arrival_ts + DecideLast >= (delivered_at.exists(first + Beyond - 1) ? delivered_at[first + Beyond - 1] : 1 << 30)) begin
      fail($sformatf("the copy of %0d was decided after E passed %0d, so P may have passed it", last % SeqMod,
                     (first + Beyond - 1) % SeqMod));
    end

    // Expect one gap event for Q and the whole run, at the cycle the ack was taken
    if (gap == null) begin
      fail($sformatf("no EV_GAP_LOST of dir 0 names a position from %0d to %0d", first % SeqMod, last % SeqMod));
    end else begin
      $display("%s: %0d EV_GAP_LOST events; the first names %0d count %0d ts %0d, shown at %0d", name, gap_events,
               gap.ev.seq, gap.ev.count, gap.ev.ts, gap.at);
      if (gap_events != 1 || gap.ev.seq != first % SeqMod || gap.ev.count != declared) begin
        fail($sformatf("expected one EV_GAP_LOST with seq %0d count %0d, saw %0d events, the first with seq %0d count %0d",
                       first % SeqMod, declared, gap_events, gap.ev.seq, gap.ev.count));
      end
      if (longint'(gap.ev.ts) < carrier.arrival_ts || longint'(gap.ev.ts) > carrier.arrival_ts + AckReachLast) begin
        fail($sformatf("EV_GAP_LOST has ts %0d, the ack arrived at %0d", gap.ev.ts, carrier.arrival_ts));
      end
    end

    // Expect the copy of L dropped as a late replay
    if (late == null) begin
      fail($sformatf("no EV_LATE_REPLAY for the copy of %0d", last % SeqMod));
    end else if (longint'(late.ev.ts) != copy.arrival_ts) begin
      fail($sformatf("EV_LATE_REPLAY of %0d has ts %0d, the copy arrived at %0d", last % SeqMod, late.ev.ts, copy.arrival_ts));
    end
    if (env.sb.gap_seqs[0][GAP_LOST] != declared || env.sb.gap_seqs[0][GAP_OVERFLOW] != 0) begin
      fail($sformatf("dir 0 shows %0d lost and %0d overflow positions, expected %0d lost", env.sb.gap_seqs[0][GAP_LOST],
                     env.sb.gap_seqs[0][GAP_OVERFLOW], declared));
    end
    expect_no_gaps(1);
  endtask

endclass

function automatic blm_test_base make_gap_declare_test(string name, virtual blm_tb_if vif);
  case (name)
    "gap_declare_reach": begin
      blm_test_gap_declare_reach test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
