// Protocol checker shared definitions

package blm_check_pkg;

  import blm_pkg::*;

  localparam int unsigned Lanes = CheckSlots;
  localparam int unsigned StampW = 16;
  localparam int unsigned TagW = 8;
  localparam int unsigned FoldW = 12;
  localparam int unsigned CountW = 8;
  localparam int unsigned CreditClasses = 3;
  localparam int unsigned TagBanks = 4;
  localparam int unsigned BankW = $clog2(TagBanks);
  localparam int unsigned TagRows = TagEntries / TagBanks;
  localparam int unsigned RowW = $clog2(TagRows);
  localparam int unsigned AgeW = 3;
  localparam int unsigned ReportDepth = 2;
  localparam int unsigned TimerDepth = 4;

  // Order times are compared on their low bits, modulo 2^16
  localparam int unsigned OrderCmpW = 16;

  // Tick periods of order time, as powers of two
  localparam int unsigned TickShiftW = 5;
  localparam int unsigned TickShiftMin = 8;
  localparam int unsigned TickShiftMax = 24;

  // Ticks kept modulo 256, and the tick bits above them
  localparam int unsigned TickW = 8;

  // Sweep passes counted after a span of doubt expires
  localparam int unsigned PassW = $clog2(TagRows + 3);

  // Longest wait from a flush to the checker's clear, in cycles
  localparam int unsigned SettleCycles = 76;


  typedef logic [StampW-1:0] stamp_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [CreditLimitW-1:0] credit_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [$clog2(Lanes)-1:0] lane_t;
  typedef logic [WireSeqW-1:0] wire_seq_t;
  typedef logic [TickShiftW-1:0] tick_shift_t;
  typedef logic [TickW-1:0] tick_t;
  typedef logic [OrderW-TickShiftMin-1:TickW] tick_high_t;
  typedef logic [OrderW-TickShiftMin-1:0] wide_tick_t;

  // Order times of doubt, in ticks: due times from start up to but not including finish
  typedef struct packed {
    logic             valid;
    tick_t            start;
    logic             start_settled;
    tick_t            finish;
    logic             expired;
    logic [PassW-1:0] passes;
  } doubt_span_t;

  // One group of up to four headers of a beat, in slot order, with the marks of its beat. A
  // cause (gap or unchecked headers) applies after the group's headers. A group's credits are
  // applied in its first cycle, also when a bank holds some of its headers back.
  typedef struct packed {
    logic                   valid;
    logic                   credited;
    logic [Lanes-1:0]       hdr_valid;
    logic [Lanes-1:0][31:0] hdr;
    logic                   flit_end;
    logic                   cause;
    count_t                 unchecked;
    wire_seq_t              seq;
    stamp_t                 stamp;
    order_t                 ot;
  } group_t;

  // The part of a group applied in one cycle
  typedef group_t applied_t;

  // Credits of one header
  typedef struct packed {
    logic       use_credit;
    logic [1:0] credit_class;
    logic [6:0] amount;
    logic       update;
  } credit_use_t;

  // Credits of a group worked out ahead of its check: each transaction's class and running sum
  // within its class in slot order, and per class the group's first update with its seed
  localparam int unsigned PrefixW = 9;

  typedef struct packed {
    logic [Lanes-1:0]                           use_credit;
    logic [Lanes-1:0][1:0]                      credit_class;
    logic [Lanes-1:0][PrefixW-1:0]              prefix;
    logic [CreditClasses-1:0][Lanes-1:0]        update;
    logic [CreditClasses-1:0][Lanes-1:0]        consume;
    logic [CreditClasses-1:0][CreditLimitW-1:0] first_seed;
  } credit_plan_t;

  // Per-read data kept in SRAM
  typedef struct packed {
    logic [5:0]       len_m1;
    logic [FoldW-1:0] fold;
    wire_seq_t        seq;
  } tag_data_t;

  localparam int unsigned TagDataW = $bits(tag_data_t);

  // What a table access takes from its header, folded before the banks are chosen
  typedef struct packed {
    logic [5:0]       len_m1;
    row_t             row;
    logic [FoldW-1:0] fold;
  } tag_access_t;

  // Outcome of one check
  typedef enum logic [1:0] {
    CHECK_PASS = 2'd0,
    CHECK_FAIL = 2'd1,
    CHECK_UNVERIFIABLE = 2'd2
  } check_result_e;

  // A timeout waiting for the timer port
  typedef struct packed {
    logic        valid;
    event_code_e code;
    dir_t        dir;
    wire_seq_t   seq;
  } late_event_t;

  // Order time a before b in the common order, on bits 15:0 modulo 2^16
  function automatic logic order_before(input order_t a, input order_t b);
    logic [OrderCmpW-1:0] diff;
    diff = a[OrderCmpW-1:0] - b[OrderCmpW-1:0];
    return diff[OrderCmpW-1];
  endfunction

  // Order time a not after b
  function automatic logic order_not_after(input order_t a, input order_t b);
    return !order_before(b, a);
  endfunction

  function automatic order_t order_min(input order_t a, input order_t b);
    return order_before(b, a) ? b : a;
  endfunction

  // Tick a before tick b, modulo 2^TickW
  function automatic logic tick_before(input tick_t a, input tick_t b);
    tick_t diff;
    diff = a - b;
    return diff[TickW-1];
  endfunction

  // Step of the tick period above the shortest one, 0 to 16. Bit 4 is set only for a step of 16,
  // so the shifters below need no place for steps 17 to 31.
  function automatic tick_shift_t tick_step(input tick_shift_t shift);
    return shift - tick_shift_t'(TickShiftMin);
  endfunction

  // Tick of an order time, with every bit that the order time holds
  function automatic wide_tick_t order_tick(input order_t time_value, input tick_shift_t shift);
    tick_shift_t step;
    wide_tick_t  above;
    step  = tick_step(shift);
    above = time_value[OrderW-1:TickShiftMin];
    return step[4] ? (above >> 16) : (above >> step[3:0]);
  endfunction

  // First order time of a tick that is counted at the shortest period
  function automatic order_t tick_start(input wide_tick_t tick, input tick_shift_t shift);
    tick_shift_t step;
    step = tick_step(shift);
    return {step[4] ? (tick << 16) : (tick << step[3:0]), TickShiftMin'(0)};
  endfunction

  // Bank a tag by its low bits, so runs of consecutive tags spread over the banks
  function automatic bank_t tag_bank(input tag_t tag);
    return tag[1:0];
  endfunction

  function automatic row_t tag_row(input tag_t tag);
    return tag[7:2];
  endfunction

  function automatic logic [FoldW-1:0] fold_requester(input logic [15:0] requester);
    return requester[FoldW-1:0] ^ FoldW'(requester[15:FoldW]);
  endfunction

  function automatic tag_access_t tag_access_of(input logic [31:0] hdr);
    return '{len_m1: hdr[29:24], row: tag_row(hdr[23:16]), fold: fold_requester(hdr[15:0])};
  endfunction

  // Credits that one header consumes or grants
  function automatic credit_use_t credit_use_of(input logic [31:0] hdr);
    credit_use_t use_of;
    use_of = '0;
    unique case (hdr[31:30])
      TXN_WRITE:
      use_of = '{
          use_credit: 1'b1,
          credit_class: 2'd0,
          amount: 7'(hdr[29:24]) + 7'd2,
          update: 1'b0
      };
      TXN_READ: use_of = '{use_credit: 1'b1, credit_class: 2'd1, amount: 7'd1, update: 1'b0};
      TXN_COMPLETION:
      use_of = '{
          use_credit: 1'b1,
          credit_class: 2'd2,
          amount: 7'(hdr[29:24]) + 7'd2,
          update: 1'b0
      };
      default:
      use_of = '{
          use_credit: 1'b0,
          credit_class: hdr[29:28],
          amount: '0,
          update: hdr[29:28] != 2'd3
      };
    endcase
    return use_of;
  endfunction

  // Plan the credits of a group's pending headers, with the pools of the direction they limit.
  // Each prefix adds the amounts of the earlier headers of its class, and each class subtracts
  // its pool once, from the first update that it selects.
  function automatic credit_plan_t credit_plan_of(
      input logic [Lanes-1:0] pending, input logic [Lanes-1:0][31:0] hdr,
      input logic [CreditClasses-1:0][CreditLimitW-1:0] granted_pool);
    credit_plan_t plan;
    credit_use_t [Lanes-1:0] use_of;
    logic [CreditClasses-1:0] found;
    logic [CreditClasses-1:0][CreditLimitW-1:0] first_limit;
    plan = '0;
    found = '0;
    first_limit = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      use_of[lane] = credit_use_of(hdr[lane]);
      plan.credit_class[lane] = use_of[lane].credit_class;
      plan.use_credit[lane] = pending[lane] && use_of[lane].use_credit;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int earlier = 0; earlier <= lane; earlier++) begin
        if (plan.use_credit[earlier] && use_of[earlier].credit_class == use_of[lane].credit_class)
          plan.prefix[lane] = plan.prefix[lane] + PrefixW'(use_of[earlier].amount);
      end
      if (!plan.use_credit[lane]) plan.prefix[lane] = '0;
      for (int k = 0; k < CreditClasses; k++) begin
        if (plan.use_credit[lane] && use_of[lane].credit_class == 2'(k)) begin
          plan.consume[k][lane] = 1'b1;
        end
        if (pending[lane] && use_of[lane].update && use_of[lane].credit_class == 2'(k)) begin
          plan.update[k][lane] = 1'b1;
          if (!found[k]) first_limit[k] = hdr[lane][15:0];
          found[k] = 1'b1;
        end
      end
    end
    for (int k = 0; k < CreditClasses; k++) begin
      if (found[k]) plan.first_seed[k] = first_limit[k] - granted_pool[k];
    end
    return plan;
  endfunction

endpackage
