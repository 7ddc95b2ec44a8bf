// Statistics counter ring

module blm_regs_ring #(
    parameter  int unsigned Counters = 10,
    parameter  int unsigned Width    = 48,
    parameter  int unsigned StepW    = 1,
    localparam int unsigned IndexW   = $clog2(Counters)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [Counters-1:0][StepW-1:0] stat_ring_step,
    input  logic                           stat_ring_clear,
    input  logic                           stat_ring_snapshot,
    input  logic                           stat_ring_sample,
    input  logic [  IndexW-1:0]            stat_ring_index,
    output logic [   Width-1:0]            ring_stat_value
);

  // The low part of a counter must not wrap twice before its high part comes round, which takes
  // at most one turn of the ring
  localparam int unsigned StepMax = (1 << StepW) - 1;
  localparam int unsigned LowW = $clog2((Counters + 1) * StepMax);
  localparam int unsigned HighW = Width - LowW;
  localparam logic [IndexW-1:0] LastIndex = IndexW'(Counters - 1);

  // A single-step low part of five to seven bits steps along a de Bruijn sequence, which needs no
  // carry chain, and a read turns the state back into a count through a table. Below five bits
  // the table costs more than the carry chain saves, and above seven it grows too large.
  localparam bit LowSequence = (StepW == 1) && (LowW >= 5) && (LowW <= 7);
  localparam int unsigned LowStates = LowSequence ? 1 << LowW : 1;

  typedef logic [LowW-1:0] low_t;
  typedef low_t [LowStates-1:0] low_table_t;

  // Feedback taps of a maximal shift register of each width
  function automatic low_t low_taps();
    case (LowW)
      5: return low_t'(7'h12);
      6: return low_t'(7'h21);
      default: return low_t'(7'h41);
    endcase
  endfunction

  localparam low_t LowTaps = low_taps();
  localparam low_t LowLast = low_t'(1) << (LowW - 1);

  // Shift the state left and feed back the parity of its taps, taking in the all-zero state
  // after a one followed by zeros
  function automatic low_t low_step(input low_t state);
    logic feedback;
    feedback = (^(state & LowTaps)) ^ (low_t'(state << 1) == '0);
    return low_t'(state << 1) | low_t'(feedback);
  endfunction

  // Number every state by its distance from zero
  function automatic low_table_t low_counts();
    low_table_t counts;
    low_t       state;
    counts = '0;
    state  = '0;
    for (int unsigned count = 0; count < LowStates; count++) begin
      counts[state] = low_t'(count);
      state = low_step(state);
    end
    return counts;
  endfunction

  localparam low_table_t LowCount = low_counts();

  logic                           ring_clk;
  logic                           shadow_clk;
  logic                           turn;
  logic [  IndexW-1:0]            phase_q;
  logic [  IndexW-1:0]            service_index;
  logic [Counters-1:0]            service;

  // Library flops have only an inverted output, so state that logic reads is stored inverted
  // and read through that output
  logic [Counters-1:0][ LowW-1:0] low_n_q;
  logic [Counters-1:0]            carry_n_q;
  logic [    IndexW:0]            clear_left_q;
  logic [Counters-1:0][HighW-1:0] ring_q;

  logic [   HighW-1:0]            service_high;
  logic [   HighW-1:0]            service_inc;
  logic                           service_full;
  logic [     HighW:0]            service_sum;
  logic                           service_carry;
  logic                           service_cleared;

  logic [  IndexW-1:0]            shadow_phase_q;
  logic [Counters-1:0][ LowW-1:0] shadow_low_q;
  logic [Counters-1:0]            shadow_carry_q;
  logic [    IndexW:0]            shadow_clear_left_q;
  logic [Counters-1:0][HighW-1:0] shadow_ring_n_q;

  logic [    IndexW:0]            read_sum;
  logic [  IndexW-1:0]            read_position;
  logic [   HighW-1:0]            read_stored;
  logic [   HighW-1:0]            read_high;
  logic [    LowW-1:0]            read_low_n;
  logic [    LowW-1:0]            read_low;
  logic                           read_carry_n;
  logic                           read_cleared;
  logic [  IndexW-1:0]            read_index_q;
  logic [  IndexW-1:0]            read_position_q;
  logic [Counters-1:0]            position_hit;
  logic [Counters-1:0]            index_hit;
  logic                           past_last;
  logic                           read_cleared_q;
  logic [     HighW:0]            read_sum_high;

  // Turn the ring while a carry or a clear waits to reach the high parts. A saturated counter keeps
  // its carry, so the ring then turns until the next clear.
  assign turn = (~carry_n_q != '0) || (clear_left_q != '0);

  // Step the phase on the ring's own gated clock
  always_ff @(posedge ring_clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_q == LastIndex) ? '0 : phase_q + IndexW'(1);
    end
  end

  // Find the counter leaving the last position, which is serviced on its way round
  assign service_index = LastIndex - phase_q;

  for (genvar k = 0; k < Counters; k++) begin : g_service
    assign service[k] = turn && (service_index == IndexW'(k));
  end

  assign service_carry = (~carry_n_q & service) != '0;

  // A clear zeroes the high part of every counter serviced in the turn that follows it, one
  // counter a cycle, so a count of the services left stands in for a flag per counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_left_q <= '0;
    end else if (stat_ring_clear) begin
      clear_left_q <= (IndexW + 1)'(Counters);
    end else if (clear_left_q != '0) begin
      clear_left_q <= clear_left_q - (IndexW + 1)'(1);
    end
  end

  assign service_cleared = clear_left_q != '0;
  assign service_high = LastIndex[0] ? ~ring_q[Counters-1] : ring_q[Counters-1];

  // Find saturation from the stored bits rather than the carry out of the sum, and zero a cleared
  // high part after the sum, to keep the clear off the carry chain
  assign service_inc = service_high + HighW'(service_carry);
  assign service_full = service_carry && !service_cleared && (service_high == '1);
  assign service_sum = {service_full, service_cleared ? HighW'(service_carry) : service_inc};

  // Count each low part locally and pass its wraps to the ring as carries
  for (genvar k = 0; k < Counters; k++) begin : g_counter
    logic            low_clk;
    logic            low_en;
    logic [  LowW:0] low_sum;
    logic [LowW-1:0] count_n_q;

    // A single-step counter is clocked only on a step or a clear, so it moves on by one
    if (LowSequence) begin : g_sequence
      assign low_sum = {~low_n_q[k] == LowLast, low_step(~low_n_q[k])};
    end else if (StepW == 1) begin : g_single
      assign low_sum = {1'b0, ~low_n_q[k]} + (LowW + 1)'(1);
    end else begin : g_multi
      assign low_sum = {1'b0, ~low_n_q[k]} + (LowW + 1)'(stat_ring_step[k]);
    end
    assign low_en  = stat_ring_clear || !rst_n || (stat_ring_step[k] != '0);

    blm_clock_gate u_low_gate (
        .clk    (clk),
        .en     (low_en),
        .test_en(1'b0),
        .gclk   (low_clk)
    );

    always_ff @(posedge low_clk or negedge rst_n) begin
      if (!rst_n) begin
        count_n_q <= '1;
      end else begin
        count_n_q <= stat_ring_clear ? '1 : ~low_sum[LowW-1:0];
      end
    end

    assign low_n_q[k] = count_n_q;

    // A clear wins over a carry and a service in the same cycle. A carry that finds the high part
    // at all ones stays, and the high part with its carry then reads as a saturated counter, so
    // the counter needs no flag of its own and its low part may go on counting.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        carry_n_q[k] <= 1'b1;
      end else if (stat_ring_clear) begin
        carry_n_q[k] <= 1'b1;
      end else if (low_en && low_sum[LowW]) begin
        carry_n_q[k] <= 1'b0;
      end else if (service[k] && !service_sum[HighW]) begin
        carry_n_q[k] <= 1'b1;
      end
    end
  end

  // Move the high parts round, adding the carry of the counter that passes the end. Positions
  // alternate in polarity, odd positions holding the complement, so each ring flop loads the
  // inverted output of the one before it and the ring needs no inverters.
  blm_clock_gate u_ring_gate (
      .clk    (clk),
      .en     (turn || !rst_n),
      .test_en(1'b0),
      .gclk   (ring_clk)
  );

  always_ff @(posedge ring_clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q[0] <= '0;
    end else begin
      ring_q[0] <= service_sum[HighW] ? '1 : service_sum[HighW-1:0];
    end
  end

  for (genvar j = 1; j < Counters; j++) begin : g_ring
    always_ff @(posedge ring_clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_q[j] <= (j % 2 == 1) ? '1 : '0;
      end else begin
        ring_q[j] <= ~ring_q[j-1];
      end
    end
  end

  // Copy the whole ring, its phase and the low parts on a snapshot
  blm_clock_gate u_shadow_gate (
      .clk    (clk),
      .en     (stat_ring_snapshot || !rst_n),
      .test_en(1'b0),
      .gclk   (shadow_clk)
  );

  always_ff @(posedge shadow_clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_phase_q <= '0;
      shadow_low_q <= '0;
      shadow_carry_q <= '0;
      shadow_clear_left_q <= '0;
    end else begin
      shadow_phase_q <= phase_q;
      shadow_low_q <= ~low_n_q;
      shadow_carry_q <= ~carry_n_q;
      shadow_clear_left_q <= clear_left_q;
    end
  end

  for (genvar j = 0; j < Counters; j++) begin : g_shadow_ring
    always_ff @(posedge shadow_clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_ring_n_q[j] <= (j % 2 == 1) ? '0 : '1;
      end else begin
        shadow_ring_n_q[j] <= ~ring_q[j];
      end
    end
  end

  // Find where the requested counter stood at the snapshot, and hold that for the access phase,
  // in which the shadows are selected and summed
  assign read_sum = {1'b0, stat_ring_index} + {1'b0, shadow_phase_q};
  assign read_position = (read_sum >= (IndexW + 1)'(Counters))
      ? IndexW'(read_sum - (IndexW + 1)'(Counters)) : read_sum[IndexW-1:0];

  // The counter at position p is serviced Counters - 1 - p turns after the snapshot, so its high
  // part still waits for a clear when that is fewer than the services left
  assign read_cleared = ({1'b0, read_position} + shadow_clear_left_q) >= (IndexW + 1)'(Counters);

  logic sample_clk;

  blm_clock_gate u_sample_gate (
      .clk    (clk),
      .en     (stat_ring_sample || !rst_n),
      .test_en(1'b0),
      .gclk   (sample_clk)
  );

  always_ff @(posedge sample_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
      read_position_q <= '0;
      read_cleared_q <= 1'b0;
    end else begin
      read_index_q <= stat_ring_index;
      read_position_q <= read_position;
      read_cleared_q <= read_cleared;
    end
  end

  // Select the shadow fields through the inverted outputs as an AND-OR of one-hot selects, and put
  // the polarity right once after the selection. An index past the last counter reads 0.
  if (Counters == (1 << IndexW)) begin : g_full_index
    assign past_last = 1'b0;
  end else begin : g_spare_index
    assign past_last = read_index_q > LastIndex;
  end

  for (genvar k = 0; k < Counters; k++) begin : g_select
    assign position_hit[k] = read_position_q == IndexW'(k);
    assign index_hit[k] = read_index_q == IndexW'(k);
  end

  always_comb begin
    read_stored  = '0;
    read_low_n   = {LowW{past_last}};
    read_carry_n = past_last;
    for (int unsigned k = 0; k < Counters; k++) begin
      read_stored  = read_stored | ({HighW{position_hit[k]}} & ~shadow_ring_n_q[k]);
      read_low_n   = read_low_n | ({LowW{index_hit[k]}} & ~shadow_low_q[k]);
      read_carry_n = read_carry_n | (index_hit[k] && !shadow_carry_q[k]);
    end
  end

  assign read_high = read_position_q[0] ? ~read_stored : read_stored;

  // Add the carry still on its way to the high part, and saturate
  assign read_sum_high = {1'b0, read_cleared_q ? '0 : read_high} + (HighW + 1)'(!read_carry_n);

  if (LowSequence) begin : g_low_count
    assign read_low = LowCount[~read_low_n];
  end else begin : g_low_binary
    assign read_low = ~read_low_n;
  end

  assign ring_stat_value = read_sum_high[HighW] ? '1 : {read_sum_high[HighW-1:0], read_low};

endmodule
