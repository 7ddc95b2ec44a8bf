// Statistics counter bank checks

module blm_stat_counters_assert
  import blm_pkg::*;
#(
    parameter int unsigned DirCounters = 24,
    parameter int unsigned WideW = 48,
    parameter int unsigned NarrowW = 32
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input ts_t                                            now,
    input logic                                           regs_stat_snapshot,
    input logic                                           regs_stat_clear,
    input logic [ NumDir-1:0][DirCounters-1:0][WideW-1:0] shadow,
    input logic [NarrowW-1:0]                             event_lost_shadow,
    input ts_t                                            snapshot_time_q
);

  logic cleared_q;

  default clocking cb @(posedge clk);
  endclocking

  // Sampling rst_n in the checks trips the sync-and-async flop warning on the design's reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  // Checks that look back one cycle also wait for a cycle out of reset, because an attempt may
  // start in the cycle the reset is released

  // Remember a clear between two snapshots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b1;
    end else if (regs_stat_clear) begin
      cleared_q <= 1'b1;
    end else if (regs_stat_snapshot) begin
      cleared_q <= 1'b0;
    end
  end

  a_shadow_hold :
  assert property ($past(
      rst_n
  ) && !$past(
      regs_stat_snapshot
  ) |-> $stable(
      shadow
  ) && $stable(
      event_lost_shadow
  ) && $stable(
      snapshot_time_q
  ))
  else $error("blm_stat_counters: shadow changed without a snapshot");

  a_snapshot_time :
  assert property ($past(rst_n) && $past(regs_stat_snapshot) |-> snapshot_time_q == $past(now))
  else $error("blm_stat_counters: snapshot time is not the snapshot cycle");

  // Check that counters only grow between clears
  a_lost_grows :
  assert property (regs_stat_snapshot && !cleared_q |=> event_lost_shadow >= $past(
      event_lost_shadow
  ))
  else $error("blm_stat_counters: EVENT_LOST went down without a clear");

  for (genvar d = 0; d < NumDir; d++) begin : g_dir
    for (genvar c = 0; c < DirCounters; c++) begin : g_counter
      a_counter_grows :
      assert property (regs_stat_snapshot && !cleared_q |=> shadow[d][c] >= $past(shadow[d][c]))
      else
        $error("blm_stat_counters: counter %0d of direction %0d went down without a clear", c, d);
    end
  end

endmodule

bind blm_stat_counters blm_stat_counters_assert #(
    .DirCounters(DirCounters),
    .WideW      (WideW),
    .NarrowW    (NarrowW)
) u_stat_counters_assert (
    .clk               (clk),
    .rst_n             (rst_n),
    .now               (now),
    .regs_stat_snapshot(regs_stat_snapshot),
    .regs_stat_clear   (regs_stat_clear),
    .shadow            (shadow),
    .event_lost_shadow (event_lost_shadow),
    .snapshot_time_q   (snapshot_time_q)
);
