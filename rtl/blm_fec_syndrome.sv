// FEC syndrome terms of one beat

module blm_fec_syndrome
  import blm_pkg::*;
(
    input  beat_data_t                        data,
    output logic       [Interleaves-1:0][7:0] parity,
    output logic       [Interleaves-1:0][7:0] weighted
);

  // Byte j belongs to phase j mod 3 of the beat and weighs alpha to the number of later bytes of that phase
  logic [BeatBytes-1:0][7:0] product;

  for (genvar byte_index = 0; byte_index < BeatBytes; byte_index++) begin : g_weight
    blm_gf_const_mul #(
        .EXPONENT((BeatBytes - 1 - byte_index) / Interleaves)
    ) u_weight (
        .value  (data[8*byte_index+:8]),
        .product(product[byte_index])
    );
  end

  // Sum each phase
  always_comb begin
    parity   = '0;
    weighted = '0;
    for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      parity[byte_index%Interleaves] ^= data[8*byte_index+:8];
      weighted[byte_index%Interleaves] ^= product[byte_index];
    end
  end

endmodule
