// Checker groups at a flush

// Both directions at x4 with a beat every cycle, 3% of flits bad at the monitor alone, and 150
// flushes at random moments of the traffic. After every flush the monitor must seed both
// directions again from the sequence numbers it sees next. The checker applies no group from the
// flush cycle on, so check_trig_txn, which shows a group's headers in the cycle after it is first
// applied, must stay empty until flits from after the flush can reach the checker. The bound
// checkers catch an applied order time that falls.
class blm_test_flush_groups extends blm_test_directed_base;

  localparam int Flushes = 150;

  // Cycles after the flush in which no header may be shown. A flit from after the flush has at
  // most just completed its lane beats by then. The first cycle is left out, so that a group
  // applied just before the flush is never mistaken for a late one.
  localparam int QuietFirst = 2;
  localparam int QuietLast = 12;

  // Cycles after a flush within which both directions must deliver again
  localparam int RestartCycles = 1000;

  longint flush_cycle = -1;
  int long_gaps;
  int flushes;
  int late_headers[NumDir];
  longint first_late[NumDir];
  longint delivered_at_flush[NumDir];
  int restarted[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("flush_groups", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 1 << 30;
    cfg.density = 100;
    cfg.fill = 95;
    for (int d = 0; d < NumDir; d++) begin
      cfg.set_mode(d, WIDTH_X4, 0, RATE_24G);
      cfg.beat_every_cycle[d] = 1;
      cfg.error_ppm[d][SEG_TAP] = 30_000;
      cfg.os_interval[d] = 20;
      first_late[d] = -1;
    end
    cfg.kind_enable = '{0, 0, 1, 1, 0, 0};
    max_cycles = 600_000;
  endfunction

  // Count headers shown in the quiet cycles after each flush
  virtual function void on_cycle();
    if (flush_cycle < 0 || env.now < flush_cycle + QuietFirst || env.now > flush_cycle + QuietLast) return;
    for (int d = 0; d < NumDir; d++) begin
      txn_slots_t shown = $root.blm_tb_top.u_dut.check_trig_txn[d];
      int count = $countones(shown.valid);
      if (count == 0) continue;
      if (first_late[d] < 0) first_late[d] = env.now;
      late_headers[d] += count;
      $display("[%0d] %s: dir %0d shows %0d headers %0d cycles after the flush at %0d", env.now, name, d, count,
               env.now - flush_cycle, flush_cycle);
    end
  endfunction

  virtual task body();
    bit slverr;

    start_steps();
    env.traffic_on = 1;
    wait_cycles(2000);
    for (int k = 0; k < Flushes; k++) begin
      int gap = rng.range(1500, 100);
      wait_cycles(gap);

      // Check that both directions delivered again after a flush that had time for it
      if (k > 0 && gap >= RestartCycles) long_gaps++;
      for (int d = 0; d < NumDir; d++) begin
        if (k > 0 && gap >= RestartCycles && env.sb.delivered[d] > delivered_at_flush[d]) restarted[d]++;
        delivered_at_flush[d] = env.sb.delivered[d];
      end
      write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFlush), slverr);
      if (slverr !== 1'b0) fail("the flush write completes with pslverr");
      flush_cycle = env.apb.last_ts + 1;
      flushes++;
      $display("[%0d] %s: flush %0d of %0d in cycle %0d", env.now, name, flushes, Flushes, flush_cycle);
    end
    wait_cycles(2000);

    // Count from zero again once the link is paused, because a flush may drop the counts of the
    // flits in its pipeline
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    for (int d = 0; d < NumDir; d++) env.partners[d].txn.generate_new = 0;
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    $display("%s: %0d flushes, %0d of them followed by %0d cycles or more; dir 0 delivered again after %0d of those, dir 1 after %0d",
             name, flushes, long_gaps, RestartCycles, restarted[0], restarted[1]);
    if (flushes != Flushes) fail($sformatf("%0d of %0d flushes written", flushes, Flushes));
    for (int d = 0; d < NumDir; d++) begin
      if (restarted[d] != long_gaps) fail($sformatf("dir %0d delivered nothing within %0d cycles after %0d flushes", d, RestartCycles, long_gaps - restarted[d]));
      if (late_headers[d] != 0) begin
        fail($sformatf("dir %0d: %0d headers shown on check_trig_txn %0d to %0d cycles after a flush, first at %0d", d,
                       late_headers[d], QuietFirst, QuietLast, first_late[d]));
      end
    end
  endtask

endclass

function automatic blm_test_base make_flush_groups_test(string name, virtual blm_tb_if vif);
  case (name)
    "flush_groups": begin
      blm_test_flush_groups test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
