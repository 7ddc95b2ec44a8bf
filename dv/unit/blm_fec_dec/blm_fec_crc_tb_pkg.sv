// FEC and CRC chain testbench classes

package blm_fec_crc_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;
  import blm_ref_code_pkg::*;
  import blm_fec_dec_tb_pkg::*;

  localparam int unsigned VerdictDelay = 2;
  localparam int unsigned MaxPassDelay = 8;
  localparam int unsigned StatusCodes = 5;
  localparam int unsigned SymbolCounts = Interleaves + 1;
  localparam beat_idx_t LastBeat = beat_idx_t'(BeatsPerFlit - 1);

  // A decoder output beat and the cycle it was seen in
  typedef struct {
    beat_t           beat;
    longint unsigned cycle;
  } passed_beat_t;

  // Random flits with symbol errors and CRC-only corruption
  class fec_crc_stimulus extends fec_stimulus;
    int unsigned limit;
    int unsigned issued[NumDir];

    // Status each flit was built for, where the build fixes it
    flit_status_e intended[int unsigned];

    function new(blm_ref_code ref_code, int unsigned limit);
      super.new(ref_code);
      this.limit = limit;
    endfunction

    virtual function bit has_next(dir_t dir);
      return issued[dir] < limit;
    endfunction

    // Change one byte below the FEC bytes and encode again, so the FEC sees a clean codeword
    function flit_t corrupt_crc(flit_t flit, output int unsigned position);
      position = $urandom_range(FecFirst - 1);
      flit[8*position+:8] ^= 8'($urandom_range(255, 1));
      return ref_code.fec_encode(flit);
    endfunction

    // One error in each of count interleaves
    function flit_t add_spread(flit_t flit, int unsigned count);
      int unsigned first;
      first = $urandom_range(Interleaves - 1);
      for (int unsigned k = 0; k < count; k++) begin
        flit = add_errors(flit, (first + k) % Interleaves, 1);
      end
      return flit;
    endfunction

    virtual function void fill(fec_flit flit);
      int unsigned pick;
      int unsigned count;
      int unsigned position;
      issued[flit.dir]++;
      flit.sent = random_flit();
      flit.received = flit.sent;
      pick = $urandom_range(99);

      // Pick the error pattern
      if (pick < 15) begin
        flit.kind = "clean";
        intended[flit.id] = FLIT_CLEAN;
      end else if (pick < 45) begin
        count = $urandom_range(Interleaves, 1);
        flit.kind = $sformatf("%0d symbols", count);
        flit.received = add_spread(flit.sent, count);
        flit.must_correct = 1'b1;
        intended[flit.id] = FLIT_CORRECTED;
      end else if (pick < 60) begin
        count = $urandom_range(3, 2);
        flit.kind = $sformatf("%0d in one interleave", count);
        flit.received = add_errors(flit.sent, $urandom_range(Interleaves - 1), count);
      end else if (pick < 80) begin
        flit.sent = corrupt_crc(flit.sent, position);
        flit.kind = $sformatf("CRC only, byte %0d", position);
        flit.received = flit.sent;
        intended[flit.id] = FLIT_CRC_ERROR;
      end else begin
        count = $urandom_range(Interleaves, 1);
        flit.sent = corrupt_crc(flit.sent, position);
        flit.kind = $sformatf("CRC at byte %0d and %0d symbols", position, count);
        flit.received = add_spread(flit.sent, count);
        flit.must_correct = 1'b1;
        intended[flit.id] = FLIT_MISCORRECTED;
      end
    endfunction
  endclass

  // Decoder environment with the CRC checker behind it
  class fec_crc_env extends fec_env;
    virtual blm_fec_crc_if crc_vif;
    fec_crc_stimulus chain_stimulus;

    // Flits out of the decoder whose beat 3 has not been passed on yet
    fec_flit decoded[$];
    passed_beat_t passed[$];

    // Flits whose verdict is due, with the cycle it is due in
    fec_flit due[$];
    longint unsigned due_cycle[$];
    int pass_delay;

    // Results
    int unsigned verdict_count[NumDir][StatusCodes];
    int unsigned symbol_count[SymbolCounts];
    int unsigned miscorrected_symbols;
    int unsigned events_seen;
    int unsigned bad_verdicts;
    int unsigned cleared_in_reset;
    int unsigned cleared_in_flush;
    int unsigned handed_over;
    int unsigned discarded;

    function new(virtual blm_fec_dec_if vif, virtual blm_fec_crc_if crc_vif);
      super.new(vif);
      this.crc_vif = crc_vif;
      pass_delay   = -1;
    endfunction

    virtual function void flit_out(fec_flit flit);
      decoded.push_back(flit);
      handed_over++;
    endfunction

    // Flits in the checker are lost with a reset or a flush
    virtual function void clear_all();
      super.clear_all();
      discarded += decoded.size() + due.size();
      if (decoded.size() + due.size() != 0) begin
        if (reset_active) cleared_in_reset++;
        else cleared_in_flush++;
      end
      decoded.delete();
      passed.delete();
      due.delete();
      due_cycle.delete();
    endfunction

    // Outputs in reset
    function void check_idle();
      check(crc_vif.cb.crc_down_beat.valid === 1'b0, "crc_down_beat.valid is not low in reset");
      check(crc_vif.cb.crc_down_verdict.valid === 1'b0,
            "crc_down_verdict.valid is not low in reset");
      foreach (crc_vif.cb.crc_align_verdict[dir]) begin
        check(crc_vif.cb.crc_align_verdict[dir].valid === 1'b0, $sformatf(
              "crc_align_verdict[%0d].valid is not low in reset", dir));
      end
      check(crc_vif.cb.crc_regs_stat === '0, "crc_regs_stat pulses in reset");
      check(crc_vif.cb.crc_event.valid === 1'b0, "crc_event.valid is not low in reset");
    endfunction

    // Outputs in the flush cycle only need to be known
    function void check_known();
      logic [NumDir-1:0] align_valid;
      foreach (align_valid[dir]) align_valid[dir] = crc_vif.cb.crc_align_verdict[dir].valid;
      check(!$isunknown(
            {crc_vif.cb.crc_down_beat.valid, crc_vif.cb.crc_down_verdict.valid, align_valid}),
            "unknown valid from the CRC checker in the flush cycle");
      check(!$isunknown(crc_vif.cb.crc_regs_stat), "unknown crc_regs_stat in the flush cycle");
      check(!$isunknown(crc_vif.cb.crc_event.valid), "unknown crc_event.valid in the flush cycle");
    endfunction

    // Every decoder beat comes out on crc_down_beat after one fixed delay
    function void check_pass();
      beat_t down;
      passed_beat_t head;
      longint unsigned limit;
      longint unsigned delay;
      fec_flit flit;

      down = crc_vif.cb.crc_down_beat;
      check(!$isunknown(down.valid), "crc_down_beat.valid is unknown");

      // Report decoder beats that never came out
      limit = (pass_delay < 0) ? MaxPassDelay : longint'(pass_delay);
      while (passed.size() != 0 && cycle - passed[0].cycle > limit) begin
        check(1'b0, $sformatf(
              "dir %0d beat %0d from cycle %0d never reached crc_down_beat",
              passed[0].beat.dir,
              passed[0].beat.idx,
              passed[0].cycle
              ));
        void'(passed.pop_front());
      end
      if (down.valid !== 1'b1) return;
      if (passed.size() == 0) begin
        check(1'b0, $sformatf(
              "crc_down_beat dir %0d beat %0d with no decoder beat", down.dir, down.idx));
        return;
      end

      // Fix the delay at the first beat and hold the checker to it
      head  = passed.pop_front();
      delay = cycle - head.cycle;
      if (pass_delay < 0) begin
        pass_delay = int'(delay);
        $display("[chain] crc_down_beat follows fec_crc_beat by %0d cycles", pass_delay);
      end else begin
        check(delay == longint'(pass_delay), $sformatf(
              "dir %0d beat %0d passed on after %0d cycles, not %0d",
              down.dir,
              down.idx,
              delay,
              pass_delay
              ));
      end
      check(down === head.beat, $sformatf(
            "crc_down_beat (dir %0d beat %0d) differs from the decoder's dir %0d beat %0d",
            down.dir,
            down.idx,
            head.beat.dir,
            head.beat.idx
            ));

      // The verdict is due two cycles after the last beat
      if (head.beat.idx != LastBeat) return;
      if (decoded.size() == 0) begin
        check(1'b0, "last beat passed on for a flit the decoder never finished");
        return;
      end
      flit = decoded.pop_front();
      check(flit.dir == head.beat.dir, {flit.describe(), ": passed on in another direction"});
      due.push_back(flit);
      due_cycle.push_back(cycle + VerdictDelay);
    endfunction

    function event_code_e event_for(flit_status_e status);
      case (status)
        FLIT_UNCORRECTABLE: return EV_FLIT_UNCORRECTABLE;
        FLIT_MISCORRECTED: return EV_FLIT_MISCORRECTED;
        FLIT_CRC_ERROR: return EV_FLIT_CRC_ERROR;
        default: return EV_NONE;
      endcase
    endfunction

    // Verdict, aligner feedback, statistics and event of one cycle
    function void check_verdict();
      verdict_t                    seen;
      verdict_t                    expected;
      align_verdict_t [NumDir-1:0] align;
      crc_stat_t      [NumDir-1:0] stat;
      crc_stat_t      [NumDir-1:0] expected_stat;
      event_t                      seen_event;
      fec_flit                     flit;
      flit_status_e                status;
      link_hdr_t                   raw_header;
      string                       name;
      bit                          good;
      bit                          seq_ok;

      seen = crc_vif.cb.crc_down_verdict;
      align = crc_vif.cb.crc_align_verdict;
      stat = crc_vif.cb.crc_regs_stat;
      seen_event = crc_vif.cb.crc_event;
      check(!$isunknown(seen.valid), "crc_down_verdict.valid is unknown");
      check(!$isunknown(stat), "crc_regs_stat is unknown");
      check(!$isunknown(seen_event.valid), "crc_event.valid is unknown");

      // Report verdicts that did not come in their cycle
      while (due.size() != 0 && due_cycle[0] < cycle) begin
        check(1'b0, $sformatf("%s: no verdict in cycle %0d", due[0].describe(), due_cycle[0]));
        void'(due.pop_front());
        void'(due_cycle.pop_front());
      end
      if (due.size() != 0 && due_cycle[0] == cycle) begin
        flit = due.pop_front();
        void'(due_cycle.pop_front());
      end

      // Nothing is due
      if (flit == null) begin
        check(seen.valid === 1'b0, $sformatf("verdict dir %0d with no flit due", seen.dir));
        foreach (align[dir]) begin
          check(align[dir].valid === 1'b0, $sformatf("crc_align_verdict[%0d] with no flit due", dir
                ));
        end
        check(stat === '0, "crc_regs_stat pulses with no flit due");
        check(seen_event.valid === 1'b0, "crc_event with no flit due");
        return;
      end

      // Expected values from the reference
      name   = flit.describe();
      status = ref_code.flit_status(flit.expected.result, flit.expected.flit);
      good   = is_good(status);
      if (chain_stimulus.intended.exists(flit.id)) begin
        check(status == chain_stimulus.intended[flit.id], $sformatf(
              "%s: reference gives %s", name, status.name()));
      end
      expected = '0;
      expected.valid = 1'b1;
      expected.dir = flit.dir;
      expected.status = status;
      expected.signature = ref_code.signature(flit.expected.flit);
      expected.hdr = ref_code.get_header(flit.expected.flit);
      expected.ts = flit.ts;

      // Verdict
      check(seen.valid === 1'b1, {name, ": no verdict two cycles after its last beat"});
      if (seen.valid === 1'b1) begin
        check(seen.dir === expected.dir, {name, ": verdict in the wrong direction"});
        check(seen.status === expected.status, $sformatf(
              "%s: status %0d, expected %s", name, seen.status, status.name()));
        check(seen.hdr === expected.hdr, $sformatf(
              "%s: header %h, expected %h", name, seen.hdr, expected.hdr));
        check(seen.ts === expected.ts, {name, ": wrong timestamp"});
        check(!$isunknown(seen.signature), {name, ": unknown signature"});
        if (good) begin
          check(seen.signature === expected.signature, $sformatf(
                "%s: signature %h, expected %h", name, seen.signature, expected.signature));
        end
      end

      // Feedback to the aligner of the flit's direction
      foreach (align[dir]) begin
        if (dir == flit.dir) begin
          check(align[dir].valid === 1'b1, {name, ": no aligner feedback"});
          check(align[dir].good === good, {name, ": wrong good flag to the aligner"});
          check(align[dir].uncorrectable === (status == FLIT_UNCORRECTABLE), {
                name, ": wrong uncorrectable flag to the aligner"});
        end else begin
          check(align[dir].valid === 1'b0, {name, ": feedback to the other aligner"});
        end
      end

      // Statistics, one status pulse and the symbols corrected
      expected_stat = '0;
      expected_stat[flit.dir].clean = status == FLIT_CLEAN;
      expected_stat[flit.dir].corrected = status == FLIT_CORRECTED;
      expected_stat[flit.dir].uncorrectable = status == FLIT_UNCORRECTABLE;
      expected_stat[flit.dir].miscorrected = status == FLIT_MISCORRECTED;
      expected_stat[flit.dir].crc_error = status == FLIT_CRC_ERROR;
      expected_stat[flit.dir].symbols = 2'(flit.expected.symbols);
      check(stat === expected_stat, $sformatf(
            "%s: crc_regs_stat %b, expected %b", name, stat, expected_stat));

      // Event of a bad flit, with the sequence before or after a wrong correction
      if (good) begin
        check(seen_event.valid === 1'b0, {name, ": event for a good flit"});
      end else begin
        check(seen_event.valid === 1'b1, {name, ": no event"});
        if (seen_event.valid === 1'b1) begin
          raw_header = ref_code.get_header(flit.received);
          seq_ok = seen_event.seq === seq_t'(expected.hdr.seq);
          if (status == FLIT_MISCORRECTED) seq_ok |= seen_event.seq === seq_t'(raw_header.seq);
          check(seen_event.code === event_for(status), $sformatf(
                "%s: event code %h, expected %s", name, seen_event.code, event_for(status).name()));
          check(seen_event.dir === flit.dir, {name, ": event in the wrong direction"});
          check(seq_ok, $sformatf(
                "%s: event seq %0d, expected %0d", name, seen_event.seq, expected.hdr.seq));
          check(seen_event.count === 8'd1, {name, ": event count is not 1"});
          check(seen_event.ts === flit.ts, {name, ": wrong event timestamp"});
          events_seen++;
        end
        bad_verdicts++;
      end

      verdict_count[flit.dir][status]++;
      symbol_count[flit.expected.symbols]++;
      if (status == FLIT_MISCORRECTED && flit.expected.symbols != 0) miscorrected_symbols++;
    endfunction

    // One clock cycle of the decoder's environment, then the checker's outputs
    virtual task step();
      bit in_reset;
      bit in_flush;
      bit skip;
      beat_t decoder_beat;

      in_reset = reset_active;
      in_flush = flush_active;
      skip = skip_reset_check;
      super.step();
      decoder_beat = vif.cb.fec_crc_beat;

      if (in_reset) begin
        if (!skip) check_idle();
      end else if (in_flush) begin
        check_known();
      end else begin
        if (decoder_beat.valid === 1'b1) passed.push_back('{decoder_beat, cycle});
        check_pass();
        check_verdict();
      end
    endtask

    function void finish();
      int unsigned verdicts;
      check(decoded.size() + passed.size() + due.size() == 0,
            "flits left in the CRC checker after draining");
      foreach (verdict_count[dir, status]) begin
        verdicts += verdict_count[dir][status];
        check(verdict_count[dir][status] != 0, $sformatf(
              "dir %0d: no %s verdict", dir, flit_status_e'(status)));
      end
      foreach (symbol_count[count]) begin
        check(symbol_count[count] != 0, $sformatf("no flit with %0d symbols corrected", count));
      end
      check(miscorrected_symbols != 0, "no miscorrected flit with symbols corrected");
      check(events_seen == bad_verdicts, "a bad flit went without its event");
      check(verdicts == handed_over - discarded, $sformatf(
            "%0d verdicts for %0d flits out of the decoder and %0d discarded",
            verdicts,
            handed_over,
            discarded
            ));
      check(cleared_in_reset != 0, "no reset fell while a verdict was pending");
      check(cleared_in_flush != 0, "no flush fell while a verdict was pending");

      $display("[chain] verdicts by direction and status:");
      foreach (verdict_count[dir]) begin
        $display("[chain]   dir %0d: clean %0d, corrected %0d, uncorrectable %0d, %s %0d, %s %0d",
                 dir, verdict_count[dir][FLIT_CLEAN], verdict_count[dir][FLIT_CORRECTED],
                 verdict_count[dir][FLIT_UNCORRECTABLE], "miscorrected",
                 verdict_count[dir][FLIT_MISCORRECTED], "CRC error",
                 verdict_count[dir][FLIT_CRC_ERROR]);
      end
      $display("[chain]   symbols corrected 0/1/2/3: %0d/%0d/%0d/%0d", symbol_count[0],
               symbol_count[1], symbol_count[2], symbol_count[3]);
      $display("[chain]   %0d events, %0d resets and %0d flushes with a verdict pending",
               events_seen, cleared_in_reset, cleared_in_flush);
      $display("[chain]   %0d flits discarded in the checker by them", discarded);
    endfunction
  endclass

  // Random traffic through both units, with resets and flushes in mid-traffic
  class fec_crc_test extends fec_test;
    fec_crc_env chain;

    function new(fec_crc_env env);
      super.new(env);
      chain = env;
    endfunction

    virtual task run();
      fec_crc_stimulus stimulus;
      int unsigned flits;
      int unsigned interrupts;
      int unsigned done;

      flits = plusarg("flits", 6000);
      interrupts = plusarg("interrupts", 80);
      stimulus = new(env.ref_code, flits);
      env.stimulus = stimulus;
      chain.chain_stimulus = stimulus;
      env.cycle_limit = 64'(flits) * 400;
      $display("[chain] %0d flits per direction, %0d resets and flushes", flits, interrupts);

      env.start();
      while (!env.stimulus_done()) begin
        env.run_for($urandom_range(600, 20));
        if (done < interrupts) begin
          if ($urandom_range(1)) env.reset_in_traffic($urandom_range(5, 1), 1'($urandom_range(1)));
          else env.flush_in_traffic();
          done++;
          if (done % 20 == 0) begin
            $display("[chain] cycle %0d: %0d resets and flushes, %0d flits out", env.cycle, done,
                     env.flits_out[0] + env.flits_out[1]);
          end
        end
      end
      env.drain();
      chain.finish();
    endtask
  endclass

endpackage
