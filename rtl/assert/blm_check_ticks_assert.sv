// Protocol checker tick and doubt checks

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_check_ticks_assert
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        aging_on,
    input tick_shift_t tick_shift,
    input logic        cause_valid,
    input order_t      cause_ot,
    input order_t      sweep_bound,
    input logic        span_new_valid,
    input logic        span_old_valid,
    input logic        span_extend,
    input doubt_span_t span_new_q,
    input tick_t       bound_tick_q
);

  // Largest distance of a cause above the bound, below two of the shortest periods
  localparam order_t BoundSpread = order_t'(512);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A cause lies within two ticks of the bound
  a_cause_near_bound :
  assert property (cause_valid |-> (cause_ot - sweep_bound) < BoundSpread);

  // The bound never falls
  order_t bound_step;
  order_t bound_last_q;

  always_ff @(posedge clk) bound_last_q <= sweep_bound;
  assign bound_step = sweep_bound - bound_last_q;

  // The bound restarts with the watermarks four cycles after the clear, and may fall there
  a_bound_rises :
  assert property (!$past(clear, 4) |-> bound_step < 32'h8000_0000);

  // A span in force lies a few ticks ahead of the bound, never half the tick range away, or it
  // would expire at once
  tick_t finish_ahead;
  assign finish_ahead = span_new_q.finish - bound_tick_q;

  a_span_near_bound :
  assert property (span_new_q.valid && !span_new_q.expired |->
      finish_ahead <= tick_t'(16) || finish_ahead >= tick_t'(253));

  a_shift_range :
  assert property (aging_on |-> tick_shift inside {[5'd8 : 5'd24]});

  // The checker applies no cause in the cycle of a flush
  a_clear_alone :
  assert property (clear |-> !cause_valid);

  // A new cause never finds two spans still in use, or doubt would be widened
  a_span_room :
  assert property (cause_valid && !clear && span_new_valid && !span_extend |-> !span_old_valid);

endmodule

bind blm_check_ticks blm_check_ticks_assert u_check_ticks_assert (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .aging_on(aging_on),
    .tick_shift(tick_shift),
    .cause_valid(cause_valid),
    .cause_ot(cause_ot),
    .sweep_bound(sweep_bound),
    .span_new_valid(span_new_aged.valid),
    .span_old_valid(span_old_aged.valid),
    .span_extend(tick_before(cause_tick, span_new_aged.finish)),
    .span_new_q(span_new_q),
    .bound_tick_q(bound_tick_q)
);
