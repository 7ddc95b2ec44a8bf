// RAM wrapper checks

module blm_ram_sp_assert #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 ce,
    input logic                 we,
    input logic [AddrWidth-1:0] addr
);

  // Enabled access
  a_control_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("blm_ram_sp: we or addr unknown while ce is asserted");

  a_addr_in_range :
  assert property (@(posedge clk) ce |-> 32'(addr) < DEPTH)
  else $error("blm_ram_sp: address %0d outside depth %0d", addr, DEPTH);

endmodule

bind blm_ram_sp blm_ram_sp_assert #(
    .DEPTH(DEPTH)
) u_ram_sp_assert (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);
