// Two realigns of one direction, one good flit apart

class blm_test_realign_twice extends blm_test_review_base;

  // A run of bad flits long enough to lose the sequence state, but not long
  int outage_length = 300;

  int first_abs = -1;
  longint first_done_at;
  longint lost_at[$];
  longint marker_at[$];
  int marker_seq[$];
  bit outage_seen;

  function new(virtual blm_tb_if vif);
    super.new("realign_twice", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1500;
    max_cycles = 150_000;
  endfunction

  // Note each state loss of direction 0 and each realign marker on its stream
  virtual function void on_cycle();
    stream_t beat;
    super.on_cycle();
    if (env.model.outage[0] && !outage_seen) lost_at.push_back(env.now);
    outage_seen = env.model.outage[0];

    beat = vif.lmon_host_stream[0];
    if (vif.released === 1'b1 && beat.valid === 1'b1 && beat.kind == STREAM_GAP && beat.reason == GAP_REALIGN) begin
      marker_at.push_back(env.now);
      marker_seq.push_back(int'(beat.seq));
    end
  endfunction

  virtual task body();
    blm_pcs_driver driver = env.drivers[0];
    blm_flit_rec first;
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(200, next);

    // Lose the state once
    monitor_outage(0, outage_length);

    // Let one good flit end the run, then lose the state again before the first realign settles
    while (driver.current == null) @(stepped);
    first = driver.current;
    first_abs = first.abs_seq;
    while (driver.current == first) @(stepped);
    first_done_at = env.now;
    $display("[%0d] %s: dir 0 sent flit %0d after the outage, second outage starts", env.now, name, first_abs);
    monitor_outage(0, outage_length);

    finish_traffic();
  endtask

  virtual task check();
    $display("realign_twice: runs of %0d bad flits, flit %0d sent by %0d, state lost at %p, realign markers at %p for %p",
             outage_length, first_abs, first_done_at, lost_at, marker_at, marker_seq);
    $display("realign_twice: dir 0 realign gaps %0d, lost %0d, overflow %0d, delivered %0d of %0d accepted",
             env.sb.gap_seqs[0][GAP_REALIGN], env.sb.gap_seqs[0][GAP_LOST], env.sb.gap_seqs[0][GAP_OVERFLOW],
             env.sb.delivered[0], env.partners[1].accepted_count);

    // Check that the case was reached
    if (lost_at.size() != 2) fail($sformatf("dir 0 lost its sequence state %0d times, expected 2", lost_at.size()));

    // Check the markers
    if (marker_at.size() != 2) fail($sformatf("dir 0 shows %0d realign markers, expected 2", marker_at.size()));
    if (env.sb.gap_seqs[0][GAP_REALIGN] != 2) begin
      fail($sformatf("the scoreboard counts %0d realign gaps on dir 0, expected 2", env.sb.gap_seqs[0][GAP_REALIGN]));
    end
    if (env.sb.gap_seqs[0][GAP_OVERFLOW] != 0) fail("dir 0 shows overflow gaps");
    expect_no_gaps(1);
    expect_complete(1);
  endtask

endclass
