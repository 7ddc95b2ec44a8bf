// FEC decoder testbench classes

package blm_fec_dec_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;
  import blm_ref_code_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned GearboxFlits = 2;
  localparam int unsigned MaxWaitCycles = 8;
  localparam int unsigned MaxLatencyCycles = 16;
  localparam int unsigned StallCycles = 256;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned ReportEvery = 10000;
  localparam int unsigned ErrorValues = 255;

  // One flit offered by a source
  class fec_flit;
    int unsigned     id;
    dir_t            dir;
    string           kind;
    int unsigned     error_position;
    int unsigned     error_value;
    flit_t           sent;
    flit_t           received;
    ts_t             ts;
    fec_decode_t     expected;
    longint unsigned grant_cycle;
    bit              must_correct;
    bit              first_access;
    bit              judge_status;

    // Stored vector outcome, when the flit comes from the vector file
    bit              from_vectors;
    flit_t           vector_flit;
    fec_result_e     vector_result;
    int unsigned     vector_symbols;

    function string describe();
      string text;
      text = $sformatf("flit %0d (dir %0d, %s", id, dir, kind);
      if (kind == "single") begin
        text = {text, $sformatf(", byte %0d xor %02h", error_position, error_value)};
      end
      return {text, ")"};
    endfunction
  endclass

  // Flit sources of the tests

  virtual class fec_stimulus;
    protected blm_ref_code ref_code;

    function new(blm_ref_code ref_code);
      this.ref_code = ref_code;
    endfunction

    pure virtual function bit has_next(dir_t dir);
    pure virtual function void fill(fec_flit flit);

    function flit_t random_flit();
      flit_t flit;
      for (int unsigned word = 0; word < FlitW / 32; word++) flit[32*word+:32] = $urandom();
      return ref_code.seal(flit);
    endfunction

    // Flip count distinct symbols of one interleave to random nonzero errors
    function flit_t add_errors(flit_t flit, int unsigned interleave, int unsigned count);
      bit used[int unsigned];
      int unsigned position;
      int unsigned length;
      length = ref_code.interleave_length(interleave);
      while (used.num() < count) begin
        position = interleave + Interleaves * $urandom_range(length - 1);
        if (used.exists(position)) continue;
        used[position] = 1'b1;
        flit[8*position+:8] ^= 8'($urandom_range(255, 1));
      end
      return flit;
    endfunction
  endclass

  // Every byte position with every nonzero error value
  class fec_single_stimulus extends fec_stimulus;
    int unsigned next_case[NumDir];
    flit_t base[NumDir];

    function new(blm_ref_code ref_code);
      super.new(ref_code);
    endfunction

    function int unsigned total();
      return FlitBytes * ErrorValues;
    endfunction

    virtual function bit has_next(dir_t dir);
      return next_case[dir] < total();
    endfunction

    virtual function void fill(fec_flit flit);
      int unsigned index;
      index = next_case[flit.dir]++;
      flit.kind = "single";
      flit.error_position = index / ErrorValues;
      flit.error_value = index % ErrorValues + 1;
      if (flit.error_value == 1) base[flit.dir] = random_flit();
      flit.sent = base[flit.dir];
      flit.received = flit.sent;
      flit.received[8*flit.error_position+:8] ^= 8'(flit.error_value);
      flit.must_correct = 1'b1;
    endfunction
  endclass

  // Stored vector cases, walked forward on direction 0 and backward on direction 1
  class fec_vector_stimulus extends fec_stimulus;
    blm_code_vectors vectors;
    int unsigned next_case[NumDir];

    function new(blm_ref_code ref_code, blm_code_vectors vectors);
      super.new(ref_code);
      this.vectors = vectors;
    endfunction

    virtual function bit has_next(dir_t dir);
      return next_case[dir] < vectors.cases.size();
    endfunction

    virtual function void fill(fec_flit flit);
      code_case_t  entry;
      int unsigned index;
      index = next_case[flit.dir]++;
      if (flit.dir) index = vectors.cases.size() - 1 - index;
      entry = vectors.cases[index];
      flit.kind = $sformatf("vector flit %0d %s", entry.flit_id, entry.label);
      flit.sent = entry.sent;
      flit.received = entry.received;
      flit.from_vectors = 1'b1;
      flit.vector_flit = entry.expected;
      flit.vector_result = entry.result;
      flit.vector_symbols = entry.symbols;
    endfunction
  endclass

  // Random flits with random error patterns
  class fec_random_stimulus extends fec_stimulus;
    int unsigned limit;
    int unsigned issued[NumDir];

    function new(blm_ref_code ref_code, int unsigned limit);
      super.new(ref_code);
      this.limit = limit;
    endfunction

    virtual function bit has_next(dir_t dir);
      return issued[dir] < limit;
    endfunction

    virtual function void fill(fec_flit flit);
      int unsigned pick;
      int unsigned errors;
      int unsigned position;
      issued[flit.dir]++;
      flit.sent = random_flit();
      flit.received = flit.sent;
      pick = $urandom_range(99);

      // Pick the error pattern
      if (pick < 40) begin
        flit.kind = "clean";
      end else if (pick < 65) begin
        flit.kind = "one per interleave";
        errors = $urandom_range(7, 1);
        for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
          if (errors[interleave]) flit.received = add_errors(flit.received, interleave, 1);
        end
        flit.must_correct = 1'b1;
      end else if (pick < 78) begin
        flit.kind = "two in one interleave";
        flit.received = add_errors(flit.received, $urandom_range(Interleaves - 1), 2);
      end else if (pick < 88) begin
        flit.kind = "three in one interleave";
        flit.received = add_errors(flit.received, $urandom_range(Interleaves - 1), 3);
      end else begin
        flit.kind = "scattered";
        errors = $urandom_range(8, 1);
        for (int unsigned error = 0; error < errors; error++) begin
          position = $urandom_range(FlitBytes - 1);
          flit.received[8*position+:8] ^= 8'($urandom_range(255, 1));
        end
      end
    endfunction
  endclass

  // Two or three errors in one interleave, judged with the CRC at the output
  class fec_multi_stimulus extends fec_random_stimulus;
    function new(blm_ref_code ref_code, int unsigned limit);
      super.new(ref_code, limit);
    endfunction

    virtual function void fill(fec_flit flit);
      int unsigned count;
      issued[flit.dir]++;
      flit.sent = random_flit();
      count = $urandom_range(3, 2);
      flit.kind = (count == 2) ? "two in one interleave" : "three in one interleave";
      flit.received = add_errors(flit.sent, $urandom_range(Interleaves - 1), count);
      flit.judge_status = 1'b1;
    endfunction
  endclass

  // Arrival rates of both sources for a stretch of cycles
  class fec_phase;
    rand int unsigned rate[NumDir];
    rand int unsigned length;

    constraint any_rate_c {
      foreach (rate[dir]) rate[dir] inside {0, 5, 15, 40, 100};
      rate[0] + rate[1] != 0;
    }

    constraint heavy_rate_c {
      rate[0] inside {40, 100};
      rate[1] inside {40, 100};
    }

    constraint length_c {length inside {[100 : 600]};}

    function new();
      heavy_rate_c.constraint_mode(0);
    endfunction

    function void set_heavy();
      any_rate_c.constraint_mode(0);
      heavy_rate_c.constraint_mode(1);
    endfunction
  endclass

  // Aligner model of one direction
  class fec_source;
    fec_flit queue[$];
    int unsigned popped;
    bit drove_ready;
    int unsigned arrival_percent;
    int unsigned wait_cycles;
    int unsigned other_grants;
    bit wait_reported;

    function void clear();
      queue.delete();
      popped = 0;
      wait_cycles = 0;
      other_grants = 0;
      wait_reported = 1'b0;
    endfunction

    // A whole flit waits that has not been started
    function bit ready();
      return queue.size() > ((popped == 0) ? 0 : 1);
    endfunction

    function bit has_room();
      return queue.size() < GearboxFlits + ((popped == 0) ? 0 : 1);
    endfunction

    function beat_data_t head_data();
      beat_data_t junk;
      if (queue.size() != 0) return queue[0].received[BeatW*popped+:BeatW];
      for (int unsigned word = 0; word < BeatW / 32; word++) junk[32*word+:32] = $urandom();
      return junk;
    endfunction

    function ts_t head_ts();
      if (queue.size() != 0) return queue[0].ts;
      return {$urandom(), $urandom()};
    endfunction
  endclass

  // Stimulus, checks and bookkeeping around the decoder
  class fec_env;
    virtual blm_fec_dec_if vif;
    blm_ref_code ref_code;
    fec_stimulus stimulus;
    fec_source sources[NumDir];

    // Granted flits not yet seen at the output, per direction
    fec_flit pending[NumDir][$];
    fec_flit current;
    int unsigned next_idx;
    flit_t output_flit;
    fec_result_e output_result;
    bit have_last_dir;
    dir_t last_dir;

    longint unsigned cycle;
    longint unsigned cycle_limit;
    int unsigned next_id;
    int unsigned checks;
    int unsigned errors;

    bit reset_active;
    bit skip_reset_check;
    bit release_request;
    bit flush_request;
    bit flush_active;
    bit arrivals_on;
    bit full_rate;
    int unsigned phase_left;
    fec_phase phase;

    // Results
    int unsigned flits_out[NumDir];
    int unsigned results[fec_result_e];
    int unsigned min_latency;
    int unsigned max_latency;
    int unsigned max_wait;
    int unsigned statuses[flit_status_e];
    int unsigned first_access_offered;
    int unsigned first_access_checked;
    int unsigned full_rate_cycles;
    int unsigned resets;
    int unsigned flushes;
    int unsigned cleared_while_popping;
    int unsigned cleared_while_sending;

    function new(virtual blm_fec_dec_if vif);
      this.vif = vif;
      ref_code = new();
      foreach (sources[dir]) sources[dir] = new();
      phase = new();
      min_latency = '1;
      arrivals_on = 1'b1;
      cycle_limit = 64'd10_000_000;
    endfunction

    // Checks

    function void check(bit condition, string message);
      checks++;
      if (condition) return;
      errors++;
      $error("cycle %0d: %s", cycle, message);
      if (errors >= ErrorLimit) $fatal(1, "stopping after %0d errors", errors);
    endfunction

    function string first_difference(beat_data_t seen, beat_data_t expected, int unsigned idx);
      int unsigned position;
      for (int unsigned index = 0; index < BeatBytes; index++) begin
        if (seen[8*index+:8] !== expected[8*index+:8]) begin
          position = BeatBytes * idx + index;
          return {
            $sformatf("byte %0d is %02h", position, seen[8*index+:8]),
            $sformatf(", expected %02h", expected[8*index+:8])
          };
        end
      end
      return "no byte differs";
    endfunction

    // Flit creation

    function fec_flit make_flit(dir_t dir);
      fec_flit flit;
      bit agrees;
      flit = new();
      flit.id = next_id++;
      flit.dir = dir;
      stimulus.fill(flit);
      flit.ts = {$urandom(), $urandom()};
      flit.expected = ref_code.fec_decode(flit.received);

      // Cross-check the reference on flits whose outcome is known
      if (flit.must_correct) begin
        agrees = flit.expected.result == FEC_CORRECTED && flit.expected.flit == flit.sent;
        check(agrees, {"reference model leaves errors in ", flit.describe()});
      end
      if (flit.from_vectors) begin
        agrees = flit.expected.result == flit.vector_result;
        agrees &= flit.expected.symbols == flit.vector_symbols;
        agrees &= flit.expected.flit == flit.vector_flit;
        check(agrees, {"reference model differs from the vectors on ", flit.describe()});
      end
      return flit;
    endfunction

    // A first access lost to a later reset or flush is not counted
    function void forget(fec_flit flit);
      if (flit.first_access && first_access_offered != 0) first_access_offered--;
      flit.first_access = 1'b0;
    endfunction

    function void offer(dir_t dir, bit first_access = 1'b0);
      fec_flit flit;
      if (!stimulus.has_next(dir) || !sources[dir].has_room()) return;
      flit = make_flit(dir);
      flit.first_access = first_access;
      if (first_access) first_access_offered++;
      sources[dir].queue.push_back(flit);
    endfunction

    // Arrival rates change every few hundred cycles, from idle to always ready
    function void new_phase();
      if (phase.randomize() == 0) $fatal(1, "arrival phase constraints failed");
      phase_left = phase.length;
      foreach (sources[dir]) sources[dir].arrival_percent = phase.rate[dir];
    endfunction

    function void arrivals();
      if (!arrivals_on) return;
      if (phase_left == 0) new_phase();
      phase_left--;
      foreach (sources[dir]) begin
        if ($urandom_range(99) < sources[dir].arrival_percent) offer(dir_t'(dir));
      end
    endfunction

    function bit stimulus_done();
      foreach (sources[dir]) begin
        if (stimulus.has_next(dir_t'(dir))) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit idle();
      foreach (sources[dir]) begin
        if (sources[dir].queue.size() != 0 || pending[dir].size() != 0) return 1'b0;
      end
      return current == null;
    endfunction

    // Source and output state is lost with the aligners' and the decoder's
    virtual function void clear_all();
      fec_flit granted[$];
      foreach (sources[dir]) begin
        foreach (sources[dir].queue[index]) begin
          forget(sources[dir].queue[index]);
        end
        granted = pending[dir];
        foreach (granted[index]) forget(granted[index]);
        if (sources[dir].popped != 0) cleared_while_popping++;
        sources[dir].clear();
        pending[dir].delete();
      end
      if (current != null) begin
        forget(current);
        cleared_while_sending++;
      end
      current = null;
      next_idx = 0;
      have_last_dir = 1'b0;
    endfunction

    // Drive

    // Inputs change by nonblocking assignment at the edge, as from a flop. They are not driven
    // through the clocking block, because Verilator drops a clocking drive that follows a direct
    // write of the same signal.
    function void drive(bit now);
      logic [NumDir-1:0] ready;
      beat_data_t [NumDir-1:0] data;
      ts_t [NumDir-1:0] ts;
      foreach (sources[dir]) begin
        ready[dir] = sources[dir].ready();
        data[dir] = sources[dir].head_data();
        ts[dir] = sources[dir].head_ts();
        sources[dir].drove_ready = ready[dir];
      end
      if (now) begin
        vif.align_fec_ready = ready;
        vif.align_fec_data = data;
        vif.align_fec_ts = ts;
      end else begin
        vif.align_fec_ready <= ready;
        vif.align_fec_data <= data;
        vif.align_fec_ts <= ts;
      end
    endfunction

    // Pops and arbitration of one cycle
    function void check_pops(logic [NumDir-1:0] pop);
      bit grant[NumDir];
      bit overdue;
      int unsigned popped_before[NumDir];
      fec_flit flit;

      check(!$isunknown(pop), $sformatf("fec_align_pop is %b", pop));
      if ($isunknown(pop)) return;
      check(pop != '1, "both directions popped in one cycle");
      if (full_rate) begin
        check(pop != '0, "no pop in a cycle at full load");
        full_rate_cycles++;
      end

      foreach (sources[dir]) begin
        fec_source source = sources[dir];
        popped_before[dir] = source.popped;
        grant[dir] = 1'b0;
        if (!pop[dir]) begin
          check(source.popped == 0, $sformatf("dir %0d: pops of a flit stop early", dir));
          continue;
        end
        if (source.queue.size() == 0) begin
          check(1'b0, $sformatf("dir %0d: pop with no flit in the source", dir));
          continue;
        end

        // Grant of a new flit
        if (source.popped == 0) begin
          check(source.drove_ready, $sformatf("dir %0d: flit granted while not ready", dir));
          grant[dir] = 1'b1;
          flit = source.queue[0];
          flit.grant_cycle = cycle;
          pending[dir].push_back(flit);
        end

        source.popped++;
        if (source.popped == BeatsPerFlit) begin
          void'(source.queue.pop_front());
          source.popped = 0;
        end
      end

      // A ready direction waits at most one flit of the other
      foreach (sources[dir]) begin
        fec_source source = sources[dir];
        if (grant[dir]) begin
          if (source.wait_cycles > max_wait) max_wait = source.wait_cycles;
          source.wait_cycles   = 0;
          source.other_grants  = 0;
          source.wait_reported = 1'b0;
        end else if (source.drove_ready && popped_before[dir] == 0) begin
          source.wait_cycles++;
          if (grant[1-dir]) source.other_grants++;
          overdue = source.other_grants > 1 || source.wait_cycles > MaxWaitCycles;
          if (overdue && !source.wait_reported) begin
            source.wait_reported = 1'b1;
            check(1'b0, $sformatf("dir %0d: waited %0d cycles", dir, source.wait_cycles));
          end
          if (source.wait_cycles > StallCycles) $fatal(1, "dir %0d: never granted", dir);
        end else begin
          source.wait_cycles  = 0;
          source.other_grants = 0;
        end
      end
    endfunction

    // Output beats and the FEC outcome
    function void check_output(beat_t beat, fec_info_t info);
      beat_data_t  expected;
      fec_info_t   expected_info;
      int unsigned latency;
      string       name;
      string       difference;
      bit          in_order;

      check(!$isunknown(beat.valid), "fec_crc_beat.valid is unknown");
      if (beat.valid !== 1'b1) begin
        if (current != null) begin
          check(1'b0, $sformatf("%s: gap after beat %0d", current.describe(), next_idx - 1));
          current = null;
        end
        check(!full_rate, "output bubble at full load");
        return;
      end

      check(!$isunknown({beat.dir, beat.idx}), "fec_crc_beat dir or idx is unknown");
      if ($isunknown({beat.dir, beat.idx})) return;

      // Beat 0 opens the next granted flit of its direction
      if (current == null) begin
        check(beat.idx == 0, $sformatf("dir %0d: flit starts with beat %0d", beat.dir, beat.idx));
        if (beat.idx != 0) return;
        if (pending[beat.dir].size() == 0) begin
          check(1'b0, $sformatf("dir %0d: beat 0 of a flit never granted", beat.dir));
          return;
        end
        current  = pending[beat.dir].pop_front();
        next_idx = 0;
        latency  = int'(cycle - current.grant_cycle);
        if (latency < min_latency) min_latency = latency;
        if (latency > max_latency) max_latency = latency;
        name = current.describe();
        check(latency <= MaxLatencyCycles, $sformatf("%s: latency %0d cycles", name, latency));
        if (full_rate && have_last_dir) begin
          check(beat.dir != last_dir, "directions did not alternate at full load");
        end
        have_last_dir = 1'b1;
        last_dir = beat.dir;

        // FEC outcome, valid with beat 0
        expected_info.result = current.expected.result;
        expected_info.symbols = 2'(current.expected.symbols);
        expected_info.ts = current.ts;
        check(info.result === expected_info.result, {name, ": wrong result"});
        check(info.symbols === expected_info.symbols, {name, ": wrong symbol count"});
        check(info.ts === expected_info.ts, {name, ": wrong timestamp"});
        if (info !== expected_info) begin
          $display("[fec]   seen result %0d, %0d symbols, timestamp %h", info.result, info.symbols,
                   info.ts);
          $display("[fec]   expected result %0d, %0d symbols, timestamp %h", expected_info.result,
                   expected_info.symbols, expected_info.ts);
        end
        if (info.result === FEC_CLEAN) begin
          check(ref_code.syndromes_zero(current.received), {name, ": clean with errors"});
        end
        results[current.expected.result]++;
        output_result = fec_result_e'(info.result);
      end else begin
        name = current.describe();
        in_order = beat.dir == current.dir && int'(beat.idx) == next_idx;
        check(in_order, $sformatf("%s: dir %0d beat %0d out of order", name, beat.dir, beat.idx));
      end

      expected = current.expected.flit[BeatW*beat.idx+:BeatW];
      difference = (beat.data === expected) ? "" :
          first_difference(beat.data, expected, int'(beat.idx));
      check(beat.data === expected, $sformatf("%s: beat %0d %s", name, beat.idx, difference));
      output_flit[BeatW*beat.idx+:BeatW] = beat.data;
      next_idx = int'(beat.idx) + 1;
      if (next_idx == BeatsPerFlit) begin
        if (current.judge_status) judge(current);
        flit_out(current);
        flits_out[current.dir]++;
        if (current.first_access) first_access_checked++;
        if ((flits_out[0] + flits_out[1]) % ReportEvery == 0) begin
          $display("[fec] cycle %0d: %0d flits checked (dir 0 %0d, dir 1 %0d), %0d errors", cycle,
                   flits_out[0] + flits_out[1], flits_out[0], flits_out[1], errors);
        end
        current = null;
      end
    endfunction

    // Hand every checked flit to a checker further down the chain
    virtual function void flit_out(fec_flit flit);
    endfunction

    // A flit with several errors in one interleave must never pass the CRC as good
    function void judge(fec_flit flit);
      flit_status_e status;
      status = ref_code.flit_status(output_result, output_flit);
      statuses[status]++;
      check(!is_good(status), $sformatf("%s delivered as %s", flit.describe(), status.name()));
    endfunction

    // A granted flit must come out
    function void check_progress();
      foreach (pending[dir]) begin
        if (pending[dir].size() == 0) continue;
        if (cycle - pending[dir][0].grant_cycle > 64'(StallCycles)) begin
          $fatal(1, "%s granted at cycle %0d never came out", pending[dir][0].describe(),
                 pending[dir][0].grant_cycle);
        end
      end
      if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);
    endfunction

    // One clock cycle
    virtual task step();
      logic [NumDir-1:0] pop;
      beat_t beat;
      fec_info_t info;

      @(vif.cb);
      cycle++;
      pop  = vif.cb.fec_align_pop;
      beat = vif.cb.fec_crc_beat;
      info = vif.cb.fec_crc_info;

      // Nothing is accepted or sent in reset
      if (reset_active) begin
        if (!skip_reset_check) begin
          check(pop === '0, $sformatf("fec_align_pop is %b in reset", pop));
          check(beat.valid === 1'b0, "fec_crc_beat.valid is not low in reset");
        end
        skip_reset_check = 1'b0;
      end else if (flush_active) begin
        check(!$isunknown(pop) && !$isunknown(beat.valid),
              "unknown pop or beat in the flush cycle");
        clear_all();
      end else begin
        check_pops(pop);
        check_output(beat, info);
      end
      check_progress();

      // Requests for the next cycle
      if (flush_active) begin
        flush_active = 1'b0;
        vif.flush <= 1'b0;
        foreach (sources[dir]) offer(dir_t'(dir), 1'b1);
      end
      if (flush_request) begin
        flush_request = 1'b0;
        flush_active  = 1'b1;
        flushes++;
        vif.flush <= 1'b1;
      end
      if (release_request) begin
        release_request = 1'b0;
        reset_active = 1'b0;
        vif.rst_n <= 1'b1;
        foreach (sources[dir]) begin
          if (sources[dir].queue.size() == 0) offer(dir_t'(dir), 1'b1);
        end
      end

      if (!reset_active && !flush_active) arrivals();
      drive(1'b0);
    endtask

    // Reset and flush

    // Assert rst_n between clock edges, as the asynchronous reset may be
    task assert_reset(bit keep_ready);
      #($urandom_range(ClockPeriod * 100 - 200, 200) / 100.0);
      vif.rst_n = 1'b0;
      reset_active = 1'b1;
      resets++;
      clear_all();

      // Offer a flit through reset to show that none is taken
      if (keep_ready) begin
        foreach (sources[dir]) offer(dir_t'(dir), 1'b1);
      end
      drive(1'b1);
    endtask

    task reset_in_traffic(int unsigned hold_cycles, bit keep_ready);
      assert_reset(keep_ready);
      repeat (hold_cycles) step();
      release_request = 1'b1;
      step();
    endtask

    task flush_in_traffic();
      flush_request = 1'b1;
      step();
      step();
    endtask

    // Test phases

    task start();
      vif.rst_n = 1'b0;
      vif.flush = 1'b0;
      vif.align_fec_ready = '0;
      vif.align_fec_data = '0;
      vif.align_fec_ts = '0;
      reset_active = 1'b1;
      skip_reset_check = 1'b1;
      new_phase();
      repeat (4) step();
      release_request = 1'b1;
      step();
    endtask

    task run_for(int unsigned cycles);
      repeat (cycles) step();
    endtask

    task run_until_done();
      while (!stimulus_done()) step();
    endtask

    task drain();
      int unsigned cycles;
      arrivals_on = 1'b0;
      while (!idle() && cycles < 2 * StallCycles) begin
        step();
        cycles++;
      end
      repeat (MaxLatencyCycles + 4) step();
      check(idle(), "flits left in the sources or the decoder after draining");
      arrivals_on = 1'b1;
    endtask

    function void report(string name);
      $display("[fec] %s: %0d cycles, flits out dir 0 %0d, dir 1 %0d", name, cycle, flits_out[0],
               flits_out[1]);
      foreach (results[result]) begin
        $display("[fec]   %s %0d", result.name(), results[result]);
      end
      foreach (statuses[status]) begin
        $display("[fec]   with the CRC: %s %0d", status.name(), statuses[status]);
      end
      if (max_latency != 0) begin
        $display("[fec]   grant to beat 0: %0d to %0d cycles", min_latency, max_latency);
        $display("[fec]   longest wait of a ready direction: %0d cycles", max_wait);
      end
      if (full_rate_cycles != 0) begin
        $display("[fec]   %0d cycles checked at full load", full_rate_cycles);
      end
      if (resets + flushes != 0) begin
        $display("[fec]   %0d resets and %0d flushes in traffic", resets, flushes);
        $display("[fec]   %0d fell while a flit was read, %0d while one was sent",
                 cleared_while_popping, cleared_while_sending);
        $display("[fec]   %0d of %0d first accesses after them checked", first_access_checked,
                 first_access_offered);
      end
    endfunction
  endclass

  // Tests

  virtual class fec_test;
    fec_env env;

    function new(fec_env env);
      this.env = env;
    endfunction

    pure virtual task run();

    function int unsigned plusarg(string name, int unsigned default_value);
      int unsigned value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return default_value;
    endfunction
  endclass

  // Every single-symbol error, in both directions
  class fec_single_test extends fec_test;
    function new(fec_env env);
      super.new(env);
    endfunction

    virtual task run();
      fec_single_stimulus stimulus;
      stimulus = new(env.ref_code);
      env.stimulus = stimulus;
      env.cycle_limit = 64'(stimulus.total()) * 20;
      env.phase.set_heavy();
      $display("[fec] single: %0d errors per direction", stimulus.total());
      env.start();
      env.run_until_done();
      env.drain();
      env.check(env.flits_out[0] == stimulus.total() && env.flits_out[1] == stimulus.total(),
                "not every single-error flit came out");
      env.check(env.results[FEC_CORRECTED] == 2 * stimulus.total(), "not every flit was corrected");
    endtask
  endclass

  // Stored reedsolo and galois cases
  class fec_vector_test extends fec_test;
    function new(fec_env env);
      super.new(env);
    endfunction

    virtual task run();
      fec_vector_stimulus stimulus;
      blm_code_vectors vectors;
      string path;
      int unsigned multiple;
      if (!$value$plusargs("fec_vectors=%s", path)) path = "dv/tests/cases/fec_vectors.txt";
      vectors = new();
      vectors.load_fec(path);
      foreach (vectors.cases[index]) begin
        if (vectors.cases[index].errors >= 2) multiple++;
      end
      $display("[fec] vectors: %0d cases from %s, %0d with two or three errors",
               vectors.cases.size(), path, multiple);
      stimulus = new(env.ref_code, vectors);
      env.stimulus = stimulus;
      env.start();
      env.run_until_done();
      env.drain();
      env.check(env.flits_out[0] + env.flits_out[1] == 2 * vectors.cases.size(),
                "not every vector flit came out");
    endtask
  endclass

  // Random traffic with random errors
  class fec_random_test extends fec_test;
    function new(fec_env env);
      super.new(env);
    endfunction

    virtual task run();
      fec_random_stimulus stimulus;
      int unsigned flits;
      flits = plusarg("flits", 10000);
      stimulus = new(env.ref_code, flits);
      env.stimulus = stimulus;
      env.cycle_limit = 64'(flits) * 400;
      $display("[fec] random: %0d flits per direction", flits);
      env.start();
      env.run_until_done();
      env.drain();
      env.check(env.flits_out[0] == flits && env.flits_out[1] == flits, "flits lost");
    endtask
  endclass

  // Many flits with two or three errors in one interleave
  class fec_multi_test extends fec_test;
    function new(fec_env env);
      super.new(env);
    endfunction

    virtual task run();
      fec_multi_stimulus stimulus;
      int unsigned flits;
      int unsigned judged;
      flits = plusarg("flits", 50000);
      stimulus = new(env.ref_code, flits);
      env.stimulus = stimulus;
      env.cycle_limit = 64'(flits) * 400;
      $display("[fec] multi: %0d flits per direction", flits);
      env.start();
      env.run_until_done();
      env.drain();
      foreach (env.statuses[status]) judged += env.statuses[status];
      env.check(judged == 2 * flits, $sformatf("%0d of %0d flits judged", judged, 2 * flits));
    endtask
  endclass

  // Both directions always ready, then one of them, then lighter loads
  class fec_arbitration_test extends fec_test;
    function new(fec_env env);
      super.new(env);
    endfunction

    task saturate(int unsigned rate0, int unsigned rate1, int unsigned cycles, bit full);
      env.sources[0].arrival_percent = rate0;
      env.sources[1].arrival_percent = rate1;
      env.phase_left = cycles + 2 * StallCycles;
      env.run_for(2 * MaxLatencyCycles);
      env.full_rate = full;
      env.run_for(cycles);
      env.full_rate = 1'b0;
      $display("[fec] load %0d%% and %0d%%: %0d flits out so far", rate0, rate1,
               env.flits_out[0] + env.flits_out[1]);
    endtask

    virtual task run();
      fec_random_stimulus stimulus;
      int unsigned cycles;
      cycles = plusarg("cycles", 4000);
      stimulus = new(env.ref_code, 32'hFFFF_FFFF);
      env.stimulus = stimulus;
      env.start();
      saturate(100, 100, cycles, 1'b1);
      saturate(100, 3, cycles, 1'b0);
      saturate(3, 100, cycles, 1'b0);
      saturate(40, 40, cycles, 1'b0);
      saturate(100, 100, cycles, 1'b1);
      env.drain();
      env.check(env.full_rate_cycles >= 2 * cycles, "full load was not checked");
    endtask
  endclass

  // Resets at random points of random traffic, with the sources in reset as well or still
  // offering a flit
  class fec_reset_test extends fec_test;
    bit keep_ready;

    function new(fec_env env, bit keep_ready);
      super.new(env);
      this.keep_ready = keep_ready;
    endfunction

    virtual task run();
      fec_random_stimulus stimulus;
      int unsigned count;
      count = plusarg("resets", 200);
      stimulus = new(env.ref_code, 32'hFFFF_FFFF);
      env.stimulus = stimulus;
      env.start();
      for (int unsigned index = 0; index < count; index++) begin
        env.run_for($urandom_range(60, 1));
        env.reset_in_traffic($urandom_range(5, 1), keep_ready);
        if (index % 50 == 49) $display("[fec] %0d resets done", index + 1);
      end
      env.drain();
      env.check(env.first_access_checked == env.first_access_offered,
                "a flit offered in the first cycle after reset was lost");
      env.check(env.cleared_while_popping != 0 && env.cleared_while_sending != 0,
                "no reset fell while a flit was read or sent");
    endtask
  endclass

  // Flushes at random points of random traffic
  class fec_flush_test extends fec_test;
    function new(fec_env env);
      super.new(env);
    endfunction

    virtual task run();
      fec_random_stimulus stimulus;
      int unsigned count;
      count = plusarg("flushes", 300);
      stimulus = new(env.ref_code, 32'hFFFF_FFFF);
      env.stimulus = stimulus;
      env.start();
      for (int unsigned index = 0; index < count; index++) begin
        env.run_for($urandom_range(40, 0));
        env.flush_in_traffic();
        if (index % 100 == 99) $display("[fec] %0d flushes done", index + 1);
      end
      env.drain();
      env.check(env.first_access_checked == env.first_access_offered,
                "a flit offered in the first cycle after a flush was lost");
      env.check(env.cleared_while_popping != 0 && env.cleared_while_sending != 0,
                "no flush fell while a flit was read or sent");
    endtask
  endclass

endpackage
