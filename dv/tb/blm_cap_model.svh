// Capture ring reference

localparam logic [11:0] RegCapCtrl = 12'h200;
localparam logic [11:0] RegCapStatus = 12'h204;
localparam logic [11:0] RegCapPre = 12'h208;
localparam logic [11:0] RegCapPost = 12'h20C;
localparam logic [11:0] RegCapTriggerRow = 12'h210;
localparam logic [11:0] RegCapWindowRow = 12'h214;
localparam logic [11:0] RegCapDropped = 12'h218;
localparam logic [11:0] RegCapWindow0 = 12'h700;

localparam int CapArm = 0;
localparam int CapStop = 1;

// Rows kept as working space for full records
localparam int CapSpareRows = 16;

// FILTER bits
localparam int FilterDir0 = 0;
localparam int FilterGoodNew = 2;
localparam int FilterDuplicate = 3;
localparam int FilterReplay = 4;
localparam int FilterBad = 5;
localparam int FilterFull = 8;
localparam logic [31:0] FilterAll = 32'h0000_003F;

class blm_cap_model;

  // Settings taken at ARM
  bit full;
  logic [31:0] filter;
  int pre;
  int post;

  // Selected records of the capture in model order, and the place of the trigger record
  blm_cap_flit selected[$];
  int trigger_index;

  function void arm(logic [31:0] filter_value, int pre_rows, int post_rows);
    filter = filter_value;
    full = filter_value[FilterFull];
    pre = pre_rows;
    post = post_rows;
    selected.delete();
    trigger_index = -1;
  endfunction

  function bit selects(blm_cap_flit record);
    if (!filter[FilterDir0+record.dir]) return 0;
    case (record.rec_class)
      REC_NEW: return filter[FilterGoodNew];
      REC_DUPLICATE: return filter[FilterDuplicate];
      REC_REPLAY: return filter[FilterReplay];
      REC_BAD: return filter[FilterBad];
      default: return 0;
    endcase
  endfunction

  // Take the flit records of the capture from the model's log
  function void collect(const ref blm_cap_flit log[$], input int first, input int last = -1);
    if (last < 0) last = log.size() - 1;
    for (int k = first; k <= last; k++) if (selects(log[k])) selected.push_back(log[k]);
  endfunction

  // Records the ring holds before it wraps, and rows R of the post-trigger rule
  function int capacity();
    return full ? (CaptureRows - CapSpareRows) / 4 : 2 * CaptureRows;
  endfunction

  function int ring_rows();
    return full ? 4 * capacity() : CaptureRows;
  endfunction

  function int post_rows();
    int room = ring_rows() - pre;
    if (pre >= ring_rows()) return 0;
    return post < room ? post : room;
  endfunction

  // Records from the trigger record on that end recording. A header-only record counts as half a row.
  function int post_records();
    int rows = post_rows();
    return full ? (rows + 3) / 4 : 2 * rows;
  endfunction

  // Place the trigger record after the record that completed the trigger
  function void trigger_after(blm_cap_flit completing);
    trigger_index = selected.size();
    foreach (selected[k]) begin
      if (selected[k].order > completing.order) begin
        trigger_index = k;
        break;
      end
    end
  endfunction

  function int written_by_trigger();
    return trigger_index + post_records();
  endfunction

  // Row and half of the n-th record of a capture
  function void position(int n, output int row, output bit half);
    int slot = n % capacity();
    if (full) begin
      row = 4 * slot;
      half = 0;
    end else begin
      row = slot / 2;
      half = slot % 2;
    end
  endfunction

endclass
