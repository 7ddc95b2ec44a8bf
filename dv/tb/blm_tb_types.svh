// Testbench types and helpers

typedef enum int {
  SEG_TX_RETIMER = 0,
  SEG_TAP = 1,
  SEG_RETIMER_RX = 2
} segment_e;

localparam int NumSegments = 3;

typedef enum int {
  ERR_NONE = 0,
  ERR_ONE,
  ERR_TWO,
  ERR_THREE,
  ERR_SPREAD,
  ERR_CODEWORD
} error_kind_e;

typedef enum int {
  CAUSE_NEW = 0,
  CAUSE_SELECTIVE,
  CAUSE_GOBACK,
  CAUSE_TIMER
} replay_cause_e;

localparam int SeqMod = 1 << WireSeqW;

// Reach of the rebuilder's tags beyond E: an owed gap further than OwedGapReach is passed only as E
// comes nearer, and a flit beyond the window StoreReach or more ahead waits in the park queue
localparam int OwedGapReach = RebuildTags - HoldSlots - HoldWindow;
localparam int StoreReach = RebuildTags - HoldSlots;
localparam int NopDwordInt = 32'hFFFF_FFFF;

// Sequence order modulo 1,024
function automatic int seq_dist(int to, int from);
  return (to - from) & (SeqMod - 1);
endfunction

function automatic bit seq_ahead(int s, int r);
  int d = seq_dist(s, r);
  return d >= 1 && d <= 511;
endfunction

// Count an equal value as not behind, so that an ACK equal to E releases E
function automatic bit seq_behind(int s, int r);
  return seq_dist(s, r) >= 512;
endfunction

function automatic string pick(bit condition, string yes, string no);
  return condition ? yes : no;
endfunction

function automatic string status_name(flit_status_e status);
  case (status)
    FLIT_CLEAN: return "clean";
    FLIT_CORRECTED: return "corrected";
    FLIT_UNCORRECTABLE: return "uncorrectable";
    FLIT_MISCORRECTED: return "miscorrected";
    FLIT_CRC_ERROR: return "crc-error";
    default: return "reserved";
  endcase
endfunction

function automatic string reason_name(gap_reason_e reason);
  case (reason)
    GAP_LOST: return "lost";
    GAP_OVERFLOW: return "overflow";
    GAP_REALIGN: return "realign";
    default: return "none";
  endcase
endfunction

function automatic byte unsigned flit_byte(blm_ref_code_pkg::flit_t flit, int index);
  return flit[8*index+:8];
endfunction

// One transmission of a flit
class blm_flit_rec;
  int dir;
  int tx_index;
  bit payload;
  int abs_seq;
  link_hdr_t hdr;
  replay_cause_e cause;
  longint cause_ts;
  bit forged_ack;
  blm_ref_code_pkg::flit_t sent;
  blm_ref_code_pkg::flit_t tap_view;
  blm_ref_code_pkg::flit_t far_view;
  error_kind_e errors[NumSegments];
  longint first_beat_ts;
  longint arrival_ts;
  longint arrival_cycle;
  bit arrived;
  bit aborted;
  flit_status_e tap_status;
  bit tap_good;
  bit far_good;

  function string describe();
    return $sformatf("dir %0d tx#%0d %s seq %0d (abs %0d)%s ack %0d nak %0d", dir, tx_index,
                     pick(payload, "payload", "idle"), hdr.seq, abs_seq, pick(hdr.replay, " replay", ""),
                     hdr.ack, hdr.nak);
  endfunction
endclass
