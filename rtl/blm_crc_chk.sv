// Shared CRC-64 checker

module blm_crc_chk
  import blm_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  beat_t                       fec_crc_beat,
    input  fec_info_t                   fec_crc_info,
    output beat_t                       crc_down_beat,
    output verdict_t                    crc_down_verdict,
    output align_verdict_t [NumDir-1:0] crc_align_verdict,
    output crc_stat_t      [NumDir-1:0] crc_regs_stat,
    output event_t                      crc_event
);

  localparam int unsigned CrcW = 8 * CrcBytes;
  localparam logic [CrcW-1:0] CrcPoly = 64'h42F0_E1EB_A9EA_3693;
  localparam beat_idx_t LastBeat = beat_idx_t'(BeatsPerFlit - 1);
  localparam int unsigned LastBeatFirst = (BeatsPerFlit - 1) * BeatBytes;

  // Received CRC bytes that make up the upper half, as beat 3 byte offsets
  localparam int unsigned SignatureBytes = SignatureW / 8;
  localparam int unsigned SignatureFirst = CrcFirst - LastBeatFirst;

  // Header bits that the content signature treats as zero
  localparam link_hdr_t SignatureZeroed = '{
      ftype: '0,
      replay: 1'b1,
      nak: '1,
      seq: '0,
      ack: '1,
      start: '0,
      reserved: '0
  };

  typedef logic [SignatureW-1:0][HdrW-1:0] header_mask_t;

  // x^(degree + 64) mod CrcPoly, the CRC of a single set bit of that message degree
  function automatic logic [CrcW-1:0] crc_column(input int unsigned degree);
    logic [CrcW-1:0] power;
    power = CrcPoly;
    for (int unsigned step = 0; step < degree; step++) begin
      power = {power[CrcW-2:0], 1'b0} ^ (power[CrcW-1] ? CrcPoly : '0);
    end
    return power;
  endfunction

  // Header bit k sits in flit byte 5 - k / 8 of the CRC message, which runs over bytes 0 to 241
  function automatic header_mask_t build_header_mask();
    header_mask_t mask;
    logic [CrcW-1:0] column;
    int unsigned flit_byte;
    mask = '0;
    for (int unsigned hdr_bit = 0; hdr_bit < HdrW; hdr_bit++) begin
      if (SignatureZeroed[hdr_bit]) begin
        flit_byte = HdrBytes - 1 - hdr_bit / 8;
        column = crc_column(8 * (CrcFirst - 1 - flit_byte) + hdr_bit % 8);
        for (int unsigned row = 0; row < SignatureW; row++) begin
          mask[row][hdr_bit] = column[CrcW-SignatureW+row];
        end
      end
    end
    return mask;
  endfunction

  localparam header_mask_t HeaderMask = build_header_mask();

  // Corrected beats pass on with no delay
  assign crc_down_beat = fec_crc_beat;

  logic head_s0;
  logic tail_s0;

  assign head_s0 = fec_crc_beat.valid && (fec_crc_beat.idx == '0);
  assign tail_s0 = fec_crc_beat.valid && (fec_crc_beat.idx == LastBeat);

  // Residue over the four beats, with the FEC bytes forced to zero
  beat_data_t            crc_data;
  logic       [CrcW-1:0] residue_next;
  logic       [CrcW-1:0] residue_s1;

  always_comb begin
    crc_data = fec_crc_beat.data;
    if (fec_crc_beat.idx == LastBeat) begin
      crc_data[BeatW-1:8*(FecFirst-LastBeatFirst)] = '0;
    end
  end

  blm_crc64_matrix #(
      .POLY(CrcPoly)
  ) u_matrix (
      .crc_in (head_s0 ? '0 : residue_s1),
      .data   (crc_data),
      .crc_out(residue_next)
  );

  always_ff @(posedge clk) begin
    residue_s1 <= residue_next;
  end

  // Flit fields captured with beat 0
  logic              open_q;
  dir_t              flit_dir_q;
  link_hdr_t         flit_hdr_q;
  fec_result_e       flit_result_q;
  logic        [1:0] flit_symbols_q;
  ts_t               flit_ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (flush) begin
      open_q <= 1'b0;
    end else if (head_s0) begin
      open_q <= 1'b1;
    end else if (tail_s0) begin
      open_q <= 1'b0;
    end
  end

  logic head_clk;

  blm_clock_gate u_head_gate (
      .clk    (clk),
      .en     (head_s0 || !rst_n),
      .test_en(1'b0),
      .gclk   (head_clk)
  );

  always_ff @(posedge head_clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_dir_q     <= 1'b0;
      flit_hdr_q     <= '0;
      flit_result_q  <= FEC_CLEAN;
      flit_symbols_q <= '0;
      flit_ts_q      <= '0;
    end else begin
      flit_dir_q     <= fec_crc_beat.dir;
      flit_hdr_q     <= hdr_from_beat(fec_crc_beat.data);
      flit_result_q  <= fec_crc_info.result;
      flit_symbols_q <= fec_crc_info.symbols;
      flit_ts_q      <= fec_crc_info.ts;
    end
  end

  // Signature from the received CRC and the header fields it ignores
  logic [SignatureW-1:0] received_upper;
  logic [SignatureW-1:0] header_term;
  logic [SignatureW-1:0] signature_s1;
  logic                  check_s1;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < SignatureBytes; byte_index++) begin
      received_upper[8*(SignatureBytes-1-byte_index)+:8] =
          fec_crc_beat.data[8*(SignatureFirst+byte_index)+:8];
    end
    for (int unsigned row = 0; row < SignatureW; row++) begin
      header_term[row] = ^(flit_hdr_q & HeaderMask[row]);
    end
  end

  always_ff @(posedge clk) begin
    signature_s1 <= received_upper ^ header_term;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s1 <= 1'b0;
    end else begin
      check_s1 <= tail_s0 && open_q && (fec_crc_beat.dir == flit_dir_q) && !flush;
    end
  end

  // Flit status
  flit_status_e status;

  always_comb begin
    if (flit_result_q == FEC_UNCORRECTABLE) begin
      status = FLIT_UNCORRECTABLE;
    end else if (residue_s1 == '0) begin
      status = (flit_result_q == FEC_CORRECTED) ? FLIT_CORRECTED : FLIT_CLEAN;
    end else begin
      status = (flit_result_q == FEC_CORRECTED) ? FLIT_MISCORRECTED : FLIT_CRC_ERROR;
    end
  end

  // Verdict register
  logic               valid_s2;
  dir_t               dir_s2;
  flit_status_e       status_s2;
  signature_t         signature_n_s2;
  link_hdr_t          hdr_n_s2;
  ts_t                ts_n_s2;
  logic         [1:0] symbols_s2;
  verdict_t           verdict_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= check_s1 && !flush;
    end
  end

  // Keep the wide fields as their complement, because the library's flops have only an inverted
  // output. Each copy then takes the inverted output of the stage before it, and neither side of
  // the register needs an inverter per bit.
  always_ff @(posedge clk) begin
    dir_s2         <= flit_dir_q;
    status_s2      <= status;
    signature_n_s2 <= ~signature_s1;
    hdr_n_s2       <= ~flit_hdr_q;
    ts_n_s2        <= ~flit_ts_q;
    symbols_s2     <= flit_symbols_q;
  end

  assign verdict_s2 = '{
          valid: valid_s2,
          dir: dir_s2,
          status: status_s2,
          signature: ~signature_n_s2,
          hdr: ~hdr_n_s2,
          ts: ~ts_n_s2
      };
  assign crc_down_verdict = verdict_s2;

  // Per-direction feedback and statistics
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    logic mine;

    assign mine = verdict_s2.valid && (verdict_s2.dir == dir_t'(dir));

    assign crc_align_verdict[dir].valid = mine;
    assign crc_align_verdict[dir].good = mine && is_good(verdict_s2.status);
    assign crc_align_verdict[dir].uncorrectable = mine && (verdict_s2.status == FLIT_UNCORRECTABLE);

    assign crc_regs_stat[dir].clean = mine && (verdict_s2.status == FLIT_CLEAN);
    assign crc_regs_stat[dir].corrected = mine && (verdict_s2.status == FLIT_CORRECTED);
    assign crc_regs_stat[dir].uncorrectable = mine && (verdict_s2.status == FLIT_UNCORRECTABLE);
    assign crc_regs_stat[dir].miscorrected = mine && (verdict_s2.status == FLIT_MISCORRECTED);
    assign crc_regs_stat[dir].crc_error = mine && (verdict_s2.status == FLIT_CRC_ERROR);
    assign crc_regs_stat[dir].symbols = mine ? symbols_s2 : '0;
  end

  // Event for every flit that is not good
  always_comb begin
    crc_event       = '0;
    crc_event.dir   = verdict_s2.dir;
    crc_event.seq   = seq_t'(verdict_s2.hdr.seq);
    crc_event.count = 8'd1;
    crc_event.ts    = verdict_s2.ts;
    case (verdict_s2.status)
      FLIT_UNCORRECTABLE: crc_event.code = EV_FLIT_UNCORRECTABLE;
      FLIT_MISCORRECTED:  crc_event.code = EV_FLIT_MISCORRECTED;
      FLIT_CRC_ERROR:     crc_event.code = EV_FLIT_CRC_ERROR;
      default:            crc_event.code = EV_NONE;
    endcase
    crc_event.valid = verdict_s2.valid && (crc_event.code != EV_NONE);
  end

endmodule
