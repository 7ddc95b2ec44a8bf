// Proof harness definitions

package blm_fv_pkg;

  import blm_pkg::*;

  // Free choices of one cycle
  typedef struct packed {
    logic              flush;
    logic              pause;
    logic              start;
    dir_t              dir;
    logic [NumDir-1:0] arrive;
    logic [2:0]        kind;
    logic [1:0]        status;
    logic              seed;
    logic              place;
    logic              far;
    logic [1:0]        extra;
    seq_t              seq;
    seq_t              ack;
    logic [1:0]        nak;
    ts_t               ts;
    beat_data_t        data;
  } choice_t;

  // Watched byte of the watched sequence
  typedef struct packed {
    logic       valid;
    seq_t       seq;
    beat_idx_t  idx;
    logic [5:0] byte_index;
    logic [7:0] value;
  } watch_t;

  // Lane beats per flit at x4, the shortest time between flits of one direction
  localparam int unsigned FlitCycles = FlitBytes / (NumLanes * LaneBytes);

  localparam int unsigned SlotGroups = HoldSlots / HoldBanks;
  localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1;
  localparam int unsigned SlotW = GroupW + 3;
  localparam int unsigned TagW = $clog2(2 ** $clog2(2 * HoldWindow + 1));

  typedef logic [SlotW-1:0] slot_id_t;

  // Slot numbers count members of a group of five, then groups
  function automatic slot_id_t slot_id(input int unsigned index);
    return {GroupW'(index / HoldBanks), 3'(index % HoldBanks)};
  endfunction

  // Start of a stream item, a flit's beat 0 or a gap marker
  function automatic logic item_start(input stream_t stream);
    return stream.valid && (stream.kind == STREAM_GAP || stream.idx == 2'd0);
  endfunction

endpackage
