// GF(2^8) logarithm table

module blm_gf_log_rom (
    input  logic [7:0] value,
    output logic [7:0] log_value
);

  localparam logic [8:0] PrimitivePoly = 9'h11D;

  typedef logic [255:0][7:0] log_table_t;

  // Walk the powers of alpha once at elaboration
  function automatic log_table_t build_log_table();
    log_table_t table_out;
    logic [8:0] power;
    table_out = '0;
    power = 9'd1;
    for (int exponent = 0; exponent < 255; exponent++) begin
      table_out[power[7:0]] = 8'(exponent);
      power = power << 1;
      if (power[8]) begin
        power = power ^ PrimitivePoly;
      end
    end
    return table_out;
  endfunction

  // The entry for zero is 0 and is never used, because zero syndromes are flagged apart
  localparam log_table_t LogTable = build_log_table();

  assign log_value = LogTable[value];

endmodule
