// GF(2^8) multiply by a power of alpha

module blm_gf_const_mul #(
    parameter int unsigned EXPONENT = 0
) (
    input  logic [7:0] value,
    output logic [7:0] product
);

  localparam logic [8:0] PrimitivePoly = 9'h11D;

  typedef logic [7:0][7:0] column_set_t;

  // Column b is alpha^(EXPONENT + b), the image of input bit b
  function automatic column_set_t build_columns();
    column_set_t columns;
    logic [8:0] power;
    power = 9'd1;
    for (int step = 0; step < int'(EXPONENT % 255); step++) begin
      power = power << 1;
      if (power[8]) begin
        power = power ^ PrimitivePoly;
      end
    end
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      columns[bit_index] = power[7:0];
      power = power << 1;
      if (power[8]) begin
        power = power ^ PrimitivePoly;
      end
    end
    return columns;
  endfunction

  localparam column_set_t Columns = build_columns();

  always_comb begin
    product = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index]) begin
        product ^= Columns[bit_index];
      end
    end
  end

endmodule
