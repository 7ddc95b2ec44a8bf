// Protocol checker report checks

/* verilator lint_off SYNCASYNCNET */

module blm_check_report_assert
  import blm_check_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flit_end,
    input logic [$clog2(ReportDepth + 1)-1:0] count
);

  localparam int unsigned DepthW = $clog2(ReportDepth + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The checker ends a flit only while the queue has room for it and every end before it
  a_flit_end_room :
  assert property (flit_end |-> count < DepthW'(ReportDepth));

  c_queue_full :
  cover property (count == DepthW'(ReportDepth));

endmodule

bind blm_check_report blm_check_report_assert u_check_report_assert (
    .clk(clk),
    .rst_n(rst_n),
    .flit_end(flit_end),
    .count(count_q)
);
