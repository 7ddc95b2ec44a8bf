// Long run of bad flits in one direction

// Direction 0 is bad at the tap for 600 transmissions in a row while the far end accepts them all.
// The run loses the direction's sequence state, so the new flits after it must not be classed as
// repeats, and the far end's ACK places the stream again behind one realign gap.
class blm_test_bad_burst extends blm_test_model_base;

  localparam int BadFlits = 600;

  int first_bad;
  longint burst_begin;
  longint burst_end;
  blm_count_set counts;
  longint counted_at;

  function new(virtual blm_tb_if vif);
    super.new("bad_burst", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1500;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(200, next);

    // Corrupt every transmission of direction 0, idle flits included, with a CRC error the FEC
    // cannot see, so that the aligner keeps alignment throughout
    first_bad = env.partners[0].tx_count + 2;
    for (int k = 0; k < BadFlits; k++) env.channels[0].force_error(SEG_TAP, ERR_CODEWORD, 0, 0, first_bad + k);
    while (env.partners[0].tx_count <= first_bad) @(stepped);
    burst_begin = env.now;
    $display("[%0d] %s: dir 0 goes bad at the tap for %0d transmissions", env.now, name, BadFlits);
    while (env.channels[0].forced.size() != 0 || env.drivers[0].current != null) @(stepped);
    burst_end = env.now;
    $display("[%0d] %s: dir 0 good again after %0d cycles", env.now, name, burst_end - burst_begin);

    // Read the counters while the link still runs, then stop
    while (!env.link_quiet()) @(stepped);
    snapshot(counts, counted_at);
    stop_steps();
  endtask

  virtual task check();
    longint repeats = counts.count[0][counter_index("track_repeat")];
    longint news = counts.count[0][counter_index("track_new")];
    int replays_good = 0;

    foreach (sent_recs[0][k]) begin
      if (sent_recs[0][k].payload && sent_recs[0][k].hdr.replay && sent_recs[0][k].tap_good) replays_good++;
    end
    $display("%s: dir 0 bad at the tap %0d times; new %0d, repeat %0d, good replays sent %0d; realign markers %0d, lost gap positions %0d, delivered %0d of %0d accepted, shown twice %0d",
             name, env.channels[0].tap_bad_count, news, repeats, replays_good, event_count(EV_GAP_REALIGN),
             env.sb.gap_seqs[0][GAP_LOST], env.sb.delivered[0], env.partners[1].accepted_count, env.sb.repeated[0]);
    print_events();

    // Check that the stimulus made the case
    if (env.channels[0].tap_bad_count < BadFlits) fail($sformatf("only %0d dir 0 flits were bad at the tap", env.channels[0].tap_bad_count));

    // New flits after the run are never taken for repeats
    if (repeats > replays_good) fail($sformatf("dir 0 counted %0d repeats, but only %0d good replays were sent", repeats, replays_good));

    // One realign gap places the stream again, and nothing is shown twice
    if (event_count(EV_GAP_REALIGN) != 1) fail($sformatf("expected one realign gap, saw %0d", event_count(EV_GAP_REALIGN)));
    if (env.sb.repeated[0] != 0) fail($sformatf("dir 0 shows %0d stream positions twice", env.sb.repeated[0]));
    if (event_count(EV_ACK_UNSENT) != 0) fail("an acknowledgement of an unsent flit was reported");

    // Direction 1 runs clean throughout
    expect_no_gaps(1);
    expect_complete(1);
  endtask

endclass
