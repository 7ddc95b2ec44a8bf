// GF(2^8) logarithm tables

module blm_gf_log_rom (
    input  logic [7:0] value,
    output logic [3:0] log_high,
    output logic [7:0] log_low
);

  // The logarithm is (17 * log_high + log_low) mod 255. The value is taken into the composite
  // field GF(16)[y] / (y^2 + y + Lambda), where value = low * (1 + t * y) with low and t in GF(16).
  // log_high is the logarithm of low within GF(16) and log_low that of 1 + t * y, so two tables
  // of 16 entries take the place of one of 256.
  localparam logic [8:0] PrimitivePoly = 9'h11D;
  localparam logic [4:0] SubfieldPoly = 5'h13;

  typedef logic [15:0][3:0] subfield_table_t;
  typedef logic [15:0][7:0] low_table_t;
  typedef logic [7:0][7:0] column_set_t;

  function automatic logic [3:0] subfield_mul(input logic [3:0] a, input logic [3:0] b);
    logic [6:0] product;
    product = '0;
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      if (b[bit_index]) begin
        product ^= 7'(a) << bit_index;
      end
    end
    for (int bit_index = 6; bit_index >= 4; bit_index--) begin
      if (product[bit_index]) begin
        product ^= 7'(SubfieldPoly) << (bit_index - 4);
      end
    end
    return product[3:0];
  endfunction

  // Lambda must have trace 1, which makes y^2 + y + Lambda irreducible. With this Lambda, the
  // image of alpha below gives the basis change with the fewest inputs per bit (at most four).
  localparam logic [3:0] Lambda = 4'd15;
  localparam logic [7:0] Alpha = 8'd43;

  function automatic logic [3:0] trace(input logic [3:0] a);
    logic [3:0] power;
    logic [3:0] sum;
    power = a;
    sum   = '0;
    for (int unsigned step = 0; step < 4; step++) begin
      sum ^= power;
      power = subfield_mul(power, power);
    end
    return sum;
  endfunction

  function automatic logic [7:0] composite_mul(input logic [7:0] a, input logic [7:0] b);
    logic [3:0] high_product;
    logic [3:0] low_product;
    logic [3:0] cross_product;
    high_product  = subfield_mul(a[7:4], b[7:4]);
    low_product   = subfield_mul(a[3:0], b[3:0]);
    cross_product = subfield_mul(a[7:4] ^ a[3:0], b[7:4] ^ b[3:0]);
    return {cross_product ^ low_product, subfield_mul(high_product, Lambda) ^ low_product};
  endfunction

  function automatic logic [7:0] composite_power(input logic [7:0] base,
                                                 input int unsigned exponent);
    logic [7:0] power;
    power = 8'd1;
    for (int unsigned step = 0; step < exponent; step++) begin
      power = composite_mul(power, base);
    end
    return power;
  endfunction

  // Alpha must be a root of the primitive polynomial, so logarithms keep their values
  function automatic logic [7:0] primitive_at(input logic [7:0] x);
    logic [7:0] sum;
    sum = '0;
    for (int unsigned degree = 0; degree <= 8; degree++) begin
      if (PrimitivePoly[degree]) begin
        sum ^= composite_power(x, degree);
      end
    end
    return sum;
  endfunction

  if (trace(Lambda) != 4'd1 || primitive_at(Alpha) != '0) begin : g_bad_field
    $error("blm_gf_log_rom: Lambda or Alpha does not give the field");
  end

  // Column b is the image of alpha^b
  function automatic column_set_t build_columns();
    column_set_t columns;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      columns[bit_index] = composite_power(Alpha, bit_index);
    end
    return columns;
  endfunction

  // Walk the powers of alpha once for the logarithms of the subfield and of 1 + t * y
  function automatic subfield_table_t build_high_table();
    subfield_table_t table_out;
    logic [7:0] power;
    table_out = '0;
    power = 8'd1;
    for (int exponent = 0; exponent < 255; exponent += 17) begin
      table_out[power[3:0]] = 4'(exponent / 17);
      power = composite_mul(power, composite_power(Alpha, 17));
    end
    return table_out;
  endfunction

  function automatic low_table_t build_low_table();
    low_table_t table_out;
    logic [7:0] power;
    table_out = '0;
    power = 8'd1;
    for (int exponent = 0; exponent < 255; exponent++) begin
      if (power[3:0] == 4'd1) begin
        table_out[power[7:4]] = 8'(exponent);
      end
      power = composite_mul(power, Alpha);
    end
    return table_out;
  endfunction

  function automatic logic [7:0] find_log_y();
    logic [7:0] power;
    power = 8'd1;
    for (int exponent = 0; exponent < 255; exponent++) begin
      if (power == 8'h10) begin
        return 8'(exponent);
      end
      power = composite_mul(power, Alpha);
    end
    return '0;
  endfunction

  function automatic subfield_table_t build_inverse_table();
    subfield_table_t table_out;
    table_out = '0;
    for (int unsigned a = 1; a < 16; a++) begin
      for (int unsigned b = 1; b < 16; b++) begin
        if (subfield_mul(4'(a), 4'(b)) == 4'd1) begin
          table_out[a] = 4'(b);
        end
      end
    end
    return table_out;
  endfunction

  localparam column_set_t Columns = build_columns();
  localparam subfield_table_t HighTable = build_high_table();
  localparam low_table_t LowTable = build_low_table();
  localparam logic [7:0] LogY = find_log_y();
  localparam subfield_table_t InverseTable = build_inverse_table();

  logic [7:0] composite;
  logic [3:0] ratio;

  // Change to the composite basis
  always_comb begin
    composite = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index]) begin
        composite ^= Columns[bit_index];
      end
    end
  end

  // Split off the subfield factor. A value with no low half is a multiple of y, and zero gives
  // zero in both tables, as the full table gave.
  assign ratio = subfield_mul(composite[7:4], InverseTable[composite[3:0]]);

  always_comb begin
    if (composite[3:0] != '0) begin
      log_high = HighTable[composite[3:0]];
      log_low  = LowTable[ratio];
    end else if (composite[7:4] != '0) begin
      log_high = HighTable[composite[7:4]];
      log_low  = LogY;
    end else begin
      log_high = '0;
      log_low  = '0;
    end
  end

endmodule
