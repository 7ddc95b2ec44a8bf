// Alignment losses, reserved flits and double corrections

// Direction 0 loses alignment on a start-of-data marker inside a flit and on a run of
// uncorrectable flits, then both directions lose it when CTRL.ENABLE is cleared. Direction 1
// sends ordered sets before the bit is set again and acquires at its first data beat. Every
// other acquisition is at a start-of-data marker.
class blm_test_align_loss extends blm_test_model_base;

  localparam int CutBeat = 3;
  localparam int DisabledFlits = 20;

  longint lost_by_marker;
  longint lost_by_run;
  longint acquired_before[NumDir];
  blm_count_set before_disable;
  blm_count_set after_disable;
  logic [31:0] status_disabled;
  logic [31:0] status_enabled;
  longint taken_at;

  function new(virtual blm_tb_if vif);
    super.new("align_loss", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 900;
    max_cycles = 250_000;
  endfunction

  // Two equal errors in one interleave leave S0 zero and S1 not, which is uncorrectable
  function blm_ref_code_pkg::flit_t uncorrectable_mask();
    blm_ref_code_pkg::flit_t mask = '0;
    blm_ref_code_pkg::fec_decode_t decoded;
    int bytes[$];
    byte unsigned value = env.channels[0].nonzero();

    env.channels[0].pick_bytes(rng.range(Interleaves - 1), 2, bytes);
    foreach (bytes[k]) mask[8*bytes[k]+:8] = value;
    decoded = env.code.fec_decode(mask);
    if (decoded.result != FEC_UNCORRECTABLE) $fatal(1, "%s: the error pattern is not uncorrectable", name);
    return mask;
  endfunction

  // Let the replays of a loss settle before the next one
  task settle(int cycles = 4000);
    wait_cycles(cycles);
    while (env.partners[0].rx_state != RX_NORMAL || env.partners[1].rx_state != RX_NORMAL) @(stepped);
  endtask

  task marker_phase();
    longint os_before = env.drivers[0].os_beats;
    longint lost_before = env.model.stat(0, "align_lost");

    while (!env.model.confirmed[0]) @(stepped);
    env.drivers[0].marker_cut_beat = CutBeat;
    while (env.drivers[0].marker_cut_beat >= 0) @(stepped);
    $display("[%0d] %s: dir 0 starts a flit with a marker at beat %0d of the last", env.now, name, CutBeat);
    wait_cycles(20);
    lost_by_marker = env.model.stat(0, "align_lost") - lost_before;
    if (env.drivers[0].os_beats != os_before) fail("an ordered set came with the marker, so the case is not made");
    settle();
  endtask

  task run_phase();
    blm_partner tx = env.partners[0];
    int first;
    int last;
    longint lost_before = env.model.stat(0, "align_lost");

    while (!env.model.confirmed[0]) @(stepped);
    first = tx.tx_count + 1;
    last = first + cfg.uncorrectable_limit - 1;
    for (int k = first; k <= last; k++) env.channels[0].force_mask(SEG_TAP, uncorrectable_mask(), 0, 0, k);
    $display("[%0d] %s: dir 0 transmissions %0d to %0d are uncorrectable at the tap", env.now, name, first, last);

    // Pause after the run, so that no flit follows before the aligner has the last verdict
    while (env.drivers[0].current == null || env.drivers[0].current.tx_index != last) @(stepped);
    env.drivers[0].paused = 1;
    while (env.drivers[0].current != null) @(stepped);
    wait_cycles(200);
    lost_by_run = env.model.stat(0, "align_lost") - lost_before;
    $display("[%0d] %s: dir 0 paused after the run, aligned %0d", env.now, name, env.model.aligned[0]);
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    settle();
  endtask

  task enable_phase();
    longint flits_before[NumDir];
    bit slverr;

    // Change CTRL.ENABLE only at flit boundaries with the pipeline empty
    for (int d = 0; d < NumDir; d++) pause_direction(d);
    wait_cycles(300);
    for (int d = 0; d < NumDir; d++) acquired_before[d] = env.model.stat(d, "align_acquired");
    snapshot(before_disable, taken_at);
    expect_write(RegCtrl, 32'h0);
    wait_cycles(10);
    read_reg(RegStatus, status_disabled, slverr);
    $display("[%0d] %s: CTRL.ENABLE cleared, STATUS reads %08h", env.now, name, status_disabled);

    // Send flits that the monitor must drop
    for (int d = 0; d < NumDir; d++) begin
      flits_before[d] = env.drivers[d].flits;
      env.drivers[d].paused = 0;
    end
    while (env.drivers[0].flits < flits_before[0] + DisabledFlits || env.drivers[1].flits < flits_before[1] + DisabledFlits) @(stepped);
    for (int d = 0; d < NumDir; d++) pause_direction(d);

    // Ordered sets are still watched while the bit is clear
    env.drivers[1].os_while_paused = 4;
    while (env.drivers[1].os_while_paused > 0) @(stepped);
    wait_cycles(300);
    expect_write(RegCtrl, 32'h1 << CtrlEnable);
    snapshot(after_disable, taken_at);
    $display("[%0d] %s: CTRL.ENABLE set again after %0d and %0d flits, dir 1 sent ordered sets last", env.now, name,
             env.drivers[0].flits - flits_before[0], env.drivers[1].flits - flits_before[1]);

    // Resume direction 0 at a marker and direction 1 without one
    env.drivers[0].sod_next = 1;
    env.drivers[1].sod_next = 0;
    for (int d = 0; d < NumDir; d++) env.drivers[d].paused = 0;
    wait_cycles(100);
    read_reg(RegStatus, status_enabled, slverr);
    $display("[%0d] %s: STATUS reads %08h after resuming", env.now, name, status_enabled);
  endtask

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    marker_phase();
    run_phase();
    enable_phase();
    finish_traffic();
  endtask

  virtual task check();
    string names[5] = '{"align_flit", "os_beat", "align_lost", "crc_clean", "track_new"};

    $display("%s: losses on dir 0 by the marker %0d, by the run %0d; ALIGN_LOST dir 0 %0d, dir 1 %0d; EV_ALIGN_LOST %0d",
             name, lost_by_marker, lost_by_run, env.model.stat(0, "align_lost"), env.model.stat(1, "align_lost"),
             event_count(EV_ALIGN_LOST));
    print_events();

    // Check that the stimulus made each case
    if (lost_by_marker != 1) fail($sformatf("the marker inside a flit lost alignment %0d times, expected once", lost_by_marker));
    if (lost_by_run != 1) fail($sformatf("the uncorrectable run lost alignment %0d times, expected once", lost_by_run));
    if (env.drivers[0].aborted != 1) fail($sformatf("dir 0 cut %0d flits, expected 1", env.drivers[0].aborted));

    // Only the marker and the run are reported and counted, never the cleared enable
    if (event_count(EV_ALIGN_LOST) != 2) fail($sformatf("saw %0d EV_ALIGN_LOST, expected 2", event_count(EV_ALIGN_LOST)));
    if (env.model.stat(0, "align_lost") != 2 || env.model.stat(1, "align_lost") != 0) fail("the model counts other alignment losses");

    // Clearing the enable leaves both directions unaligned, and beats are dropped until it is set
    for (int d = 0; d < NumDir; d++) begin
      if (status_disabled[8*d+:2] !== 2'b00) fail($sformatf("STATUS shows dir %0d aligned %b, confirmed %b with CTRL.ENABLE clear", d,
                                                           status_disabled[8*d], status_disabled[8*d+1]));
      foreach (names[k]) begin
        int index;
        index = counter_index(names[k]);
        if (after_disable.count[d][index] != before_disable.count[d][index]) begin
          fail($sformatf("%s dir %0d moved from %0d to %0d with CTRL.ENABLE clear", counter_map.counters[index].name, d,
                         before_disable.count[d][index], after_disable.count[d][index]));
        end
      end
      if (env.model.stat(d, "align_acquired") <= acquired_before[d]) fail($sformatf("dir %0d did not acquire after CTRL.ENABLE was set", d));
      if (status_enabled[8*d] !== 1'b1) fail($sformatf("STATUS shows dir %0d unaligned 100 cycles after resuming", d));
    end
  endtask

endclass

// Good flits with a reserved type or NAK kind. Idle flits of a quiet link are changed at the tap
// and sealed, so the monitor sees good reserved flits while the far ends see idle ones.
class blm_test_reserved_flits extends blm_test_model_base;

  localparam int FlitsPerDir = 7;

  int forged[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("reserved_flits", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 200;
  endfunction

  // Give an idle flit another type, or the reserved NAK kind when ftype is idle
  function blm_ref_code_pkg::flit_t reserved_mask(int ftype);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    if (ftype == FTYPE_IDLE) delta.nak = 2'(NAK_RSVD);
    else delta.ftype = 3'(ftype) ^ 3'(FTYPE_IDLE);
    env.code.set_header(mask, delta);
    return env.code.seal(mask);
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    while (!env.link_quiet()) @(stepped);
    wait_cycles(200);

    // Change idle flits of both directions: every reserved type, then the reserved NAK kind
    for (int d = 0; d < NumDir; d++) begin
      int first;
      first = env.partners[d].tx_count + 2;
      for (int k = 0; k < FlitsPerDir; k++) begin
        int ftype;
        ftype = (k < 6) ? 2 + k : int'(FTYPE_IDLE);
        env.sb.forged_tx[d][first + 2 * k] = 1;
        env.channels[d].force_mask(SEG_TAP, reserved_mask(ftype), 0, 0, first + 2 * k);
      end
      forged[d] = FlitsPerDir;
      $display("[%0d] %s: dir %0d idle transmissions %0d to %0d, every second one, turn reserved at the tap", env.now,
               name, d, first, first + 2 * (FlitsPerDir - 1));
    end
    while (env.channels[0].forced_masks.size() != 0 || env.channels[1].forced_masks.size() != 0) @(stepped);
    wait_cycles(300);
    stop_steps();
  endtask

  virtual task check();
    $display("%s: reserved flits dir 0 %0d, dir 1 %0d; EV_FLIT_RESERVED %0d", name, env.model.stat(0, "track_reserved"),
             env.model.stat(1, "track_reserved"), event_count(EV_FLIT_RESERVED));
    print_events();
    for (int d = 0; d < NumDir; d++) begin
      if (env.model.stat(d, "track_reserved") != forged[d]) fail($sformatf("dir %0d: the model took %0d reserved flits, %0d were sent",
                                                                         d, env.model.stat(d, "track_reserved"), forged[d]));
      expect_no_gaps(d);
      expect_complete(d);
    end
    if (event_count(EV_FLIT_RESERVED) != forged[0] + forged[1]) fail($sformatf("saw %0d EV_FLIT_RESERVED, expected %0d",
                                                                           event_count(EV_FLIT_RESERVED), forged[0] + forged[1]));
  endtask

endclass

// One symbol error in each of two interleaves, corrected at the monitor. Direction 0's errors
// are at the tap only, direction 1's before the retimer, so the far end corrects them as well.
class blm_test_two_interleaves extends blm_test_model_base;

  localparam int FlitsPerDir = 24;

  function new(virtual blm_tb_if vif);
    super.new("two_interleaves", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 300;
  endfunction

  function blm_ref_code_pkg::flit_t two_symbol_mask(int d);
    blm_ref_code_pkg::flit_t mask = '0;
    blm_ref_code_pkg::fec_decode_t decoded;
    int skipped = rng.range(Interleaves - 1);

    for (int i = 0; i < Interleaves; i++) begin
      if (i != skipped) mask[8*env.channels[d].random_byte_in(i)+:8] = env.channels[d].nonzero();
    end
    decoded = env.code.fec_decode(mask);
    if (decoded.result != FEC_CORRECTED || decoded.symbols != 2) $fatal(1, "%s: the error pattern is not two corrections", name);
    return mask;
  endfunction

  virtual task body();
    int next;

    start_steps();
    env.traffic_on = 1;
    run_until_sent(50, next);
    for (int k = 0; k < FlitsPerDir; k++) begin
      env.channels[0].queue_mask(SEG_TAP, two_symbol_mask(0));
      env.channels[1].queue_mask(SEG_TX_RETIMER, two_symbol_mask(1));
    end
    $display("[%0d] %s: %0d flits of each direction carry one error in each of two interleaves", env.now, name, FlitsPerDir);
    finish_traffic();
  endtask

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d corrected flits %0d, symbols %0d", name, d, env.model.stat(d, "crc_corrected"),
               env.model.stat(d, "fec_symbols"));
      if (env.channels[d].queued_masks.size() != 0) fail($sformatf("dir %0d sent only %0d of its masks", d,
                                                                   FlitsPerDir - env.channels[d].queued_masks.size()));
      if (env.model.stat(d, "crc_corrected") != FlitsPerDir || env.model.stat(d, "fec_symbols") != 2 * FlitsPerDir) begin
        fail($sformatf("dir %0d: %0d flits and %0d symbols corrected, expected %0d and %0d", d,
                       env.model.stat(d, "crc_corrected"), env.model.stat(d, "fec_symbols"), FlitsPerDir, 2 * FlitsPerDir));
      end
      expect_no_gaps(d);
      expect_complete(d);
    end
  endtask

endclass

function automatic blm_test_base make_cover_test(string name, virtual blm_tb_if vif);
  case (name)
    "align_loss": begin
      blm_test_align_loss test = new(vif);
      return test;
    end
    "reserved_flits": begin
      blm_test_reserved_flits test = new(vif);
      return test;
    end
    "two_interleaves": begin
      blm_test_two_interleaves test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
