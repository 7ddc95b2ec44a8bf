// Register file tests

// One register of the map, as the C header gives it
class blm_reg_entry;
  string name;
  logic [11:0] offset;
  logic [31:0] reset;
  logic [31:0] ro = '0;
  logic [31:0] rw = '0;
  logic [31:0] w1c = '0;
  logic [31:0] w1p = '0;
  logic [31:0] wo = '0;
endclass

class blm_reg_table;

  blm_reg_entry regs[$];
  blm_reg_entry by_offset[int];
  logic [11:0] stride;
  string problems[$];

  function logic [31:0] parse_value(string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
    while (text.len() > 0 && (text[text.len()-1] == "u" || text[text.len()-1] == "U")) text = text.substr(0, text.len() - 2);
    return text.atohex();
  endfunction

  // Read the register header generated from the specification's tables
  function void load(string path);
    int fd;
    string line;
    string name;
    string value;
    string access;
    string last_name = "";
    logic [31:0] last_value;
    blm_reg_entry entry;
    blm_reg_entry current;
    int fields;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      problems.push_back($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 8 || line.substr(0, 6) != "#define") continue;
      // Judge the fields by their contents, because Verilator's $sscanf returns -1 rather than
      // the count matched when a line ends before the format does
      name = "";
      value = "";
      access = "";
      void'($sscanf(line, "#define %s %s /* %s */", name, value, access));
      fields = (name != "") + (value != "") + (access != "");
      if (fields < 2 || value.len() < 3 || value.substr(0, 1) != "0x") continue;

      // Take the stride of the per-direction statistics
      if (name == "BLM_STATS_DIR_STRIDE") begin
        stride = 12'(parse_value(value));
        continue;
      end

      // Open a register at its reset value line
      if (name == {last_name, "_RESET"}) begin
        current = new();
        current.name = last_name.substr(4, last_name.len() - 1);
        current.offset = 12'(last_value);
        current.reset = parse_value(value);
        regs.push_back(current);
        continue;
      end

      // Add a field to the open register
      if (current != null && fields == 3 && name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_MASK") begin
        case (access)
          "RO": current.ro |= parse_value(value);
          "RW": current.rw |= parse_value(value);
          "W1C": current.w1c |= parse_value(value);
          "W1P": current.w1p |= parse_value(value);
          "WO": current.wo |= parse_value(value);
          default: problems.push_back($sformatf("%s has access type '%s'", name, access));
        endcase
      end
      last_name = name;
      last_value = parse_value(value);
    end
    $fclose(fd);

    // Add the direction 1 copies of the statistics
    foreach (regs[k]) begin
      if (regs[k].offset >= RegStatsDir && regs[k].offset < RegStatsDir + stride) begin
        entry = new();
        entry.name = {regs[k].name, " (dir 1)"};
        entry.offset = regs[k].offset + stride;
        entry.reset = regs[k].reset;
        entry.ro = regs[k].ro;
        entry.rw = regs[k].rw;
        entry.w1c = regs[k].w1c;
        entry.w1p = regs[k].w1p;
        entry.wo = regs[k].wo;
        regs.push_back(entry);
      end
    end
    foreach (regs[k]) begin
      if (by_offset.exists(regs[k].offset)) problems.push_back($sformatf("%s shares offset %03h", regs[k].name, regs[k].offset));
      by_offset[regs[k].offset] = regs[k];
    end
    if (stride == 0) problems.push_back("no statistics stride in the header");
  endfunction

  // Value a register reads after a write of data with byte strobes strb over the value old
  function logic [31:0] after_write(blm_reg_entry entry, logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    logic [31:0] value = old & (entry.ro | entry.rw | entry.w1c);
    value = (value & ~(entry.rw & lanes)) | (data & entry.rw & lanes);
    value &= ~(data & entry.w1c & lanes);
    return value;
  endfunction

endclass

// Reset values and access types of every register
class blm_test_regs_reset_values extends blm_test_directed_base;

  blm_reg_table reg_map;
  logic [31:0] expected[int];

  // Comparator register block
  localparam int CmpFirst = 'h110;
  localparam int CmpStride = 'h10;
  localparam int CmpCount = 8;
  localparam int CmpSelWord = 'h0;
  localparam int CmpValueWord = 'h4;
  localparam int CmpMaskWord = 'h8;

  function new(virtual blm_tb_if vif);
    super.new("regs_reset_values", vif);
  endfunction

  // Leave the credit pools at their reset values, which this test reads
  virtual function void configure();
    cfg.new_flits = 300;
    cfg.program_pools = 0;
    max_cycles = 60_000;
  endfunction

  task check_all(string when);
    logic [31:0] data;
    bit slverr;
    int wrong = 0;
    foreach (reg_map.regs[k]) begin
      read_reg(reg_map.regs[k].offset, data, slverr);
      if (slverr !== 1'b0 || data !== expected[reg_map.regs[k].offset]) begin
        wrong++;
        fail($sformatf("%s: %s (0x%03h) reads %08h pslverr %b, expected %08h", when, reg_map.regs[k].name,
                       reg_map.regs[k].offset, data, slverr, expected[reg_map.regs[k].offset]));
      end
    end
    $display("[%0d] %s: %s, %0d registers read, %0d wrong", vif.ts, name, when, reg_map.regs.size(), wrong);
  endtask

  // Apply the comparators' readback rules: a write to byte 0 of CMP_SEL sets the mask to ones
  // across the new field and the value to 0, the mask keeps only the field's bits, and the value
  // keeps only the bits under the mask
  function void follow_comparator(int offset, logic [3:0] strb);
    int base;
    int width;
    logic [31:0] ones;
    logic [31:0] sel;
    if (offset < CmpFirst || offset >= CmpFirst + CmpStride * CmpCount) return;
    base = CmpFirst + ((offset - CmpFirst) / CmpStride) * CmpStride;
    sel = expected[base];
    width = blm_trig_model::field_width(int'(sel[1:0]), int'(sel[7:4]));
    ones = (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 32'd1);
    case (offset - base)
      CmpSelWord: begin
        if (strb[0]) begin
          expected[base+CmpMaskWord] = ones;
          expected[base+CmpValueWord] = '0;
        end
      end
      CmpMaskWord: begin
        expected[base+CmpMaskWord] &= ones;
        expected[base+CmpValueWord] &= expected[base+CmpMaskWord];
      end
      CmpValueWord: begin
        expected[base+CmpValueWord] &= expected[base+CmpMaskWord];
      end
      default: ;
    endcase
  endfunction

  // Write a register and compare it with the value the reg_map predicts. A negative address
  // stands for the register's own, because an X default reads as 0 in a two-state simulator.
  task write_and_check(blm_reg_entry entry, logic [31:0] data, logic [3:0] strb, int addr = -1);
    logic [31:0] value;
    bit slverr;
    if (addr < 0) addr = int'(entry.offset);
    write_reg(12'(addr), data, slverr, strb);
    if (slverr !== 1'b0) fail($sformatf("write %08h strobes %04b to %s completes with pslverr", data, strb, entry.name));
    expected[entry.offset] = reg_map.after_write(entry, expected[entry.offset], data, strb);
    follow_comparator(int'(entry.offset), strb);
    read_reg(entry.offset, value, slverr);
    if (value !== expected[entry.offset]) begin
      fail($sformatf("%s after writing %08h with strobes %04b to 0x%03h reads %08h, expected %08h", entry.name, data,
                     strb, 12'(addr), value, expected[entry.offset]));
    end
  endtask

  virtual task body();
    logic [31:0] data;
    logic [31:0] before_low;
    logic [31:0] before_high;
    bit slverr;
    int holes = 0;
    int hole_errors = 0;
    int checked_writes = 0;
    blm_reg_entry entry;

    // Load the map
    reg_map = new();
    reg_map.load("sw/blm_lmon_regs.h");
    foreach (reg_map.problems[k]) fail($sformatf("register header: %s", reg_map.problems[k]));
    if (reg_map.regs.size() == 0) begin
      fail("no register found in sw/blm_lmon_regs.h");
      return;
    end
    foreach (reg_map.regs[k]) expected[reg_map.regs[k].offset] = reg_map.regs[k].reset;
    $display("%s: %0d registers from the header, statistics stride 0x%03h", name, reg_map.regs.size(), reg_map.stride);

    // Check every reset value with the PCS inputs quiet
    check_all("reset values");

    // Check the address decode of every word, and that bits 1:0 are ignored
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (reg_map.by_offset.exists(offset)) continue;
      holes++;
      read_reg(12'(offset), data, slverr);
      if (slverr !== 1'b1 || data !== 0) begin
        hole_errors++;
        if (hole_errors <= 10) fail($sformatf("read of unmapped 0x%03h returns %08h pslverr %b", offset, data, slverr));
      end
      write_reg(12'(offset), 32'hFFFF_FFFF, slverr);
      if (slverr !== 1'b1) begin
        hole_errors++;
        if (hole_errors <= 10) fail($sformatf("write of unmapped 0x%03h completes with pslverr %b", offset, slverr));
      end
    end
    $display("[%0d] %s: %0d unmapped words read and written, %0d wrong responses", vif.ts, name, holes, hole_errors);
    for (int low = 1; low < 4; low++) expect_read(RegId + 12'(low), IdValue, "ID with address bits 1:0 set");
    check_all("after writing every unmapped word");

    // Write ones and zeros to every register without action bits
    foreach (reg_map.regs[k]) begin
      entry = reg_map.regs[k];
      if (entry.w1p != 0 || entry.wo != 0) continue;
      write_and_check(entry, 32'hFFFF_FFFF, 4'hF);
      write_and_check(entry, 32'h0000_0000, 4'hF);
      checked_writes += 2;
      if (entry.rw != 0) begin
        for (int strb = 0; strb < 16; strb++) begin
          write_and_check(entry, entry.reset, 4'hF);
          write_and_check(entry, ~entry.reset, 4'(strb));
          checked_writes += 2;
        end
      end
      write_and_check(entry, entry.reset, 4'hF);
    end
    $display("[%0d] %s: %0d checked writes to registers without action bits", vif.ts, name, checked_writes);

    // Write through an address with bits 1:0 set
    entry = reg_map.by_offset[RegIrqEnable];
    write_and_check(entry, 32'h0000_00A5, 4'hF, RegIrqEnable + 12'h3);
    write_and_check(entry, 32'h0000_0000, 4'hF);

    // Check the RW enable and the W1P bits of CTRL
    entry = reg_map.by_offset[RegCtrl];
    write_and_check(entry, 32'h0000_0000, 4'hF);
    write_and_check(entry, 32'hFFFF_FFF1, 4'hF);
    write_and_check(entry, 32'h0000_0000, 4'hE);
    write_and_check(entry, 32'h0000_0000, 4'h1);
    write_and_check(entry, 32'h0000_0001, 4'hF);

    // A snapshot with its byte lane off does nothing, and with the lane on it stamps the time
    write_and_check(entry, (1 << CtrlEnable) | (1 << CtrlSnapshot), 4'hE);
    expect_read(RegSnapshotTimeLo, 32'h0, "SNAPSHOT_TIME_LO after a snapshot with its strobe off");
    write_reg(RegCtrl, (1 << CtrlEnable) | (1 << CtrlSnapshot), slverr, 4'h1);
    if (slverr !== 1'b0) fail("snapshot write completes with pslverr");
    expected[RegSnapshotTimeLo] = 32'(env.apb.last_ts);
    expected[RegSnapshotTimeHi] = 32'(env.apb.last_ts >> 32);
    expect_read(RegCtrl, 32'h1, "CTRL after a snapshot");
    write_and_check(entry, (1 << CtrlEnable) | (1 << CtrlClearStats), 4'hF);
    write_and_check(entry, (1 << CtrlEnable) | (1 << CtrlFlush), 4'hF);
    $display("[%0d] %s: snapshot stamped at %0d", vif.ts, name, env.apb.last_ts);

    // Pop the empty log, which reads 0 and does nothing
    entry = reg_map.by_offset[RegEvlogPop];
    write_and_check(entry, 32'hFFFF_FFFF, 4'hF);
    write_and_check(entry, 32'h0, 4'h0);
    check_all("after the write checks");

    // Run traffic so that events set EVENT_LOGGED
    start_steps();
    env.traffic_on = 1;
    wait_cycles(2000);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    read_reg(RegIrqStatus, before_low, slverr);
    read_reg(RegEvlogStatus, before_high, slverr);
    $display("[%0d] %s: after traffic IRQ_STATUS %08h, EVLOG_STATUS %0d, %0d events presented", vif.ts, name,
             before_low, before_high, env.sb.presented);
    if (before_low[0] !== 1'b1) fail($sformatf("IRQ_STATUS reads %08h after %0d events", before_low, env.sb.presented));

    // Check W1C with a zero bit, with the byte lane off, then clear
    entry = reg_map.by_offset[RegIrqStatus];
    expected[RegIrqStatus] = before_low;
    write_and_check(entry, 32'hFFFF_FF00, 4'hF);
    write_and_check(entry, 32'h0000_00FF, 4'hE);
    write_and_check(entry, 32'h0000_0000, 4'hF);
    write_and_check(entry, before_low, 4'h1);
    if (expected[RegIrqStatus] !== 0) fail("IRQ_STATUS model did not clear");

    // Check a pop with its byte lane off, which still removes the entry because POP is WO
    read_reg(RegEvlogStatus, data, slverr);
    if (data != 0) begin
      write_reg(RegEvlogPop, 32'h0, slverr, 4'h0);
      expect_read(RegEvlogStatus, data - 1, "EVLOG_STATUS after a pop with every strobe off");
      void'(env.sb.logged.pop_front());
    end

    // Leave the event log and interrupt bookkeeping consistent, then finish the traffic
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    $display("regs_reset_values: %0d registers, %0d unmapped words, counter saturation not exercised here", reg_map.regs.size(),
             1024 - reg_map.regs.size());
  endtask

endclass

// Snapshot coherence, clear and saturation
class blm_test_regs_snapshot extends blm_test_directed_base;

  // Model counts per cycle, for the window in which a snapshot value must lie
  blm_count_set history[longint];
  int lag_limit = 64;

  // A held run of up to 37 flits is released at four cycles a flit after the model counts it
  int delivered_lag_limit = 64 + 4 * 37;
  int snapshots_taken;
  int worst_lag[int];

  function new(virtual blm_tb_if vif);
    super.new("regs_snapshot", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 6000;
    cfg.density = 100;
    for (int d = 0; d < NumDir; d++) cfg.error_ppm[d][SEG_TAP] = 3000;
    max_cycles = 200_000;
  endfunction

  virtual function void on_cycle();
    blm_count_set now_counts = new();
    foreach (counter_map.counters[k]) begin
      for (int d = 0; d < NumDir; d++) now_counts.count[d][k] = env.model.stat(d, counter_map.counters[k].model_name);
    end
    history[env.now] = now_counts;
    if (history.exists(env.now - 2 * delivered_lag_limit)) history.delete(env.now - 2 * delivered_lag_limit);
  endfunction

  // The rebuilder's drop and gap counters are checked at the paused snapshot only, because the
  // model decides them at arrival and may split a run of gaps differently
  function bit windowed(int k);
    return !(counter_map.counters[k].model_name inside {"rebuild_gap", "rebuild_duplicate", "rebuild_window_drop"});
  endfunction

  // Check that each shadow equals the model's count of a cycle shortly before the snapshot
  function void check_window(blm_count_set values, longint taken_at, string when);
    longint value;
    int lag;
    int limit;
    if (!history.exists(taken_at)) begin
      fail($sformatf("%s: no model history at cycle %0d", when, taken_at));
      return;
    end
    for (int d = 0; d < NumDir; d++) begin
      foreach (counter_map.counters[k]) begin
        if (!windowed(k)) continue;
        value = values.count[d][k];
        if (value > history[taken_at].count[d][k]) begin
          fail($sformatf("%s: dir %0d %s shadow %0d is above the model's %0d in the snapshot cycle %0d", when, d,
                         counter_map.counters[k].name, value, history[taken_at].count[d][k], taken_at));
          continue;
        end
        limit = counter_map.counters[k].model_name == "rebuild_delivered" ? delivered_lag_limit : lag_limit;
        lag = 0;
        while (lag <= limit && history.exists(taken_at - lag) && history[taken_at-lag].count[d][k] > value) lag++;
        if (lag > limit || !history.exists(taken_at - lag)) begin
          fail($sformatf("%s: dir %0d %s shadow %0d matches no model count within %0d cycles before %0d", when, d,
                         counter_map.counters[k].name, value, limit, taken_at));
          continue;
        end
        if (!worst_lag.exists(k) || lag > worst_lag[k]) worst_lag[k] = lag;
      end
    end
  endfunction

  // Read every shadow again, wide counters HI first, and compare
  task check_stable(blm_count_set values, string when);
    logic [31:0] low;
    logic [31:0] high;
    bit slverr;
    longint again;

    foreach (counter_map.counters[k]) begin
      for (int d = 0; d < NumDir; d++) begin
        logic [11:0] base = RegStatsDir + RegStatsStride * d + counter_map.counters[k].offset;
        high = 0;
        if (counter_map.counters[k].wide) read_reg(base + 12'h4, high, slverr);
        read_reg(base, low, slverr);
        again = {high, low};
        if (again != values.count[d][k]) begin
          fail($sformatf("%s: dir %0d %s shadow moved from %0d to %0d without a snapshot", when, d,
                         counter_map.counters[k].name, values.count[d][k], again));
        end
      end
    end
  endtask

  function void expect_exact(blm_count_set values, string when);
    longint model_value;
    for (int d = 0; d < NumDir; d++) begin
      foreach (counter_map.counters[k]) begin
        model_value = env.model.stat(d, counter_map.counters[k].model_name);
        if (counter_map.counters[k].model_name == "rebuild_gap") model_value = env.sb.gap_marker_count[d];
        if (counter_map.counters[k].model_name inside {"rebuild_duplicate", "rebuild_window_drop"}) continue;
        if (values.count[d][k] != model_value) begin
          fail($sformatf("%s: dir %0d %s reads %0d, the model counts %0d", when, d, counter_map.counters[k].name,
                         values.count[d][k], model_value));
        end
      end
    end
  endfunction

  virtual task body();
    blm_count_set values;
    blm_count_set previous;
    blm_count_set zeros;
    longint taken_at;
    logic [31:0] low;
    logic [31:0] high;
    bit slverr;
    int flit_index = counter_index("align_flit");
    int new_index = counter_index("track_new");
    int delivered_index = counter_index("rebuild_delivered");

    start_steps();
    env.traffic_on = 1;
    wait_cycles(3000);

    // Snapshot under traffic and check every value against the model's recent counts
    for (int k = 0; k < 8; k++) begin
      snapshot(values, taken_at);
      snapshots_taken++;
      read_reg(RegSnapshotTimeLo, low, slverr);
      read_reg(RegSnapshotTimeHi, high, slverr);
      if ({high, low} != 64'(taken_at)) fail($sformatf("SNAPSHOT_TIME reads %0d, the write completed in cycle %0d", {high, low}, taken_at));
      check_window(values, taken_at, $sformatf("snapshot %0d", k));
      wait_cycles(rng.range(200, 900));
      check_stable(values, $sformatf("snapshot %0d", k));

      // Check that one set is coherent across units
      for (int d = 0; d < NumDir; d++) begin
        if (values.count[d][delivered_index] > values.count[d][new_index]) begin
          fail($sformatf("snapshot %0d: dir %0d delivered %0d above new %0d", k, d, values.count[d][delivered_index],
                         values.count[d][new_index]));
        end
        if (previous != null && values.count[d][flit_index] < previous.count[d][flit_index]) begin
          fail($sformatf("snapshot %0d: dir %0d ALIGN_FLIT went down", k, d));
        end
      end
      $display("[%0d] %s: snapshot %0d at %0d: dir 0 flits %0d new %0d delivered %0d, dir 1 flits %0d new %0d delivered %0d",
               vif.ts, name, k, taken_at, values.count[0][flit_index], values.count[0][new_index],
               values.count[0][delivered_index], values.count[1][flit_index], values.count[1][new_index],
               values.count[1][delivered_index]);
      previous = values;
    end

    // With the link paused every counter equals the model, and delivered equals new because
    // only flits bad at the tap went missing, and those never count as new
    pause_direction(0);
    pause_direction(1);
    wait_cycles(400);
    snapshot(values, taken_at);
    expect_exact(values, "paused snapshot");
    for (int d = 0; d < NumDir; d++) begin
      $display("%s: paused dir %0d new %0d delivered %0d lost positions %0d", name, d, values.count[d][new_index],
               values.count[d][delivered_index], env.sb.gap_seqs[d][GAP_LOST]);
      if (values.count[d][delivered_index] != values.count[d][new_index]) begin
        fail($sformatf("dir %0d: delivered %0d differs from %0d new flits with the link paused", d,
                       values.count[d][delivered_index], values.count[d][new_index]));
      end
    end

    // Snapshot and clear in one write reads the counts before the clear
    previous = values;
    snapshot(values, taken_at, 1);
    for (int d = 0; d < NumDir; d++) begin
      foreach (counter_map.counters[k]) begin
        if (values.count[d][k] != previous.count[d][k]) begin
          fail($sformatf("snapshot with clear: dir %0d %s reads %0d, before the clear %0d", d,
                         counter_map.counters[k].name, values.count[d][k], previous.count[d][k]));
        end
      end
    end
    snapshot(zeros, taken_at);
    for (int d = 0; d < NumDir; d++) begin
      foreach (counter_map.counters[k]) begin
        if (zeros.count[d][k] != 0) fail($sformatf("after the clear dir %0d %s reads %0d", d, counter_map.counters[k].name, zeros.count[d][k]));
      end
    end
    expect_read(RegEventLost, 32'h0, "EVENT_LOST after the clear");
    $display("[%0d] %s: snapshot with clear and a second snapshot checked", vif.ts, name);

    // Clear alone, then count again from zero under traffic
    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    wait_cycles(4000);
    snapshot(values, taken_at);
    check_window(values, taken_at, "snapshot after the clear");
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    foreach (worst_lag[k]) begin
      $display("regs_snapshot: %s shadow lags the model by at most %0d cycles", counter_map.counters[k].name, worst_lag[k]);
    end
    $display("regs_snapshot: %0d snapshots under traffic checked against the model within %0d cycles (%0d for delivered flits)",
             snapshots_taken, lag_limit, delivered_lag_limit);

    // Every counter above equals the model, so none of the 16-bit fault counters saturated
    $display("regs_snapshot: saturation not reached; a 16-bit fault counter needs %0d faults, this test ran %0d cycles",
             (longint'(1) << 16) - 1, env.cycle);
  endtask

endclass

// Interrupt W1C race, interrupt enables and the event log
class blm_test_regs_w1c_race extends blm_test_directed_base;

  // Event log as the specification says it must be, replayed edge by edge
  longint pop_at[$];
  event_t log_model[$];
  longint log_lost;
  longint replayed_to = -1;
  int next_seen;
  bit logged_at[longint];
  int pop_hits;
  int race_hits;
  int race_trials;
  int irq_checks;

  function new(virtual blm_tb_if vif);
    super.new("regs_w1c_race", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 14_000;
    cfg.density = 100;
    for (int d = 0; d < NumDir; d++) cfg.error_ppm[d][SEG_TAP] = 100_000;
    max_cycles = 300_000;
  endfunction

  // Apply the pops and events of every edge up to the one that ends cycle upto
  function void replay_log(longint upto);
    for (longint c = replayed_to + 1; c <= upto; c++) begin
      bit popped = 0;
      while (pop_at.size() > 0 && pop_at[0] < c) void'(pop_at.pop_front());
      if (pop_at.size() > 0 && pop_at[0] == c) begin
        void'(pop_at.pop_front());
        if (log_model.size() > 0) begin
          void'(log_model.pop_front());
          popped = 1;
        end
      end
      while (next_seen < seen_events.size() && seen_events[next_seen].at < c) next_seen++;
      while (next_seen < seen_events.size() && seen_events[next_seen].at == c) begin
        if (log_model.size() < EvlogDepth) begin
          log_model.push_back(seen_events[next_seen].ev);
          logged_at[c] = 1;
          if (popped && log_model.size() == EvlogDepth) pop_hits++;
        end else begin
          log_lost++;
        end
        next_seen++;
      end
    end
    if (upto > replayed_to) replayed_to = upto;
  endfunction

  task pop_once();
    bit slverr;
    write_reg(RegEvlogPop, 32'h0, slverr);
    if (slverr) fail("EVLOG_POP write completes with pslverr");
    pop_at.push_back(env.apb.last_ts);
  endtask

  // Start the log model from an empty log with the link paused
  task start_model();
    restart_reporting();
    log_model.delete();
    pop_at.delete();
    seen_events.delete();
    next_seen = 0;
    log_lost = 0;
    replayed_to = env.now;
  endtask

  // Compare the whole log with the model and empty both
  task compare_log(string when, bit quiet);
    logic [31:0] count;
    logic [31:0] entry;
    logic [31:0] low;
    logic [31:0] high;
    bit slverr;
    event_t ev;

    // Replay only up to the edge whose state the read returned, since traffic may still log events.
    // The read data leaves a register, so it shows the log of the cycle before the read completes.
    read_reg(RegEvlogStatus, count, slverr);
    replay_log(env.apb.last_ts - 2);
    if (count !== 32'(log_model.size())) fail($sformatf("%s: EVLOG_STATUS reads %0d, the model holds %0d", when, count, log_model.size()));
    while (log_model.size() > 0) begin
      ev = log_model[0];
      read_reg(RegEvlogEvent, entry, slverr);
      read_reg(RegEvlogTsLo, low, slverr);
      read_reg(RegEvlogTsHi, high, slverr);
      if (entry[5:0] !== ev.code || entry[7] !== ev.dir || entry[17:8] !== 10'(ev.seq) || entry[31:24] !== ev.count
          || {high, low} !== 64'(ev.ts)) begin
        fail($sformatf("%s: log entry reads %08h ts %0d, expected %s dir %0d seq %0d count %0d ts %0d", when, entry,
                       {high, low}, ev.code.name(), ev.dir, ev.seq, ev.count, ev.ts));
      end
      pop_once();
      replay_log(env.now);
    end
    if (quiet) expect_read(RegEvlogEvent, 32'h0, {when, ": EVLOG_EVENT of the empty log"});
  endtask

  virtual task body();
    logic [31:0] status;
    logic [31:0] enables;
    bit slverr;
    longint write_edge;
    bit expect_set;
    blm_count_set values;
    longint taken_at;

    start_steps();
    env.traffic_on = 1;
    wait_cycles(2000);
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    start_model();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    expect_write(RegIrqEnable, 32'h01);
    $display("[%0d] %s: W1C of EVENT_LOGGED against logged events", vif.ts, name);

    // Clear EVENT_LOGGED again and again under traffic, reading it in the next cycle
    for (int trial = 0; trial < 2000; trial++) begin
      write_reg(RegIrqStatus, 32'h01, slverr, 4'hF, 0, 1);
      write_edge = env.apb.last_ts;
      read_reg(RegIrqStatus, status, slverr, 1);
      race_trials++;
      replay_log(write_edge);
      expect_set = logged_at.exists(write_edge);
      if (expect_set) race_hits++;
      if (status[0] !== expect_set) begin
        fail($sformatf("W1C completing at %0d: EVENT_LOGGED reads %b, an event was %0slogged at that edge", write_edge,
                       status[0], expect_set ? "" : "not "));
      end
      if (!irq_at.exists(write_edge + 1) || irq_at[write_edge+1] !== status[0]) begin
        fail($sformatf("lmon_host_irq is %b in cycle %0d, IRQ_STATUS %08h with enable 01", irq_at[write_edge+1],
                       write_edge + 1, status));
      end
      irq_checks++;

      // Keep the log from filling
      pop_once();
      if (trial % 500 == 499) $display("[%0d] %s: %0d trials, %0d with an event logged at the W1C edge", vif.ts, name, trial + 1, race_hits);
    end
    if (race_hits == 0) fail("no W1C completed at the edge of a logged event, the race was not exercised");

    // Check every enable bit against the pin
    for (int trial = 0; trial < 200; trial++) begin
      enables = rng.range(255);
      expect_write(RegIrqEnable, enables);
      read_reg(RegIrqStatus, status, slverr, 1);
      write_edge = env.apb.last_ts - 1;
      if (!irq_at.exists(write_edge) || irq_at[write_edge] !== |(status[7:0] & enables[7:0])) begin
        fail($sformatf("lmon_host_irq is %b in cycle %0d, IRQ_STATUS %08h IRQ_ENABLE %02h", irq_at[write_edge], write_edge,
                       status, enables[7:0]));
      end
      irq_checks++;
      if (trial % 4 == 0) pop_once();
    end
    expect_write(RegIrqEnable, 32'h0);
    compare_log("after the W1C trials", 0);

    // Fill the log, then pop only while it is full so that some pops meet a new event
    $display("[%0d] %s: pops against new events at a full log", vif.ts, name);
    for (int attempt = 0; attempt < 400; attempt++) begin
      do begin
        @(stepped);
        replay_log(env.now - 1);
      end while (log_model.size() < EvlogDepth && !env.link_quiet());
      if (env.link_quiet()) begin
        fail("traffic ended before the full-log pops were done");
        break;
      end
      wait_cycles(rng.range(0, 12));
      pop_once();
    end
    replay_log(env.now);
    $display("[%0d] %s: %0d events lost at the full log, %0d pops met an event at a full log", vif.ts, name, log_lost, pop_hits);
    if (pop_hits == 0) fail("no pop completed at the edge of an event at a full log");
    read_reg(RegIrqStatus, status, slverr);
    if (log_lost > 0 && status[1] !== 1'b1) fail($sformatf("IRQ_STATUS reads %08h after %0d lost events", status, log_lost));

    // Stop the link, then compare the log and the lost count
    pause_direction(0);
    pause_direction(1);
    wait_cycles(300);
    replay_log(env.now);
    snapshot(values, taken_at);
    read_reg(RegEventLost, status, slverr);
    if (status !== 32'(log_lost)) fail($sformatf("EVENT_LOST reads %0d, %0d events found the log full", status, log_lost));
    compare_log("after the full-log pops", 1);

    restart_reporting();
    env.drivers[0].paused = 0;
    env.drivers[1].paused = 0;
    while (!env.link_quiet()) @(stepped);
    stop_steps();
  endtask

  virtual task check();
    $display("regs_w1c_race: %0d W1C trials, %0d met a logged event at the same edge", race_trials, race_hits);
    $display("regs_w1c_race: %0d interrupt pin checks, %0d events lost at the full log, %0d pops met an event there",
             irq_checks, log_lost, pop_hits);
  endtask

endclass
