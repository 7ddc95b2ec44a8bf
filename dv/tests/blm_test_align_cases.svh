// Alignment and mode cases

// ALIGN_CFG.UNCORR_LIMIT at 3 and at 0. A run of two uncorrectable flits keeps a confirmed
// alignment and a run of three loses it, and with the rule disabled a run of ten keeps it.
class blm_test_uncorr_limit extends blm_test_align_loss;

  int runs_done;
  longint lost_counts[3];
  logic [31:0] status_after[3];
  int run_lengths[3] = '{2, 3, 10};
  int limits[3] = '{3, 3, 0};

  function new(virtual blm_tb_if vif);
    super.new(vif);
    name = "uncorr_limit";
  endfunction

  task set_limit(int limit);
    expect_write(RegAlignCfg, 32'(limit));
    cfg.uncorrectable_limit = limit;
    $display("[%0d] %s: ALIGN_CFG.UNCORR_LIMIT set to %0d", env.now, name, limit);
  endtask

  // Send a run of uncorrectable flits at the tap, pause after it and read the results
  task uncorrectable_run(int index);
    blm_partner tx = env.partners[0];
    int first;
    int last;

    while (!env.model.confirmed[0]) @(stepped);
    first = tx.tx_count + 1;
    last = first + run_lengths[index] - 1;
    for (int k = first; k <= last; k++) env.channels[0].force_mask(SEG_TAP, uncorrectable_mask(), 0, 0, k);
    while (env.drivers[0].current == null || env.drivers[0].current.tx_index != last) @(stepped);
    env.drivers[0].paused = 1;
    while (env.drivers[0].current != null) @(stepped);
    wait_cycles(200);
    blm_config_reads::counter(this, 0, 12'h010, lost_counts[index]);
    blm_config_reads::register(this, RegStatus, status_after[index]);
    $display("[%0d] %s: run of %0d uncorrectable flits with limit %0d: ALIGN_LOST %0d, STATUS %04h", env.now, name,
             run_lengths[index], limits[index], lost_counts[index], status_after[index][15:0]);
    env.drivers[0].sod_next = status_after[index][0] === 1'b0;
    env.drivers[0].paused = 0;
    settle();
    runs_done++;
  endtask

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    set_limit(limits[0]);
    uncorrectable_run(0);
    uncorrectable_run(1);
    set_limit(limits[2]);
    uncorrectable_run(2);
    set_limit(8);
    finish_traffic();
  endtask

  virtual task check();
    longint expected[3] = '{0, 1, 1};
    bit aligned[3] = '{1, 0, 1};
    print_events();
    if (runs_done != 3) fail($sformatf("%0d of 3 runs done", runs_done));
    for (int k = 0; k < 3; k++) begin
      if (lost_counts[k] != expected[k]) begin
        fail($sformatf("after a run of %0d with UNCORR_LIMIT %0d ALIGN_LOST reads %0d, expected %0d", run_lengths[k], limits[k],
                       lost_counts[k], expected[k]));
      end
      if (status_after[k][0] !== aligned[k]) begin
        fail($sformatf("after a run of %0d with UNCORR_LIMIT %0d STATUS.ALIGNED0 reads %b, expected %b", run_lengths[k], limits[k],
                       status_after[k][0], aligned[k]));
      end
    end
    if (event_count(EV_ALIGN_LOST) != 1) fail($sformatf("%0d EV_ALIGN_LOST, expected 1", event_count(EV_ALIGN_LOST)));
  endtask

endclass

// Mode inputs that change while direction 0 is aligned with no ordered set: the rate alone and the
// reversal alone between flits, and the rate alone inside a flit. Each change loses alignment, is
// reported and counted, and the next marker acquires in the new mode, which STATUS then shows.
class blm_test_mode_pins extends blm_test_model_base;

  localparam int CutBeat = 2;
  localparam logic [11:0] AlignLost = 12'h010;

  bit cut_request;
  rate_e cut_rate;
  longint cut_at = -1;
  int changes;
  logic [31:0] status_lost[3];
  logic [31:0] status_back[3];
  longint lost_counts[3];
  longint events_before[3];
  longint events_after[3];
  string what[3] = '{"rate between flits", "reversal between flits", "rate inside a flit"};

  function new(virtual blm_tb_if vif);
    super.new("mode_pins", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 800;
    max_cycles = 200_000;
  endfunction

  // Cut the flit in progress after CutBeat beats and change the rate pin in the next cycle
  virtual function void on_cycle();
    blm_flit_rec rec = env.drivers[0].current;
    super.on_cycle();
    if (cut_request && rec != null && env.drivers[0].beat == CutBeat) begin
      rec.aborted = 1;
      env.drivers[0].aborted++;
      env.flit_aborted(rec, env.now);
      env.drivers[0].current = null;
      env.drivers[0].paused = 1;
      env.drivers[0].rate = cut_rate;
      cut_request = 0;
      cut_at = env.now;
    end
  endfunction

  task settle();
    wait_cycles(3000);
    while (env.partners[0].rx_state != RX_NORMAL || env.partners[1].rx_state != RX_NORMAL) @(stepped);
  endtask

  // Read the results of one change, then resume at a marker and read STATUS again
  task finish_change(int index);
    wait_cycles(50);
    blm_config_reads::register(this, RegStatus, status_lost[index]);
    blm_config_reads::counter(this, 0, AlignLost, lost_counts[index]);
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    wait_cycles(400);
    blm_config_reads::register(this, RegStatus, status_back[index]);
    events_after[index] = event_count(EV_ALIGN_LOST);
    $display("[%0d] %s: %s: STATUS %02h after the change, %02h after the marker, ALIGN_LOST %0d, EV_ALIGN_LOST %0d", env.now,
             name, what[index], status_lost[index][7:0], status_back[index][7:0], lost_counts[index],
             events_after[index] - events_before[index]);
    changes++;
    settle();
  endtask

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);

    // Change the rate pin alone between flits
    while (!env.model.confirmed[0]) @(stepped);
    events_before[0] = event_count(EV_ALIGN_LOST);
    pause_direction(0);
    wait_cycles(50);
    env.drivers[0].rate = RATE_16G;
    finish_change(0);

    // Change the reversal pin alone between flits
    while (!env.model.confirmed[0]) @(stepped);
    events_before[1] = event_count(EV_ALIGN_LOST);
    pause_direction(0);
    wait_cycles(50);
    env.drivers[0].reverse = 1;
    finish_change(1);

    // Change the rate pin alone inside a flit
    while (!env.model.confirmed[0]) @(stepped);
    events_before[2] = event_count(EV_ALIGN_LOST);
    cut_rate = RATE_24G;
    cut_request = 1;
    while (cut_request) @(stepped);
    finish_change(2);
    finish_traffic();
  endtask

  virtual task check();
    logic [4:0] modes[3] = '{{2'(RATE_16G), 1'b0, 2'(WIDTH_X4)}, {2'(RATE_16G), 1'b1, 2'(WIDTH_X4)},
                             {2'(RATE_24G), 1'b1, 2'(WIDTH_X4)}};
    print_events();
    if (changes != 3) fail($sformatf("%0d of 3 mode changes made", changes));
    if (cut_at < 0) fail("no flit was cut for the change inside a flit");
    for (int k = 0; k < 3; k++) begin
      if (status_lost[k][0] !== 1'b0) fail($sformatf("%s: STATUS reads %02h, dir 0 must be unaligned", what[k], status_lost[k][7:0]));
      if (lost_counts[k] != k + 1) fail($sformatf("%s: ALIGN_LOST reads %0d, expected %0d", what[k], lost_counts[k], k + 1));
      if (events_after[k] - events_before[k] != 1) begin
        fail($sformatf("%s: %0d EV_ALIGN_LOST, expected 1", what[k], events_after[k] - events_before[k]));
      end
      if (status_back[k][0] !== 1'b1 || status_back[k][6:2] !== modes[k]) begin
        fail($sformatf("%s: STATUS reads %02h after the marker, expected aligned in mode %05b", what[k], status_back[k][7:0], modes[k]));
      end
    end
  endtask

endclass

// A verdict other than good before confirmation loses alignment. Direction 0 cuts a flit with the
// marker of the next one, which loses alignment and acquires again at once. The first flit of that
// acquisition fails its CRC at the tap, and in a second round the second flit carries three symbol
// errors in one interleave. Each bad verdict loses alignment again and is reported, and STATUS
// shows the confirmation only after two good flits.
class blm_test_unconfirmed_loss extends blm_test_model_base;

  localparam int CutBeat = 3;

  longint lost[2];
  logic [31:0] status_lost[2];
  logic [31:0] status_confirmed;
  int bad_index[2];

  function new(virtual blm_tb_if vif);
    super.new("unconfirmed_loss", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 600;
    max_cycles = 200_000;
  endfunction

  // Cut the next flit with a marker and make flit `which` of the new acquisition bad at the tap
  task acquisition(int index, int which, error_kind_e kind);
    blm_partner tx = env.partners[0];
    longint lost_before = env.model.stat(0, "align_lost");
    longint events_before = event_count(EV_ALIGN_LOST);

    while (!env.model.confirmed[0]) @(stepped);
    pause_direction(0);
    wait_cycles(100);
    bad_index[index] = tx.tx_count + 1 + which;
    env.channels[0].force_error(SEG_TAP, kind, 0, 0, bad_index[index]);
    env.drivers[0].marker_cut_beat = CutBeat;
    env.drivers[0].paused = 0;
    while (env.drivers[0].current == null || env.drivers[0].current.tx_index != bad_index[index]) @(stepped);
    env.drivers[0].paused = 1;
    while (env.drivers[0].current != null) @(stepped);
    wait_cycles(100);
    blm_config_reads::register(this, RegStatus, status_lost[index]);
    blm_config_reads::counter(this, 0, 12'h010, lost[index]);
    $display("[%0d] %s: flit %0d of the acquisition has %s at the tap: STATUS %02h, ALIGN_LOST %0d, %0d more EV_ALIGN_LOST", env.now,
             name, which + 1, kind.name(), status_lost[index][7:0], lost[index], event_count(EV_ALIGN_LOST) - events_before);
    if (env.drivers[0].marker_cut_beat >= 0) fail($sformatf("round %0d: no flit was cut by a marker", index));
    if (env.model.stat(0, "align_lost") != lost_before + 2) fail($sformatf("the model counts %0d losses in round %0d, expected 2",
                                                                      env.model.stat(0, "align_lost") - lost_before, index));
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    wait_cycles(3000);
  endtask

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    acquisition(0, 0, ERR_CODEWORD);
    acquisition(1, 1, ERR_THREE);

    // Two good flits confirm
    while (!env.model.confirmed[0]) @(stepped);
    wait_cycles(10);
    blm_config_reads::register(this, RegStatus, status_confirmed);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    for (int k = 0; k < 2; k++) begin
      if (status_lost[k][1:0] !== 2'b00) fail($sformatf("round %0d: STATUS reads %02h after a bad flit before confirmation", k,
                                                        status_lost[k][7:0]));
      if (lost[k] != 2 * (k + 1)) fail($sformatf("round %0d: ALIGN_LOST reads %0d, expected %0d", k, lost[k], 2 * (k + 1)));
    end
    if (status_confirmed[1:0] !== 2'b11) fail($sformatf("STATUS reads %02h after two good flits", status_confirmed[7:0]));
    if (event_count(EV_ALIGN_LOST) != 4) fail($sformatf("%0d EV_ALIGN_LOST, expected 4", event_count(EV_ALIGN_LOST)));
  endtask

endclass

// Width code 3 is reserved and never acquires, neither at a marker nor after ordered sets. The
// change to it loses alignment, and the direction acquires again once the width is x4.
class blm_test_width_reserved extends blm_test_model_base;

  localparam int HiddenFlits = 6;

  logic [31:0] status_reserved;
  logic [31:0] status_back;
  longint acquired_before;
  longint acquired_during;
  longint acquired_after;
  longint lost_count;
  longint hidden_from;
  longint hidden_to;

  function new(virtual blm_tb_if vif);
    super.new("width_reserved", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 600;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    int next;
    longint flits_before;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    while (!env.model.confirmed[0]) @(stepped);

    // Change the width pin to the reserved code between flits
    pause_direction(0);
    wait_cycles(50);
    blm_config_reads::counter(this, 0, 12'h00C, acquired_before);
    env.drivers[0].width = WIDTH_RSVD;
    wait_cycles(20);

    // Send ordered sets, then flits whose first beat carries a marker
    env.drivers[0].os_while_paused = 2;
    while (env.drivers[0].os_while_paused > 0) @(stepped);
    hidden_from = env.now;
    flits_before = env.drivers[0].flits;
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    while (env.drivers[0].flits < flits_before + HiddenFlits) @(stepped);
    pause_direction(0);
    hidden_to = env.now;
    env.sb.note_lost_window(0, hidden_from, hidden_to);
    wait_cycles(50);
    blm_config_reads::register(this, RegStatus, status_reserved);
    blm_config_reads::counter(this, 0, 12'h00C, acquired_during);
    blm_config_reads::counter(this, 0, 12'h010, lost_count);
    $display("[%0d] %s: %0d flits sent at width code 3: STATUS %02h, ALIGN_ACQUIRED %0d then %0d, ALIGN_LOST %0d", env.now, name,
             HiddenFlits, status_reserved[7:0], acquired_before, acquired_during, lost_count);

    // Back to x4 at a marker
    env.drivers[0].width = WIDTH_X4;
    env.drivers[0].sod_next = 1;
    env.drivers[0].paused = 0;
    wait_cycles(300);
    blm_config_reads::register(this, RegStatus, status_back);
    blm_config_reads::counter(this, 0, 12'h00C, acquired_after);
    $display("[%0d] %s: back at x4: STATUS %02h, ALIGN_ACQUIRED %0d", env.now, name, status_back[7:0], acquired_after);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (status_reserved[0] !== 1'b0) fail($sformatf("STATUS reads %02h with width code 3, dir 0 must be unaligned", status_reserved[7:0]));
    if (acquired_during != acquired_before) fail($sformatf("ALIGN_ACQUIRED went from %0d to %0d with width code 3", acquired_before, acquired_during));
    if (lost_count != 1) fail($sformatf("ALIGN_LOST reads %0d, expected 1 for the change to width code 3", lost_count));
    if (status_back[0] !== 1'b1 || status_back[3:2] !== 2'(WIDTH_X4)) fail($sformatf("STATUS reads %02h back at x4", status_back[7:0]));
    if (acquired_after != acquired_before + 1) fail($sformatf("ALIGN_ACQUIRED reads %0d back at x4, expected %0d", acquired_after, acquired_before + 1));
  endtask

endclass

// A long outage of both directions with CTRL.ENABLE clear while the link runs on. Each far end is
// 800 flits ahead when the monitor sees the link again, which reads as behind the highest sequence,
// so only the rule that a long outage always takes the far end's acknowledgement places the
// streams. Both must deliver again after one realign gap each.
class blm_test_long_outage extends blm_test_model_base;

  localparam int OutageFlits = 800;

  int outage_start[NumDir];
  int outage_end[NumDir];
  longint delivered_at_enable[NumDir];
  longint delivered_after[NumDir];
  longint realign_events[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("long_outage", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1500;
    max_cycles = 300_000;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(150, next);
    while (!env.model.confirmed[0] || !env.model.confirmed[1]) @(stepped);

    // Clear the enable with the link paused, then let both directions run on unseen
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    expect_write(RegCtrl, 32'h0);
    for (int d = 0; d < NumDir; d++) begin
      outage_start[d] = env.partners[d].tx_next_abs;
      env.drivers[d].paused = 0;
    end
    while (env.partners[0].tx_next_abs < outage_start[0] + OutageFlits || env.partners[1].tx_next_abs < outage_start[1] + OutageFlits) begin
      @(stepped);
    end
    pause_direction(0);
    pause_direction(1);
    for (int d = 0; d < NumDir; d++) outage_end[d] = env.partners[d].tx_next_abs;
    wait_cycles(300);

    // Set it again and resume at a marker
    expect_write(RegCtrl, 32'h1 << CtrlEnable);
    for (int d = 0; d < NumDir; d++) begin
      delivered_at_enable[d] = env.sb.delivered[d];
      env.drivers[d].sod_next = 1;
      env.drivers[d].paused = 0;
    end
    $display("[%0d] %s: CTRL.ENABLE set again after dir 0 sent %0d to %0d and dir 1 sent %0d to %0d unseen", env.now, name,
             outage_start[0] % SeqMod, (outage_end[0] - 1) % SeqMod, outage_start[1] % SeqMod, (outage_end[1] - 1) % SeqMod);
    run_until_sent(outage_end[0] - env.partners[0].tx_next_abs + env.partners[0].new_payload_count + 200, next);
    for (int d = 0; d < NumDir; d++) delivered_after[d] = env.sb.delivered[d] - delivered_at_enable[d];
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    for (int d = 0; d < NumDir; d++) begin
      realign_events[d] = 0;
      foreach (seen_events[k]) if (seen_events[k].ev.code == EV_GAP_REALIGN && seen_events[k].ev.dir == d) realign_events[d]++;
      $display("%s: dir %0d delivered %0d flits in the 200 after the outage, %0d EV_GAP_REALIGN", name, d, delivered_after[d],
               realign_events[d]);
      if (outage_end[d] - outage_start[d] < OutageFlits) fail($sformatf("dir %0d sent only %0d flits unseen", d, outage_end[d] - outage_start[d]));
      if (delivered_after[d] < 150) fail($sformatf("dir %0d delivered %0d flits in the 200 after the outage", d, delivered_after[d]));
      if (realign_events[d] != 1) fail($sformatf("dir %0d reported %0d EV_GAP_REALIGN, expected 1", d, realign_events[d]));
    end
  endtask

endclass

// Beat 0 of a flit, with its start-of-data marker, driven in the flush cycle. PCS beats in the
// flush cycle are ignored, so the marker does not acquire and the flit is not seen. Direction 0
// acquires at its next ordered set instead.
class blm_test_flush_sod_beat extends blm_test_model_base;

  longint sod_in_flush;
  int cut_seq = -1;
  int acquired_near[$];
  longint first_acquired = -1;

  function new(virtual blm_tb_if vif);
    super.new("flush_sod_beat", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 300;
    for (int d = 0; d < NumDir; d++) cfg.os_interval[d] = 8;
    max_cycles = 60_000;
  endfunction

  virtual function void on_cycle();
    super.on_cycle();
    if (env.now == env.flush_at && vif.pcs_lmon_valid[0] === 1'b1 && vif.pcs_lmon_sod[0] === 1'b1) begin
      sod_in_flush++;
      if (env.drivers[0].current != null) cut_seq = env.drivers[0].current.abs_seq;
    end
  endfunction

  virtual task body();
    bit slverr;
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    pause_direction(1);
    pause_direction(0);
    wait_cycles(300);

    // The write's setup phase starts in this cycle, so the flush falls two cycles later, where the
    // full credit puts beat 0 of the next flit
    fork
      begin
        @(stepped);
        env.drivers[0].sod_next = 1;
        env.drivers[0].credit = 17;
        env.drivers[0].paused = 0;
      end
    join_none
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr, 4'hF, 1);
    if (slverr) fail("the flush write completes with pslverr");
    wait_cycles(400);
    foreach (seen_events[k]) begin
      if (seen_events[k].ev.code != EV_ALIGN_ACQUIRED || seen_events[k].ev.dir != 0 || longint'(seen_events[k].ev.ts) < env.flush_at) continue;
      if (first_acquired < 0) first_acquired = seen_events[k].ev.ts;
    end
    $display("[%0d] %s: flush at %0d with %0d marker beats of dir 0 (flit %0d); first EV_ALIGN_ACQUIRED of dir 0 after it at %0d", env.now,
             name, env.flush_at, sod_in_flush, cut_seq % SeqMod, first_acquired);
    env.drivers[1].paused = 0;
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (sod_in_flush != 1) fail($sformatf("%0d marker beats of dir 0 in the flush cycle, expected 1", sod_in_flush));
    if (first_acquired >= 0 && first_acquired <= env.flush_at + 2) begin
      fail($sformatf("dir 0 acquired at %0d on the marker of the flush cycle %0d", first_acquired, env.flush_at));
    end
  endtask

endclass

// Start-of-data markers and ordered sets at flit boundaries while direction 0 is aligned and
// confirmed. Neither is inside a flit, so alignment is kept and no acquisition is counted.
class blm_test_sod_aligned extends blm_test_model_base;

  localparam int Rounds = 4;

  longint acquired[2];
  longint lost[2];
  logic [31:0] status_after[Rounds];

  function new(virtual blm_tb_if vif);
    super.new("sod_aligned", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 500;
    max_cycles = 100_000;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    while (!env.model.confirmed[0]) @(stepped);
    blm_config_reads::counter(this, 0, 12'h00C, acquired[0]);
    blm_config_reads::counter(this, 0, 12'h010, lost[0]);

    // Resume after each pause at a marker, every second time behind ordered sets
    for (int round = 0; round < Rounds; round++) begin
      pause_direction(0);
      wait_cycles(20);
      if (round % 2 == 1) begin
        env.drivers[0].os_while_paused = 2;
        while (env.drivers[0].os_while_paused > 0) @(stepped);
      end
      env.drivers[0].sod_next = 1;
      env.drivers[0].paused = 0;
      wait_cycles(200);
      blm_config_reads::register(this, RegStatus, status_after[round]);
    end
    blm_config_reads::counter(this, 0, 12'h00C, acquired[1]);
    blm_config_reads::counter(this, 0, 12'h010, lost[1]);
    $display("[%0d] %s: %0d markers at flit boundaries: ALIGN_ACQUIRED %0d to %0d, ALIGN_LOST %0d to %0d", env.now, name, Rounds,
             acquired[0], acquired[1], lost[0], lost[1]);
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (acquired[1] != acquired[0]) fail($sformatf("ALIGN_ACQUIRED went from %0d to %0d at markers between flits", acquired[0], acquired[1]));
    if (lost[1] != lost[0]) fail($sformatf("ALIGN_LOST went from %0d to %0d at markers between flits", lost[0], lost[1]));
    foreach (status_after[k]) begin
      if (status_after[k][1:0] !== 2'b11) fail($sformatf("STATUS reads %02h after marker %0d between flits", status_after[k][7:0], k));
    end
  endtask

endclass

// STATUS with CTRL.ENABLE clear: both directions unaligned, with the width, reversal and rate of
// their last acquisition kept, as after any other loss of alignment
class blm_test_disable_status_mode extends blm_test_model_base;

  logic [31:0] status_before;
  logic [31:0] status_disabled;

  function new(virtual blm_tb_if vif);
    super.new("disable_status_mode", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 400;
    cfg.set_mode(0, WIDTH_X2, 1, RATE_16G);
    cfg.set_mode(1, WIDTH_X1, 0, RATE_24G);
    max_cycles = 200_000;
  endfunction

  virtual task body();
    int next;
    start_steps();
    env.traffic_on = 1;
    run_until_sent(50, next);
    while (!env.model.confirmed[0] || !env.model.confirmed[1]) @(stepped);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(100);
    blm_config_reads::register(this, RegStatus, status_before);
    expect_write(RegCtrl, 32'h0);
    wait_cycles(10);
    blm_config_reads::register(this, RegStatus, status_disabled);
    expect_write(RegCtrl, 32'h1 << CtrlEnable);
    $display("[%0d] %s: STATUS reads %04h before CTRL.ENABLE is cleared and %04h after", env.now, name, status_before[15:0],
             status_disabled[15:0]);
    for (int d = 0; d < NumDir; d++) begin
      env.drivers[d].sod_next = 1;
      env.drivers[d].paused = 0;
    end
    finish_traffic();
  endtask

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      if (status_before[8*d+:2] !== 2'b11) fail($sformatf("dir %0d was not confirmed before CTRL.ENABLE was cleared", d));
      if (status_disabled[8*d+:2] !== 2'b00) fail($sformatf("STATUS shows dir %0d aligned with CTRL.ENABLE clear", d));
      if (status_disabled[8*d+2+:5] !== status_before[8*d+2+:5]) begin
        fail($sformatf("STATUS mode of dir %0d reads %05b with CTRL.ENABLE clear, %05b as last acquired", d, status_disabled[8*d+2+:5],
                       status_before[8*d+2+:5]));
      end
    end
  endtask

endclass

// Random ordered-set and start-of-data flags in every cycle with valid low, at 8 and 16 Gb/s with
// symbol errors on every segment. Those flags belong to no beat, so the link is tracked and
// rebuilt exactly as the model predicts without them, with one acquisition per direction.
class blm_test_invalid_flags extends blm_test_model_base;

  longint flagged[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("invalid_flags", vif);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 600;
    cfg.invalid_noise = 1;
    cfg.set_mode(0, WIDTH_X4, 0, RATE_8G);
    cfg.set_mode(1, WIDTH_X2, 1, RATE_16G);
    for (int d = 0; d < NumDir; d++) begin
      cfg.error_ppm[d][SEG_TX_RETIMER] = 5000;
      cfg.error_ppm[d][SEG_TAP] = 5000;
      cfg.error_ppm[d][SEG_RETIMER_RX] = 5000;
    end
    max_cycles = 300_000;
  endfunction

  virtual function void on_cycle();
    super.on_cycle();
    for (int d = 0; d < NumDir; d++) begin
      if (vif.pcs_lmon_valid[d] === 1'b0 && (vif.pcs_lmon_os[d] === 1'b1 || vif.pcs_lmon_sod[d] === 1'b1)) flagged[d]++;
    end
  endfunction

  virtual task body();
    start_steps();
    env.traffic_on = 1;
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: dir %0d drove %0d cycles with a flag and valid low, acquired %0d times, lost alignment %0d times", name, d,
               flagged[d], env.model.stat(d, "align_acquired"), env.model.stat(d, "align_lost"));
      if (flagged[d] < 1000) fail($sformatf("dir %0d drove only %0d flagged cycles with valid low", d, flagged[d]));
      if (env.model.stat(d, "align_acquired") != 1 || env.model.stat(d, "align_lost") != 0) begin
        fail($sformatf("dir %0d acquired %0d times and lost alignment %0d times, expected once and never", d,
                       env.model.stat(d, "align_acquired"), env.model.stat(d, "align_lost")));
      end
    end
  endtask

endclass

// The run of uncorrectable flits that loses a confirmed alignment counts consecutive
// FLIT_UNCORRECTABLE verdicts only. With UNCORR_LIMIT at 3, two uncorrectable flits, a flit with
// a CRC error, two more uncorrectable flits, a miscorrected flit and two more keep alignment,
// and three in a row then lose it.
class blm_test_uncorr_run_break extends blm_test_align_loss;

  localparam int Limit = 3;

  // Verdicts of the run in order: 0 uncorrectable, 1 CRC error, 2 miscorrected
  int pattern[9] = '{0, 0, 1, 0, 0, 2, 0, 0, 1};
  logic [31:0] status_mixed;
  logic [31:0] status_three;
  longint lost_mixed;
  longint lost_three;

  function new(virtual blm_tb_if vif);
    super.new(vif);
    name = "uncorr_run_break";
  endfunction

  // Two errors in interleave 1 that the decoder takes for one error in byte 40
  function blm_ref_code_pkg::flit_t miscorrection_mask();
    blm_ref_code_pkg::flit_t mask = '0;
    byte unsigned v = 8'h5A;
    byte unsigned p0 = env.code.alpha_power(env.channels[0].degree_of(40));
    byte unsigned p1 = env.code.alpha_power(env.channels[0].degree_of(100));
    byte unsigned p2 = env.code.alpha_power(env.channels[0].degree_of(160));
    byte unsigned e1 = env.code.gf_div(env.code.gf_mul(v, p0 ^ p2), p1 ^ p2);
    mask[8*100+:8] = e1;
    mask[8*160+:8] = e1 ^ v;
    return mask;
  endfunction

  // Lay the verdicts of a pattern on the next transmissions, pause after the last and read
  task run_pattern(int kinds[$], output longint lost, output logic [31:0] status);
    blm_partner tx = env.partners[0];
    int first;
    while (!env.model.confirmed[0]) @(stepped);
    first = tx.tx_count + 1;
    foreach (kinds[k]) begin
      case (kinds[k])
        0: env.channels[0].force_mask(SEG_TAP, uncorrectable_mask(), 0, 0, first + k);
        1: env.channels[0].force_error(SEG_TAP, ERR_CODEWORD, 0, 0, first + k);
        default: env.channels[0].force_mask(SEG_TAP, miscorrection_mask(), 0, 0, first + k);
      endcase
    end
    while (env.drivers[0].current == null || env.drivers[0].current.tx_index != first + kinds.size() - 1) @(stepped);
    env.drivers[0].paused = 1;
    while (env.drivers[0].current != null) @(stepped);
    wait_cycles(200);
    blm_config_reads::counter(this, 0, 12'h010, lost);
    blm_config_reads::register(this, RegStatus, status);
    env.drivers[0].sod_next = status[0] === 1'b0;
    env.drivers[0].paused = 0;
    settle();
  endtask

  virtual task body();
    int mixed[$];
    int three[$] = '{0, 0, 0};
    int next;
    foreach (pattern[k]) mixed.push_back(pattern[k]);
    start_steps();
    env.traffic_on = 1;
    run_until_sent(100, next);
    expect_write(RegAlignCfg, Limit);
    cfg.uncorrectable_limit = Limit;
    run_pattern(mixed, lost_mixed, status_mixed);
    $display("[%0d] %s: runs of two uncorrectable flits broken by other bad verdicts: ALIGN_LOST %0d, STATUS %02h", env.now, name,
             lost_mixed, status_mixed[7:0]);
    run_pattern(three, lost_three, status_three);
    $display("[%0d] %s: three uncorrectable flits in a row: ALIGN_LOST %0d, STATUS %02h", env.now, name, lost_three, status_three[7:0]);
    expect_write(RegAlignCfg, 8);
    cfg.uncorrectable_limit = 8;
    finish_traffic();
  endtask

  virtual task check();
    print_events();
    if (env.model.stat(0, "crc_miscorrected") == 0 || env.model.stat(0, "crc_error") == 0) fail("the run held no miscorrected or CRC error verdict");
    if (lost_mixed != 0 || status_mixed[1:0] !== 2'b11) begin
      fail($sformatf("runs broken by other bad verdicts lost alignment: ALIGN_LOST %0d, STATUS %02h", lost_mixed, status_mixed[7:0]));
    end
    if (lost_three != 1 || status_three[0] !== 1'b0) begin
      fail($sformatf("three uncorrectable flits in a row: ALIGN_LOST %0d, STATUS %02h, expected a loss", lost_three, status_three[7:0]));
    end
  endtask

endclass
