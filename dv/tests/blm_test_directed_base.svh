// Directed test helpers

// One value per counter and direction, in the order of blm_counter_map
class blm_count_set;
  longint count[NumDir][32];
endclass

// Event presented on lmon_host_event, with the cycle it was shown in
class blm_seen_event;
  event_t ev;
  longint at;
endclass

class blm_test_directed_base extends blm_test_base;

  // Background stepping with per-cycle monitors
  bit stepping;
  event stepped;
  blm_seen_event seen_events[$];
  bit irq_at[longint];
  longint sod_beats[NumDir];
  int hold_max[NumDir];

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
  endfunction

  virtual function void on_cycle();
  endfunction

  // Step every cycle until asked to stop, so that no cycle is skipped or stepped twice
  bit stop_request;
  event loop_exited;

  task step_loop();
    forever begin
      @(negedge vif.clk);
      env.cycle_step();
      monitor_pins();
      on_cycle();
      ->stepped;
      if (stop_request) break;
    end
    stepping = 0;
    ->loop_exited;
  endtask

  function void monitor_pins();
    blm_seen_event seen;
    if (vif.released !== 1'b1) return;
    if (vif.lmon_host_event.valid === 1'b1) begin
      seen = new();
      seen.ev = vif.lmon_host_event;
      seen.at = env.now;
      seen_events.push_back(seen);
    end
    irq_at[env.now] = vif.lmon_host_irq;
    if (irq_at.exists(env.now - 4096)) irq_at.delete(env.now - 4096);
    for (int d = 0; d < NumDir; d++) begin
      if (vif.pcs_lmon_valid[d] && vif.pcs_lmon_sod[d]) sod_beats[d]++;
      if (env.partners[1-d].held.num() > hold_max[d]) hold_max[d] = env.partners[1-d].held.num();
    end
  endfunction

  task start_steps();
    stepping = 1;
    stop_request = 0;
    fork
      step_loop();
    join_none
  endtask

  // Return in the cycle of the last step, so the caller steps on from the next one
  task stop_steps();
    stop_request = 1;
    @(loop_exited);
  endtask

  task wait_cycles(longint count);
    repeat (count) @(stepped);
  endtask

  // APB access helpers

  task read_reg(logic [11:0] addr, output logic [31:0] data, output bit slverr, input bit now = 0);
    env.apb.transfer(0, addr, '0, '0, data, slverr, now);
  endtask

  task write_reg(logic [11:0] addr, logic [31:0] data, output bit slverr, input logic [3:0] strb = 4'hF,
                 input bit now = 0, input bit chained = 0);
    logic [31:0] unused;
    env.apb.transfer(1, addr, data, strb, unused, slverr, now, chained);
  endtask

  task expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    bit slverr;
    read_reg(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("%s: read 0x%03h completes with pslverr", what, addr));
    if (data !== expected) fail($sformatf("%s: 0x%03h reads %08h, expected %08h", what, addr, data, expected));
  endtask

  task expect_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    bit slverr;
    write_reg(addr, data, slverr, strb);
    if (slverr !== 1'b0) fail($sformatf("write 0x%03h with data %08h completes with pslverr", addr, data));
  endtask

  // Take a snapshot and read every counter of both directions
  blm_counter_map counter_map = new();

  task snapshot(output blm_count_set values, output longint taken_at, input bit clear = 0);
    logic [31:0] low;
    logic [31:0] high;
    bit slverr;

    values = new();
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot) | (clear << CtrlClearStats), slverr);
    if (slverr) fail("snapshot write completes with pslverr");
    taken_at = env.apb.last_ts;
    foreach (counter_map.counters[k]) begin
      for (int d = 0; d < NumDir; d++) begin
        logic [11:0] base = RegStatsDir + RegStatsStride * d + counter_map.counters[k].offset;
        read_reg(base, low, slverr);
        high = 0;
        if (counter_map.counters[k].wide) read_reg(base + 12'h4, high, slverr);
        values.count[d][k] = {high, low};
      end
    end
  endtask

  function int counter_index(string model_name);
    foreach (counter_map.counters[k]) if (counter_map.counters[k].model_name == model_name) return k;
    $fatal(1, "no counter %s", model_name);
  endfunction

  // Empty the event log, clear the interrupt causes and the counters, and start the
  // environment's own event-log and interrupt bookkeeping again. Call it with the link paused.
  task restart_reporting();
    logic [31:0] count;
    bit slverr;

    read_reg(RegEvlogStatus, count, slverr);
    repeat (count[4:0]) write_reg(RegEvlogPop, 32'h0, slverr);
    expect_read(RegEvlogStatus, 32'h0, "event log after emptying it");
    expect_write(RegIrqStatus, 32'hFF);
    expect_write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlClearStats));
    env.sb.presented = 0;
    env.sb.logged.delete();
    for (int d = 0; d < NumDir; d++) env.sb.gap_marker_count[d] = 0;
  endtask

  // Pause one direction at its next flit boundary
  task pause_direction(int d);
    env.drivers[d].paused = 1;
    while (env.drivers[d].current != null) @(stepped);
  endtask

  // Selective hold of exactly 32 flits: flit lost is dropped on the transmitter-to-retimer
  // segment, the transmitter stops after lost+32, and resumes with the replay once the NAK is in.
  // With extra_copies the replay is sent that many more times back to back.
  longint replay_shown_at;

  task hold32(int d, int lost, int extra_copies = 0, int hold = 32);
    blm_partner tx = env.partners[d];
    blm_partner rx = env.partners[1-d];
    blm_replay_entry copy;
    longint waited;

    env.channels[d].force_error(SEG_TX_RETIMER, ERR_TWO, lost);
    while (tx.tx_next_abs < lost + hold + 1) begin
      @(stepped);
    end
    env.drivers[d].paused = 1;
    $display("[%0d] %s: dir %0d stops after flit %0d and waits for the NAK of %0d", env.now, name, d,
             (lost + hold) % SeqMod, lost % SeqMod);

    // Wait for the NAK while the far receiver holds the rest
    waited = 0;
    while (tx.replay_queue.size() == 0) begin
      @(stepped);
      if (++waited > 20_000) begin
        fail($sformatf("no NAK for flit %0d within 20,000 cycles", lost % SeqMod));
        break;
      end
    end
    if (tx.replay_queue.size() > 0 && tx.replay_queue[0].abs_seq != lost) begin
      fail($sformatf("dir %0d replays %0d first, expected %0d", d, tx.replay_queue[0].abs_seq % SeqMod, lost % SeqMod));
    end

    // Queue back-to-back copies of the replay
    for (int k = 0; k < extra_copies && tx.replay_queue.size() > 0; k++) begin
      copy = new();
      copy.abs_seq = tx.replay_queue[0].abs_seq;
      copy.cause = tx.replay_queue[0].cause;
      copy.nak_seq = tx.replay_queue[0].nak_seq;
      copy.nak_ts = tx.replay_queue[0].nak_ts;
      copy.nak_seen = tx.replay_queue[0].nak_seen;
      tx.replay_queue.push_front(copy);
    end
    $display("[%0d] %s: far receiver holds %0d flits, replay of %0d queued (%0d copies)", env.now, name,
             rx.held.num(), lost % SeqMod, 1 + extra_copies);
    env.drivers[d].paused = 0;

    // Note when the replay leaves the PCS driver
    while (env.drivers[d].current == null || env.drivers[d].current.abs_seq != lost) @(stepped);
    replay_shown_at = env.now;
  endtask

  // Build a tap mask that renames a flit from old_seq to new_seq. The FEC is linear, so the
  // mask carries its own check symbols and the flit stays FEC clean with a failing CRC.
  function blm_ref_code_pkg::flit_t rename_mask(int old_seq, int new_seq);
    blm_ref_code_pkg::flit_t mask = '0;
    link_hdr_t delta = '0;
    delta.seq = WireSeqW'(old_seq ^ new_seq);
    env.code.set_header(mask, delta);
    return env.code.fec_encode(mask);
  endfunction

  // Hide `flits` transmissions of a direction from the monitor while the link keeps running. Each
  // one, idle flits included, fails its CRC at the tap only, with an error pattern that the FEC
  // cannot see, so the aligner stays confirmed and every hidden flit counts as a bad flit.
  longint outage_begin;
  longint outage_end;
  int outage_flits;

  task monitor_outage(int d, int flits);
    blm_partner tx = env.partners[d];
    int first = tx.tx_count + 1;

    for (int k = 0; k < flits; k++) env.channels[d].force_error(SEG_TAP, ERR_CODEWORD, 0, 0, first + k);
    if (flits > 256) begin
      env.sb.allow_realign(d);
      env.sb.shadow.allow_realign(d);
    end
    while (tx.tx_count <= first) @(stepped);
    outage_begin = env.now;
    $display("[%0d] %s: dir %0d monitor outage of %0d flits starts", env.now, name, d, flits);
    while (tx.tx_count < first + flits || (env.drivers[d].current != null && env.drivers[d].current.tx_index < first + flits)) begin
      @(stepped);
    end
    outage_end = env.now;
    outage_flits = flits - env.channels[d].forced.size();
    $display("[%0d] %s: dir %0d monitor outage ends after %0d cycles, %0d flits went to the far end only", env.now,
             name, d, outage_end - outage_begin, outage_flits);
  endtask

  function longint event_count(event_code_e code);
    return env.sb.events_seen.exists(code) ? env.sb.events_seen[code] : 0;
  endfunction

  // Check that a direction shows no lost, overflow or realign gap
  function void expect_no_gaps(int d);
    for (int r = GAP_LOST; r <= GAP_REALIGN; r++) begin
      if (env.sb.gap_seqs[d][r] != 0) begin
        fail($sformatf("dir %0d shows %0d %s gap positions", d, env.sb.gap_seqs[d][r], reason_name(gap_reason_e'(r))));
      end
    end
  endfunction

  function void expect_complete(int d);
    if (env.sb.delivered[d] != env.partners[1-d].accepted_count) begin
      fail($sformatf("dir %0d delivered %0d flits, the far end accepted %0d", d, env.sb.delivered[d],
                     env.partners[1-d].accepted_count));
    end
  endfunction

endclass
