// Statistics counter bank checks

module blm_stat_counters_assert
  import blm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input ts_t         now,
    input logic        regs_stat_snapshot,
    input logic        read_hit_q,
    input logic [31:0] stat_regs_rdata,
    input ts_t         snapshot_time_q
);

  default clocking cb @(posedge clk);
  endclocking

  // Sampling rst_n in the checks trips the sync-and-async flop warning on the design's reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  // Checks that look back one cycle also wait for a cycle out of reset, because an attempt may
  // start in the cycle the reset is released

  a_snapshot_time :
  assert property ($past(rst_n) && $past(regs_stat_snapshot) |-> snapshot_time_q == $past(now))
  else $error("blm_stat_counters: snapshot time is not the snapshot cycle");

  a_snapshot_time_hold :
  assert property ($past(rst_n) && !$past(regs_stat_snapshot) |-> $stable(snapshot_time_q))
  else $error("blm_stat_counters: snapshot time changed without a snapshot");

  a_read_known :
  assert property (read_hit_q |-> !$isunknown(stat_regs_rdata))
  else $error("blm_stat_counters: read data has unknown bits");

  a_miss_reads_zero :
  assert property (!read_hit_q |-> stat_regs_rdata == '0)
  else $error("blm_stat_counters: a word outside the counters reads %08h", stat_regs_rdata);

endmodule

bind blm_stat_counters blm_stat_counters_assert u_stat_counters_assert (
    .clk               (clk),
    .rst_n             (rst_n),
    .now               (now),
    .regs_stat_snapshot(regs_stat_snapshot),
    .read_hit_q        (read_hit_q),
    .stat_regs_rdata   (stat_regs_rdata),
    .snapshot_time_q   (snapshot_time_q)
);
