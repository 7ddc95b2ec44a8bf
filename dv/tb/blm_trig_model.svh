// Trigger sequencer reference

localparam logic [11:0] RegTrigCtrl = 12'h100;
localparam logic [11:0] RegTrigStatus = 12'h104;
localparam logic [11:0] RegCmpSel0 = 12'h110;
localparam logic [11:0] RegStateCond0 = 12'h190;
localparam logic [11:0] RegFilter = 12'h1B0;

localparam int TrigArm = 0;
localparam int TrigDisarm = 1;
localparam int NumComparators = 8;
localparam int NumTrigStates = 4;

typedef enum int {
  TRIG_FLIT = 0,
  TRIG_TXN = 1,
  TRIG_EVENT = 2
} trig_source_e;

// Comparator fields of one item, zero-extended
class blm_trig_item;
  trig_source_e source;
  int dir;
  logic [31:0] field[8];
  bit has_field[8];
  string text;

  function void set(int code, logic [31:0] value);
    field[code] = value;
    has_field[code] = 1;
  endfunction

  static function blm_trig_item of_flit(blm_cap_flit record);
    blm_trig_item item = new();
    item.source = TRIG_FLIT;
    item.dir = record.dir;
    item.set(0, 32'(record.hdr.ftype));
    item.set(1, 32'(record.hdr.seq));
    item.set(2, 32'(record.hdr.ack));
    item.set(3, 32'(record.hdr.nak));
    item.set(4, 32'(record.hdr.replay));
    item.set(5, 32'(record.status));
    item.set(6, 32'(record.replay_class));
    item.set(7, 32'(record.hdr.start));
    item.text = $sformatf("flit %s", record.describe());
    return item;
  endfunction

  static function blm_trig_item of_header(int dir, logic [31:0] dword);
    blm_trig_item item = new();
    item.source = TRIG_TXN;
    item.dir = dir;
    item.set(0, 32'(dword[31:30]));
    item.set(1, 32'(dword[29:24]));
    item.set(2, 32'(dword[23:16]));
    item.set(3, 32'(dword[15:0]));
    item.set(4, dword);
    item.text = $sformatf("dir %0d header %08h", dir, dword);
    return item;
  endfunction

  static function blm_trig_item of_event(event_t ev);
    blm_trig_item item = new();
    item.source = TRIG_EVENT;
    item.dir = ev.dir;
    item.set(0, 32'(ev.code));
    item.set(1, 32'(ev.seq));
    item.set(2, 32'(ev.count));
    item.text = $sformatf("event %s dir %0d seq %0d count %0d", ev.code.name(), ev.dir, ev.seq, ev.count);
    return item;
  endfunction
endclass

class blm_trig_model;

  // Register images
  logic [7:0] sel[NumComparators];
  logic [31:0] value[NumComparators];
  logic [31:0] mask[NumComparators];
  logic [12:0] cond[NumTrigStates];
  logic [15:0] need[NumTrigStates];

  // Sequencer
  bit armed;
  int state;
  int count;
  bit fired;

  function new();
    foreach (sel[k]) begin
      sel[k] = '0;
      value[k] = '0;
      mask[k] = '0;
    end
    foreach (cond[s]) begin
      cond[s] = '0;
      need[s] = '0;
    end
  endfunction

  function void arm();
    armed = 1;
    state = 0;
    count = 0;
    fired = 0;
  endfunction

  function void flush();
    armed = 0;
    state = 0;
    count = 0;
  endfunction

  function bit comparator_match(int k, blm_trig_item item);
    int source = sel[k][1:0];
    int dir = sel[k][3:2];
    int code = sel[k][7:4];
    if (source == 3 || dir == 3) return 0;
    if (int'(item.source) != source) return 0;
    if (dir != 2 && item.dir != dir) return 0;
    if (code > 7 || !item.has_field[code]) return 0;
    return (item.field[code] & mask[k]) == (value[k] & mask[k]);
  endfunction

  function logic [7:0] match_bits(blm_trig_item items[$]);
    logic [7:0] bits = '0;
    foreach (items[i]) begin
      for (int k = 0; k < NumComparators; k++) bits[k] |= comparator_match(k, items[i]);
    end
    return bits;
  endfunction

  // Step one cycle of items and return 1 when the trigger fires on them
  function bit step(blm_trig_item items[$]);
    logic [7:0] bits;
    logic [7:0] chosen;
    bit holds;
    int target;

    if (!armed) return 0;
    bits = match_bits(items);
    chosen = cond[state][7:0];
    holds = cond[state][8] ? (bits & chosen) == chosen : (bits & chosen) != 0;
    if (!holds) return 0;
    count++;
    target = need[state] == 0 ? 1 : need[state];
    if (count < target) return 0;
    count = 0;
    if (cond[state][12]) begin
      armed = 0;
      fired = 1;
      return 1;
    end
    state = cond[state][11:10];
    return 0;
  endfunction

  function logic [31:0] status_word();
    return {16'(count), 12'h000, fired, armed, 2'(state)};
  endfunction

  // Width of a listed field, 0 for a field that the table does not list
  static function int field_width(int source, int code);
    int record_width[8] = '{3, 10, 10, 2, 1, 3, 2, 6};
    int txn_width[5] = '{2, 6, 8, 16, 32};
    int event_width[3] = '{6, 10, 8};
    case (source)
      0: return (code < 8) ? record_width[code] : 0;
      1: return (code < 5) ? txn_width[code] : 0;
      2: return (code < 3) ? event_width[code] : 0;
      default: return 0;
    endcase
  endfunction

  // Keep a comparator setting written select first: the field's bits of the mask, and the value
  // bits under the mask
  function void set_comparator(int k, logic [7:0] select, logic [31:0] written_value,
                               logic [31:0] written_mask);
    int width = field_width(select[1:0], select[7:4]);
    logic [31:0] ones = (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 32'd1);
    sel[k] = select;
    mask[k] = written_mask & ones;
    value[k] = written_value & mask[k];
  endfunction

  // Build a comparator select word
  static function logic [31:0] select(trig_source_e source, int dir, int code);
    return {24'h0, 4'(code), 2'(dir), 2'(source)};
  endfunction

  static function logic [31:0] condition(logic [7:0] comparators, bit all, int next, bit fire);
    return {19'h0, fire, 2'(next), 1'b0, all, comparators};
  endfunction

endclass
