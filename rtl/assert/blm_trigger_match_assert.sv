// Trigger comparator checks

// The checker samples the reset in its disable condition
/* verilator lint_off SYNCASYNCNET */

module blm_trigger_match_assert #(
    parameter int unsigned Comparators = 8,
    parameter int unsigned SingleW     = 10
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic [Comparators-1:0][ 7:0] sel_q,
    input logic [Comparators-1:0][31:0] reject1_q,
    input logic [Comparators-1:0][31:0] reject0_q,
    input logic [Comparators-1:0]       never_q,
    input logic [Comparators-1:0]       match_q
);

  localparam logic [1:0] SourceTxn = 2'd1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar c = 0; c < Comparators; c++) begin : g_cmp
    // A bit can require a one or a zero, never both
    a_reject_disjoint :
    assert property ((reject1_q[c] & reject0_q[c]) == '0)
    else $error("blm_trigger_match: comparator %0d rejects both values of a bit", c);

    // Record and event comparators share slot 0 with the headers above their field bits
    a_single_low_bits :
    assert property (sel_q[c][1:0] != SourceTxn |->
                     (reject1_q[c][31:SingleW] | reject0_q[c][31:SingleW]) == '0)
    else $error("blm_trigger_match: comparator %0d rejects header bits above its field", c);

    a_never_quiet :
    assert property (never_q[c] |=> !match_q[c])
    else $error("blm_trigger_match: comparator %0d matched although it never matches", c);
  end

  a_flush_clears :
  assert property (flush |=> match_q == '0)
  else $error("blm_trigger_match: match bits survived a flush");

endmodule

bind blm_trigger_match blm_trigger_match_assert #(
    .Comparators(Comparators),
    .SingleW    (SingleW)
) u_trigger_match_assert (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .sel_q    (sel_q),
    .reject1_q(reject1_q),
    .reject0_q(reject0_q),
    .never_q  (never_q),
    .match_q  (match_q)
);
