// Flit code reference model

package blm_ref_code_pkg;

  import blm_pkg::*;

  localparam int unsigned FlitW = FlitBytes * 8;
  localparam int unsigned CheckSymbols = 2;
  localparam logic [8:0] PrimitivePoly = 9'h11D;
  localparam logic [63:0] CrcPoly = 64'h42F0_E1EB_A9EA_3693;

  // Byte j of a flit at [8*j +: 8], so beat b is [BeatW*b +: BeatW]
  typedef logic [FlitW-1:0] flit_t;

  typedef struct {
    flit_t                  flit;
    fec_result_e            result;
    int unsigned            symbols;
    logic [Interleaves-1:0] corrected;
    logic [Interleaves-1:0] uncorrectable;
  } fec_decode_t;

  class blm_ref_code;

    byte unsigned exp_table[512];
    byte unsigned log_table[256];
    logic [63:0] crc_table[256];

    function new();
      int unsigned value;
      logic [63:0] crc;

      // Build the field tables
      value = 1;
      for (int power = 0; power < 255; power++) begin
        exp_table[power] = value[7:0];
        log_table[value] = power[7:0];
        value = value << 1;
        if (value[8]) value = value ^ 32'(PrimitivePoly);
      end
      for (int power = 255; power < 512; power++) begin
        exp_table[power] = exp_table[power-255];
      end
      log_table[0] = 0;

      // Build the byte-wise CRC table
      for (int index = 0; index < 256; index++) begin
        crc = 64'(index) << 56;
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[63] ? ((crc << 1) ^ CrcPoly) : (crc << 1);
        end
        crc_table[index] = crc;
      end
    endfunction

    // Field arithmetic

    function byte unsigned gf_mul(byte unsigned a, byte unsigned b);
      if (a == 0 || b == 0) return 0;
      return exp_table[int'(log_table[a])+int'(log_table[b])];
    endfunction

    function byte unsigned gf_div(byte unsigned a, byte unsigned b);
      if (a == 0) return 0;
      return exp_table[(int'(log_table[a])-int'(log_table[b])+255)%255];
    endfunction

    function byte unsigned alpha_power(int unsigned power);
      return exp_table[power%255];
    endfunction

    // Flit byte access

    function byte unsigned get_byte(flit_t flit, int unsigned index);
      return flit[8*index+:8];
    endfunction

    function void set_byte(ref flit_t flit, input int unsigned index, input byte unsigned value);
      flit[8*index+:8] = value;
    endfunction

    // Interleave geometry

    function int unsigned interleave_length(int unsigned interleave);
      return (FlitBytes - interleave + Interleaves - 1) / Interleaves;
    endfunction

    // The lowest byte index of an interleave sits at the highest degree
    function int unsigned byte_at_degree(int unsigned interleave, int unsigned degree);
      return interleave + Interleaves * (interleave_length(interleave) - 1 - degree);
    endfunction

    // FEC encode

    function flit_t fec_encode(flit_t flit);
      byte unsigned high;
      byte unsigned low;
      byte unsigned feedback;
      int unsigned  length;

      for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
        length = interleave_length(interleave);
        high = 0;
        low = 0;

        // Divide by (x + 1)(x + 2) = x^2 + 3x + 2
        for (int unsigned position = 0; position < length - CheckSymbols; position++) begin
          feedback = get_byte(flit, interleave + Interleaves * position) ^ high;
          high = low ^ gf_mul(feedback, 8'd3);
          low = gf_mul(feedback, 8'd2);
        end

        set_byte(flit, byte_at_degree(interleave, 1), high);
        set_byte(flit, byte_at_degree(interleave, 0), low);
      end
      return flit;
    endfunction

    // Syndromes of one interleave, S0 at root 1 and S1 at root alpha

    function logic [1:0][7:0] interleave_syndromes(flit_t flit, int unsigned interleave);
      byte unsigned s0;
      byte unsigned s1;
      byte unsigned symbol;
      int unsigned  length;

      length = interleave_length(interleave);
      s0 = 0;
      s1 = 0;
      for (int unsigned position = 0; position < length; position++) begin
        symbol = get_byte(flit, interleave + Interleaves * position);
        s0 ^= symbol;
        s1 ^= gf_mul(symbol, alpha_power(length - 1 - position));
      end
      return {s1, s0};
    endfunction

    // FEC decode, one symbol per interleave

    function fec_decode_t fec_decode(flit_t flit);
      fec_decode_t  decoded;
      byte unsigned s0;
      byte unsigned s1;
      int unsigned  degree;
      int unsigned  index;

      decoded.flit = flit;
      decoded.symbols = 0;
      decoded.corrected = '0;
      decoded.uncorrectable = '0;

      for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
        {s1, s0} = interleave_syndromes(flit, interleave);

        if (s0 == 0 && s1 == 0) continue;

        if (s0 == 0 || s1 == 0) begin
          decoded.uncorrectable[interleave] = 1'b1;
          continue;
        end

        // Locate the error from S1 / S0 = alpha^degree
        degree = int'(log_table[gf_div(s1, s0)]);
        if (degree >= interleave_length(interleave)) begin
          decoded.uncorrectable[interleave] = 1'b1;
          continue;
        end

        index = byte_at_degree(interleave, degree);
        set_byte(decoded.flit, index, get_byte(decoded.flit, index) ^ s0);
        decoded.corrected[interleave] = 1'b1;
        decoded.symbols++;
      end

      // Pass an uncorrectable flit on as received, with no symbol corrected
      if (decoded.uncorrectable != '0) begin
        decoded.flit = flit;
        decoded.corrected = '0;
        decoded.symbols = 0;
        decoded.result = FEC_UNCORRECTABLE;
      end else if (decoded.corrected != '0) begin
        decoded.result = FEC_CORRECTED;
      end else begin
        decoded.result = FEC_CLEAN;
      end
      return decoded;
    endfunction

    function bit syndromes_zero(flit_t flit);
      for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
        if (interleave_syndromes(flit, interleave) != '0) return 1'b0;
      end
      return 1'b1;
    endfunction

    // CRC-64

    function logic [63:0] crc64(byte unsigned message[$]);
      logic [63:0] crc;
      crc = '0;
      foreach (message[index]) begin
        crc = (crc << 8) ^ crc_table[crc[63:56]^message[index]];
      end
      return crc;
    endfunction

    function logic [63:0] flit_crc(flit_t flit);
      byte unsigned message[$];
      for (int unsigned index = 0; index < CrcFirst; index++) begin
        message.push_back(get_byte(flit, index));
      end
      return crc64(message);
    endfunction

    function logic [63:0] stored_crc(flit_t flit);
      logic [63:0] crc;
      for (int unsigned index = 0; index < CrcBytes; index++) begin
        crc[63-8*index-:8] = get_byte(flit, CrcFirst + index);
      end
      return crc;
    endfunction

    function bit crc_good(flit_t flit);
      return flit_crc(flit) == stored_crc(flit);
    endfunction

    // Header fields, byte 0 in the most significant byte

    function link_hdr_t get_header(flit_t flit);
      return hdr_from_beat(flit[BeatW-1:0]);
    endfunction

    function void set_header(ref flit_t flit, input link_hdr_t header);
      logic [HdrW-1:0] bits;
      bits = header;
      for (int unsigned index = 0; index < HdrBytes; index++) begin
        set_byte(flit, index, bits[HdrW-1-8*index-:8]);
      end
    endfunction

    // Fill the CRC and FEC bytes of a flit
    function flit_t seal(flit_t flit);
      logic [63:0] crc;
      crc = flit_crc(flit);
      for (int unsigned index = 0; index < CrcBytes; index++) begin
        set_byte(flit, CrcFirst + index, crc[63-8*index-:8]);
      end
      return fec_encode(flit);
    endfunction

    // Flit status after the CRC check

    function flit_status_e flit_status(fec_result_e result, flit_t corrected);
      if (result == FEC_UNCORRECTABLE) return FLIT_UNCORRECTABLE;
      if (result == FEC_CORRECTED) return crc_good(corrected) ? FLIT_CORRECTED : FLIT_MISCORRECTED;
      return crc_good(corrected) ? FLIT_CLEAN : FLIT_CRC_ERROR;
    endfunction

    // Content signature

    function signature_t signature(flit_t flit);
      link_hdr_t header;
      logic [63:0] crc;
      header = get_header(flit);
      header.ack = '0;
      header.nak = '0;
      header.replay = 1'b0;
      set_header(flit, header);
      crc = flit_crc(flit);
      return crc[63-:SignatureW];
    endfunction

    // Signature implied by the CRC field. The CRC is linear with a zero start, so removing the
    // acknowledgement terms is the same as adding the CRC of the bytes and that of the zeroed flit.
    function signature_t field_signature(flit_t flit);
      logic [63:0] terms;
      terms = flit_crc(flit) ^ {signature(flit), {(64 - SignatureW) {1'b0}}};
      return signature_t'((stored_crc(flit) ^ terms) >> (64 - SignatureW));
    endfunction

  endclass

  // One case of the stored FEC vectors
  typedef struct {
    int unsigned  flit_id;
    string        label;
    flit_t        sent;
    flit_t        received;
    flit_t        expected;
    fec_result_e  result;
    int unsigned  symbols;
    flit_status_e status;
    int unsigned  errors;
    logic [63:0]  crc;
    logic [63:0]  stored_crc;
    signature_t   signature;
  } code_case_t;

  // One stored CRC-64 message
  typedef struct {
    byte unsigned message[$];
    logic [63:0]  crc;
  } crc_case_t;

  class blm_code_vectors;

    code_case_t                  cases                     [$];
    crc_case_t                   crc_cases                 [$];

    protected flit_t             flits[int unsigned];
    protected logic       [63:0] crcs[int unsigned];
    protected logic       [63:0] stored_crcs[int unsigned];
    protected signature_t        signatures[int unsigned];

    protected function fec_result_e result_from_name(string name);
      case (name)
        "CLEAN": return FEC_CLEAN;
        "CORRECTED": return FEC_CORRECTED;
        "UNCORRECTABLE": return FEC_UNCORRECTABLE;
        default: $fatal(1, "vector file: unknown FEC result %s", name);
      endcase
      return FEC_CLEAN;
    endfunction

    protected function flit_status_e status_from_name(string name);
      case (name)
        "CLEAN": return FLIT_CLEAN;
        "CORRECTED": return FLIT_CORRECTED;
        "UNCORRECTABLE": return FLIT_UNCORRECTABLE;
        "MISCORRECTED": return FLIT_MISCORRECTED;
        "CRC_ERROR": return FLIT_CRC_ERROR;
        default: $fatal(1, "vector file: unknown flit status %s", name);
      endcase
      return FLIT_CLEAN;
    endfunction

    // Byte 0 comes first in the file, so reverse the byte order
    protected function flit_t flit_from_text(logic [FlitW-1:0] text);
      flit_t flit;
      for (int unsigned index = 0; index < FlitBytes; index++) begin
        flit[8*index+:8] = text[FlitW-1-8*index-:8];
      end
      return flit;
    endfunction

    protected function void parse_case(string line);
      code_case_t entry;
      string result_name;
      string status_name;
      int unsigned fixes;
      int unsigned positions[3];
      logic [7:0] values[3];
      int unsigned fix_positions[3];
      logic [7:0] fix_values[3];
      int fields;

      fields = $sscanf(
          line,
          "case %d %s %d %d %h %d %h %d %h %s %d %d %d %h %d %h %d %h %s",
          entry.flit_id,
          entry.label,
          entry.errors,
          positions[0],
          values[0],
          positions[1],
          values[1],
          positions[2],
          values[2],
          result_name,
          entry.symbols,
          fixes,
          fix_positions[0],
          fix_values[0],
          fix_positions[1],
          fix_values[1],
          fix_positions[2],
          fix_values[2],
          status_name
      );
      if (fields != 19) $fatal(1, "vector file: bad case line: %s", line);
      if (!flits.exists(entry.flit_id)) $fatal(1, "vector file: case before its flit: %s", line);
      if (entry.errors > 3 || fixes > 3) $fatal(1, "vector file: too many entries: %s", line);

      entry.sent = flits[entry.flit_id];
      entry.crc = crcs[entry.flit_id];
      entry.stored_crc = stored_crcs[entry.flit_id];
      entry.signature = signatures[entry.flit_id];
      entry.result = result_from_name(result_name);
      entry.status = status_from_name(status_name);

      entry.received = entry.sent;
      for (int unsigned error = 0; error < entry.errors; error++) begin
        entry.received[8*positions[error]+:8] ^= values[error];
      end

      entry.expected = entry.received;
      for (int unsigned fix = 0; fix < fixes; fix++) begin
        entry.expected[8*fix_positions[fix]+:8] = fix_values[fix];
      end
      cases.push_back(entry);
    endfunction

    function void load_fec(string path);
      int fd;
      string line;
      string kind;
      int unsigned flit_id;
      logic [FlitW-1:0] text;
      logic [63:0] crc;
      logic [63:0] stored;
      signature_t signature;

      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      forever begin
        if ($fgets(line, fd) == 0) break;
        if (line.len() < 4 || line[0] == "#") continue;
        kind = line.substr(0, 3);
        if (kind == "flit") begin
          if ($sscanf(line, "flit %d %h", flit_id, text) != 2) $fatal(1, "bad flit line: %s", line);
          flits[flit_id] = flit_from_text(text);
        end else if (kind == "crc ") begin
          if ($sscanf(line, "crc %d %h %h %h", flit_id, crc, stored, signature) != 4) begin
            $fatal(1, "bad crc line: %s", line);
          end
          crcs[flit_id] = crc;
          stored_crcs[flit_id] = stored;
          signatures[flit_id] = signature;
        end else if (kind == "case") begin
          parse_case(line);
        end else begin
          $fatal(1, "vector file: unknown line: %s", line);
        end
      end
      $fclose(fd);
      if (cases.size() == 0) $fatal(1, "no cases in %s", path);
    endfunction

    function void load_crc(string path);
      int fd;
      string line;
      string text;
      int unsigned length;
      crc_case_t entry;
      int unsigned digit;

      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      forever begin
        if ($fgets(line, fd) == 0) break;
        if (line.len() < 2 || line[0] == "#") continue;
        if ($sscanf(line, "%d %h %s", length, entry.crc, text) != 3) begin
          $fatal(1, "bad crc message line: %s", line);
        end
        entry.message.delete();
        if (length > 0) begin
          if (text.len() != 2 * length) $fatal(1, "crc message length mismatch: %s", line);
          for (int unsigned index = 0; index < length; index++) begin
            digit = text.substr(2 * index, 2 * index + 1).atohex();
            entry.message.push_back(digit[7:0]);
          end
        end
        crc_cases.push_back(entry);
      end
      $fclose(fd);
      if (crc_cases.size() == 0) $fatal(1, "no messages in %s", path);
    endfunction

  endclass

endpackage
