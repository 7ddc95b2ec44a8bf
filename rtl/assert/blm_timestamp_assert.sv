// Timestamp checks

module blm_timestamp_assert #(
    parameter int unsigned Width = blm_pkg::TsW
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Width-1:0] count,
    input logic [Width-1:0] count_before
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

  a_before :
  assert property ($past(rst_n) |-> count_before == $past(count))
  else $error("blm_timestamp: count_before %0h, expected %0h", count_before, $past(count));

endmodule

bind blm_timestamp blm_timestamp_assert #(.Width(Width)) u_timestamp_assert (.*);
