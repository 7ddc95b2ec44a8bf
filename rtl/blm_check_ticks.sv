// Protocol checker ticks and doubt

module blm_check_ticks
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter int unsigned Sources = 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  order_t                    clear_ot,
    input  logic                      aging_on,
    input  tick_shift_t               tick_shift,
    input  logic                      cause_valid,
    input  order_t                    cause_ot,
    input  order_t                    sweep_bound,
    input  logic                      sweep_advanced,
    input  order_t      [Sources-1:0] source_ot,
    output logic                      aging,
    output tick_shift_t               shift,
    output tick_t                     bound_tick,
    output tick_high_t                bound_high,
    output tick_t       [Sources-1:0] source_tick,
    output logic        [Sources-1:0] source_doubt,
    output doubt_span_t               span_new,
    output doubt_span_t               span_old
);

  // Doubt while aging is stopped is kept in periods of 256
  localparam tick_shift_t StoppedShift = tick_shift_t'(TickShiftMin);

  // A span retires two cycles after its last pass, once the push stage of both tables has seen
  // every timeout decided in that pass
  localparam logic [PassW-1:0] PassRows = PassW'(TagRows);
  localparam logic [PassW-1:0] RetirePasses = PassW'(TagRows + 2);

  // The doubt window ends seven ticks after the tick of its cause
  localparam tick_t DoubtTicks = tick_t'(8);

  // Every timeout still to be decided is due less than two ticks behind the bound, so a start
  // eight ticks behind it no longer needs comparing
  localparam tick_t StartSettled = tick_t'(8);

  tick_shift_t shift_q;
  logic        aging_q;
  tick_high_t  bound_high_q;
  tick_t       bound_tick_q;
  logic        advanced_q;
  doubt_span_t span_new_q;
  doubt_span_t span_old_q;
  doubt_span_t span_new_aged;
  doubt_span_t span_old_aged;
  tick_t       cause_tick;

  function automatic tick_t tick_of(input order_t time_value, input tick_shift_t amount);
    return tick_t'(order_tick(time_value, amount));
  endfunction

  function automatic doubt_span_t span_open(input tick_t tick);
    doubt_span_t span;
    span = '0;
    span.valid = 1'b1;
    span.start = tick + 1'b1;
    span.finish = tick + DoubtTicks;
    return span;
  endfunction

  // Settle the start, expire the span once the bound passes its finish, and retire it after a
  // whole sweep pass behind that
  function automatic doubt_span_t span_age(input doubt_span_t span, input tick_t bound,
                                           input logic advance);
    doubt_span_t aged;
    tick_t since_start;
    aged = span;
    since_start = bound - span.start;
    if (!since_start[TickW-1] && since_start >= StartSettled) begin
      aged.start_settled = 1'b1;
    end
    if (!tick_before(bound, span.finish)) begin
      aged.expired = 1'b1;
    end
    if (span.expired) begin
      if (span.passes == RetirePasses) begin
        aged = '0;
      end else if (advance || span.passes >= PassRows) begin
        aged.passes = span.passes + 1'b1;
      end
    end
    return aged;
  endfunction

  // Register the configuration. These flops load in every cycle, reset included, so the first
  // cycle after a reset already ages with the reset values.
  always_ff @(posedge clk) begin
    aging_q <= aging_on;
    shift_q <= aging_on ? tick_shift : StoppedShift;
  end

  // Register the bound in ticks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_high_q <= '0;
      bound_tick_q <= '0;
    end else begin
      {bound_high_q, bound_tick_q} <= order_tick(sweep_bound, shift_q);
    end
  end

  assign aging = aging_q;
  assign shift = shift_q;
  assign bound_tick = bound_tick_q;
  assign bound_high = bound_high_q;

  // Tick each source once for every bank that it serves
  for (genvar source = 0; source < Sources; source++) begin : g_source
    assign source_tick[source] = tick_of(source_ot[source], shift_q);
    assign source_doubt[source] = span_new_q.valid && tick_before(
        source_tick[source], span_new_q.finish
    );
  end

  // Track the spans. Accesses compare their tick with the finish of the newest span.
  assign cause_tick = tick_of(clear ? clear_ot : cause_ot, shift_q);

  // Passes are counted a cycle late, off the path of the accesses; a span expires no later
  // than the decisions that use its bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advanced_q <= 1'b0;
    end else begin
      advanced_q <= sweep_advanced && !clear;
    end
  end

  assign span_new_aged = span_age(span_new_q, bound_tick_q, advanced_q);
  assign span_old_aged = span_age(span_old_q, bound_tick_q, advanced_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_new_q <= '0;
      span_old_q <= '0;
    end else if (clear) begin
      span_new_q <= span_open(cause_tick);
      span_old_q <= '0;
    end else if (cause_valid && span_new_aged.valid && tick_before(
            cause_tick, span_new_aged.finish
        )) begin
      span_new_q        <= span_new_aged;
      span_new_q.finish <= cause_tick + DoubtTicks;
      span_old_q        <= span_old_aged;
    end else if (cause_valid) begin
      span_new_q <= span_open(cause_tick);
      if (!span_new_aged.valid) begin
        span_old_q <= span_old_aged;
      end else if (!span_old_aged.valid) begin
        span_old_q <= span_new_aged;
      end else begin
        // Both spans still in use; keep their union so no doubt is lost
        span_old_q         <= span_old_aged;
        span_old_q.finish  <= span_new_aged.finish;
        span_old_q.expired <= span_new_aged.expired;
        span_old_q.passes  <= span_new_aged.passes;
      end
    end else begin
      span_new_q <= span_new_aged;
      span_old_q <= span_old_aged;
    end
  end

  assign span_new = span_new_q;
  assign span_old = span_old_q;

endmodule
