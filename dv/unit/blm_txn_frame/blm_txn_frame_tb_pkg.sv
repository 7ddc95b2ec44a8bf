// Transaction framer testbench classes

package blm_txn_frame_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned Latency = 1;
  localparam int unsigned Places = 3;
  localparam int unsigned ResetCycles = 2;
  localparam int unsigned DrainLimit = 1000;
  localparam int unsigned SlotShift = 2;
  localparam int unsigned MaxData = 64;
  localparam int unsigned NoStart = 63;
  localparam int unsigned ErrorLimit = 20;

  typedef enum int {
    MODE_EMIT,
    MODE_COUNT,
    MODE_BLIND
  } model_mode_e;

  // Cases a run must reach before it may pass
  typedef enum int {
    COV_STRADDLE_1,
    COV_STRADDLE_2,
    COV_STRADDLE_3,
    COV_FULL_BEAT,
    COV_START_NONE,
    COV_LONG_SPAN,
    COV_MISMATCH,
    COV_MISMATCH_BLIND,
    COV_ILLEGAL_START,
    COV_LOST_BLIND,
    COV_MARKER,
    COV_NOP_AT_START,
    COV_CREDIT,
    COV_BACK_TO_BACK,
    COV_SPACED,
    COV_FLUSH,
    COV_RESET,
    COV_AFTER_FLUSH,
    COV_AFTER_RESET,
    COV_HELD,
    COV_FORCED,
    COV_EVICT,
    COV_COUNT
  } cover_e;

  // Traffic of one test
  class frame_knobs;
    int unsigned flits = 3000;
    int unsigned weight_write = 30;
    int unsigned weight_read = 20;
    int unsigned weight_completion = 20;
    int unsigned weight_credit = 10;
    int unsigned weight_nop = 20;
    int unsigned long_percent = 10;
    int unsigned bad_start_percent = 0;
    int unsigned bad_length_percent = 0;
    int unsigned gap_percent = 0;
    int unsigned spacing_percent = 20;
    int unsigned flit_pause_percent = 30;
    int unsigned flush_percent = 0;
    int unsigned reset_percent = 0;
    int unsigned take_percent = 70;
    int unsigned force_percent = 3;
    bit          must_reach[COV_COUNT];
  endclass

  // One flit as its transmitter sent it
  class frame_flit;
    seq_t        seq;
    ts_t         ts;
    int unsigned start;
    int unsigned true_start;
    dword_t      payload[PayloadDwords];
    logic [9:0]  ack;
    bit          corrected;

    // Lay the flit out as the rebuilt stream delivers it
    function logic [7:0] flit_byte(int unsigned position);
      logic [47:0] header;
      if (position < HdrBytes) begin
        header = {FTYPE_PAYLOAD, 1'b0, NAK_NONE, WireSeqW'(seq), ack, 6'(start), 16'h0};
        return header[47-8*position-:8];
      end
      if (position < CrcFirst) begin
        return payload[(position-PayloadFirst)/4][31-8*((position-PayloadFirst)%4)-:8];
      end
      if (position < CrcFirst + 8) return ts[63-8*(position-CrcFirst)-:8];
      if (position == FecFirst) return corrected ? 8'(FLIT_CORRECTED) : 8'(FLIT_CLEAN);
      return 8'h00;
    endfunction

    function stream_t beat(int unsigned idx);
      stream_t item;
      item = '0;
      item.valid = 1'b1;
      item.kind = STREAM_FLIT;
      item.idx = beat_idx_t'(idx);
      item.seq = seq;
      item.status = corrected ? FLIT_CORRECTED : FLIT_CLEAN;
      item.ts = ts;
      for (int unsigned position = 0; position < BeatBytes; position++) begin
        item.data[8*position+:8] = flit_byte(BeatBytes * idx + position);
      end
      return item;
    endfunction
  endclass

  // Transmitter: a dword stream of transactions cut into flits
  class frame_source;
    frame_knobs  knobs;
    dword_t      words[$];
    bit          heads[$];
    int unsigned transactions;
    int unsigned long_spans;

    function new(frame_knobs knobs);
      this.knobs = knobs;
    endfunction

    function dword_t random_data();
      int unsigned pick;
      pick = $urandom_range(99);

      // Data may look like a NOP or a header, which the framer must step over
      if (pick < 5) return NopDword;
      return $urandom();
    endfunction

    function void add_transaction();
      int unsigned total;
      int unsigned pick;
      int unsigned data;
      int unsigned length;
      dword_t      header;
      txn_type_e   ttype;

      total = knobs.weight_write + knobs.weight_read + knobs.weight_completion +
          knobs.weight_credit + knobs.weight_nop;
      pick = $urandom_range(total - 1);

      // Push a run of NOPs
      if (pick >= total - knobs.weight_nop) begin
        repeat ($urandom_range(8, 1)) begin
          words.push_back(NopDword);
          heads.push_back(1'b1);
        end
        return;
      end

      // Pick the type and its length
      if (pick < knobs.weight_write) ttype = TXN_WRITE;
      else if (pick < knobs.weight_write + knobs.weight_read) ttype = TXN_READ;
      else if (pick < knobs.weight_write + knobs.weight_read + knobs.weight_completion)
        ttype = TXN_COMPLETION;
      else ttype = TXN_CREDIT;

      if ($urandom_range(99) < knobs.long_percent) length = $urandom_range(MaxData, 1);
      else length = $urandom_range(4, 1);

      if (ttype == TXN_CREDIT) begin
        header = {2'(TXN_CREDIT), 2'($urandom_range(2)), 12'h0, 16'($urandom())};
        data   = 0;
      end else begin
        header = {2'(ttype), 6'(length - 1), 8'($urandom()), 16'($urandom())};
        data   = (ttype == TXN_READ) ? 0 : length;
      end

      // Send a length that disagrees with the header
      if (data != 0 && $urandom_range(99) < knobs.bad_length_percent) begin
        data = (data > 3 && $urandom_range(1)) ? data - $urandom_range(3, 1) :
            data + $urandom_range(3, 1);
      end

      words.push_back(header);
      heads.push_back(1'b1);
      repeat (data) begin
        words.push_back(random_data());
        heads.push_back(1'b0);
      end
      transactions++;
    endfunction

    function frame_flit next_flit(seq_t seq, ts_t ts);
      frame_flit flit;
      bit        head;
      flit = new();
      flit.seq = seq;
      flit.ts = ts;
      flit.ack = 10'($urandom());
      flit.corrected = $urandom_range(9) == 0;
      flit.true_start = NoStart;
      while (words.size() < PayloadDwords) add_transaction();
      for (int unsigned k = 0; k < PayloadDwords; k++) begin
        flit.payload[k] = words.pop_front();
        head = heads.pop_front();
        if (head && flit.true_start == NoStart) flit.true_start = k;
      end
      flit.start = flit.true_start;
      return flit;
    endfunction
  endclass

  // Output expected for one stream beat or marker
  class frame_expect;
    bit                           gap;
    bit                           flit_end;
    seq_t                         seq;
    ts_t                          ts;
    order_t                       ot;
    logic   [FrameSlots-1:0]      hdr_valid;
    dword_t [FrameSlots-1:0]      hdr;
    bit                           error;
    int unsigned                  skipped;

    function new(seq_t seq);
      this.seq = seq;
      hdr_valid = '0;
      hdr = '0;
    endfunction

    function int unsigned headers();
      return $countones(hdr_valid);
    endfunction
  endclass

  // Reference framer, from the specification's transaction rules
  class frame_model;
    bit          synced;
    int unsigned remain;
    int unsigned reached  [COV_COUNT];
    int unsigned emitted;
    int unsigned skipped;
    int unsigned errors;
    int unsigned flits;
    int unsigned markers;

    function void restart();
      synced = 1'b0;
      remain = 0;
    endfunction

    static function int unsigned data_dwords(dword_t word);
      txn_hdr_t header;
      header = txn_hdr_t'(word);
      if (header.ttype == TXN_WRITE || header.ttype == TXN_COMPLETION) return header.len_m1 + 1;
      return 0;
    endfunction

    function frame_expect marker(seq_t seq);
      frame_expect result;
      result = new(seq);
      result.gap = 1'b1;
      synced = 1'b0;
      markers++;
      reached[COV_MARKER]++;
      return result;
    endfunction

    // Walk the payload one dword at a time
    function void flit(frame_flit sent, output frame_expect beats[BeatsPerFlit]);
      model_mode_e mode;
      int unsigned expected;
      int unsigned skip;
      int unsigned slot;
      bit          error;

      for (int b = 0; b < BeatsPerFlit; b++) beats[b] = new(sent.seq);
      flits++;

      // Compare at the flit boundary
      error = 1'b0;
      if (synced) begin
        expected = (remain < PayloadDwords) ? remain : NoStart;
        error = sent.start != expected;
      end
      if (synced && !error) begin
        mode = MODE_EMIT;
        skip = remain;
        if (sent.start == NoStart) reached[COV_START_NONE]++;
      end else if (sent.start < PayloadDwords) begin
        mode = error ? MODE_COUNT : MODE_EMIT;
        skip = sent.start;
      end else begin
        mode = MODE_BLIND;
        skip = 0;
        reached[error ? COV_MISMATCH_BLIND : COV_LOST_BLIND]++;
      end
      if (error) begin
        errors++;
        reached[COV_MISMATCH]++;
      end
      if (sent.start > PayloadDwords - 1 && sent.start != NoStart) reached[COV_ILLEGAL_START]++;

      if (mode != MODE_BLIND) begin
        for (int unsigned k = 0; k < PayloadDwords; k++) begin
          if (skip > 0) begin
            skip--;
            continue;
          end
          if (k == sent.start && sent.payload[k] == NopDword) reached[COV_NOP_AT_START]++;
          skip = data_dwords(sent.payload[k]);
          if (sent.payload[k] == NopDword) continue;

          // Place the header at the slot of the beat where it ends
          slot = k + SlotShift;
          if (mode == MODE_EMIT) begin
            beats[slot/FrameSlots].hdr_valid[slot%FrameSlots] = 1'b1;
            beats[slot/FrameSlots].hdr[slot%FrameSlots] = sent.payload[k];
            emitted++;
            if (k == 14) reached[COV_STRADDLE_1]++;
            if (k == 30) reached[COV_STRADDLE_2]++;
            if (k == 46) reached[COV_STRADDLE_3]++;
            if (sent.payload[k][31:30] == 2'(TXN_CREDIT)) reached[COV_CREDIT]++;
            if (data_dwords(sent.payload[k]) == MaxData && k + MaxData >= PayloadDwords) begin
              reached[COV_LONG_SPAN]++;
            end
          end else begin
            beats[slot/FrameSlots].skipped++;
            skipped++;
          end
        end
        remain = skip;
      end

      for (int b = 0; b < BeatsPerFlit; b++) begin
        if (beats[b].hdr_valid == '1) reached[COV_FULL_BEAT]++;
      end
      beats[0].gap = error;
      beats[BeatsPerFlit-1].flit_end = 1'b1;
      beats[BeatsPerFlit-1].ts = sent.ts;
      beats[BeatsPerFlit-1].error = error;
      synced = mode == MODE_EMIT;
    endfunction
  endclass

endpackage
