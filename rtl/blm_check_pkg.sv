// Protocol checker shared definitions

package blm_check_pkg;

  import blm_pkg::*;

  // Header lanes and per-direction flit records
  localparam int unsigned Lanes = CheckSlots;
  localparam int unsigned FlitSlots = 4;
  localparam int unsigned ParkDepth = 2;
  localparam int unsigned StampW = 32;
  localparam int unsigned TagW = 8;
  localparam int unsigned FoldW = 12;
  localparam int unsigned CountW = 8;
  localparam int unsigned CreditClasses = 3;

  typedef logic [$clog2(FlitSlots)-1:0] flit_slot_t;
  typedef logic [StampW-1:0] stamp_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [CreditLimitW-1:0] credit_t;
  typedef logic [CountW-1:0] count_t;

  // One presentation of up to four headers of one direction
  typedef struct packed {
    logic                   valid;
    logic                   gap;
    logic                   last;
    flit_slot_t             slot;
    logic [Lanes-1:0]       hdr_valid;
    logic [Lanes-1:0][31:0] hdr;
  } batch_t;

  // Arrival time of a flit, exact once its last beat is framed
  typedef struct packed {
    logic   known;
    stamp_t stamp;
  } flit_time_t;

  // End of a flit, announced once per flit
  typedef struct packed {
    logic       valid;
    flit_slot_t slot;
    stamp_t     stamp;
  } flit_end_t;

  // Per-tag data kept in SRAM
  typedef struct packed {
    logic [5:0]          len_m1;
    logic [FoldW-1:0]    requester;
    logic [WireSeqW-1:0] seq;
  } tag_data_t;

  localparam int unsigned TagDataW = $bits(tag_data_t);

  // Parked checks
  typedef enum logic [1:0] {
    PARK_CREDIT = 2'd0,
    PARK_READ = 2'd1,
    PARK_COMPLETION = 2'd2
  } park_kind_e;

  typedef struct packed {
    park_kind_e    kind;
    credit_class_e credit_class;
    credit_t       used;
    logic          lower;
    tag_t          tag;
    tag_data_t     data;
    seq_t          seq;
    flit_slot_t    slot;
    flit_time_t    arrival;
  } park_entry_t;

  // Outcome of one check
  typedef enum logic [1:0] {
    CHECK_PASS = 2'd0,
    CHECK_FAIL = 2'd1,
    CHECK_UNVERIFIABLE = 2'd2,
    CHECK_PARK = 2'd3
  } check_result_e;

  // Modular order of arrival times, exact while they lie within 2^31 cycles of each other
  function automatic logic stamp_le(input stamp_t a, input stamp_t b);
    stamp_t diff;
    diff = b - a;
    return !diff[StampW-1];
  endfunction

  function automatic logic stamp_lt(input stamp_t a, input stamp_t b);
    return stamp_le(a, b) && (a != b);
  endfunction

  // A cumulative count beyond a limit, modulo 2^16
  function automatic logic credit_exceeds(input credit_t used, input credit_t limit);
    credit_t diff;
    diff = used - limit;
    return (diff != '0) && !diff[CreditLimitW-1];
  endfunction

  function automatic logic [FoldW-1:0] fold_requester(input logic [15:0] requester);
    return requester[FoldW-1:0] ^ FoldW'(requester[15:FoldW]);
  endfunction

  // Rebuild a full timestamp from its low bits, for a time at most 2^32 cycles in the past
  function automatic ts_t stamp_to_ts(input stamp_t stamp, input ts_t now);
    ts_t full;
    full = {now[TsW-1:StampW], stamp};
    if (stamp > now[StampW-1:0]) begin
      full = full - (ts_t'(1) << StampW);
    end
    return full;
  endfunction

endpackage
