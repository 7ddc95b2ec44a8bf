// PCS driver of one direction

typedef class blm_env;

class blm_retrain;
  width_e width;
  bit reverse;
  rate_e rate;
  int os_before;
  int os_after;
  int abort_beat;
endclass

class blm_pcs_driver;

  int dir;
  blm_tb_cfg cfg;
  virtual blm_tb_if vif;
  blm_env env;
  blm_rng rng;

  // Mode on the pins
  width_e width;
  bit reverse;
  rate_e rate;

  int credit;
  blm_flit_rec current;
  int beat;
  int os_left;
  blm_retrain pending[$];
  blm_retrain active;
  bit mode_switched;
  bit sod_next;
  int flits_since_os;
  bit running;
  bit paused;

  // Beat of the current flit at which a new flit starts with a start-of-data marker, or -1
  int marker_cut_beat = -1;

  // Ordered-set beats still to send while paused
  int os_while_paused;

  // Send a data beat of noise with a start-of-data marker in every cycle, whatever the rate
  bit marker_flood;

  // Totals
  longint flits;
  longint os_beats;
  longint valid_cycles;
  longint cycles;
  int retrains;
  int aborted;

  function new(int dir, blm_tb_cfg cfg, virtual blm_tb_if vif, blm_env env);
    this.dir = dir;
    this.cfg = cfg;
    this.vif = vif;
    this.env = env;
    rng = new(cfg.seed, $sformatf("pcs %0d", dir));
    width = cfg.width[dir];
    reverse = cfg.reverse[dir];
    rate = cfg.rate[dir];
    credit = rng.range(16);
    sod_next = 1;

    // Send training ordered sets first
    os_left = 4;
  endfunction

  function int lanes();
    return 1 << width;
  endfunction

  function int beats_per_flit();
    return 32 / lanes();
  endfunction

  function void schedule_retrain(width_e new_width, bit new_reverse, rate_e new_rate,
                                 int os_before = 16, int os_after = 16, int abort_beat = -1);
    blm_retrain entry = new();
    entry.width = new_width;
    entry.reverse = new_reverse;
    entry.rate = new_rate;
    entry.os_before = os_before;
    entry.os_after = os_after;
    entry.abort_beat = abort_beat;
    pending.push_back(entry);
  endfunction

  function bit idle();
    return current == null && active == null && pending.size() == 0 && os_left == 0;
  endfunction

  // Stripe one beat of a flit over the active lanes
  function logic [PcsW-1:0] stripe(blm_ref_code_pkg::flit_t flit, int beat_index);
    logic [PcsW-1:0] data;
    int n = lanes();
    int first = 8 * n * beat_index;
    int logical;
    int physical;

    for (int w = 0; w < PcsW / 32; w++) data[32*w+:32] = rng.word();
    for (int k = 0; k < 8 * n; k++) begin
      logical = k % n;
      physical = reverse ? n - 1 - logical : logical;
      data[64*physical+8*(k/n)+:8] = flit[8*(first+k)+:8];
    end
    return data;
  endfunction

  function logic [PcsW-1:0] noise();
    logic [PcsW-1:0] data;
    for (int w = 0; w < PcsW / 32; w++) data[32*w+:32] = rng.word();
    return data;
  endfunction

  function void drive(bit valid, bit os, bit sod, logic [PcsW-1:0] data);
    vif.pcs_lmon_valid[dir] = valid;
    vif.pcs_lmon_os[dir] = os;
    vif.pcs_lmon_sod[dir] = sod;
    vif.pcs_lmon_data[dir] = data;
    vif.pcs_lmon_width[dir] = width;
    vif.pcs_lmon_reverse[dir] = reverse;
    vif.pcs_lmon_rate[dir] = rate;
  endfunction

  function void send_os();
    drive(1, 1, 0, noise());
    os_beats++;
    flits_since_os = 0;
  endfunction

  // Send one retraining ordered set, switching the mode halfway
  function void retrain_beat();
    send_os();
    if (os_left > 0) os_left--;
    if (os_left > 0) return;
    if (!mode_switched) begin
      width = active.width;
      reverse = active.reverse;
      rate = active.rate;
      mode_switched = 1;
      os_left = active.os_after;
      return;
    end
    active = null;
    sod_next = 1;
    retrains++;
  endfunction

  function void start_retrain();
    active = pending.pop_front();
    mode_switched = 0;
    os_left = active.os_before;
    if (cfg.verbose) begin
      $display("[%0d] pcs %0d: retrain to x%0d%s %0dG", vif.ts, dir, 1 << active.width,
               pick(active.reverse, " reversed", ""), 8 * (active.rate + 1));
    end
  endfunction

  function void step(longint now);
    bit valid;
    bit cut_by_marker = 0;

    cycles++;
    if (marker_flood) begin
      drive(1, 0, 1, noise());
      valid_cycles++;
      return;
    end

    credit += 5 * (int'(rate) + 1);
    valid = credit >= 17;
    if (valid) credit -= 17;
    if (cfg.beat_every_cycle[dir]) valid = 1;

    if (!valid) begin
      drive(0, cfg.invalid_noise && rng.range(1), cfg.invalid_noise && rng.range(1), vif.pcs_lmon_data[dir]);
      return;
    end
    valid_cycles++;

    // Cut the flit short for an aborting retrain
    if (current != null && pending.size() > 0 && pending[0].abort_beat >= 0
        && beat == pending[0].abort_beat) begin
      current.aborted = 1;
      aborted++;
      env.flit_aborted(current, now);
      current = null;
      start_retrain();
    end

    // Cut the flit short with the marker of the next one
    if (current != null && marker_cut_beat > 0 && beat == marker_cut_beat) begin
      current.aborted = 1;
      aborted++;
      env.flit_aborted(current, now);
      current = null;
      marker_cut_beat = -1;
      sod_next = 1;
      cut_by_marker = 1;
    end

    if (current == null && paused && !cut_by_marker) begin
      if (os_while_paused > 0) begin
        os_while_paused--;
        send_os();
        return;
      end
      drive(0, cfg.invalid_noise && rng.range(1), cfg.invalid_noise && rng.range(1), noise());
      return;
    end

    if (current == null) begin
      if (active != null) begin
        retrain_beat();
        return;
      end
      if (os_left > 0) begin
        os_left--;
        send_os();
        return;
      end
      if (pending.size() > 0 && pending[0].abort_beat < 0) begin
        start_retrain();
        retrain_beat();
        return;
      end
      if (!cut_by_marker && (!running || flits_since_os >= cfg.os_interval[dir])) begin
        os_left = running ? rng.range(2) : 0;
        send_os();
        return;
      end
      current = env.next_flit(dir, now);
      current.first_beat_ts = now;
      beat = 0;
      if (sod_next) env.acquisition_expected(dir);
    end

    drive(1, 0, sod_next && beat == 0, stripe(current.tap_view, beat));
    sod_next = 0;
    beat++;
    if (beat == beats_per_flit()) begin
      flits++;
      flits_since_os++;
      current.arrival_ts = now;
      current.arrival_cycle = env.cycle;
      current.arrived = 1;
      env.flit_done(current, now);
      current = null;
    end
  endfunction

endclass
