// Timestamp checks

module blm_timestamp_assert #(
    parameter int unsigned Width = blm_pkg::TsW
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Width-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  a_step :
  assert property ($past(rst_n) |-> count == $past(count) + Width'(1))
  else $error("blm_timestamp: count %0h does not follow %0h", count, $past(count));

endmodule

bind blm_timestamp blm_timestamp_assert #(.Width(Width)) u_timestamp_assert (.*);
