// FEC syndrome terms of one beat

module blm_fec_syndrome
  import blm_pkg::*;
(
    input  beat_data_t                        data,
    output logic       [Interleaves-1:0][7:0] parity,
    output logic       [Interleaves-1:0][7:0] weighted
);

  localparam logic [8:0] PrimitivePoly = 9'h11D;

  // Phase p holds bytes p, p+3, p+6 and so on, and byte j weighs alpha^((63 - j) / 3)
  localparam int unsigned PhaseBytes[Interleaves] = '{22, 21, 21};

  // Horner chains of this many bytes keep the adder depth within the cycle
  localparam int unsigned ChainBytes = 12;

  function automatic logic [7:0] times_alpha(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (PrimitivePoly[7:0] & {8{value[7]}});
  endfunction

  function automatic logic [7:0] times_alpha_power(input logic [7:0] value,
                                                   input int unsigned exponent);
    logic [7:0] product = value;
    for (int unsigned step = 0; step < exponent; step++) begin
      product = times_alpha(product);
    end
    return product;
  endfunction

  // Sum each phase
  always_comb begin
    for (int unsigned phase = 0; phase < Interleaves; phase++) begin
      logic [7:0] chain;
      logic [7:0] total;
      int unsigned chain_length;

      parity[phase] = '0;
      total = '0;
      chain = '0;
      chain_length = 0;

      // Fold the bytes in from the highest weight down, closing a chain every ChainBytes bytes
      for (int unsigned position = 0; position < PhaseBytes[phase]; position++) begin
        logic [7:0] symbol;
        symbol = data[8*(3*position+phase)+:8];
        parity[phase] ^= symbol;
        chain = times_alpha(chain) ^ symbol;
        chain_length++;
        if (chain_length == ChainBytes || position == PhaseBytes[phase] - 1) begin
          total = times_alpha_power(total, chain_length) ^ chain;
          chain = '0;
          chain_length = 0;
        end
      end

      weighted[phase] = total;
    end
  end

endmodule
