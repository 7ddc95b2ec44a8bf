// Protocol checker credit accounting of one direction

module blm_check_credit
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  credit_t       [CreditClasses-1:0]   pool,
    input  applied_t                            own,
    input  applied_t                            grant,
    input  logic                                own_first,
    output check_result_e [        Lanes-1:0]   lane_result
);

  localparam int unsigned AmountW = 7;
  localparam int unsigned TotalW = AmountW + $clog2(Lanes);

  typedef enum logic [1:0] {
    BASE_NONE = 2'd0,
    BASE_EXACT = 2'd1,
    BASE_LOWER = 2'd2
  } base_e;

  typedef struct packed {
    base_e   base;
    credit_t count;
    logic    consumed;
    logic    limit_known;
    credit_t limit;
  } class_state_t;

  class_state_t [CreditClasses-1:0] state_q;
  class_state_t [CreditClasses-1:0] state_next;
  credit_use_t  [Lanes-1:0]         own_use;
  credit_use_t  [Lanes-1:0]         grant_use;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_use
    assign own_use[lane] = credit_use_of(own.hdr[lane]);
    assign grant_use[lane] = credit_use_of(grant.hdr[lane]);
  end

  // Apply the updates that the other direction's group carries
  function automatic class_state_t apply_grant(input class_state_t state, input logic any,
                                               input credit_t first_limit,
                                               input credit_t last_limit,
                                               input credit_t class_pool);
    class_state_t next;
    next = state;
    if (any) begin
      if (state.base == BASE_NONE) begin
        if (first_limit == class_pool && !state.consumed) begin
          next.base = BASE_EXACT;
          next.count = '0;
        end else begin
          next.base = BASE_LOWER;
          next.count = first_limit - class_pool;
        end
      end
      next.limit_known = 1'b1;
      next.limit = last_limit;
    end
    return next;
  endfunction

  always_comb begin
    state_next = state_q;
    lane_result = '{default: CHECK_PASS};
    for (int k = 0; k < CreditClasses; k++) begin
      class_state_t state;
      logic any_grant;
      logic any_use;
      credit_t first_limit;
      credit_t last_limit;
      logic [TotalW-1:0] prefix;

      // Find the first and last update of the class
      any_grant = 1'b0;
      first_limit = '0;
      last_limit = '0;
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (grant.valid && grant.hdr_valid[lane] && grant_use[lane].update &&
            grant_use[lane].credit_class == 2'(k)) begin
          if (!any_grant) last_limit = grant.hdr[lane][15:0];
          any_grant = 1'b1;
          first_limit = grant.hdr[lane][15:0];
        end
      end

      // Updates of a group that came first
      state = state_q[k];
      if (!own_first) state = apply_grant(state, any_grant, first_limit, last_limit, pool[k]);

      // Own transactions in slot order; one without a base takes a lower one from a known limit
      any_use = 1'b0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (own.valid && own.hdr_valid[lane] && own_use[lane].use_credit &&
            own_use[lane].credit_class == 2'(k)) begin
          any_use = 1'b1;
        end
      end
      if (any_use && state.base == BASE_NONE && state.limit_known) begin
        state.base = BASE_LOWER;
        state.count = state.limit - pool[k];
      end
      if (any_use && state.base == BASE_NONE) state.consumed = 1'b1;
      prefix = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        credit_t count;
        count = '0;
        if (own.valid && own.hdr_valid[lane] && own_use[lane].use_credit &&
            own_use[lane].credit_class == 2'(k)) begin
          prefix = prefix + TotalW'(own_use[lane].amount);
          count = state.count + credit_t'(prefix);
          if (state.base == BASE_NONE || !state.limit_known) begin
            lane_result[lane] = CHECK_UNVERIFIABLE;
          end else if (credit_exceeds(count, state.limit)) begin
            lane_result[lane] = CHECK_FAIL;
          end else if (state.base == BASE_EXACT) begin
            lane_result[lane] = CHECK_PASS;
          end else begin
            lane_result[lane] = CHECK_UNVERIFIABLE;
          end
        end
      end
      if (state.base != BASE_NONE) state.count = state.count + credit_t'(prefix);

      // Updates of a group that came second
      if (own_first) state = apply_grant(state, any_grant, first_limit, last_limit, pool[k]);

      // Causes come last: one in this direction drops the base, one in the other the limit
      if (own.valid && own.cause) begin
        state.base = BASE_NONE;
        state.consumed = 1'b0;
      end
      if (grant.valid && grant.cause) state.limit_known = 1'b0;
      state_next[k] = state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (clear) begin
      state_q <= '0;
    end else begin
      state_q <= state_next;
    end
  end

endmodule
