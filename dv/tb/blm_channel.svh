// Link channel

class blm_forced_error;
  int abs_seq;
  int copy;
  bit payload;
  int tx_index;
  segment_e segment;
  error_kind_e kind;
endclass

// A mask that a test lays on one transmission, which may leave a good flit with other content
class blm_forced_mask;
  int abs_seq;
  int copy;
  bit payload;
  int tx_index;
  segment_e segment;
  blm_ref_code_pkg::flit_t mask;
endclass

class blm_channel;

  int dir;
  blm_tb_cfg cfg;
  blm_ref_code_pkg::blm_ref_code code;
  blm_rng rng;

  blm_forced_error forced[$];
  blm_forced_mask forced_masks[$];
  int forged_count;

  // Masks for the next payload transmissions
  blm_ref_code_pkg::flit_t queued_masks[$];
  segment_e queued_segments[$];
  int guard_left;
  bit acquiring;
  bit last_tap_bad;
  int injected[NumSegments][ERR_CODEWORD+1];
  int tap_bad_count;
  int explicit_count;
  int far_bad_count;

  function new(int dir, blm_tb_cfg cfg, blm_ref_code_pkg::blm_ref_code code);
    this.dir = dir;
    this.cfg = cfg;
    this.code = code;
    rng = new(cfg.seed, $sformatf("channel %0d", dir));
    foreach (injected[s, k]) injected[s][k] = 0;
  endfunction

  // Force an error on one copy of a sequence, or on one transmission index
  function void force_error(segment_e segment, error_kind_e kind, int abs_seq, int copy = 0,
                            int tx_index = -1);
    blm_forced_error entry = new();
    entry.segment = segment;
    entry.kind = kind;
    entry.abs_seq = abs_seq;
    entry.copy = copy;
    entry.payload = tx_index < 0;
    entry.tx_index = tx_index;
    forced.push_back(entry);
  endfunction

  // Lay a mask on one copy of a sequence, or on one transmission index. A sealed mask keeps the
  // flit good, so the monitor sees other content than was sent.
  function void force_mask(segment_e segment, blm_ref_code_pkg::flit_t mask, int abs_seq, int copy = 0,
                           int tx_index = -1);
    blm_forced_mask entry = new();
    entry.segment = segment;
    entry.mask = mask;
    entry.abs_seq = abs_seq;
    entry.copy = copy;
    entry.payload = tx_index < 0;
    entry.tx_index = tx_index;
    forced_masks.push_back(entry);
  endfunction

  function void queue_mask(segment_e segment, blm_ref_code_pkg::flit_t mask);
    queued_masks.push_back(mask);
    queued_segments.push_back(segment);
  endfunction

  function int random_byte_in(int interleave);
    return interleave + 3 * rng.range(code.interleave_length(interleave) - 1);
  endfunction

  // Pick distinct bytes of one interleave
  function void pick_bytes(int interleave, int count, ref int bytes[$]);
    int candidate;
    bytes.delete();
    while (bytes.size() < count) begin
      candidate = random_byte_in(interleave);
      if (!(candidate inside {bytes})) bytes.push_back(candidate);
    end
  endfunction

  // Find the degree of a byte in its interleave
  function int degree_of(int index);
    return code.interleave_length(index % 3) - 1 - index / 3;
  endfunction

  function byte unsigned nonzero();
    return byte'(rng.range(255, 1));
  endfunction

  // Build an error mask of one kind
  function blm_ref_code_pkg::flit_t make_mask(error_kind_e kind);
    blm_ref_code_pkg::flit_t mask = '0;
    int bytes[$];
    int interleave = rng.range(2);
    byte unsigned values[3];
    byte unsigned powers[3];

    case (kind)
      ERR_ONE, ERR_TWO, ERR_THREE: begin
        pick_bytes(interleave, int'(kind) - int'(ERR_ONE) + 1, bytes);
        foreach (bytes[k]) mask[8*bytes[k]+:8] = nonzero();
      end
      ERR_SPREAD: begin
        for (int i = 0; i < 3; i++) mask[8*random_byte_in(i)+:8] = nonzero();
      end
      ERR_CODEWORD: begin
        // Solve e0 + e1 + e2 = 0 and the sum of e_k alpha^j_k = 0, so the FEC sees a codeword
        pick_bytes(interleave, 3, bytes);
        foreach (bytes[k]) powers[k] = code.alpha_power(degree_of(bytes[k]));
        values[0] = nonzero();
        values[1] = code.gf_div(code.gf_mul(values[0], powers[0] ^ powers[2]), powers[1] ^ powers[2]);
        values[2] = values[0] ^ values[1];
        foreach (bytes[k]) mask[8*bytes[k]+:8] = values[k];
        if (!code.syndromes_zero(mask)) $fatal(1, "channel: codeword error pattern has syndromes");
      end
      default: ;
    endcase
    return mask;
  endfunction

  function error_kind_e random_kind();
    error_kind_e kind;
    do begin
      kind = error_kind_e'(rng.range(ERR_CODEWORD, ERR_ONE));
    end while (!cfg.kind_enable[kind]);
    return kind;
  endfunction

  function void apply(blm_flit_rec rec, int copy);
    blm_ref_code_pkg::flit_t mask[NumSegments];
    blm_ref_code_pkg::fec_decode_t decoded;
    bit forced_any = 0;
    bit forged = 0;

    foreach (rec.errors[s]) rec.errors[s] = ERR_NONE;

    // Apply forced errors
    for (int k = forced.size() - 1; k >= 0; k--) begin
      if ((forced[k].payload && rec.payload && forced[k].abs_seq == rec.abs_seq && forced[k].copy == copy)
          || (!forced[k].payload && forced[k].tx_index == rec.tx_index)) begin
        rec.errors[forced[k].segment] = forced[k].kind;
        forced.delete(k);
        forced_any = 1;
      end
    end

    // Draw random errors. Keep them off the flits that acquire and confirm alignment, and off a
    // flit after a bad one, because the aligner may drop alignment there.
    if (!forced_any && guard_left == 0 && !acquiring) begin
      for (int s = 0; s < NumSegments; s++) begin
        if (cfg.error_ppm[dir][s] == 0) continue;
        if (last_tap_bad && s != SEG_RETIMER_RX) continue;
        if (rng.range(999_999) < cfg.error_ppm[dir][s]) rec.errors[s] = random_kind();
      end
    end
    if (guard_left > 0) guard_left--;

    foreach (mask[s]) begin
      mask[s] = rec.errors[s] == ERR_NONE ? '0 : make_mask(rec.errors[s]);
      injected[s][rec.errors[s]]++;
    end
    if (!forced_any && rec.payload && queued_masks.size() > 0) begin
      mask[queued_segments.pop_front()] ^= queued_masks.pop_front();
      explicit_count++;
    end

    // Lay the forged masks
    for (int k = forced_masks.size() - 1; k >= 0; k--) begin
      if ((forced_masks[k].payload && rec.payload && forced_masks[k].abs_seq == rec.abs_seq && forced_masks[k].copy == copy)
          || (!forced_masks[k].payload && forced_masks[k].tx_index == rec.tx_index)) begin
        mask[forced_masks[k].segment] ^= forced_masks[k].mask;
        forced_masks.delete(k);
        forged = 1;
        forged_count++;
      end
    end
    rec.tap_view = rec.sent ^ mask[SEG_TX_RETIMER] ^ mask[SEG_TAP];
    rec.far_view = rec.sent ^ mask[SEG_TX_RETIMER] ^ mask[SEG_RETIMER_RX];

    // Decode both views
    decoded = code.fec_decode(rec.tap_view);
    rec.tap_status = code.flit_status(decoded.result, decoded.flit);
    rec.tap_good = is_good(rec.tap_status);
    if (rec.tap_good && decoded.flit != rec.sent && !forged) $fatal(1, "channel: tap view decodes good to other bytes");
    decoded = code.fec_decode(rec.far_view);
    rec.far_good = is_good(code.flit_status(decoded.result, decoded.flit));
    if (rec.far_good && decoded.flit != rec.sent && !forged) $fatal(1, "channel: far view decodes good to other bytes");

    last_tap_bad = !rec.tap_good;
    if (!rec.tap_good) tap_bad_count++;
    if (!rec.far_good) far_bad_count++;
  endfunction

endclass
