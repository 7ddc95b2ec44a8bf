// CRC-64 step over one beat

module blm_crc64_matrix
  import blm_pkg::*;
#(
    parameter logic [8*CrcBytes-1:0] POLY = 64'h42F0_E1EB_A9EA_3693
) (
    input  logic       [8*CrcBytes-1:0] crc_in,
    input  beat_data_t                  data,
    output logic       [8*CrcBytes-1:0] crc_out
);

  localparam int unsigned CrcW = 8 * CrcBytes;
  localparam int unsigned TermW = 4;
  localparam int unsigned Terms = BeatW / TermW;

  typedef logic [$clog2(CrcW)-1:0] row_t;

  // Beat byte j, bit t has degree 8 * (63 - j) + t and reaches the register as x^(degree + 64) mod POLY
  function automatic beat_data_t build_row_mask(input row_t row);
    beat_data_t mask;
    logic [CrcW-1:0] power;
    int unsigned byte_index;
    int unsigned bit_index;
    mask  = '0;
    power = POLY;
    for (int unsigned degree = 0; degree < BeatW; degree++) begin
      byte_index = BeatBytes - 1 - degree / 8;
      bit_index = degree % 8;
      mask[8*byte_index+bit_index] = power[row];
      power = {power[CrcW-2:0], 1'b0} ^ (power[CrcW-1] ? POLY : '0);
    end
    return mask;
  endfunction

  beat_data_t                       folded;
  logic       [Terms-1:0][CrcW-1:0] term;

  // Add the running CRC to the first eight bytes, most significant byte first
  always_comb begin
    folded = data;
    for (int unsigned byte_index = 0; byte_index < CrcBytes; byte_index++) begin
      folded[8*byte_index+:8] ^= crc_in[8*(CrcBytes-1-byte_index)+:8];
    end
  end

  // Sum each row from terms of four bits, which synthesis shares far better than whole rows
  for (genvar row = 0; row < CrcW; row++) begin : g_row
    localparam beat_data_t RowMask = build_row_mask(row_t'(row));

    for (genvar index = 0; index < Terms; index++) begin : g_term
      assign term[index][row] = ^(folded[index*TermW+:TermW] & RowMask[index*TermW+:TermW]);
    end
  end

  always_comb begin
    crc_out = '0;
    for (int unsigned index = 0; index < Terms; index++) begin
      crc_out ^= term[index];
    end
  end

endmodule
