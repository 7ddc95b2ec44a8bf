// Register map

localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegCtrl = 12'h004;
localparam logic [11:0] RegAlignCfg = 12'h008;
localparam logic [11:0] RegReseedCfg = 12'h00C;
localparam logic [11:0] RegStatus = 12'h010;
localparam logic [11:0] RegIrqStatus = 12'h014;
localparam logic [11:0] RegIrqEnable = 12'h018;
localparam logic [11:0] RegEvlogStatus = 12'h020;
localparam logic [11:0] RegEvlogEvent = 12'h024;
localparam logic [11:0] RegEvlogTsLo = 12'h028;
localparam logic [11:0] RegEvlogTsHi = 12'h02C;
localparam logic [11:0] RegEvlogPop = 12'h030;
localparam int unsigned EvlogDepth = 4;
localparam logic [11:0] RegStatsDir = 12'h400;
localparam logic [11:0] RegStatsStride = 12'h100;
localparam logic [11:0] RegSnapshotTimeLo = 12'h600;
localparam logic [11:0] RegSnapshotTimeHi = 12'h604;
localparam logic [11:0] RegEventLost = 12'h608;

localparam logic [11:0] RegCplTick = 12'h044;
localparam logic [11:0] RegCheckCtrl = 12'h048;
localparam logic [11:0] RegCreditPoolPosted = 12'h04C;
localparam logic [11:0] RegCreditPoolNonposted = 12'h050;
localparam logic [11:0] RegCreditPoolCompletion = 12'h054;
localparam int CheckCreditEn = 0;
localparam int CheckTagEn = 1;
localparam int CheckSeqEn = 2;

localparam logic [31:0] IdValue = 32'h424C_4D01;

localparam int CtrlEnable = 0;
localparam int CtrlFlush = 1;
localparam int CtrlSnapshot = 2;
localparam int CtrlClearStats = 3;

// Statistics counter with its model name
class blm_counter_reg;
  string name;
  logic [11:0] offset;
  bit wide;
  string model_name;

  function new(string name, logic [11:0] offset, bit wide, string model_name);
    this.name = name;
    this.offset = offset;
    this.wide = wide;
    this.model_name = model_name;
  endfunction
endclass

class blm_counter_map;
  blm_counter_reg counters[$];

  function void add(string name, logic [11:0] offset, bit wide, string model_name);
    blm_counter_reg entry = new(name, offset, wide, model_name);
    counters.push_back(entry);
  endfunction

  function new();
    add("ALIGN_FLIT", 12'h000, 1, "align_flit");
    add("ALIGN_OS_BEAT", 12'h008, 0, "os_beat");
    add("ALIGN_ACQUIRED", 12'h00C, 0, "align_acquired");
    add("ALIGN_LOST", 12'h010, 0, "align_lost");
    add("ALIGN_OVERFLOW", 12'h014, 0, "align_overflow");
    add("CRC_CLEAN", 12'h020, 1, "crc_clean");
    add("CRC_CORRECTED", 12'h028, 0, "crc_corrected");
    add("CRC_UNCORRECTABLE", 12'h02C, 0, "crc_uncorrectable");
    add("CRC_MISCORRECTED", 12'h030, 0, "crc_miscorrected");
    add("CRC_ERROR", 12'h034, 0, "crc_error");
    add("CRC_SYMBOLS", 12'h038, 0, "fec_symbols");
    add("TRACK_NEW", 12'h040, 1, "track_new");
    add("TRACK_IDLE", 12'h048, 1, "track_idle");
    add("TRACK_REPEAT", 12'h050, 0, "track_repeat");
    add("TRACK_RESERVED", 12'h054, 0, "track_reserved");
    add("TRACK_ACK", 12'h058, 0, "track_ack");
    add("TRACK_NAK_SELECTIVE", 12'h05C, 0, "track_nak_selective");
    add("TRACK_NAK_GOBACK", 12'h060, 0, "track_nak_goback");
    add("TRACK_ACK_UNSENT", 12'h064, 0, "track_ack_unsent");
    add("REBUILD_DELIVERED", 12'h070, 1, "rebuild_delivered");
    add("REBUILD_DUPLICATE", 12'h078, 0, "rebuild_duplicate");
    add("REBUILD_WINDOW_DROP", 12'h07C, 0, "rebuild_window_drop");
    add("REBUILD_GAP", 12'h080, 0, "rebuild_gap");
    add("REBUILD_LATE_REPLAY", 12'h084, 0, "rebuild_late_replay");
  endfunction
endclass
