// Trigger and capture test helpers

// Transaction headers of one checker presentation (the next CheckSlots headers of a beat), in stream order
class blm_trig_beat;
  int dir;
  int seq;
  int part;
  longint shown_at;
  logic [31:0] headers[$];

  // A read or completion needs a table port, so the checker may take the presentation over several cycles
  bit split;
endclass

class blm_test_trigger_base extends blm_test_model_base;

  blm_trig_model trig;
  blm_cap_model cap;

  // Pulses of lmon_host_trigger, and the cycles the event-exact model expects them in
  longint pulses[$];
  longint expected_pulses[$];
  bit exact_events;
  bit was_high;

  // First cycle with lmon_host_irq high since the last ARM of the trigger
  longint irq_high_at = -1;

  // Position in the model's flit log at the last ARM of the trigger and of the ring
  int trig_first;
  int cap_first;
  longint trig_armed_at;

  // Framing of the rebuilt streams into header beats. The checker presents the headers of a beat
  // in groups of CheckSlots, counted from the beat's first header.
  localparam int Presentations = FrameSlots / CheckSlots;
  bit frame_on;
  blm_trig_beat beats[$];
  logic [7:0] flit_bytes[NumDir][FlitBytes];
  longint beat_at[NumDir][BeatsPerFlit];
  bit framer_in_step[NumDir];
  int framer_owed[NumDir];

  function new(string name, virtual blm_tb_if vif);
    super.new(name, vif);
    trig = new();
    cap = new();
  endfunction

  virtual function void configure();
    super.configure();
    cfg.new_flits = 1200;
    cfg.far_delay[0] = 100;
    cfg.far_delay[1] = 100;
    max_cycles = 300_000;
  endfunction

  virtual function void on_cycle();
    blm_trig_item items[$];
    super.on_cycle();
    if (vif.released !== 1'b1) begin
      was_high = 0;
      return;
    end

    // Note each pulse and expect its EV_TRIGGER
    if (vif.lmon_host_trigger === 1'b1) begin
      if (was_high) fail($sformatf("lmon_host_trigger is high in two cycles in a row at %0d", env.now));
      pulses.push_back(env.now);
      env.sb.expect_event(EV_TRIGGER, 0, 0, env.now);
      $display("[%0d] %s: lmon_host_trigger pulse", env.now, name);
    end else if (vif.lmon_host_trigger !== 1'b0) begin
      fail($sformatf("lmon_host_trigger is %b at %0d", vif.lmon_host_trigger, env.now));
    end
    was_high = vif.lmon_host_trigger === 1'b1;
    if (irq_high_at < 0 && vif.lmon_host_irq === 1'b1) irq_high_at = env.now;

    // Step the model on the events of this cycle, which are the only items its comparators select
    if (exact_events && trig.armed) begin
      if (vif.lmon_host_event.valid === 1'b1) items.push_back(blm_trig_item::of_event(vif.lmon_host_event));
      if (trig.step(items)) begin
        expected_pulses.push_back(env.now + 2);
        $display("[%0d] %s: model fires on %s, pulse due at %0d", env.now, name,
                 items.size() > 0 ? items[0].text : "an empty cycle", env.now + 2);
      end
    end

    if (frame_on) for (int d = 0; d < NumDir; d++) frame_beat(d, vif.lmon_host_stream[d]);
  endfunction

  // Frame the delivered stream as the specification's framer does, one header beat per stream beat
  function void frame_beat(int d, stream_t beat);
    blm_trig_beat found;
    int in_beat[BeatsPerFlit];
    logic [5:0] start;
    int owed;
    if (beat.valid !== 1'b1) return;
    if (beat.kind == STREAM_GAP) begin
      framer_in_step[d] = 0;
      return;
    end
    for (int j = 0; j < BeatBytes; j++) flit_bytes[d][BeatBytes*beat.idx+j] = beat.data[8*j+:8];
    beat_at[d][beat.idx] = env.now;
    if (beat.idx != 3) return;

    start = flit_bytes[d][3][5:0];
    owed = framer_owed[d];
    if (framer_in_step[d] && start != (owed >= PayloadDwords ? StartNone : 6'(owed))) framer_in_step[d] = 0;
    if (!framer_in_step[d] && start >= PayloadDwords) return;
    if (framer_in_step[d] && owed >= PayloadDwords) begin
      framer_owed[d] -= PayloadDwords;
      return;
    end
    framer_in_step[d] = 1;
    owed = 0;
    in_beat = '{default: 0};

    // Each header belongs to the beat that holds its last byte, in the presentation of its rank
    // among the headers of that beat
    for (int b = 0; b < Presentations * BeatsPerFlit; b++) begin
      found = new();
      found.dir = d;
      found.seq = beat.seq;
      found.part = b % Presentations;
      found.shown_at = beat_at[d][b / Presentations];
      beats.push_back(found);
    end
    for (int k = start; k < PayloadDwords; k++) begin
      logic [31:0] dword;
      int last;
      int take;
      for (int b = 0; b < 4; b++) dword[31-8*b-:8] = flit_bytes[d][PayloadFirst+4*k+b];
      if (dword == NopDwordInt) continue;
      last = PayloadFirst + 4 * k + 3;
      found = beats[beats.size() - Presentations * BeatsPerFlit + Presentations * (last / BeatBytes)
                    + in_beat[last / BeatBytes] / CheckSlots];
      in_beat[last / BeatBytes]++;
      found.headers.push_back(dword);
      if (dword[31:30] inside {TXN_READ, TXN_COMPLETION}) found.split = 1;
      owed = dword[31:30] inside {TXN_WRITE, TXN_COMPLETION} ? dword[29:24] + 1 : 0;
      take = owed < PayloadDwords - 1 - k ? owed : PayloadDwords - 1 - k;
      k += take;
      owed -= take;
    end
    framer_owed[d] = owed;
  endfunction

  // Register helpers

  task set_comparator(int k, trig_source_e source, int dir, int code, logic [31:0] value, logic [31:0] mask);
    logic [11:0] base = RegCmpSel0 + 12'(16 * k);
    trig.set_comparator(k, 8'(blm_trig_model::select(source, dir, code)), value, mask);
    expect_write(base, blm_trig_model::select(source, dir, code));
    expect_write(base + 12'h4, value);
    expect_write(base + 12'h8, mask);
    expect_read(base, blm_trig_model::select(source, dir, code), $sformatf("CMP_SEL_%0d", k));
    expect_read(base + 12'h4, trig.value[k], $sformatf("CMP_VALUE_%0d", k));
    expect_read(base + 12'h8, trig.mask[k], $sformatf("CMP_MASK_%0d", k));
  endtask

  task set_state(int s, logic [7:0] comparators, bit all, int next, bit fire, int count);
    logic [11:0] base = RegStateCond0 + 12'(8 * s);
    trig.cond[s] = 13'(blm_trig_model::condition(comparators, all, next, fire));
    trig.need[s] = 16'(count);
    expect_write(base, blm_trig_model::condition(comparators, all, next, fire));
    expect_write(base + 12'h4, 32'(count));
    expect_read(base, blm_trig_model::condition(comparators, all, next, fire), $sformatf("STATE_COND_%0d", s));
    expect_read(base + 12'h4, 32'(count), $sformatf("STATE_COUNT_%0d", s));
  endtask

  // Leave every comparator and state unused
  task clear_trigger();
    for (int k = 0; k < NumComparators; k++) set_comparator(k, TRIG_FLIT, 3, 0, 0, 0);
    for (int s = 0; s < NumTrigStates; s++) set_state(s, 8'h00, 0, s, 0, 0);
  endtask

  task arm_trigger();
    expect_write(RegTrigCtrl, 32'(1 << TrigArm));
    trig.arm();
    trig_first = env.model.flit_log.size();
    trig_armed_at = env.now;
    irq_high_at = -1;
    pulses.delete();
    expected_pulses.delete();
  endtask

  task expect_trig_status(string what);
    expect_read(RegTrigStatus, trig.status_word(), what);
  endtask

  task set_filter(logic [31:0] value);
    expect_write(RegFilter, value);
  endtask

  task arm_capture(logic [31:0] filter, int pre, int post);
    set_filter(filter);
    expect_write(RegCapPre, 32'(pre));
    expect_write(RegCapPost, 32'(post));
    expect_write(RegCapCtrl, 32'(1 << CapArm));
    cap.arm(filter, pre, post);
    cap_first = env.model.flit_log.size();
  endtask

  // Wait until neither receiver holds flits or owes a NAK and no replay is queued
  task wait_link_settled(longint limit = 20_000);
    longint waited = 0;
    while (waited++ < limit) begin
      bit settled = 1;
      for (int d = 0; d < NumDir; d++) begin
        if (env.partners[d].replay_queue.size() != 0 || env.partners[d].rx_state != RX_NORMAL
            || env.partners[d].nak_pending) settled = 0;
      end
      if (settled) return;
      @(stepped);
    end
  endtask

  // Stop both directions at a flit boundary and let the pipeline empty. With settle_link set,
  // stop only once no replay is under way, because a pause in mid-replay outlasts the partners'
  // replay timer.
  bit settle_link;

  task pause_all(int settle = 300);
    if (settle_link) wait_link_settled();
    for (int d = 0; d < NumDir; d++) env.drivers[d].paused = 1;
    while (env.drivers[0].current != null || env.drivers[1].current != null) @(stepped);
    wait_cycles(settle);
  endtask

  function void resume_all();
    for (int d = 0; d < NumDir; d++) env.drivers[d].paused = 0;
  endfunction

  // Run traffic until the partners have sent `count` more new flits in direction d
  task run_flits(int d, int count);
    int target = env.partners[d].new_payload_count + count;
    longint waited = 0;
    while (env.partners[d].new_payload_count < target) begin
      @(stepped);
      if (++waited > 200_000) begin
        fail($sformatf("dir %0d sent no %0d new flits within 200,000 cycles", d, count));
        break;
      end
    end
  endtask

  // Wait until the pulse comes, or give up after `limit` cycles
  task wait_pulse(longint limit);
    longint waited = 0;
    while (pulses.size() == 0 && waited++ < limit) @(stepped);
  endtask

  // Find the flit record that completes the trigger, stepping a copy of the sequencer over the log
  function blm_cap_flit completing_record();
    blm_trig_model copy = new();
    blm_trig_item items[$];
    copy.sel = trig.sel;
    copy.value = trig.value;
    copy.mask = trig.mask;
    copy.cond = trig.cond;
    copy.need = trig.need;
    copy.arm();
    for (int k = trig_first; k < env.model.flit_log.size(); k++) begin
      items.delete();
      items.push_back(blm_trig_item::of_flit(env.model.flit_log[k]));
      if (copy.step(items)) begin
        trig.armed = 0;
        trig.fired = 1;
        trig.state = copy.state;
        trig.count = 0;
        return env.model.flit_log[k];
      end
    end
    trig.state = copy.state;
    trig.count = copy.count;
    return null;
  endfunction

  // Check the one pulse against the flit record that completes the trigger
  function blm_cap_flit check_flit_trigger(string what, longint latest = 64);
    blm_cap_flit record = completing_record();
    if (record == null) begin
      if (pulses.size() != 0) fail($sformatf("%s: pulse at %0d, but no flit record completes the trigger", what, pulses[0]));
      else $display("%s: no flit record completes the trigger and no pulse came", what);
      return null;
    end
    $display("%s: completed by %s", what, record.describe());
    if (pulses.size() != 1) begin
      fail($sformatf("%s: %0d pulses of lmon_host_trigger, expected 1", what, pulses.size()));
    end else if (pulses[0] < record.ts + 2 || pulses[0] > record.ts + latest) begin
      fail($sformatf("%s: pulse at %0d, the completing flit arrived at %0d (expected %0d to %0d)", what, pulses[0],
                     record.ts, record.ts + 2, record.ts + latest));
    end
    return record;
  endfunction

  // Step a copy of the sequencer over the presentations after `since`, one a cycle. With `earliest`
  // set, the matching headers of a presentation that may be split count one cycle each under an
  // any-of condition, which is the most occurrences the checker's intake allows.
  function blm_trig_beat completing_beat(longint since, output int matched_before, input bit earliest = 0);
    blm_trig_model copy = new();
    blm_trig_item items[$];
    bit fired;
    copy.sel = trig.sel;
    copy.value = trig.value;
    copy.mask = trig.mask;
    copy.cond = trig.cond;
    copy.need = trig.need;
    copy.arm();
    matched_before = 0;
    foreach (beats[k]) begin
      if (beats[k].shown_at <= since) continue;
      items.delete();
      foreach (beats[k].headers[h]) items.push_back(blm_trig_item::of_header(beats[k].dir, beats[k].headers[h]));
      if (earliest && beats[k].split && !copy.cond[copy.state][8]) fired = step_each(copy, items);
      else fired = copy.step(items);
      if (fired) begin
        trig.armed = 0;
        trig.fired = 1;
        trig.state = copy.state;
        trig.count = 0;
        return beats[k];
      end
      if (copy.match_bits(items) != 0) matched_before++;
    end
    trig.state = copy.state;
    trig.count = copy.count;
    return null;
  endfunction

  // Step the sequencer once for every item, as if each came in a cycle of its own
  function bit step_each(blm_trig_model model, blm_trig_item items[$]);
    foreach (items[i]) begin
      blm_trig_item one[$] = '{items[i]};
      if (model.step(one)) return 1;
    end
    return 0;
  endfunction

  // Read words first to last of one ring row through the window
  task read_row(int row, inout logic [7:0] bytes[64], input int first = 0, input int last = 15);
    logic [31:0] data;
    bit slverr;
    expect_write(RegCapWindowRow, 32'(row));
    for (int w = first; w <= last; w++) begin
      read_reg(RegCapWindow0 + 12'(4 * w), data, slverr);
      if (slverr !== 1'b0) fail($sformatf("window word %0d of row %0d completes with pslverr", w, row));
      for (int b = 0; b < 4; b++) bytes[4*w+b] = data[8*b+:8];
    end
  endtask

  // Compare the ring with the records the model expects, the last `written` of cap.selected
  task check_ring(string what, int written, bit triggered, int dropped = 0);
    logic [31:0] status;
    logic [31:0] trigger_row;
    bit slverr;
    logic [7:0] row_bytes[64];
    logic [7:0] ring[int][64];
    byte unsigned expected[$];
    int kept = written < cap.capacity() ? written : cap.capacity();
    int size = cap.full ? 4 * BeatBytes : BeatBytes / 2;
    int row;
    bit half;
    int wrong = 0;

    // Check the status words
    read_reg(RegCapStatus, status, slverr);
    cap.position(written, row, half);
    $display("%s: CAP_STATUS %08h, %0d records written, %0d kept, next at row %0d half %0d", what, status, written,
             kept, row, half);
    if (status[0] !== 1'b0 || status[2] !== 1'b1) fail($sformatf("%s: CAP_STATUS %08h is not stopped", what, status));
    if (status[1] !== triggered) fail($sformatf("%s: TRIGGERED reads %b, expected %b", what, status[1], triggered));
    if (status[3] !== cap.full) fail($sformatf("%s: FULL reads %b, expected %b", what, status[3], cap.full));
    if (status[4] !== (written >= cap.capacity())) fail($sformatf("%s: WRAPPED reads %b after %0d records", what, status[4], written));
    if (status[24:16] !== 9'(row) || status[25] !== half) begin
      fail($sformatf("%s: write position row %0d half %0d, expected row %0d half %0d", what, status[24:16], status[25], row, half));
    end
    if (triggered) begin
      read_reg(RegCapTriggerRow, trigger_row, slverr);
      cap.position(cap.trigger_index, row, half);
      if (trigger_row[8:0] !== 9'(row) || trigger_row[9] !== half || trigger_row[31:10] !== '0) begin
        fail($sformatf("%s: CAP_TRIGGER_ROW reads %08h, expected row %0d half %0d", what, trigger_row, row, half));
      end
    end
    expect_read(RegCapDropped, 32'(dropped), $sformatf("%s: CAP_DROPPED", what));

    // Read every row that holds a record of this capture. A half row that no record of it wrote
    // is left unread, because its contents are undefined.
    for (int n = written - kept; n < written; n++) begin
      cap.position(n, row, half);
      for (int r = row; r < row + (cap.full ? 4 : 1); r++) begin
        if (!ring.exists(r)) ring[r] = '{default: '0};
        row_bytes = ring[r];
        if (cap.full) read_row(r, row_bytes);
        else read_row(r, row_bytes, 8 * half, 8 * half + 7);
        ring[r] = row_bytes;
      end
    end

    // Compare each record byte for byte
    for (int n = written - kept; n < written; n++) begin
      blm_cap_flit record = cap.selected[n];
      cap.position(n, row, half);
      record.record_bytes(cap.full, expected);
      for (int i = 0; i < size; i++) begin
        int at = half * 32 + i;
        logic [7:0] seen = ring[row+at/BeatBytes][at%BeatBytes];
        if (seen !== expected[i]) begin
          if (wrong++ < 6) begin
            fail($sformatf("%s: record %0d (%s) byte %0d at row %0d reads %02h, expected %02h", what, n,
                           record.describe(), i, row + at / BeatBytes, seen, expected[i]));
            if (!cap.full) $display("  seen     %s\n  expected %s", record_text(ring, row, half), bytes_text(expected));
            if (record.rec_class == REC_BAD) begin
              $display("  signature of the bytes as received %08h, taken from the CRC field %08h",
                       record.received_signature, record.signature);
            end
          end
          break;
        end
      end
    end
    $display("%s: %0d records compared byte for byte, %0d differ", what, kept, wrong);
  endtask

  function string record_text(const ref logic [7:0] ring[int][64], input int row, input bit half);
    string text = "";
    for (int i = 0; i < 32; i++) text = {text, $sformatf("%02h", ring[row][32*half+i])};
    return text;
  endfunction

  function string bytes_text(byte unsigned bytes[$]);
    string text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02h", bytes[i])};
    return text;
  endfunction

  // Read IRQ_STATUS bits 8 and 9, then clear them
  task expect_irq(string what, bit trigger_bit, bit capture_bit);
    logic [31:0] data;
    bit slverr;
    read_reg(RegIrqStatus, data, slverr);
    if (data[8] !== trigger_bit || data[9] !== capture_bit) begin
      fail($sformatf("%s: IRQ_STATUS %08h, expected TRIGGER_FIRED %0d and CAPTURE_STOPPED %0d", what, data,
                     trigger_bit, capture_bit));
    end
    expect_write(RegIrqStatus, 32'h300);
  endtask

endclass
