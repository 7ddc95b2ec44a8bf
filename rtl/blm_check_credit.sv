// Protocol checker credit accounting of one direction

module blm_check_credit
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  credit_t       [CreditClasses-1:0] pool,
    input  logic                              own_valid,
    input  logic                              own_cause,
    input  credit_plan_t                      own_plan,
    input  logic                              grant_valid,
    input  logic                              grant_cause,
    input  credit_t       [        Lanes-1:0] grant_limit,
    input  credit_plan_t                      grant_plan,
    input  logic                              own_first,
    output check_result_e [        Lanes-1:0] lane_result
);

  typedef enum logic [1:0] {
    BASE_NONE  = 2'd0,
    BASE_EXACT = 2'd1,
    BASE_LOWER = 2'd2
  } base_e;

  typedef struct packed {
    base_e   base;
    credit_t count;
    logic    consumed;
    logic    fresh;
    logic    limit_known;
    credit_t limit;
  } class_state_t;

  // What a transaction of the class needs: the base and the room left below the limit
  typedef struct packed {
    base_e   base;
    logic    limit_known;
    credit_t room;
  } class_found_t;

  class_state_t  [CreditClasses-1:0]              state_q;
  class_state_t  [CreditClasses-1:0]              state_next;
  class_state_t  [CreditClasses-1:0]              before_own;
  class_found_t  [CreditClasses-1:0]              found;
  class_found_t  [CreditClasses-1:0]              found_q;
  check_result_e [        Lanes-1:0]              lane_decision;
  logic          [        Lanes-1:0]              lane_use_q;
  logic          [        Lanes-1:0][        1:0] lane_class_q;
  logic          [        Lanes-1:0][PrefixW-1:0] lane_prefix_q;
  logic          [CreditClasses-1:0]              grant_any;
  credit_t       [CreditClasses-1:0]              grant_last;
  logic          [CreditClasses-1:0]              own_any;
  logic          [CreditClasses-1:0][PrefixW-1:0] own_total;

  // Find each class's served updates and transactions
  always_comb begin
    for (int k = 0; k < CreditClasses; k++) begin
      grant_any[k] = 1'b0;
      grant_last[k] = '0;
      own_any[k] = 1'b0;
      own_total[k] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (grant_valid && grant_plan.update[k][lane]) begin
          grant_any[k]  = 1'b1;
          grant_last[k] = grant_limit[lane];
        end
        if (own_valid && own_plan.consume[k][lane]) begin
          own_any[k]   = 1'b1;
          own_total[k] = own_plan.prefix[lane];
        end
      end
    end
  end

  // Apply a group's updates: a count without a base takes one from the first update, whose
  // seed is zero when the update equals the pool
  function automatic class_state_t apply_grant(input class_state_t state, input logic any,
                                               input credit_t first_seed, input credit_t last);
    class_state_t next;
    next = state;
    if (any) begin
      if (state.base == BASE_NONE) begin
        if (state.fresh && first_seed == '0 && !state.consumed) begin
          next.base  = BASE_EXACT;
          next.count = '0;
        end else begin
          next.base  = BASE_LOWER;
          next.count = first_seed;
        end
      end
      next.fresh = 1'b0;
      next.limit_known = 1'b1;
      next.limit = last;
    end
    return next;
  endfunction

  // State that the own transactions find. A count seeded from the limit minus the pool finds the
  // pool as its room, so the seed's subtraction stays off the path to the room.
  always_comb begin
    for (int k = 0; k < CreditClasses; k++) begin
      logic seeded;
      before_own[k] = own_first ? state_q[k] :
          apply_grant(state_q[k], grant_any[k], grant_plan.first_seed[k], grant_last[k]);
      seeded = own_any[k] && before_own[k].base == BASE_NONE && before_own[k].limit_known;
      found[k].base = seeded ? BASE_LOWER : before_own[k].base;
      found[k].limit_known = before_own[k].limit_known;
      found[k].room = seeded ? pool[k] : before_own[k].limit - before_own[k].count;
      if (seeded) begin
        before_own[k].base  = BASE_LOWER;
        before_own[k].count = before_own[k].limit - pool[k];
      end
    end
  end

  // A count plus its group's credits exceeds the limit when (credits - room) mod 2^16 lies in 1 to
  // 32767. The credits of a group stay below 512, so two 9-bit compares decide it.
  function automatic logic room_exceeded(input credit_t room, input logic [PrefixW-1:0] credits);
    logic [PrefixW-1:0] room_low;
    room_low = room[PrefixW-1:0];
    if (room[CreditLimitW-1:PrefixW] == '0) return credits > room_low;
    return room[CreditLimitW-1] && (room[CreditLimitW-2:PrefixW] != '0 || room_low > credits);
  endfunction

  // Register what the transactions find, and decide them in the next cycle. The decisions stay
  // out of the loop that carries the counts from cycle to cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= '0;
      lane_use_q <= '0;
      lane_class_q <= '0;
      lane_prefix_q <= '0;
    end else begin
      found_q <= found;
      lane_use_q <= (clear || !own_valid) ? '0 : own_plan.use_credit;
      lane_class_q <= own_plan.credit_class;
      lane_prefix_q <= own_plan.prefix;
    end
  end

  // Decide each transaction on its count after the addition, into a flop
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      class_found_t state;
      state = found_q[0];
      for (int k = 1; k < CreditClasses; k++) begin
        if (lane_class_q[lane] == 2'(k)) state = found_q[k];
      end
      lane_decision[lane] = CHECK_PASS;
      if (lane_use_q[lane]) begin
        if (state.base == BASE_NONE || !state.limit_known) begin
          lane_decision[lane] = CHECK_UNVERIFIABLE;
        end else if (room_exceeded(state.room, lane_prefix_q[lane])) begin
          lane_decision[lane] = CHECK_FAIL;
        end else if (state.base == BASE_LOWER) begin
          lane_decision[lane] = CHECK_UNVERIFIABLE;
        end
      end
    end
  end

  // Keep the decisions of transactions applied just before a flush, which reach this flop in the
  // cycle in which the flush clears the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_result <= '0;
    end else begin
      lane_result <= lane_decision;
    end
  end

  // Add the group's credits, then the updates of a second group, then the causes
  always_comb begin
    for (int k = 0; k < CreditClasses; k++) begin
      class_state_t state;
      state = before_own[k];
      if (own_any[k] && state.base == BASE_NONE) state.consumed = 1'b1;
      if (state.base != BASE_NONE) state.count = state.count + credit_t'(own_total[k]);
      if (own_first) begin
        state = apply_grant(state, grant_any[k], grant_plan.first_seed[k], grant_last[k]);
      end
      if (own_valid && own_cause) begin
        state.base = BASE_NONE;
        state.consumed = 1'b0;
        state.fresh = 1'b0;
      end
      if (grant_valid && grant_cause) state.limit_known = 1'b0;
      state_next[k] = state;
    end
  end

  // Only the first update since reset can give an exact base, because after a flush credits
  // consumed before it may still be outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CreditClasses; k++) begin
        state_q[k] <= '0;
        state_q[k].fresh <= 1'b1;
      end
    end else if (clear) begin
      state_q <= '0;
    end else begin
      state_q <= state_next;
    end
  end

endmodule
