// Observed flit record

// One flit record as the matchers give it to the trigger and the capture ring
class blm_cap_flit;
  int dir;
  rec_class_e rec_class;
  replay_class_e replay_class;
  flit_status_e status;
  signature_t signature;
  signature_t received_signature;
  link_hdr_t hdr;
  longint ts;
  longint decoded_at;
  int order;
  blm_ref_code_pkg::flit_t data;

  // Flag byte of a record
  function byte unsigned flags();
    return {1'b0, 1'(dir), 3'(rec_class), 3'(status)};
  endfunction

  function string describe();
    return $sformatf("dir %0d seq %0d %s %s replay class %0d ts %0d", dir, hdr.seq, rec_class.name(),
                     status_name(status), replay_class, ts);
  endfunction

  // Bytes of the record as the capture ring stores it, header-only (32) or full (256)
  function void record_bytes(bit full, ref byte unsigned bytes[$]);
    bytes.delete();
    if (full) begin
      for (int i = 0; i < CrcFirst; i++) bytes.push_back(data[8*i+:8]);
      for (int i = 0; i < 8; i++) bytes.push_back(8'(ts >> (8 * i)));
      for (int i = 0; i < 4; i++) bytes.push_back(signature[8*i+:8]);
      bytes.push_back(flags());
      bytes.push_back(8'(replay_class));
      return;
    end
    for (int i = 0; i < HdrBytes; i++) bytes.push_back(data[8*i+:8]);
    bytes.push_back(flags());
    bytes.push_back(8'(replay_class));
    for (int i = 0; i < 4; i++) bytes.push_back(signature[8*i+:8]);
    for (int i = 0; i < 4; i++) bytes.push_back(8'h00);
    for (int i = 0; i < 8; i++) bytes.push_back(8'(ts >> (8 * i)));
    for (int i = 0; i < 8; i++) bytes.push_back(8'h00);
  endfunction
endclass
