// Reset synchronizer checks

module blm_sync_assert (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // Reset order
  a_assert_follows :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("blm_sync: rst_sync_n high while rst_n is low");

endmodule

bind blm_sync blm_sync_assert u_sync_assert (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
