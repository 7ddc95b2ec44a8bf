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
  localparam int unsigned WatchPlaces = 2;
  localparam int unsigned ReportDepth = 2;
  localparam int unsigned TimerDepth = 4;
  localparam int unsigned EarlyDepth = 16;
  localparam int unsigned EarlyMerge = 4;
  localparam int unsigned RepeatW = 3;

  // Coarse arrival time of an early completion: stamp bits CoarseLsb + 2 to CoarseLsb
  localparam int unsigned CoarseLsb = 10;
  localparam int unsigned ShortStampW = 12;

  typedef logic [StampW-1:0] stamp_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [CreditLimitW-1:0] credit_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [$clog2(Lanes)-1:0] lane_t;
  typedef logic [WireSeqW-1:0] wire_seq_t;

  // One header in the check stage
  typedef struct packed {
    logic        valid;
    logic [31:0] hdr;
  } lane_hdr_t;

  // The beat of a group, with the flit marks that travel behind its headers
  typedef struct packed {
    logic      valid;
    logic      flit_end;
    logic      gap;
    logic [4:0] unchecked;
    wire_seq_t seq;
    stamp_t    stamp;
  } lane_mark_t;

  // Per-tag state in flops
  typedef enum logic [1:0] {
    TAG_FREE = 2'd0,
    TAG_READ = 2'd1,
    TAG_EARLY = 2'd2
  } tag_state_e;

  // Per-tag data kept in SRAM. An early completion keeps bits 11:0 of its arrival time in place
  // of the requester fold.
  typedef struct packed {
    logic [5:0]       len_m1;
    logic [FoldW-1:0] fold;
    wire_seq_t        seq;
  } tag_data_t;

  localparam int unsigned TagDataW = $bits(tag_data_t);

  // Watch records
  typedef enum logic [1:0] {
    WATCH_EARLY = 2'd0,
    WATCH_ANSWERED = 2'd1,
    WATCH_REUSE = 2'd2
  } watch_kind_e;

  typedef struct packed {
    logic        valid;
    watch_kind_e kind;
    tag_t        tag;
    stamp_t      stamp;
    tag_data_t   data;
    logic        settled;
    logic        length_fail;
    logic        cancelled;
  } watch_t;

  // An early completion without a watch record, waiting for its decision
  typedef struct packed {
    logic      valid;
    tag_t      tag;
    stamp_t    stamp;
    wire_seq_t seq;
    logic      reported;
  } early_wait_t;

  // Outcome of one check
  typedef enum logic [1:0] {
    CHECK_PASS = 2'd0,
    CHECK_FAIL = 2'd1,
    CHECK_UNVERIFIABLE = 2'd2
  } check_result_e;

  // A late event waiting for its port
  typedef struct packed {
    logic        valid;
    event_code_e code;
    dir_t        dir;
    wire_seq_t   seq;
    stamp_t      stamp;
  } late_event_t;

  // Modular order of arrival times, exact while they lie within 2^31 cycles of each other
  function automatic logic stamp_lt(input stamp_t a, input stamp_t b);
    stamp_t diff;
    diff = a - b;
    return diff[StampW-1];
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

  function automatic age_t coarse_of(input stamp_t stamp);
    return stamp[CoarseLsb+:AgeW];
  endfunction

  // Coarse time a after coarse time b, modulo 8
  function automatic logic coarse_after(input age_t a, input age_t b);
    age_t diff;
    diff = a - b;
    return diff inside {3'd1, 3'd2, 3'd3};
  endfunction

  // Rebuild a full timestamp from its low bits, for a time at most 2^StampW cycles in the past
  function automatic ts_t stamp_to_ts(input stamp_t stamp, input ts_t now);
    ts_t full;
    full = {now[TsW-1:StampW], stamp};
    if (stamp > now[StampW-1:0]) begin
      full = full - (ts_t'(1) << StampW);
    end
    return full;
  endfunction

  // Rebuild a stamp from its bits 11:0, for a time at most 2^12 cycles before the reference
  function automatic stamp_t short_to_stamp(input logic [ShortStampW-1:0] short, input stamp_t ref_stamp);
    stamp_t full;
    full = {ref_stamp[StampW-1:ShortStampW], short};
    if (short > ref_stamp[ShortStampW-1:0]) begin
      full = full - (stamp_t'(1) << ShortStampW);
    end
    return full;
  endfunction

endpackage
