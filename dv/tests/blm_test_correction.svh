// Correction test

class blm_test_correction extends blm_test_base;

  int unsigned bad_flits = 100_000;
  int unsigned single_flits;
  int unsigned bad_queued[NumDir];

  function new(virtual blm_tb_if vif);
    super.new("correction", vif);
  endfunction

  virtual function void configure();
    if (!$value$plusargs("flits=%d", bad_flits)) bad_flits = 100_000;
    cfg.density = 100;
    cfg.fill = 95;
    cfg.new_flits = 12_000 + bad_flits;
    max_cycles = 12 * longint'(cfg.new_flits) + 200_000;
  endfunction

  // Walk every position and value of every interleave
  function void queue_single_errors();
    blm_ref_code_pkg::flit_t mask;
    int unsigned length[3];
    int unsigned total = 0;

    for (int i = 0; i < 3; i++) begin
      length[i] = env.code.interleave_length(i);
      if (length[i] * 255 > total) total = length[i] * 255;
    end
    single_flits = total;
    for (int unsigned f = 0; f < total; f++) begin
      mask = '0;
      for (int i = 0; i < 3; i++) begin
        if (f < length[i] * 255) mask[8*(i+3*(f%length[i]))+:8] = 8'(f / length[i] + 1);
      end
      env.channels[f%2].queue_mask(SEG_TX_RETIMER, mask);
    end
    $display("correction: %0d flits carry every single-symbol error of every interleave", total);
  endfunction

  // Put two or three errors in one interleave of every other flit, at the tap only
  function void queue_bad_errors();
    for (int d = 0; d < NumDir; d++) begin
      bad_queued[d] = bad_flits / 2 + (d == 0 ? bad_flits % 2 : 0);
      for (int unsigned k = 0; k < bad_queued[d]; k++) begin
        env.channels[d].queue_mask(SEG_TAP, '0);
        env.channels[d].queue_mask(SEG_TAP, env.channels[d].make_mask(rng.range(1) ? ERR_TWO : ERR_THREE));
      end
    end
    $display("correction: %0d flits carry two or three errors in one interleave", bad_flits);
  endfunction

  virtual task body();
    queue_single_errors();
    queue_bad_errors();
    env.run_traffic(max_cycles);
  endtask

  virtual task check();
    longint model_bad = 0;
    longint dut_bad = 0;
    longint corrected = 0;
    longint lost = 0;

    for (int d = 0; d < NumDir; d++) begin
      if (env.channels[d].queued_masks.size() != 0) fail($sformatf("dir %0d: %0d error masks were not used", d, env.channels[d].queued_masks.size()));
      corrected += env.model.stat(d, "crc_corrected");
      model_bad += env.model.stat(d, "crc_uncorrectable") + env.model.stat(d, "crc_miscorrected") + env.model.stat(d, "crc_error");
      lost += env.sb.gap_seqs[d][GAP_LOST];
      if (env.sb.gap_seqs[d][GAP_OVERFLOW] != 0) fail($sformatf("dir %0d shows overflow gaps", d));
    end
    foreach (env.sb.events_seen[code]) begin
      if (code inside {EV_FLIT_UNCORRECTABLE, EV_FLIT_MISCORRECTED, EV_FLIT_CRC_ERROR}) dut_bad += env.sb.events_seen[code];
    end

    // Check the totals
    if (corrected != single_flits) fail($sformatf("%0d flits corrected, %0d carried single errors", corrected, single_flits));
    if (model_bad != bad_flits) fail($sformatf("%0d flits bad at the monitor, %0d carried multiple errors", model_bad, bad_flits));
    if (dut_bad != bad_flits) fail($sformatf("%0d bad-flit events, %0d flits carried multiple errors", dut_bad, bad_flits));
    if (lost != bad_flits) fail($sformatf("%0d lost gaps, %0d flits were bad at the monitor only", lost, bad_flits));

    $display("correction: single-symbol errors: %0d flits corrected of %0d", corrected, single_flits);
    $display("correction: multiple errors: %0d flits, %0d uncorrectable, %0d miscorrected, %0d CRC errors (model)",
             bad_flits, env.model.stat(0, "crc_uncorrectable") + env.model.stat(1, "crc_uncorrectable"),
             env.model.stat(0, "crc_miscorrected") + env.model.stat(1, "crc_miscorrected"),
             env.model.stat(0, "crc_error") + env.model.stat(1, "crc_error"));
    $display("correction: DUT events: %0d uncorrectable, %0d miscorrected, %0d CRC errors; %0d lost gaps on the stream",
             env.sb.events_seen.exists(EV_FLIT_UNCORRECTABLE) ? env.sb.events_seen[EV_FLIT_UNCORRECTABLE] : 0,
             env.sb.events_seen.exists(EV_FLIT_MISCORRECTED) ? env.sb.events_seen[EV_FLIT_MISCORRECTED] : 0,
             env.sb.events_seen.exists(EV_FLIT_CRC_ERROR) ? env.sb.events_seen[EV_FLIT_CRC_ERROR] : 0,
             lost);
  endtask

endclass
