// Statistics counter ring checks

module blm_regs_ring_assert #(
    parameter  int unsigned Counters = 10,
    parameter  int unsigned Width    = 48,
    parameter  int unsigned StepW    = 1,
    parameter  int unsigned LowW     = 4,
    // A low part kept as a shift register state, and the register's feedback taps
    parameter  bit          LowSequence = 1'b0,
    parameter  logic [LowW-1:0] LowTaps = '0,
    localparam int unsigned HighW    = Width - LowW,
    localparam int unsigned IndexW   = $clog2(Counters)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [Counters-1:0][StepW-1:0] stat_ring_step,
    input logic                           stat_ring_clear,
    input logic                           stat_ring_snapshot,
    input logic                           stat_ring_sample,
    input logic [  IndexW-1:0]            stat_ring_index,
    input logic [   Width-1:0]            ring_stat_value,
    input logic [  IndexW-1:0]            phase_q,
    input logic [Counters-1:0]            service,
    input logic [Counters-1:0][ LowW-1:0] low_n_q,
    input logic [Counters-1:0]            carry_n_q,
    input logic [    IndexW:0]            clear_left_q,
    input logic [Counters-1:0][HighW-1:0] ring_q,
    input logic [  IndexW-1:0]            shadow_phase_q,
    input logic [Counters-1:0][ LowW-1:0] shadow_low_q,
    input logic [Counters-1:0]            shadow_carry_q,
    input logic [    IndexW:0]            shadow_clear_left_q,
    input logic [Counters-1:0][HighW-1:0] shadow_ring_n_q
);

  logic [Counters-1:0][Width-1:0] live_value;
  logic [Counters-1:0][Width-1:0] shadow_value;
  logic [Counters-1:0][Width-1:0] expected_value;
  logic [Counters-1:0]            low_wrap;
  logic [Counters-1:0]            high_full;
  logic [   Width-1:0]            selected_shadow;

  localparam int unsigned LowStates = LowSequence ? 1 << LowW : 1;

  // Count the steps of the low part's shift register from zero to each state. The register
  // shifts left, feeds back the parity of its taps and takes in the all-zero state after a one
  // followed by zeros.
  function automatic logic [LowStates-1:0][LowW-1:0] sequence_counts();
    logic [LowStates-1:0][LowW-1:0] counts;
    logic [     LowW-1:0]           state;
    logic                           feedback;
    counts = '0;
    state  = '0;
    for (int unsigned count = 0; count < LowStates; count++) begin
      counts[state] = LowW'(count);
      feedback = ^(state & LowTaps);
      if (state[LowW-2:0] == '0) feedback = !feedback;
      state = {state[LowW-2:0], feedback};
    end
    return counts;
  endfunction

  localparam logic [LowStates-1:0][LowW-1:0] SequenceCount = sequence_counts();

  // Give the count that a stored low part stands for
  function automatic logic [LowW-1:0] low_count(input logic [LowW-1:0] low);
    return LowSequence ? SequenceCount[low] : low;
  endfunction

  // Rebuild a counter from the high part at its ring position and its own low part
  function automatic logic [Width-1:0] counter_value(input logic [HighW-1:0] stored,
                                                     input logic position_odd, input logic cleared,
                                                     input logic carry, input logic [LowW-1:0] low);
    logic [HighW-1:0] high;
    logic [  HighW:0] sum;
    high = position_odd ? ~stored : stored;
    sum  = {1'b0, cleared ? '0 : high} + (HighW + 1)'(carry);
    if (sum[HighW]) return '1;
    return {sum[HighW-1:0], low};
  endfunction

  function automatic int unsigned position(input int unsigned index, input int unsigned phase);
    return (index + phase) % Counters;
  endfunction

  // The high part at a position still waits for a clear when its service is among those left
  function automatic logic clear_waits(input int unsigned at, input int unsigned left);
    return Counters - 1 - at < left;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < Counters; k++) begin
      int unsigned live_position;
      int unsigned shadow_position;
      logic [Width:0] sum;

      live_position = position(k, int'(phase_q));
      shadow_position = position(k, int'(shadow_phase_q));
      live_value[k] = counter_value(
        ring_q[live_position],
        live_position % 2 == 1,
        clear_waits(
          live_position, int'(clear_left_q)
        ),
        !carry_n_q[k],
        low_count(~low_n_q[k])
      );
      shadow_value[k] = counter_value(
        ~shadow_ring_n_q[shadow_position],
        shadow_position % 2 == 1,
        clear_waits(
          shadow_position, int'(shadow_clear_left_q)
        ),
        shadow_carry_q[k],
        low_count(shadow_low_q[k])
      );
      sum = {1'b0, live_value[k]} + (Width + 1)'(stat_ring_step[k]);
      expected_value[k] = sum[Width] ? '1 : sum[Width-1:0];
      low_wrap[k] = (({1'b0, low_count(~low_n_q[k])} + (LowW + 1)'(stat_ring_step[k])) >> LowW)
          != '0;
      high_full[k] = !clear_waits(live_position, int'(clear_left_q)) &&
          (((live_position % 2 == 1) ? ~ring_q[live_position] : ring_q[live_position]) == '1);
    end

    selected_shadow = '0;
    for (int unsigned k = 0; k < Counters; k++) begin
      if (stat_ring_index == IndexW'(k)) selected_shadow = shadow_value[k];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  for (genvar k = 0; k < Counters; k++) begin : g_counter
    // Check every step, saturation and clear against the counter's value
    a_step :
    assert property ($past(
        rst_n
    ) && !$past(
        stat_ring_clear
    ) |-> live_value[k] == $past(
        expected_value[k]
    ))
    else
      $error(
          "blm_regs_ring: counter %0d reads %0d after adding %0d to %0d",
          k,
          live_value[k],
          $past(
              stat_ring_step[k]
          ),
          $past(
              live_value[k]
          )
      );

    a_clear :
    assert property ($past(rst_n) && $past(stat_ring_clear) |-> live_value[k] == '0)
    else $error("blm_regs_ring: counter %0d reads %0d after a clear", k, live_value[k]);

    // The low part's width must keep a second carry away until the first reaches the ring, unless
    // the counter is saturated
    a_one_carry :
    assert property (!carry_n_q[k] && !service[k] && !stat_ring_clear && !high_full[k]
        |-> !low_wrap[k])
    else $error("blm_regs_ring: counter %0d wraps again before its carry was taken", k);

    // Check the shadow against the counter at the snapshot
    a_snapshot :
    assert property ($past(
        rst_n
    ) && $past(
        stat_ring_snapshot
    ) |-> shadow_value[k] == $past(
        live_value[k]
    ))
    else
      $error(
          "blm_regs_ring: shadow %0d reads %0d, the counter was %0d at the snapshot",
          k,
          shadow_value[k],
          $past(
              live_value[k]
          )
      );

    a_shadow_hold :
    assert property ($past(rst_n) && !$past(stat_ring_snapshot) |-> $stable(shadow_value[k]))
    else $error("blm_regs_ring: shadow %0d changed without a snapshot", k);
  end

  // Check a read in the cycle after its index was sampled
  a_read :
  assert property ($past(
      rst_n
  ) && $past(
      stat_ring_sample
  ) && {1'b0, $past(
      stat_ring_index
  )} < (IndexW + 1)'(Counters) && !$past(
      stat_ring_snapshot
  ) |-> ring_stat_value == $past(
      selected_shadow
  ))
  else
    $error(
        "blm_regs_ring: read of %0d gives %0d, the shadow held %0d",
        $past(
            stat_ring_index
        ),
        ring_stat_value,
        $past(
            selected_shadow
        )
    );

  // The bus samples a read in its setup phase and snapshots in the access phase of a write
  a_sample_apart :
  assert property (!(stat_ring_sample && stat_ring_snapshot))
  else $error("blm_regs_ring: read sampled at the edge of a snapshot");

  a_service_onehot :
  assert property ($onehot0(service))
  else $error("blm_regs_ring: more than one counter serviced");

endmodule

bind blm_regs_ring blm_regs_ring_assert #(
    .Counters   (Counters),
    .Width      (Width),
    .StepW      (StepW),
    .LowW       (LowW),
    .LowSequence(LowSequence),
    .LowTaps    (LowTaps)
) u_regs_ring_assert (
    .clk                (clk),
    .rst_n              (rst_n),
    .stat_ring_step     (stat_ring_step),
    .stat_ring_clear    (stat_ring_clear),
    .stat_ring_snapshot (stat_ring_snapshot),
    .stat_ring_sample   (stat_ring_sample),
    .stat_ring_index    (stat_ring_index),
    .ring_stat_value    (ring_stat_value),
    .phase_q            (phase_q),
    .service            (service),
    .low_n_q            (low_n_q),
    .carry_n_q          (carry_n_q),
    .clear_left_q       (clear_left_q),
    .ring_q             (ring_q),
    .shadow_phase_q     (shadow_phase_q),
    .shadow_low_q       (shadow_low_q),
    .shadow_carry_q     (shadow_carry_q),
    .shadow_clear_left_q(shadow_clear_left_q),
    .shadow_ring_n_q    (shadow_ring_n_q)
);
