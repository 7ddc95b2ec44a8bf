// Reference code model against stored vectors

module blm_ref_code_tb;

  import blm_pkg::*;
  import blm_ref_code_pkg::*;

  blm_ref_code ref_code;
  blm_code_vectors vectors;
  int unsigned checks;
  int unsigned failures;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s", what);
    end
  endfunction

  function automatic void check_equal(string what, logic [63:0] seen, logic [63:0] expected);
    check(seen === expected, $sformatf("%s is %h, expected %h", what, seen, expected));
  endfunction

  // Check every stored flit once
  task automatic check_flits();
    int unsigned seen[int unsigned];
    flit_t blank;
    string name;
    foreach (vectors.cases[index]) begin
      code_case_t entry = vectors.cases[index];
      if (seen.exists(entry.flit_id)) continue;
      seen[entry.flit_id] = 1;
      name = $sformatf("flit %0d", entry.flit_id);

      blank = entry.sent;
      blank[FlitW-1-:8*FecBytes] = '0;
      check(ref_code.fec_encode(blank) == entry.sent, {name, ": check bytes differ"});
      check(ref_code.syndromes_zero(entry.sent), {name, ": nonzero syndromes"});
      check_equal({name, " CRC"}, ref_code.flit_crc(entry.sent), entry.crc);
      check_equal({name, " stored CRC"}, ref_code.stored_crc(entry.sent), entry.stored_crc);
      check_equal({name, " signature"}, 64'(ref_code.signature(entry.sent)), 64'(entry.signature));
    end
    $display("[ref_code] %0d stored flits checked (encode, CRC, signature)", seen.num());
  endtask

  // Decode every stored case
  task automatic check_cases();
    fec_decode_t decoded;
    flit_status_e status;
    int unsigned by_status[flit_status_e];
    string name;
    foreach (vectors.cases[index]) begin
      code_case_t entry = vectors.cases[index];
      name = $sformatf("flit %0d %s", entry.flit_id, entry.label);
      decoded = ref_code.fec_decode(entry.received);
      status = ref_code.flit_status(decoded.result, decoded.flit);

      check_equal({name, " FEC result"}, 64'(decoded.result), 64'(entry.result));
      check_equal({name, " symbols"}, 64'(decoded.symbols), 64'(entry.symbols));
      check(decoded.flit == entry.expected, {name, ": decoded bytes differ"});
      check_equal({name, " status"}, 64'(status), 64'(entry.status));

      // Three errors that cancel leave every syndrome zero
      if (entry.status == FLIT_CRC_ERROR && entry.errors == 3) begin
        check(ref_code.syndromes_zero(entry.received), {name, ": hidden errors are seen"});
      end
      by_status[status]++;
    end

    $display("[ref_code] %0d stored cases decoded", vectors.cases.size());
    foreach (by_status[status_value]) begin
      $display("[ref_code]   %s %0d", status_value.name(), by_status[status_value]);
    end
  endtask

  // Check the stored CRC messages
  task automatic check_crc_messages();
    logic [63:0] crc;
    foreach (vectors.crc_cases[index]) begin
      crc = ref_code.crc64(vectors.crc_cases[index].message);
      check_equal($sformatf("CRC of message %0d", index), crc, vectors.crc_cases[index].crc);
    end
    $display("[ref_code] %0d CRC messages checked", vectors.crc_cases.size());
  endtask

  // Vary the masked header fields and one unmasked field
  task automatic check_signature_mask();
    link_hdr_t header;
    flit_t changed;
    int unsigned count;
    string name;
    foreach (vectors.cases[index]) begin
      code_case_t entry = vectors.cases[index];
      if (entry.label != "clean") continue;
      name = $sformatf("flit %0d", entry.flit_id);

      changed = entry.sent;
      header = ref_code.get_header(changed);
      header.ack = ~header.ack;
      header.nak = ~header.nak;
      header.replay = ~header.replay;
      ref_code.set_header(changed, header);
      check(ref_code.signature(changed) == entry.signature, {name, ": signature sees ack or NAK"});
      check(ref_code.flit_crc(changed) != entry.crc, {name, ": CRC misses a header change"});

      changed = entry.sent;
      header = ref_code.get_header(changed);
      header.seq = header.seq ^ WireSeqW'(1);
      ref_code.set_header(changed, header);
      check(ref_code.signature(changed) != entry.signature, {name, ": signature misses seq"});
      count++;
    end
    $display("[ref_code] signature mask checked on %0d flits", count);
  endtask

  // Correct one random error per interleave in fresh flits
  task automatic check_random_flits(int unsigned count);
    flit_t sent;
    flit_t received;
    fec_decode_t decoded;
    int unsigned position;
    int unsigned length;
    string name;
    for (int unsigned flit_index = 0; flit_index < count; flit_index++) begin
      name = $sformatf("random flit %0d", flit_index);
      for (int unsigned word = 0; word < FlitW / 32; word++) sent[32*word+:32] = $urandom();
      sent = ref_code.seal(sent);
      decoded = ref_code.fec_decode(sent);
      check(decoded.result == FEC_CLEAN && decoded.flit == sent, {name, ": not clean"});
      check(ref_code.crc_good(decoded.flit), {name, ": CRC fails"});

      received = sent;
      for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
        length   = ref_code.interleave_length(interleave);
        position = interleave + Interleaves * $urandom_range(length - 1);
        received[8*position+:8] ^= 8'($urandom_range(255, 1));
      end
      decoded = ref_code.fec_decode(received);
      check(decoded.result == FEC_CORRECTED, {name, ": three single errors not corrected"});
      check(decoded.symbols == Interleaves && decoded.flit == sent, {name, ": wrong correction"});
    end
    $display("[ref_code] %0d random flits sealed and corrected", count);
  endtask

  initial begin
    string fec_path;
    string crc_path;
    if (!$value$plusargs("fec_vectors=%s", fec_path)) fec_path = "dv/tests/cases/fec_vectors.txt";
    if (!$value$plusargs("crc_vectors=%s", crc_path)) crc_path = "dv/tests/cases/crc_vectors.txt";

    ref_code = new();
    vectors  = new();
    vectors.load_fec(fec_path);
    vectors.load_crc(crc_path);
    $display("[ref_code] loaded %0d cases and %0d CRC messages", vectors.cases.size(),
             vectors.crc_cases.size());

    check_flits();
    check_cases();
    check_crc_messages();
    check_signature_mask();
    check_random_flits(200);

    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "%0d of %0d checks failed", failures, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
