// Top-level checks

module blm_lmon_assert
  import blm_pkg::*;
(
    input logic                                clk,
    input logic                                rst_sync_n,
    input replay_t   [blm_pkg::NumDir-1:0]     match_host_replay,
    input flit_rec_t [blm_pkg::NumDir-1:0]     match_rec
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_sync_n);
  /* verilator lint_on SYNCASYNCNET */

  // Keep the merged replay records and flit records to one direction a cycle
  a_one_replay :
  assert property (!(match_host_replay[0].valid && match_host_replay[1].valid))
  else $error("blm_lmon: replay records of both directions in one cycle");

  a_one_record :
  assert property (!(match_rec[0].valid && match_rec[1].valid))
  else $error("blm_lmon: flit records of both directions in one cycle");

endmodule

bind blm_lmon blm_lmon_assert u_lmon_assert (.*);
