// Basinet-LMON shared definitions

package blm_pkg;

  // Directions and lanes
  localparam int unsigned NumDir = 2;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned LaneBytes = 8;
  localparam int unsigned LaneW = LaneBytes * 8;
  localparam int unsigned PcsW = NumLanes * LaneW;

  // Flit layout
  localparam int unsigned FlitBytes = 256;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned BeatW = BeatBytes * 8;
  localparam int unsigned BeatsPerFlit = FlitBytes / BeatBytes;
  localparam int unsigned HdrFirst = 0;
  localparam int unsigned HdrBytes = 6;
  localparam int unsigned HdrW = HdrBytes * 8;
  localparam int unsigned PayloadFirst = 6;
  localparam int unsigned PayloadBytes = 236;
  localparam int unsigned PayloadDwords = PayloadBytes / 4;
  localparam int unsigned CrcFirst = 242;
  localparam int unsigned CrcBytes = 8;
  localparam int unsigned FecFirst = 250;
  localparam int unsigned FecBytes = 6;
  localparam int unsigned Interleaves = 3;

  // Sequence numbers and reduced builds
`ifdef BLM_FORMAL
  localparam int unsigned SeqW = 6;
`else
  localparam int unsigned SeqW = 10;
`endif
  localparam int unsigned SeqSpace = 1 << SeqW;

  // Storage sizes (full size, reduced layout build, proofs)
`ifdef BLM_FORMAL
  localparam int unsigned HoldWindow = 8;
  localparam int unsigned HoldSlots = 10;
  localparam int unsigned ReplayEntries = 8;
  localparam int unsigned CaptureRows = 64;
`elsif BLM_REDUCED
  localparam int unsigned HoldWindow = 8;
  localparam int unsigned HoldSlots = 20;
  localparam int unsigned ReplayEntries = 64;
  localparam int unsigned CaptureRows = 64;
`else
  localparam int unsigned HoldWindow = 37;
  localparam int unsigned HoldSlots = 40;
  localparam int unsigned ReplayEntries = 256;
  localparam int unsigned CaptureRows = 512;
`endif
  // Rebuilder tags, enough for the window and for the late-replay history of up to 64 positions.
  // Only the reduced layout build needs the second term.
  localparam int unsigned RebuildWindowTags = 2 ** $clog2(2 * HoldWindow + 1);
  localparam int unsigned RebuildLateTags = (SeqSpace / 2 < 64) ? SeqSpace / 2 : 64;
  localparam int unsigned RebuildTags =
      (RebuildWindowTags < RebuildLateTags) ? RebuildLateTags : RebuildWindowTags;

  localparam int unsigned HoldBanks = 5;
  localparam int unsigned TagEntries = 256;
  localparam int unsigned SignatureW = 32;
  localparam int unsigned TsW = 64;

  localparam int unsigned WireSeqW = 10;

  typedef logic dir_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TsW-1:0] ts_t;
  typedef logic [1:0] beat_idx_t;
  typedef logic [BeatW-1:0] beat_data_t;
  typedef logic [SignatureW-1:0] signature_t;

  // Link modes
  typedef enum logic [1:0] {
    WIDTH_X1 = 2'd0,
    WIDTH_X2 = 2'd1,
    WIDTH_X4 = 2'd2,
    WIDTH_RSVD = 2'd3
  } width_e;

  typedef enum logic [1:0] {
    RATE_8G = 2'd0,
    RATE_16G = 2'd1,
    RATE_24G = 2'd2,
    RATE_RSVD = 2'd3
  } rate_e;

  typedef struct packed {
    width_e width;
    logic   reverse;
    rate_e  rate;
  } mode_t;

  // PCS beat of one direction, lanes in physical order, byte j of a lane at [8j +: 8]
  typedef struct packed {
    logic                               valid;
    logic                               os;
    logic                               sod;
    logic [NumLanes-1:0][LaneW-1:0]     data;
  } pcs_beat_t;

  // Link header on the wire, byte 0 in the most significant byte
  typedef enum logic [2:0] {
    FTYPE_IDLE = 3'd0,
    FTYPE_PAYLOAD = 3'd1
  } flit_type_e;

  typedef enum logic [1:0] {
    NAK_NONE = 2'd0,
    NAK_SELECTIVE = 2'd1,
    NAK_GOBACK = 2'd2,
    NAK_RSVD = 2'd3
  } nak_kind_e;

  localparam logic [5:0] StartNone = 6'd63;

  typedef struct packed {
    logic [2:0]  ftype;
    logic        replay;
    logic [1:0]  nak;
    logic [WireSeqW-1:0] seq;
    logic [WireSeqW-1:0] ack;
    logic [5:0]  start;
    logic [15:0] reserved;
  } link_hdr_t;

  // Transaction header, first payload byte of the dword in the most significant byte
  typedef enum logic [1:0] {
    TXN_WRITE = 2'd0,
    TXN_READ = 2'd1,
    TXN_COMPLETION = 2'd2,
    TXN_CREDIT = 2'd3
  } txn_type_e;

  typedef enum logic [1:0] {
    CLASS_POSTED = 2'd0,
    CLASS_NONPOSTED = 2'd1,
    CLASS_COMPLETION = 2'd2,
    CLASS_NOP = 2'd3
  } credit_class_e;

  localparam logic [31:0] NopDword = 32'hFFFF_FFFF;
  localparam int unsigned CreditLimitW = 16;

  typedef struct packed {
    logic [1:0]  ttype;
    logic [5:0]  len_m1;
    logic [7:0]  tag;
    logic [15:0] requester;
  } txn_hdr_t;

  typedef struct packed {
    logic [1:0]              ttype;
    logic [1:0]              credit_class;
    logic [11:0]             reserved;
    logic [CreditLimitW-1:0] limit;
  } credit_hdr_t;

  // Flit status after the CRC check
  typedef enum logic [2:0] {
    FLIT_CLEAN = 3'd0,
    FLIT_CORRECTED = 3'd1,
    FLIT_UNCORRECTABLE = 3'd2,
    FLIT_MISCORRECTED = 3'd3,
    FLIT_CRC_ERROR = 3'd4
  } flit_status_e;

  typedef enum logic [1:0] {
    FEC_CLEAN = 2'd0,
    FEC_CORRECTED = 2'd1,
    FEC_UNCORRECTABLE = 2'd2
  } fec_result_e;

  // One 64-byte beat of a flit, byte j at [8j +: 8]
  typedef struct packed {
    logic       valid;
    dir_t       dir;
    beat_idx_t  idx;
    beat_data_t data;
  } beat_t;

  // FEC outcome, valid with beat 0 of the decoder output
  typedef struct packed {
    fec_result_e result;
    logic [1:0]  symbols;
    ts_t         ts;
  } fec_info_t;

  // CRC verdict, one per flit
  typedef struct packed {
    logic         valid;
    dir_t         dir;
    flit_status_e status;
    signature_t   signature;
    link_hdr_t    hdr;
    ts_t          ts;
  } verdict_t;

  // Feedback of a verdict to its aligner
  typedef struct packed {
    logic valid;
    logic good;
    logic uncorrectable;
  } align_verdict_t;

  // Tracker classification
  typedef enum logic [2:0] {
    SEQ_BAD = 3'd0,
    SEQ_IDLE = 3'd1,
    SEQ_NEW = 3'd2,
    SEQ_REPEAT = 3'd3,
    SEQ_RSVD = 3'd4
  } seq_class_e;

  typedef struct packed {
    logic         valid;
    dir_t         dir;
    seq_class_e   seq_class;
    logic         seed;
    logic         unsent;
    flit_status_e status;
    signature_t   signature;
    link_hdr_t    hdr;
    ts_t          ts;
  } track_flit_t;

  // Acknowledgement routed to the direction whose flits it names
  typedef struct packed {
    logic      valid;
    dir_t      dir;
    seq_t      ack;
    nak_kind_e nak;
    ts_t       ts;
  } ack_t;

  // Rebuilt stream
  typedef enum logic [1:0] {
    GAP_NONE = 2'd0,
    GAP_LOST = 2'd1,
    GAP_OVERFLOW = 2'd2,
    GAP_REALIGN = 2'd3
  } gap_reason_e;

  typedef enum logic {
    STREAM_FLIT = 1'b0,
    STREAM_GAP = 1'b1
  } stream_kind_e;

  typedef struct packed {
    logic         valid;
    stream_kind_e kind;
    beat_idx_t    idx;
    seq_t         seq;
    logic [SeqW:0] count;
    gap_reason_e  reason;
    flit_status_e status;
    ts_t          ts;
    ts_t          ot;
    beat_data_t   data;
  } stream_t;

  // Replay classification, one record per replayed flit
  typedef enum logic [1:0] {
    REPLAY_SELECTIVE = 2'd0,
    REPLAY_GOBACK = 2'd1,
    REPLAY_TIMEOUT = 2'd2,
    REPLAY_NONE = 2'd3
  } replay_class_e;

  typedef struct packed {
    logic          valid;
    dir_t          dir;
    seq_t          seq;
    replay_class_e replay_class;
    logic          content_ok;
    seq_t          nak_seq;
    ts_t           pair_ts;
  } replay_t;

  // Observed flit record after the matcher, one per verdict, for the trigger and the capture ring
  typedef enum logic [2:0] {
    REC_NEW = 3'd0,
    REC_DUPLICATE = 3'd1,
    REC_REPLAY = 3'd2,
    REC_BAD = 3'd3,
    REC_IDLE = 3'd4,
    REC_RESERVED = 3'd5
  } rec_class_e;

  typedef struct packed {
    logic          valid;
    dir_t          dir;
    rec_class_e    rec_class;
    replay_class_e replay_class;
    flit_status_e  status;
    signature_t    signature;
    link_hdr_t     hdr;
    ts_t           ts;
  } flit_rec_t;

  // Order time kept past the rebuilder
  localparam int unsigned OrderW = 32;
  typedef logic [OrderW-1:0] order_t;

  // Framed headers of one stream beat, in stream order
  localparam int unsigned FrameSlots = 16;
  localparam int unsigned FramePlaces = 4;
  localparam int unsigned CheckSlots = 4;
  typedef logic [31:0] dword_t;

  typedef struct packed {
    logic                          valid;
    logic                          flit_end;
    logic                          gap;
    seq_t                          seq;
    ts_t                           ts;
    order_t                        ot;
    logic [FrameSlots-1:0]         hdr_valid;
    logic [FrameSlots-1:0][31:0]   hdr;
  } frame_beat_t;

  // Headers the checker takes in one cycle of one direction
  typedef struct packed {
    logic [CheckSlots-1:0]         valid;
    logic [CheckSlots-1:0][31:0]   hdr;
  } txn_slots_t;

  // Lag of the rebuilder's order-time bound behind now while it has nothing to release
  localparam int unsigned OrderLag = 28;

  // Internal register bus from the register file to the units that own a register block. The
  // request of a read is the setup phase and the response is due in the access phase.
  typedef struct packed {
    logic        setup;
    logic        write;
    logic [11:2] addr;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } reg_rsp_t;

  // Events
  typedef enum logic [5:0] {
    EV_NONE = 6'h00,
    EV_ALIGN_LOST = 6'h01,
    EV_ALIGN_ACQUIRED = 6'h02,
    EV_GEARBOX_OVERFLOW = 6'h03,
    EV_FLIT_UNCORRECTABLE = 6'h04,
    EV_FLIT_MISCORRECTED = 6'h05,
    EV_FLIT_CRC_ERROR = 6'h06,
    EV_FLIT_RESERVED = 6'h07,
    EV_REPLAY_MISMATCH = 6'h08,
    EV_REPLAY_UNSENT = 6'h09,
    EV_NAK_NO_REPLAY = 6'h0A,
    EV_ACK_UNSENT = 6'h0B,
    EV_GAP_LOST = 6'h10,
    EV_GAP_OVERFLOW = 6'h11,
    EV_GAP_REALIGN = 6'h12,
    EV_LATE_REPLAY = 6'h13,
    EV_FRAMING_ERROR = 6'h18,
    EV_CHECK_OVERRUN = 6'h19,
    EV_CREDIT_OVERFLOW = 6'h1A,
    EV_TAG_REUSE = 6'h1B,
    EV_UNEXPECTED_COMPLETION = 6'h1C,
    EV_COMPLETION_TIMEOUT = 6'h1D,
    EV_LENGTH_ERROR = 6'h1E,
    EV_TRIGGER = 6'h20
  } event_code_e;

  typedef struct packed {
    logic        valid;
    event_code_e code;
    dir_t        dir;
    seq_t        seq;
    logic [7:0]  count;
    ts_t         ts;
  } event_t;

  // Statistics increments, one set per direction
  typedef struct packed {
    logic flit;
    logic os_beat;
    logic acquired;
    logic lost;
    logic overflow;
  } align_stat_t;

  typedef struct packed {
    logic       clean;
    logic       corrected;
    logic       uncorrectable;
    logic       miscorrected;
    logic       crc_error;
    logic [1:0] symbols;
  } crc_stat_t;

  typedef struct packed {
    logic new_flit;
    logic repeat_flit;
    logic idle_flit;
    logic reserved_flit;
    logic ack;
    logic nak_selective;
    logic nak_goback;
    logic ack_unsent;
  } track_stat_t;

  typedef struct packed {
    logic delivered;
    logic duplicate;
    logic window_drop;
    logic gap;
    logic late_replay;
  } rebuild_stat_t;

  typedef struct packed {
    logic selective;
    logic goback;
    logic timeout;
    logic mismatch;
    logic unsent;
    logic nak_no_replay;
    logic nak_unseen;
  } match_stat_t;

  typedef struct packed {
    logic [4:0] headers;
    logic       framing_error;
    logic [4:0] skipped;
  } frame_stat_t;

  typedef struct packed {
    logic [4:0] unchecked;
    logic [3:0] credit_overflow;
    logic [3:0] tag_reuse;
    logic [3:0] unexpected;
    logic [3:0] length_error;
    logic       timeout;
    logic [3:0] unverifiable;
    logic       event_lost;
  } check_stat_t;

  // Matcher and checker configuration
  typedef struct packed {
    logic [23:0] nak_timeout;
    logic [23:0] cpl_tick;
    logic        credit_en;
    logic        tag_en;
    logic        seq_en;
    logic [2:0][NumDir-1:0][CreditLimitW-1:0] credit_pool;
  } cfg_check_t;

  // Capture filter, kept with the trigger registers
  typedef struct packed {
    logic [NumDir-1:0] dir_en;
    logic              good_new;
    logic              duplicate;
    logic              replay;
    logic              bad;
    logic              full;
  } filter_cfg_t;

  // Link path configuration
  typedef struct packed {
    logic        enable;
    logic [7:0]  uncorrectable_limit;
    logic [15:0] reseed_cycles;
  } cfg_link_t;

  // Alignment status of one direction
  typedef struct packed {
    logic  aligned;
    logic  confirmed;
    mode_t mode;
  } align_status_t;

  // Header field access on beat 0
  function automatic link_hdr_t hdr_from_beat(input beat_data_t data);
    logic [HdrW-1:0] bits;
    for (int b = 0; b < HdrBytes; b++) begin
      bits[HdrW-1-8*b-:8] = data[8*b+:8];
    end
    return link_hdr_t'(bits);
  endfunction

  // Sequence distance modulo the sequence space
  function automatic seq_t seq_diff(input seq_t a, input seq_t b);
    return seq_t'(a - b);
  endfunction

  function automatic logic is_good(input flit_status_e status);
    return (status == FLIT_CLEAN) || (status == FLIT_CORRECTED);
  endfunction

endpackage
